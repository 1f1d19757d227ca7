# M39 of the mutant table on mnf_ms_check, with Yosys's equiv passes. The lanes
# are independent, so each register and output compares in a small cone.

read_slang -f gold.f --top mnf_ms_check
prep -top mnf_ms_check
flatten
rename mnf_ms_check gold
design -stash gold

read_slang -f gate.f --top mnf_ms_check
prep -top mnf_ms_check
flatten
rename mnf_ms_check gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
