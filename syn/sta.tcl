# Pre-placement timing of the synthesized top at the slow corner
set results $::env(MNF_SYN_RESULTS)
foreach lib [split $::env(MNF_WC_LIBS)] {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(MNF_ROOT)/syn/constraint.sdc

# Data pins only: the reset tree is not buffered before placement
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew}
report_wns
report_tns
