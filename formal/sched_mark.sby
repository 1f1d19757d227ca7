[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top mnf_sched_mark_fv sched_mark.sv mnf_sched_look.v
prep -top mnf_sched_mark_fv

[files]
sched_mark.sv
../rtl/sched/mnf_sched_look.v
