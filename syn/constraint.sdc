# 400 MHz core clock; ASAP7 library units are picoseconds
set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Separate maximum and minimum delays on every port. An input is launched by
# a flop of a neighbouring block on the same clock tree, so its minimum delay
# includes that tree's insertion delay (about 250 ps in a block layout); at
# 50 ps every registered input of mnf_xor needed a hold buffer chain.
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock $data_inputs
set_input_delay -min [expr $clk_period * 0.10] -clock core_clock $data_inputs
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock [all_outputs]
set_output_delay -min [expr $clk_period * 0.02] -clock core_clock [all_outputs]

# R/B_n is asynchronous and enters through the two-flop synchronizer
set_false_path -from [get_ports -quiet phy_rb_n*]
