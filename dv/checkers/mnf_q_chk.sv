// Assertions bound into mnf_q
module mnf_q_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_apb_pready,
    input logic         s_apb_pslverr,
    input logic         irq,
    input logic         tok_valid,
    input logic         tok_ready,
    input logic [127:0] tok_data,
    input logic         fch_valid,
    input logic         fch_ready,
    input logic [ 63:0] fch_addr,
    input logic [  7:0] fch_len,
    input logic         fch_id,
    input logic         fdat_valid,
    input logic         fdat_id,
    input logic         cwr_valid,
    input logic         cwr_ready,
    input logic [ 63:0] cwr_addr,
    input logic [  7:0] cwr_len,
    input logic         cwr_id,
    input logic         cwd_valid,
    input logic         cwd_ready,
    input logic [255:0] cwd_data,
    input logic         cwd_last,
    input logic         lkp_valid,
    input logic         lkp_ready,
    input logic         lkr_valid,
    input logic [  1:0] fetch_busy,
    input logic [  9:0] tags_free,
    input logic [  9:0] entry_wr_ptr,
    input logic [  9:0] entry_commit_ptr,
    input logic         part_merge,
    input logic [  2:0] part_count,
    input logic [  2:0] state_count,
    input logic [ 58:0] cq_base,
    input logic [ 11:0] cq_tail,
    input logic         cq_stopped,
    input logic         cq_err,
    input logic [  2:0] irq_status,
    input logic [  2:0] irq_enable
);

  // History for the hold checks
  // The first reset edge is skipped, so this flag starts from a known 0
  /* verilator lint_off PROCASSINIT */
  logic         reset_held = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic         tok_stalled;
  logic         fch_stalled;
  logic         cwr_stalled;
  logic         cwd_stalled;
  logic [127:0] tok_data_q;
  logic [ 72:0] fch_q;
  logic [ 72:0] cwr_q;
  logic [256:0] cwd_q;
  logic         lkp_taken;

  always_ff @(posedge clk) begin
    reset_held  <= !rst_n;
    // A reset edge clears the flags, because the handshake sampled there may
    // be from before the reset
    tok_stalled <= rst_n && tok_valid && !tok_ready;
    fch_stalled <= rst_n && fch_valid && !fch_ready;
    cwr_stalled <= rst_n && cwr_valid && !cwr_ready;
    cwd_stalled <= rst_n && cwd_valid && !cwd_ready;
    tok_data_q  <= tok_data;
    fch_q       <= {fch_addr, fch_len, fch_id};
    cwr_q       <= {cwr_addr, cwr_len, cwr_id};
    cwd_q       <= {cwd_data, cwd_last};
    lkp_taken   <= rst_n && lkp_valid && lkp_ready;
  end

  // Nothing moves from the second cycle of reset on, because the first
  // reset edge is what clears the state
  wire quiet = !s_apb_pready && !irq && !tok_valid && !fch_valid && !cwr_valid && !cwd_valid &&
      !lkr_valid;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> quiet);

  // Handshakes hold
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tok_stalled |-> tok_valid && tok_data == tok_data_q);
  a_fch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_stalled |-> fch_valid && {fch_addr, fch_len, fch_id} == fch_q);
  a_cwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwr_stalled |-> cwr_valid && {cwr_addr, cwr_len, cwr_id} == cwr_q);
  a_cwd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwd_stalled |-> cwd_valid && {cwd_data, cwd_last} == cwd_q);

  // Bursts: whole descriptors, at most 16, never across 4 KiB
  wire [12:0] fch_end = {1'b0, fch_addr[11:0]} + {fch_len, 5'd0} + 13'd32;
  wire [12:0] cwr_end = {1'b0, cwr_addr[11:0]} + {cwr_len, 5'd0} + 13'd32;

  a_fch_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_valid |-> fch_len[0] && fch_len <= 8'd31 && fch_addr[5:0] == 6'd0 && fch_end <= 13'h1000);
  a_cwr_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwr_valid |-> cwr_len <= 8'd127 && cwr_addr[4:0] == 5'd0 && cwr_end <= 13'h1000);

  // Fetch data only for an ID with a fetch out
  a_fdat_id :
  assert property (@(posedge clk) disable iff (!rst_n) fdat_valid |-> fetch_busy[fdat_id]);

  // Lookup answers the cycle after it is taken, and only then
  a_lkr :
  assert property (@(posedge clk) disable iff (!rst_n) lkr_valid == lkp_taken);

  // Tag and queue bounds
  wire [9:0] entries_held = entry_wr_ptr - entry_commit_ptr;

  a_tags_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tags_free <= 10'd512);
  a_entry_bound :
  assert property (@(posedge clk) disable iff (!rst_n) entries_held <= 10'd512);

  // A part never settles more than its tag still waits for
  a_part_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_merge && part_count != 3'd0 |-> state_count != 3'd0 && part_count <= state_count);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));
  a_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);

  // Beats of a completion burst match its length. The address of a burst is
  // presented no later than its first beat.
  logic [7:0] beat_count;
  logic [7:0] burst_len;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_count <= 8'd0;
    else if (cwd_valid && cwd_ready) beat_count <= cwd_last ? 8'd0 : beat_count + 8'd1;
    if (cwr_valid) burst_len <= cwr_len;
  end

  wire [7:0] expected_last = cwr_valid ? cwr_len : burst_len;

  a_cwd_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwd_valid && cwd_ready |-> cwd_last == (beat_count == expected_last));
  // Completion write errors: no burst starts while the ring is stopped, and
  // the first burst after a stop is written at CQ_TAIL
  logic       stop_pending;
  wire        cwr_new = cwr_valid && !cwr_stalled;
  wire [63:0] tail_addr = {cq_base, 5'd0} + {47'd0, cq_tail, 5'd0};

  always_ff @(posedge clk) begin
    if (!rst_n) stop_pending <= 1'b0;
    else if (cq_err) stop_pending <= 1'b1;
    else if (cwr_new) stop_pending <= 1'b0;
  end

  a_cq_stopped_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwr_new && $past(rst_n) |-> !$past(cq_stopped) && !$past(cq_err));
  a_cq_rewrite_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n) cwr_new && stop_pending |-> cwr_addr == tail_addr)
  else $error("first completion burst after a stop at %h, CQ_TAIL %0d", cwr_addr, cq_tail);
  c_cq_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) cwr_new && stop_pending);

  c_cwd_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      cwd_valid && cwd_ready && cwd_last && beat_count != 8'd0);

endmodule

bind mnf_q mnf_q_chk u_mnf_q_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .irq             (irq),
    .tok_valid       (tok_valid),
    .tok_ready       (tok_ready),
    .tok_data        (tok_data),
    .fch_valid       (fch_valid),
    .fch_ready       (fch_ready),
    .fch_addr        (fch_addr),
    .fch_len         (fch_len),
    .fch_id          (fch_id),
    .fdat_valid      (fdat_valid),
    .fdat_id         (fdat_id),
    .cwr_valid       (cwr_valid),
    .cwr_ready       (cwr_ready),
    .cwr_addr        (cwr_addr),
    .cwr_len         (cwr_len),
    .cwr_id          (cwr_id),
    .cwd_valid       (cwd_valid),
    .cwd_ready       (cwd_ready),
    .cwd_data        (cwd_data),
    .cwd_last        (cwd_last),
    .lkp_valid       (lkp_valid),
    .lkp_ready       (lkp_ready),
    .lkr_valid       (lkr_valid),
    .fetch_busy      (u_fetch.id_busy_reg),
    .tags_free       (tags_free),
    .entry_wr_ptr    (u_cpl.entry_wr_ptr),
    .entry_commit_ptr(u_cpl.commit_ptr_reg),
    .part_merge      (u_parts.s2_valid_reg && !u_parts.s2_init_reg),
    .part_count      (u_parts.part_count),
    .state_count     (u_parts.base_count),
    .cq_base         (cq_base),
    .cq_tail         (cq_tail),
    .cq_stopped      (cq_stopped),
    .cq_err          (cq_err),
    .irq_status      (u_regs.irq_status_reg),
    .irq_enable      (u_regs.irq_enable_reg)
);
