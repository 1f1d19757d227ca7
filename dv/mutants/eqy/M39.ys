# M39 of the mutant table on mnf_ms_dec, with Yosys's equiv passes

# The macros behind the RAM wrappers become ports, so both sides read the
# same memory outputs and their memory inputs are compared
read_slang -f gold.f --top mnf_ms_dec
prep -top mnf_ms_dec
memory_map
flatten
opt_clean
expose -evert
rename mnf_ms_dec gold
design -stash gold

read_slang -f gate.f --top mnf_ms_dec
prep -top mnf_ms_dec
memory_map
flatten
opt_clean
expose -evert
rename mnf_ms_dec gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv

# The merge should leave only the cone of the mutated line to the SAT
# passes. It still merges backward despite -fwd, and the $equiv cells that
# adds on mux inputs do not prove, so expect a false FAIL until that is kept
# out. eqy's partitions of this module did not finish in 40 minutes.
equiv_struct -icells -fwd
equiv_simple
equiv_status
equiv_induct
equiv_status -assert
