`verilator_config
// Waived in the checkers only: one file binds several modules, and a checker
// takes the whole port list of the module it is bound to
lint_off -rule DECLFILENAME -file "*dv/checkers/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*"
