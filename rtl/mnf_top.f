+incdir+rtl/if
+incdir+rtl/seq
+incdir+rtl/include
rtl/common/mnf_ram_sp.v
rtl/common/mnf_ram_1r1w.v
rtl/common/mnf_fifo.v
rtl/common/mnf_skid.v
rtl/common/mnf_sync2.v
rtl/common/mnf_rr_arb.v
rtl/common/mnf_crc32.v
rtl/common/mnf_const_table.v
rtl/top/mnf_top.v
rtl/bf/mnf_bf.v
rtl/bf/mnf_bf_dec.v
rtl/bf/mnf_bf_load.v
rtl/bf/mnf_bf_mem.v
rtl/bf/mnf_bf_popcount.v
rtl/bf/mnf_bf_rot.v
rtl/bf/mnf_bf_table.v
rtl/bf/mnf_bf_wb.v
rtl/buf/mnf_buf_bank.v
rtl/buf/mnf_buf_host.v
rtl/buf/mnf_buf.v
rtl/buf/mnf_buf_alloc.v
rtl/buf/mnf_buf_axi_rd.v
rtl/buf/mnf_buf_axi_wr.v
rtl/buf/mnf_buf_dmo.v
rtl/buf/mnf_buf_gearbox.v
rtl/buf/mnf_buf_lkp.v
rtl/buf/mnf_buf_nand.v
rtl/buf/mnf_buf_reset.v
rtl/buf/mnf_buf_stager.v
rtl/buf/mnf_buf_xbar.v
rtl/enc/mnf_enc.v
rtl/enc/mnf_enc_acc.v
rtl/enc/mnf_enc_crc.v
rtl/enc/mnf_enc_phi.v
rtl/enc/mnf_enc_rotr.v
rtl/enc/mnf_enc_solve.v
rtl/if/mnf_if.v
rtl/if/mnf_if_cap.v
rtl/if/mnf_if_scr.v
rtl/q/mnf_q.v
rtl/q/mnf_q_cpl.v
rtl/q/mnf_q_ctab.v
rtl/q/mnf_q_fetch.v
rtl/q/mnf_q_parts.v
rtl/q/mnf_q_regs.v
rtl/q/mnf_q_rfifo.v
rtl/q/mnf_q_tags.v
rtl/rr/mnf_rr.v
rtl/rr/mnf_rr_out.v
rtl/rr/mnf_rr_rcv.v
rtl/rr/mnf_rr_pend.v
rtl/rr/mnf_rr_ctx.v
rtl/rr/mnf_rr_walk.v
rtl/rr/mnf_rr_rbld.v
rtl/ms/mnf_ms_rot.v
rtl/ms/mnf_ms_check.v
rtl/ms/mnf_ms_norm.v
rtl/ms/mnf_ms_update.v
rtl/ms/mnf_ms_layer.v
rtl/ms/mnf_ms_stop.v
rtl/ms/mnf_ms_dec.v
rtl/ms/mnf_ms_wb.v
rtl/ms/mnf_ms.v
rtl/sched/mnf_sched.v
rtl/sched/mnf_sched_hz.v
rtl/sched/mnf_sched_look.v
rtl/sched/mnf_sched_map.v
rtl/sched/mnf_sched_pick.v
rtl/sched/mnf_sched_move.v
rtl/sched/mnf_sched_pipe.v
rtl/sched/mnf_sched_slots.v
rtl/sched/mnf_sched_susp.v
rtl/seq/mnf_chan.v
rtl/seq/mnf_seq.v
rtl/seq/mnf_seq_land.v
rtl/seq/mnf_seq_request.v
rtl/seq/mnf_seq_report.v
rtl/seq/mnf_seq_group.v
rtl/seq/mnf_seq_lun_op.v
rtl/seq/mnf_seq_lun_cache.v
rtl/seq/mnf_seq_lun_susp.v
rtl/seq/mnf_seq_lun.v
rtl/seq/mnf_seq_train.v
rtl/seq/mnf_seq_opq.v
rtl/seq/mnf_seq_phase.v
rtl/xor/mnf_xor.v
