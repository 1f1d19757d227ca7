# OpenSTA cannot read parameters on instances, so we drop them from the black
# boxes that stand for the blocks in the top netlist
foreach line [split [tee -q -s result.string dump mnf_top/t:mnf_*] "\n"] {
  if {[regexp {^\s*parameter \\(\S+)} $line -> name]} {
    setparam -unset $name mnf_top/t:mnf_*
  }
}
