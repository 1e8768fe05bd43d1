# codec alone at 480 MHz on asap7, times in ps
set period 2080

if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $period [get_ports clk]
  # inputs leave the caller's registers, outputs enter registers
  set_input_delay 80 -clock clk [get_ports {dec_in_*}]
  set_output_delay 80 -clock clk [all_outputs]
  set_false_path -from [get_ports rst_n]
} else {
  # the encoder sits between registers, behind one mux level
  create_clock -name clk -period $period
  set_input_delay 200 -clock clk [all_inputs]
  set_output_delay 80 -clock clk [all_outputs]
}
