[tasks]
ports4
ports12

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
ports4: read_slang -G N=4 --top mnf_rr_arb_fv rr_arb.sv mnf_rr_arb.v
ports12: read_slang -G N=12 --top mnf_rr_arb_fv rr_arb.sv mnf_rr_arb.v
prep -top mnf_rr_arb_fv

[files]
rr_arb.sv
../rtl/common/mnf_rr_arb.v
