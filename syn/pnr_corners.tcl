# Setup and hold slack of a laid-out block at the slow and fast corners
set lib_dir $::env(MNF_PLATFORM_DIR)/lib/NLDM
set cell_libs {
  asap7sc7p5t_AO_RVT_@_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_@_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_@_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_@_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_@_nldm_211120.lib.gz
}
set macros {fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeregfile_128x64}

# Corners
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach lib $cell_libs {
    read_liberty -corner $corner $lib_dir/[string map [list @ $process] $lib]
  }
  foreach macro $macros {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}

read_db $::env(MNF_ODB)
source $::env(MNF_PLATFORM_DIR)/setRC.tcl
read_sdc $::env(MNF_SDC)
set_propagated_clock [all_clocks]

# The extracted parasitics when the flow wrote them, else placement estimates
if {[file exists $::env(MNF_SPEF)]} {
  read_spef $::env(MNF_SPEF)
  puts "parasitics spef"
} else {
  estimate_parasitics -placement
  puts "parasitics placement"
}

# One line per corner and check, in picoseconds
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $min_max -group_path_count 1]
    if {[llength $paths] == 0} {
      puts "slack $corner $check none"
    } else {
      puts [format "slack %s %s %.1f" $corner $check [get_property [lindex $paths 0] slack]]
    }
  }
}
