+incdir+rtl/include
rtl/common/mnf_ram_1r1w.v
rtl/common/mnf_fifo.v
rtl/common/mnf_rr_arb.v
rtl/common/mnf_crc32.v
rtl/rr/mnf_rr_rbld.v
rtl/rr/mnf_rr_walk.v
rtl/rr/mnf_rr_ctx.v
rtl/rr/mnf_rr_pend.v
rtl/rr/mnf_rr_rcv.v
rtl/rr/mnf_rr_out.v
rtl/rr/mnf_rr.v
