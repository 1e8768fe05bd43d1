# sk_ecc_top at 480 MHz, ASAP7 times in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

set async_in [get_ports {rst_n q_reqn* inj_strap chirp_ramp}]
set sync_in [delete_from_list [all_inputs] [get_ports {clk rst_n q_reqn* inj_strap chirp_ramp}]]
set all_out [all_outputs]

# axi and apb masters launch from a register and reach the block through the interconnect, which
# takes 30% of the cycle, and the earliest change is a bare clock-to-q
set_input_delay -max 625 -clock clk $sync_in
set_input_delay -min 40 -clock clk $sync_in

# every output is taken by a register behind the interconnect, or by the synchronizers of the
# power controller and the safety manager, with the same share of the cycle
set_output_delay -max 625 -clock clk $all_out
set_output_delay -min 20 -clock clk $all_out

# reset, q-channel, strap and chirp inputs are asynchronous and enter through three-flop
# synchronizers, so the delays only bound the wire to the first flop and the paths are cut
set_input_delay -max 200 -clock clk $async_in
set_input_delay -min 0 -clock clk $async_in
set_false_path -from $async_in

# the reset tree is buffered and its recovery timed after placement, before which it is a single
# unbuffered net from the last stage of the reset synchronizer
set_false_path -reset_path -from [get_cells {u_reset_sync.release_q[2]*}]
