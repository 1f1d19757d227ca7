+incdir+rtl/include
+incdir+rtl/if
+incdir+rtl/seq
rtl/common/mnf_fifo.v
rtl/common/mnf_rr_arb.v
rtl/common/mnf_sync2.v
rtl/if/mnf_if_scr.v
rtl/if/mnf_if_cap.v
rtl/if/mnf_if.v
rtl/seq/mnf_seq_opq.v
rtl/seq/mnf_seq_phase.v
rtl/seq/mnf_seq_land.v
rtl/seq/mnf_seq_request.v
rtl/seq/mnf_seq_report.v
rtl/seq/mnf_seq_group.v
rtl/seq/mnf_seq_lun_op.v
rtl/seq/mnf_seq_lun_cache.v
rtl/seq/mnf_seq_lun_susp.v
rtl/seq/mnf_seq_lun.v
rtl/seq/mnf_seq_train.v
rtl/seq/mnf_seq.v
rtl/seq/mnf_chan.v
