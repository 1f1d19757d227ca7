[tasks]
prove
prove_small
cover

[options]
prove: mode prove
prove_small: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
prove_small: abc pdr
cover: smtbmc yices

[script]
prove: read_slang --top mnf_buf_unit_pick_fv buf_pick.sv mnf_buf_stager.v
prove_small: read_slang --top mnf_buf_unit_pick_fv -G SLOTS=4 buf_pick.sv mnf_buf_stager.v
cover: read_slang --top mnf_buf_unit_pick_fv -G SLOTS=4 buf_pick.sv mnf_buf_stager.v
prep -top mnf_buf_unit_pick_fv

[files]
buf_pick.sv
../rtl/buf/mnf_buf_stager.v
../rtl/include/mnf_defs.vh
