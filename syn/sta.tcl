# Pre-placement timing at the slow corner, of one block or of the top linked
# with every block netlist
foreach lib $::env(MNF_WC_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(MNF_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(MNF_DESIGN)
read_sdc $::env(MNF_ROOT)/syn/constraint.sdc

# Data pins only, because the reset tree is not buffered before placement
set_false_path -from [get_ports rst_n]

# Leaf cells and macros
set macros [get_cells -hierarchical -filter "ref_name =~ fake*" *]
puts "cells [sta::network_leaf_instance_count]"
puts "macros [llength $macros]"
set refs {}
foreach macro $macros {
  dict incr refs [get_property $macro ref_name]
}
dict for {ref count} $refs {
  puts "macro $ref $count"
}

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format summary
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew}
report_worst_slack -max

# Register to register, which does not depend on the port delays of a block
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 5 -endpoint_path_count 1 -format summary
report_tns
