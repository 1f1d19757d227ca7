`include "mnf_defs.vh"

// Command queue unit
//
// mnf_q holds the register file, fetches descriptors from the four submission
// rings into the command table and hands their tokens to sched, collects the
// completion parts of every tag, and writes completion entries to the
// completion ring. Tags are the thread through all of it: one is taken per
// fetched descriptor and freed once its completion entry has its B response.
module mnf_q (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           s_apb_psel,
    input  wire                           s_apb_penable,
    input  wire                           s_apb_pwrite,
    input  wire [                   15:0] s_apb_paddr,
    input  wire [                   31:0] s_apb_pwdata,
    input  wire [                    3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are ignored
    input  wire [                    2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                   31:0] s_apb_prdata,
    output wire                           s_apb_pready,
    output wire                           s_apb_pslverr,
    output wire                           irq,
    output wire                           tok_valid,
    input  wire                           tok_ready,
    output wire [         `MNF_TOK_W-1:0] tok_data,
    input  wire [           `MNF_NCH-1:0] prt_seq_valid,
    output wire [           `MNF_NCH-1:0] prt_seq_ready,
    input  wire [`MNF_NCH*`MNF_PRT_W-1:0] prt_seq_data,
    input  wire                           prt_buf_valid,
    output wire                           prt_buf_ready,
    input  wire [         `MNF_PRT_W-1:0] prt_buf_data,
    input  wire                           prt_rr_valid,
    output wire                           prt_rr_ready,
    input  wire [         `MNF_PRT_W-1:0] prt_rr_data,
    input  wire                           prt_sched_valid,
    output wire                           prt_sched_ready,
    input  wire [         `MNF_PRT_W-1:0] prt_sched_data,
    output wire                           fch_valid,
    input  wire                           fch_ready,
    output wire [                   63:0] fch_addr,
    output wire [                    7:0] fch_len,
    output wire                           fch_id,
    input  wire                           fdat_valid,
    output wire                           fdat_ready,
    input  wire [        `MNF_WORD_W-1:0] fdat_data,
    input  wire                           fdat_last,
    input  wire [                    1:0] fdat_resp,
    input  wire                           fdat_id,
    output wire                           cwr_valid,
    input  wire                           cwr_ready,
    output wire [                   63:0] cwr_addr,
    output wire [                    7:0] cwr_len,
    output wire                           cwr_id,
    output wire                           cwd_valid,
    input  wire                           cwd_ready,
    output wire [        `MNF_WORD_W-1:0] cwd_data,
    output wire                           cwd_last,
    input  wire                           cwb_valid,
    input  wire [                    1:0] cwb_resp,
    input  wire                           cwb_id,
    input  wire                           lkp_valid,
    output wire                           lkp_ready,
    input  wire [         `MNF_TAG_W-1:0] lkp_tag,
    output wire                           lkr_valid,
    output wire [         `MNF_TAG_W-1:0] lkr_tag,
    output wire [         `MNF_DSC_W-1:0] lkr_data,
    input  wire                           rlk_valid,
    output wire                           rlk_ready,
    input  wire [         `MNF_TAG_W-1:0] rlk_tag,
    output wire                           rlr_valid,
    output wire [         `MNF_DSC_W-1:0] rlr_data,
    output wire [                   31:0] cfg_ctrl,
    output wire [         `MNF_TIM_W-1:0] cfg_tim_sdr,
    output wire [         `MNF_TIM_W-1:0] cfg_tim_ddr,
    output wire [        `MNF_LTIM_W-1:0] cfg_ltim,
    output wire [                    7:0] cfg_mode_faddr,
    output wire [                   31:0] cfg_mode_fdata,
    output wire [        `MNF_SCFG_W-1:0] cfg_sched,
    output wire [       `MNF_RRCFG_W-1:0] cfg_rr,
    output wire [                    7:0] cfg_bf_max_iter,
    output wire [                    4:0] cfg_ms_max_iter,
    output wire [                    3:0] cfg_ms_norm,
    output wire [        32*`MNF_NCH-1:0] cfg_dly_tap,
    output wire [           `MNF_NCH-1:0] ch_reset_req,
    input  wire [           `MNF_NCH-1:0] ch_reset_done_seq,
    input  wire [           `MNF_NCH-1:0] ch_reset_done_sched,
    input  wire [           `MNF_NCH-1:0] ch_reset_done_buf,
    input  wire [           `MNF_NCH-1:0] ch_reset_done_rr,
    input  wire [           `MNF_NCH-1:0] ch_ddr,
    input  wire [        16*`MNF_NCH-1:0] ch_lun_failed,
    input  wire [        24*`MNF_NCH-1:0] ch_train_result,
    input  wire [        32*`MNF_NCH-1:0] ch_dly_tap,
    input  wire [                    7:0] xor_ctx_free,
    input  wire [                    7:0] xor_ctx_release,
    output wire                           xmb_valid,
    output wire [                    2:0] xmb_ctx,
    output wire                           xdrop_valid,
    output wire [                    2:0] xdrop_ctx
);

  localparam TAG_W = `MNF_TAG_W;

  // Ring configuration and status
  wire [      4*58-1:0] sq_base;
  wire [       4*4-1:0] sq_size;
  wire [       4*8-1:0] sq_weight;
  wire [      4*12-1:0] sq_tail;
  wire [           3:0] sq_enable;
  wire [           3:0] sq_stopped;
  wire [      4*12-1:0] sq_head;
  wire [           3:0] fetch_err;
  wire                  fetch_idle;
  wire [          58:0] cq_base;
  wire [           3:0] cq_size;
  wire [          11:0] cq_head;
  wire                  cq_enable;
  wire                  cq_stopped;
  wire                  cq_restart;
  wire [          11:0] cq_tail;
  wire                  cq_phase;
  wire                  cq_err;
  wire                  commit_valid;
  wire [           7:0] commit_len;
  wire                  commit_err;
  wire                  commit_now;

  // Tags
  wire [       TAG_W:0] tags_free;
  wire                  alloc_valid;
  wire                  alloc_ready;
  wire [     TAG_W-1:0] alloc_tag;
  wire                  drop_valid;
  wire [     TAG_W-1:0] drop_tag;
  wire                  rel_valid;
  wire [     TAG_W-1:0] rel_tag;

  // Command table
  wire                  ct_wr_valid;
  wire [     TAG_W-1:0] ct_wr_tag;
  wire [`MNF_DSC_W-1:0] ct_wr_data;
  wire                  ct_rd_valid;
  wire                  ct_rd_ready;
  wire [     TAG_W-1:0] ct_rd_tag;
  wire [`MNF_DSC_W-1:0] ct_rd_data;

  // Initial records and finished entries
  wire                  init_valid;
  wire                  init_ready;
  wire [     TAG_W-1:0] init_tag;
  wire [           2:0] init_count;
  wire [           7:0] init_status;
  wire [          15:0] init_cid;
  wire [           1:0] init_ring;
  wire                  init_irq;
  wire                  init_parity;
  wire                  cq_valid;
  wire [     TAG_W-1:0] cq_tag;
  wire [          15:0] cq_cid;
  wire [           7:0] cq_status;
  wire                  cq_inpar;
  wire [           1:0] cq_ring;
  wire [           3:0] cq_unc;
  wire [          63:0] cq_data;
  wire [           6:0] cq_iter;
  wire                  cq_irq;
  wire                  cq_parity;
  wire                  parity_done = cq_valid && cq_parity;

  // A tag freed by a dropped descriptor goes first, and the completion
  // writer waits a cycle.
  wire                  free_valid = drop_valid || rel_valid;
  wire [     TAG_W-1:0] free_tag = drop_valid ? drop_tag : rel_tag;
  wire                  rel_ready = !drop_valid;
  wire                  idle = (tags_free == `MNF_NTAG) && fetch_idle;

  mnf_q_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .cfg_ctrl           (cfg_ctrl),
      .cfg_tim_sdr        (cfg_tim_sdr),
      .cfg_tim_ddr        (cfg_tim_ddr),
      .cfg_ltim           (cfg_ltim),
      .cfg_mode_faddr     (cfg_mode_faddr),
      .cfg_mode_fdata     (cfg_mode_fdata),
      .cfg_sched          (cfg_sched),
      .cfg_rr             (cfg_rr),
      .cfg_bf_max_iter    (cfg_bf_max_iter),
      .cfg_ms_max_iter    (cfg_ms_max_iter),
      .cfg_ms_norm        (cfg_ms_norm),
      .cfg_dly_tap        (cfg_dly_tap),
      .ch_reset_req       (ch_reset_req),
      .ch_reset_done_seq  (ch_reset_done_seq),
      .ch_reset_done_sched(ch_reset_done_sched),
      .ch_reset_done_buf  (ch_reset_done_buf),
      .ch_reset_done_rr   (ch_reset_done_rr),
      .ch_ddr             (ch_ddr),
      .ch_lun_failed      (ch_lun_failed),
      .ch_train_result    (ch_train_result),
      .ch_dly_tap         (ch_dly_tap),
      .xor_ctx_free       (xor_ctx_free),
      .sq_base            (sq_base),
      .sq_size            (sq_size),
      .sq_weight          (sq_weight),
      .sq_tail            (sq_tail),
      .sq_enable          (sq_enable),
      .sq_stopped         (sq_stopped),
      .sq_head            (sq_head),
      .fetch_err          (fetch_err),
      .cq_base            (cq_base),
      .cq_size            (cq_size),
      .cq_head            (cq_head),
      .cq_enable          (cq_enable),
      .cq_stopped         (cq_stopped),
      .cq_restart         (cq_restart),
      .cq_tail            (cq_tail),
      .cq_phase           (cq_phase),
      .cq_err             (cq_err),
      .commit_valid       (commit_valid),
      .commit_len         (commit_len),
      .commit_err         (commit_err),
      .commit_now         (commit_now),
      .tags_free          (tags_free),
      .idle               (idle)
  );

  mnf_q_tags u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_tag  (alloc_tag),
      .free_valid (free_valid),
      .free_tag   (free_tag),
      .tags_free  (tags_free)
  );

  mnf_q_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (cfg_ctrl[`MNF_CTRL_ENABLE]),
      .sq_base        (sq_base),
      .sq_size        (sq_size),
      .sq_weight      (sq_weight),
      .sq_tail        (sq_tail),
      .sq_enable      (sq_enable),
      .sq_stopped     (sq_stopped),
      .sq_head        (sq_head),
      .fetch_err      (fetch_err),
      .fetch_idle     (fetch_idle),
      .tags_free      (tags_free),
      .alloc_valid    (alloc_valid),
      .alloc_ready    (alloc_ready),
      .alloc_tag      (alloc_tag),
      .drop_valid     (drop_valid),
      .drop_tag       (drop_tag),
      .ct_wr_valid    (ct_wr_valid),
      .ct_wr_tag      (ct_wr_tag),
      .ct_wr_data     (ct_wr_data),
      .ct_rd_valid    (ct_rd_valid),
      .ct_rd_ready    (ct_rd_ready),
      .ct_rd_tag      (ct_rd_tag),
      .ct_rd_data     (ct_rd_data),
      .fch_valid      (fch_valid),
      .fch_ready      (fch_ready),
      .fch_addr       (fch_addr),
      .fch_len        (fch_len),
      .fch_id         (fch_id),
      .fdat_valid     (fdat_valid),
      .fdat_ready     (fdat_ready),
      .fdat_data      (fdat_data),
      .fdat_last      (fdat_last),
      .fdat_resp      (fdat_resp),
      .fdat_id        (fdat_id),
      .tok_valid      (tok_valid),
      .tok_ready      (tok_ready),
      .tok_data       (tok_data),
      .init_valid     (init_valid),
      .init_ready     (init_ready),
      .init_tag       (init_tag),
      .init_count     (init_count),
      .init_status    (init_status),
      .init_cid       (init_cid),
      .init_ring      (init_ring),
      .init_irq       (init_irq),
      .init_parity    (init_parity),
      .xmb_valid      (xmb_valid),
      .xmb_ctx        (xmb_ctx),
      .xor_ctx_release(xor_ctx_release),
      .parity_done    (parity_done),
      .parity_tag     (cq_tag),
      .xdrop_valid    (xdrop_valid),
      .xdrop_ctx      (xdrop_ctx)
  );

  mnf_q_ctab u_ctab (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (ct_wr_valid),
      .wr_tag   (ct_wr_tag),
      .wr_data  (ct_wr_data),
      .rd_valid (ct_rd_valid),
      .rd_ready (ct_rd_ready),
      .rd_tag   (ct_rd_tag),
      .rd_data  (ct_rd_data),
      .lkp_valid(lkp_valid),
      .lkp_ready(lkp_ready),
      .lkp_tag  (lkp_tag),
      .lkr_valid(lkr_valid),
      .lkr_tag  (lkr_tag),
      .lkr_data (lkr_data),
      .rlk_valid(rlk_valid),
      .rlk_ready(rlk_ready),
      .rlk_tag  (rlk_tag),
      .rlr_valid(rlr_valid),
      .rlr_data (rlr_data)
  );

  mnf_q_parts u_parts (
      .clk          (clk),
      .rst_n        (rst_n),
      .prt_seq_valid(prt_seq_valid),
      .prt_seq_ready(prt_seq_ready),
      .prt_seq_data (prt_seq_data),
      .prt_buf_valid(prt_buf_valid),
      .prt_buf_ready(prt_buf_ready),
      .prt_buf_data (prt_buf_data),
      .prt_rr_valid (prt_rr_valid),
      .prt_rr_ready (prt_rr_ready),
      .prt_rr_data  (prt_rr_data),
      .prt_sched_valid(prt_sched_valid),
      .prt_sched_ready(prt_sched_ready),
      .prt_sched_data (prt_sched_data),
      .init_valid   (init_valid),
      .init_ready   (init_ready),
      .init_tag     (init_tag),
      .init_count   (init_count),
      .init_status  (init_status),
      .init_cid     (init_cid),
      .init_ring    (init_ring),
      .init_irq     (init_irq),
      .init_parity  (init_parity),
      .cq_valid     (cq_valid),
      .cq_tag       (cq_tag),
      .cq_cid       (cq_cid),
      .cq_status    (cq_status),
      .cq_inpar     (cq_inpar),
      .cq_ring      (cq_ring),
      .cq_unc       (cq_unc),
      .cq_data      (cq_data),
      .cq_iter      (cq_iter),
      .cq_irq       (cq_irq),
      .cq_parity    (cq_parity)
  );

  mnf_q_cpl u_cpl (
      .clk         (clk),
      .rst_n       (rst_n),
      .cq_valid    (cq_valid),
      .cq_tag      (cq_tag),
      .cq_cid      (cq_cid),
      .cq_status   (cq_status),
      .cq_inpar    (cq_inpar),
      .cq_ring     (cq_ring),
      .cq_unc      (cq_unc),
      .cq_data     (cq_data),
      .cq_iter     (cq_iter),
      .cq_irq      (cq_irq),
      .ring_base   (cq_base),
      .ring_size   (cq_size),
      .ring_head   (cq_head),
      .ring_enable (cq_enable),
      .ring_stopped(cq_stopped),
      .ring_restart(cq_restart),
      .ring_tail   (cq_tail),
      .ring_phase  (cq_phase),
      .ring_err    (cq_err),
      .commit_valid(commit_valid),
      .commit_len  (commit_len),
      .commit_err  (commit_err),
      .commit_now  (commit_now),
      .rel_valid   (rel_valid),
      .rel_ready   (rel_ready),
      .rel_tag     (rel_tag),
      .cwr_valid   (cwr_valid),
      .cwr_ready   (cwr_ready),
      .cwr_addr    (cwr_addr),
      .cwr_len     (cwr_len),
      .cwr_id      (cwr_id),
      .cwd_valid   (cwd_valid),
      .cwd_ready   (cwd_ready),
      .cwd_data    (cwd_data),
      .cwd_last    (cwd_last),
      .cwb_valid   (cwb_valid),
      .cwb_resp    (cwb_resp),
      .cwb_id      (cwb_id)
  );

endmodule
