`verilator_config
// Line coverage of rtl/ only; cover properties in the checkers still count
coverage_off -file "dv/*"
