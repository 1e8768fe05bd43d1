# sk_ecc_top at 480 MHz for layout, ASAP7 times in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

set async_in [get_ports {rst_n q_reqn* inj_strap chirp_ramp}]
set sync_in [get_ports {s_axi_* apb_*} -filter "direction == input"]
# a filter that keeps nothing would leave every axi and apb input untimed without an error
if {[llength $sync_in] == 0} {
  error "no axi or apb input port found"
}
set all_out [all_outputs]

# axi and apb masters launch from a register and reach the block through the interconnect, which
# takes 30% of the cycle, and the earliest change is a bare clock-to-q
set_input_delay -max 625 -clock clk $sync_in
set_input_delay -min 40 -clock clk $sync_in

# every output is taken by a register behind the interconnect, or by the synchronizers of the
# power controller and the safety manager, with the same share of the cycle
set_output_delay -max 625 -clock clk $all_out
set_output_delay -min 20 -clock clk $all_out

# rst_n, q_reqn, inj_strap and chirp_ramp are asynchronous and each enters a three-flop
# synchronizer, so the delays only bound the wire to the first flop and the paths from these ports
# are cut
set_input_delay -max 200 -clock clk $async_in
set_input_delay -min 0 -clock clk $async_in
set_false_path -from $async_in

# the synchronized reset is released on a clock edge, so its recovery and removal at every flop
# stay timed through the buffered reset tree
