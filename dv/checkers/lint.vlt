`verilator_config
// Waived in the checkers only: one file binds several modules, and a checker
// takes the whole port list of the module it is bound to
lint_off -rule DECLFILENAME -file "*dv/checkers/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*"
// The wait checker counts queued commands per channel with several updates
// in one cycle, so its counters take blocking assignments
lint_off -rule BLKSEQ -file "*dv/checkers/mnf_wait_chk.sv"
// The top checker keeps its completion bookkeeping in queues that several
// events update in one cycle, so it takes blocking assignments as well
lint_off -rule BLKSEQ -file "*dv/checkers/mnf_top_chk.sv"
