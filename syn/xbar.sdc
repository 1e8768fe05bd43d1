# crossbar with its windows at 480 MHz, ASAP7 times in picoseconds
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# the timing wrapper registers every port, so ports see a short external path
set data_in  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 400 -clock clk $data_in
set_input_delay -min 50 -clock clk $data_in
set_output_delay -max 400 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# the reset tree is built after placement
set_false_path -from [get_ports rst_n]
