// Bound assertions for mnf_xor
`include "mnf_defs.vh"

module mnf_xor_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    xj_valid,
    input logic                    xj_ready,
    input logic [   `MNF_XJ_W-1:0] xj_data,
    input logic                    xjd_valid,
    input logic                    xjd_ready,
    input logic [   `MNF_JD_W-1:0] xjd_data,
    input logic                    xor_rd_req_valid,
    input logic                    xor_rd_req_ready,
    input logic [`MNF_BADDR_W-1:0] xor_rd_req_addr,
    input logic                    xor_rd_rsp_valid,
    input logic                    xor_src_req_valid,
    input logic                    xor_src_req_ready,
    input logic [`MNF_BADDR_W-1:0] xor_src_req_addr,
    input logic                    xor_src_rsp_valid,
    input logic                    xor_wr_req_valid,
    input logic                    xor_wr_req_ready,
    input logic [`MNF_BADDR_W-1:0] xor_wr_req_addr,
    input logic [ `MNF_WORD_W-1:0] xor_wr_req_wdata,
    input logic [             7:0] xor_ctx_free,
    input logic [             7:0] xor_ctx_pending,
    input logic [             7:0] xor_ctx_release,
    input logic                    xmb_valid,
    input logic [             2:0] xmb_ctx,
    input logic                    xcn_valid,
    input logic [             2:0] xcn_ctx,
    input logic                    member_done,
    input logic                    srcq_ready,
    input logic                    srcq_pop,
    input logic                    srcq_valid,
    input logic [             3:0] srcq_count,
    input logic                    attr_valid,
    input logic                    attr_ready,
    input logic                    issue_load,
    input logic [`MNF_BADDR_W-1:0] write_addr,
    input logic                    issue_src,
    input logic                    wq_push,
    input logic                    wq_ready,
    input logic [             3:0] wq_count,
    input logic [             3:0] credit,
    input logic                    xjd_push,
    input logic                    xjd_fifo_ready,
    input logic [             2:0] jobs,
    input logic [             2:0] active,
    input logic                    xrg_take_valid,
    input logic [             2:0] xrg_take_ctx,
    input logic                    xrg_end_valid,
    input logic                    xrg_end_fill,
    input logic [             2:0] xrg_end_ctx
);

  localparam int WQ_DEPTH = 12;
  localparam int JOBS = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Regeneration: rr takes only a free context, it reads busy until the end,
  // only a taken context ends, and a filled one stays open
  logic [7:0] regen_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) regen_taken <= '0;
    else begin
      if (xrg_take_valid) regen_taken[xrg_take_ctx] <= 1'b1;
      if (xrg_end_valid) regen_taken[xrg_end_ctx] <= 1'b0;
    end
  end

  a_regen_take_free :
  assert property (xrg_take_valid |-> xor_ctx_free[xrg_take_ctx] && !regen_taken[xrg_take_ctx]);
  a_regen_busy :
  assert property ((regen_taken & xor_ctx_free) == 8'h00);
  a_regen_end_taken :
  assert property (xrg_end_valid |-> regen_taken[xrg_end_ctx]);
  a_regen_fill_opens :
  assert property (xrg_end_valid && xrg_end_fill |=> !xor_ctx_free[$past(xrg_end_ctx)]);

  // Reset
  a_no_accept_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !xj_ready);
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !xor_rd_req_valid && !xor_src_req_valid &&
                   !xor_wr_req_valid && !xjd_valid);
  a_free_after_reset :
  assert property (disable iff (1'b0) $past(!rst_n) && rst_n |-> xor_ctx_free == 8'hff &&
                   xor_ctx_pending == 8'h00 && xor_ctx_release == 8'h00);

  // Handshakes
  a_xj_hold :
  assert property (xj_valid && !xj_ready |=> xj_valid && $stable(xj_data));
  a_xjd_hold :
  assert property (xjd_valid && !xjd_ready |=> xjd_valid && $stable(xjd_data));
  a_rd_hold :
  assert property (xor_rd_req_valid && !xor_rd_req_ready |=> xor_rd_req_valid && $stable(
      xor_rd_req_addr
  ));
  a_src_hold :
  assert property (xor_src_req_valid && !xor_src_req_ready |=> xor_src_req_valid && $stable(
      xor_src_req_addr
  ));
  a_wr_hold :
  assert property (xor_wr_req_valid && !xor_wr_req_ready |=> xor_wr_req_valid && $stable(
      xor_wr_req_addr
  ) && $stable(
      xor_wr_req_wdata
  ));

  // Buffer read latency
  a_rsp_after_grant :
  assert property (xor_rd_req_valid && xor_rd_req_ready |-> ##`MNF_BUF_RD_LAT xor_rd_rsp_valid);
  a_rsp_has_request :
  assert property (xor_rd_rsp_valid |-> attr_valid);
  a_src_rsp_after_grant :
  assert property (xor_src_req_valid && xor_src_req_ready |-> ##`MNF_BUF_RD_LAT xor_src_rsp_valid);

  // Queues
  a_attr_no_overflow :
  assert property (issue_load |-> attr_ready);
  a_wq_no_overflow :
  assert property (wq_push |-> wq_ready);
  a_wq_credit_bound :
  assert property (32'(credit) + 32'(wq_count) <= WQ_DEPTH);
  a_src_no_overflow :
  assert property (xor_src_rsp_valid |-> srcq_ready);
  a_src_credit_bound :
  assert property (32'(credit) + 32'(srcq_count) <= WQ_DEPTH);
  a_src_pop_has_word :
  assert property (srcq_pop |-> srcq_valid);
  a_xjd_no_overflow :
  assert property (xjd_push |-> xjd_fifo_ready);
  a_jobs_bounded :
  assert property (32'(jobs) <= JOBS && active <= jobs);

  // Context state
  a_acc_opens :
  assert property (xj_valid && xj_ready && xj_data[`MNF_XJ_MODE] == `MNF_XMODE_ACC |=>
                   !xor_ctx_free[$past(
      xj_data[`MNF_XJ_CTX]
  )]);
  a_drop_frees :
  assert property (xj_valid && xj_ready && xj_data[`MNF_XJ_MODE] == `MNF_XMODE_DROP |=>
                   xor_ctx_free[$past(
      xj_data[`MNF_XJ_CTX]
  )]);
  a_release_frees :
  assert property (|xor_ctx_release |=> (xor_ctx_free & $past(xor_ctx_release)) == $past(xor_ctx_release));
  a_release_not_pending :
  assert property ((xor_ctx_release & xor_ctx_pending) == 8'h00);
  a_src_with_acc :
  assert property (issue_load && issue_src |=> xor_src_req_valid);
  a_drop_when_idle :
  assert property (xj_valid && xj_ready && xj_data[`MNF_XJ_MODE] == `MNF_XMODE_DROP |-> active == '0);

  // Member counts: an accumulation or cancel is always owed by a fetched
  // member, and pending follows the count
  int members[8];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int x = 0; x < 8; x++) members[x] <= 0;
    end else begin
      for (int x = 0; x < 8; x++) begin
        members[x] <= members[x] + ((xmb_valid && xmb_ctx == 3'(x)) ? 1 : 0) -
            ((member_done && xj_data[`MNF_XJ_CTX] == 3'(x)) ? 1 : 0) -
            ((xcn_valid && xcn_ctx == 3'(x)) ? 1 : 0);
      end
    end
  end

  a_member_owed :
  assert property (member_done |-> members[xj_data[`MNF_XJ_CTX]] > 0 ||
                   (xmb_valid && xmb_ctx == xj_data[`MNF_XJ_CTX]));
  a_cancel_owed :
  assert property (xcn_valid |-> members[xcn_ctx] > ((member_done && xj_data[`MNF_XJ_CTX] == xcn_ctx) ? 1 : 0) ||
                   (xmb_valid && xmb_ctx == xcn_ctx));
  a_pending_matches :
  assert property (xor_ctx_pending == {members[7] != 0, members[6] != 0, members[5] != 0,
                                       members[4] != 0, members[3] != 0, members[2] != 0,
                                       members[1] != 0, members[0] != 0});

  // Read after write: a read is never granted while a write to the same
  // address from an earlier word is still pending
  localparam int WORDS = 1 << `MNF_BADDR_W;

  logic [7:0] pending[WORDS];
  logic [`MNF_BADDR_W-1:0] loaded_waddr;
  logic pending_add;
  logic pending_sub;

  assign pending_add = xor_rd_req_valid && xor_rd_req_ready;
  assign pending_sub = xor_wr_req_valid && xor_wr_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int a = 0; a < WORDS; a++) pending[a] <= '0;
      loaded_waddr <= '0;
    end else begin
      if (issue_load) begin
        loaded_waddr <= write_addr;
      end
      if (!(pending_add && pending_sub && loaded_waddr == xor_wr_req_addr)) begin
        if (pending_add) pending[loaded_waddr] <= pending[loaded_waddr] + 8'd1;
        if (pending_sub) pending[xor_wr_req_addr] <= pending[xor_wr_req_addr] - 8'd1;
      end
    end
  end

  a_no_read_over_pending_write :
  assert property (xor_rd_req_valid && xor_rd_req_ready |-> pending[xor_rd_req_addr] == '0);
  a_no_src_over_pending_write :
  assert property (xor_src_req_valid && xor_src_req_ready |-> pending[xor_src_req_addr] == '0);
  a_write_after_its_read :
  assert property (xor_wr_req_valid && xor_wr_req_ready |-> pending[xor_wr_req_addr] != '0);

  c_acc_stall :
  cover property (xor_rd_req_valid && !xor_rd_req_ready);
  c_src_stall :
  cover property (xor_src_req_valid && !xor_src_req_ready);
  c_regen_fill :
  cover property (xrg_end_valid && xrg_end_fill);
  c_release :
  cover property (|xor_ctx_release);
  c_overlap :
  cover property (active == 3'd2);

endmodule

bind mnf_xor mnf_xor_chk u_mnf_xor_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .xj_valid        (xj_valid),
    .xj_ready        (xj_ready),
    .xj_data         (xj_data),
    .xjd_valid       (xjd_valid),
    .xjd_ready       (xjd_ready),
    .xjd_data        (xjd_data),
    .xor_rd_req_valid(xor_rd_req_valid),
    .xor_rd_req_ready(xor_rd_req_ready),
    .xor_rd_req_addr (xor_rd_req_addr),
    .xor_rd_rsp_valid(xor_rd_rsp_valid),
    .xor_src_req_valid(xor_src_req_valid),
    .xor_src_req_ready(xor_src_req_ready),
    .xor_src_req_addr(xor_src_req_addr),
    .xor_src_rsp_valid(xor_src_rsp_valid),
    .xor_wr_req_valid(xor_wr_req_valid),
    .xor_wr_req_ready(xor_wr_req_ready),
    .xor_wr_req_addr (xor_wr_req_addr),
    .xor_wr_req_wdata(xor_wr_req_wdata),
    .xor_ctx_free    (xor_ctx_free),
    .xor_ctx_pending (xor_ctx_pending),
    .xor_ctx_release (xor_ctx_release),
    .xmb_valid       (xmb_valid),
    .xmb_ctx         (xmb_ctx),
    .xcn_valid       (xcn_valid),
    .xcn_ctx         (xcn_ctx),
    .member_done     (member_done),
    .srcq_ready      (srcq_ready),
    .srcq_pop        (srcq_pop),
    .srcq_valid      (srcq_valid),
    .srcq_count      (srcq_count),
    .attr_valid      (attr_valid),
    .attr_ready      (attr_ready),
    .issue_load      (issue_load),
    .write_addr      (write_addr),
    .issue_src       (issue_src),
    .wq_push         (wq_push),
    .wq_ready        (wq_ready),
    .wq_count        (wq_count),
    .credit          (credit_reg),
    .xjd_push        (xjd_push),
    .xjd_fifo_ready  (xjd_fifo_ready),
    .jobs            (jobs_reg),
    .active          (active_reg),
    .xrg_take_valid  (xrg_take_valid),
    .xrg_take_ctx    (xrg_take_ctx),
    .xrg_end_valid   (xrg_end_valid),
    .xrg_end_fill    (xrg_end_fill),
    .xrg_end_ctx     (xrg_end_ctx)
);
