+incdir+rtl/include
rtl/common/mnf_ram_1r1w.v
rtl/common/mnf_fifo.v
rtl/common/mnf_skid.v
rtl/common/mnf_rr_arb.v
rtl/sched/mnf_sched_hz.v
rtl/sched/mnf_sched_look.v
rtl/sched/mnf_sched_map.v
rtl/sched/mnf_sched_pick.v
rtl/sched/mnf_sched_slots.v
rtl/sched/mnf_sched_susp.v
rtl/sched/mnf_sched_move.v
rtl/sched/mnf_sched_pipe.v
rtl/sched/mnf_sched.v
