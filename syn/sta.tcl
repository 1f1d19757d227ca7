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

# A section that cannot be reported is collected here, and the script fails
# once every other section has been written
set missing {}

proc is_macro {instance} {
  return [string match fake* [get_name [$instance cell]]]
}

proc count_leaves {instance} {
  set cells 0
  set macros 0
  set children [$instance child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[$child is_leaf]} {
      incr cells
      if {[is_macro $child]} {
        incr macros
      }
    } else {
      lassign [count_leaves $child] child_cells child_macros
      incr cells $child_cells
      incr macros $child_macros
    }
  }
  $children finish
  return [list $cells $macros]
}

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

# The top's blocks are its hierarchical children, and a block left as an
# empty black box is a leaf of a cell that no netlist defines
set blocks {}
if {$::env(MNF_DESIGN) == "mnf_top"} {
  set top_cells 0
  set top_macros 0
  set children [[sta::top_instance] child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    set module [get_name [$child cell]]
    if {![$child is_leaf]} {
      lappend blocks $child
      lassign [count_leaves $child] block_cells block_macros
      puts "block [get_full_name $child] $module cells $block_cells macros $block_macros"
    } elseif {[string match mnf_* $module]} {
      puts "block [get_full_name $child] $module no netlist"
      lappend missing "netlist of [get_full_name $child]"
    } else {
      incr top_cells
      if {[is_macro $child]} {
        incr top_macros
      }
    }
  }
  $children finish
  puts "block top glue cells $top_cells macros $top_macros"
  if {[llength $blocks] == 0} {
    lappend missing "block cell counts"
  }
}

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format summary
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew}
report_worst_slack -max

# Paths that enter or leave a block pass one of its pins
if {$::env(MNF_DESIGN) == "mnf_top"} {
  set boundary {}
  foreach block $blocks {
    set pins [$block pin_iterator]
    while {[$pins has_next]} {
      lappend boundary [$pins next]
    }
    $pins finish
  }
  puts "boundary paths"
  if {[llength $boundary] == 0} {
    lappend missing "boundary paths"
  } else {
    set ends [find_timing_paths -path_delay max -through $boundary -group_path_count 20 \
      -endpoint_path_count 1]
    if {[llength $ends] == 0} {
      lappend missing "boundary paths"
    } else {
      report_checks -path_delay max -through $boundary -group_path_count 20 \
        -endpoint_path_count 1 -format summary
      report_checks -path_delay max -through $boundary -group_path_count 1 \
        -endpoint_path_count 1 -fields {fanout cap slew}
    }
  }
}

# Register to register, which does not depend on the port delays of a block
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 5 -endpoint_path_count 1 -format summary
report_tns

if {[llength $missing] > 0} {
  puts "sta: missing sections: [join $missing {, }]"
  exit 1
}
