// Bound assertions for mnf_rr
`include "mnf_defs.vh"

module mnf_rr_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic [           `MNF_NCH-1:0] cwl_valid,
    input logic [           `MNF_NCH-1:0] cwl_ready,
    input logic [`MNF_NCH*`MNF_CWL_W-1:0] cwl_data,
    input logic                           dj0_valid,
    input logic                           dj0_ready,
    input logic [          `MNF_DJ_W-1:0] dj0_data,
    input logic                           dj1_valid,
    input logic                           dj1_ready,
    input logic [          `MNF_DJ_W-1:0] dj1_data,
    input logic                           dr0_valid,
    input logic                           dr0_ready,
    input logic [          `MNF_DR_W-1:0] dr0_data,
    input logic                           dr1_valid,
    input logic                           dr1_ready,
    input logic [          `MNF_DR_W-1:0] dr1_data,
    input logic                           dmo_valid,
    input logic                           dmo_ready,
    input logic [         `MNF_DMO_W-1:0] dmo_data,
    input logic                           prt_valid,
    input logic                           prt_ready,
    input logic [         `MNF_PRT_W-1:0] prt_data,
    input logic                           rr_req_valid,
    input logic                           rr_req_ready,
    input logic                           rr_req_we,
    input logic [       `MNF_BADDR_W-1:0] rr_req_addr,
    input logic                           rr_rsp_valid,
    input logic                           rlk_valid,
    input logic                           rlk_ready,
    input logic [         `MNF_TAG_W-1:0] rlk_tag,
    input logic                           rlr_valid,
    input logic                           rcv_valid,
    input logic                           rcv_ready,
    input logic [         `MNF_RCV_W-1:0] rcv_data,
    input logic                           msj_valid,
    input logic                           msj_ready,
    input logic [          `MNF_DJ_W-1:0] msj_data,
    input logic                           msr_valid,
    input logic                           msr_ready,
    input logic [          `MNF_DR_W-1:0] msr_data,
    input logic [           `MNF_NCH-1:0] ch_reset_req,
    input logic [           `MNF_NCH-1:0] ch_reset_done,
    input logic [                   15:0] ctx_busy,
    input logic [                    2:0] assigned0,
    input logic [                    2:0] assigned1,
    input logic                           orphan_take,
    input logic                           rgn_valid,
    input logic                           rgn_ready,
    input logic [         `MNF_TAG_W-1:0] rgn_tag,
    input logic                           xrg_take_valid,
    input logic [                    2:0] xrg_take_ctx,
    input logic                           xrg_end_valid,
    input logic                           stage_dmo_push,
    input logic                           stage_dmo_room,
    input logic                           stage_prt_push,
    input logic                           stage_prt_room,
    input logic                           rcv_result,
    input logic                           drop_take,
    input logic                           rbld_take
);

  localparam int CWL_W = `MNF_CWL_W;
  localparam int QUEUE_DEPTH = 16;
  localparam int IDS = 16;
  localparam int OUT_DEPTH = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Jobs held: every codeword landed by a host read leaves as exactly one
  // dmo from outside the recovery regions. Recovery and relocation landings
  // are not counted.
  int jobs_open;
  int first_landed;

  always_comb begin
    first_landed = 0;
    for (int c = 0; c < `MNF_NCH; c++) begin
      if (cwl_valid[c] && cwl_ready[c] &&
          cwl_data[c*CWL_W+52+:2] != `MNF_PURP_RCV && cwl_data[c*CWL_W+52+:2] != `MNF_PURP_MOVE)
        first_landed++;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_open <= 0;
    end else begin
      jobs_open <= jobs_open + first_landed -
          int'(dmo_valid && dmo_ready && dmo_data[`MNF_DMO_ADDR] < `MNF_REG_RCV_BASE);
    end
  end

  // Reset
  a_no_accept_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> cwl_ready == '0 && !dr0_ready && !dr1_ready);
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !dj0_valid && !dj1_valid && !dmo_valid && !prt_valid);

  // Handshakes
  genvar channel;
  generate
    for (channel = 0; channel < `MNF_NCH; channel = channel + 1) begin : g_cwl
      a_cwl_hold :
      assert property (cwl_valid[channel] && !cwl_ready[channel] |=> cwl_valid[channel] && $stable(
          cwl_data[channel*CWL_W+:CWL_W]
      ));
    end
  endgenerate
  a_cwl_one_at_a_time :
  assert property ($onehot0(cwl_ready));
  a_dj0_hold :
  assert property (dj0_valid && !dj0_ready |=> dj0_valid && $stable(dj0_data));
  a_dj1_hold :
  assert property (dj1_valid && !dj1_ready |=> dj1_valid && $stable(dj1_data));
  a_dr0_hold :
  assert property (dr0_valid && !dr0_ready |=> dr0_valid && $stable(dr0_data));
  a_dr1_hold :
  assert property (dr1_valid && !dr1_ready |=> dr1_valid && $stable(dr1_data));
  a_dmo_hold :
  assert property (dmo_valid && !dmo_ready |=> dmo_valid && $stable(dmo_data));
  a_prt_hold :
  assert property (prt_valid && !prt_ready |=> prt_valid && $stable(prt_data));

  // Job bookkeeping
  a_jobs_bounded :
  assert property (jobs_open >= 0 && jobs_open <= QUEUE_DEPTH + IDS + OUT_DEPTH);
  a_contexts_match_decoders :
  assert property ($countones(ctx_busy) == int'(assigned0) + int'(assigned1));
  a_dr0_known :
  assert property (dr0_valid |-> ctx_busy[dr0_data[`MNF_DR_ID]]);
  a_dr1_known :
  assert property (dr1_valid |-> ctx_busy[dr1_data[`MNF_DR_ID]]);
  // Each decoder result waits in its edge register, which takes no other
  // result until the result stage has handled it
  a_dr0_edge_full :
  assert property (dr0_valid && dr0_ready |=> !dr0_ready);
  a_dr1_edge_full :
  assert property (dr1_valid && dr1_ready |=> !dr1_ready);

  // Result stage. A push into a full output FIFO would be lost, and the
  // recovery unit takes a step or failure, a lost read and a rebuild outcome
  // in separate cycles.
  a_stage_dmo_room :
  assert property (stage_dmo_push |-> stage_dmo_room);
  a_stage_prt_room :
  assert property (stage_prt_push |-> stage_prt_room);
  a_one_recovery_event :
  assert property ($onehot0({rcv_result, drop_take, rbld_take}));

  // Outputs
  a_unc_dropped :
  assert property (dmo_valid && dmo_data[`MNF_DMO_UNC] |-> dmo_data[`MNF_DMO_DROP]);
  a_recovered_written :
  assert property (dmo_valid && dmo_data[`MNF_DMO_ADDR] >= `MNF_REG_RCV_BASE |->
                   !dmo_data[`MNF_DMO_DROP] && !dmo_data[`MNF_DMO_RAW]);

  // Recovery streams
  a_rcv_hold :
  assert property (rcv_valid && !rcv_ready |=> rcv_valid && $stable(rcv_data));
  a_msj_hold :
  assert property (msj_valid && !msj_ready |=> msj_valid && $stable(msj_data));
  a_msr_hold :
  assert property (msr_valid && !msr_ready |=> msr_valid && $stable(msr_data));
  // A ladder read of a move lands in its relocation slot
  wire reloc_rcv = rcv_data[`MNF_RCV_ADDR] >= `MNF_REG_RELOC_BASE &&
                   rcv_data[`MNF_RCV_ADDR] < `MNF_REG_RELOC_BASE + 14'd1152;
  a_rcv_region :
  assert property (rcv_valid |-> (reloc_rcv || (rcv_data[`MNF_RCV_ADDR] >= `MNF_REG_RCV_BASE &&
                                                rcv_data[`MNF_RCV_ADDR] < `MNF_REG_RBLD_BASE)) &&
                   rcv_data[`MNF_RCV_LEVEL] != 4'd0);
  a_msj_soft_base :
  assert property (msj_valid |-> msj_data[`MNF_DJ_ADDR] == `MNF_REG_SOFT_BASE ||
                                 msj_data[`MNF_DJ_ADDR] == `MNF_REG_SOFT1_BASE);
  a_quiet_recovery_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !rcv_valid && !msj_valid && !msr_ready);
  a_raw_not_dropped :
  assert property (dmo_valid && dmo_data[`MNF_DMO_RAW] |-> !dmo_data[`MNF_DMO_DROP]);
  // REGEN_PARITY commands in rr, and the XOR context one of them holds
  logic [511:0] regen_tag;
  logic         regen_held;
  logic [  2:0] regen_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regen_tag  <= '0;
      regen_held <= 1'b0;
    end else begin
      if (rgn_valid && rgn_ready) regen_tag[rgn_tag] <= 1'b1;
      if (prt_valid && prt_ready && regen_tag[prt_data[`MNF_PRT_TAG]])
        regen_tag[prt_data[`MNF_PRT_TAG]] <= 1'b0;
      if (xrg_take_valid) begin
        regen_held <= 1'b1;
        regen_ctx  <= xrg_take_ctx;
      end
      if (xrg_end_valid) regen_held <= 1'b0;
    end
  end

  wire [`MNF_BADDR_W-1:0] regen_base = `MNF_BADDR_W'(`MNF_REG_XOR_BASE + 528 * int'(regen_ctx));
  wire regen_addr = regen_held && rr_req_addr >= regen_base && rr_req_addr < regen_base + 14'd528;
  wire reloc_addr = rr_req_addr >= `MNF_REG_RELOC_BASE && rr_req_addr < `MNF_REG_RELOC_BASE + 14'd1152;
  // a move's soft-read codeword is copied out of read 0 of its soft region
  wire soft_copy_addr = !rr_req_we && ((rr_req_addr >= `MNF_REG_SOFT_BASE &&
                                        rr_req_addr < `MNF_REG_SOFT_BASE + `MNF_INFO_COLS) ||
                                       (rr_req_addr >= `MNF_REG_SOFT1_BASE &&
                                        rr_req_addr < `MNF_REG_SOFT1_BASE + `MNF_INFO_COLS));

  a_regen_part_fields :
  assert property (prt_valid && regen_tag[prt_data[`MNF_PRT_TAG]] |->
                   prt_data[`MNF_PRT_COUNT] == 3'd1 && prt_data[`MNF_PRT_UNC] == 4'd0 &&
                   prt_data[`MNF_PRT_STATUS] inside {`MNF_ST_OK, `MNF_ST_INV_CTX, `MNF_ST_INVALID,
                                                     `MNF_ST_UNCORR, `MNF_ST_RBLD_ABORT,
                                                     `MNF_ST_TIMEOUT, `MNF_ST_LUN_FAILED});
  a_regen_one_context :
  assert property (xrg_take_valid |-> !regen_held);

  // A read's part names its one codeword, a move's part every failed one
  a_part_fields :
  assert property (prt_valid && !regen_tag[prt_data[`MNF_PRT_TAG]] |-> prt_data[`MNF_PRT_COUNT] == 3'd1 &&
                   (prt_data[`MNF_PRT_STATUS] == `MNF_ST_UNCORR ? prt_data[`MNF_PRT_UNC] != 4'd0 :
                    prt_data[`MNF_PRT_UNC] == 4'd0 &&
                    (prt_data[`MNF_PRT_STATUS] == `MNF_ST_ABORTED ||
                     prt_data[`MNF_PRT_STATUS] == `MNF_ST_RBLD_ABORT ||
                     prt_data[`MNF_PRT_STATUS] == `MNF_ST_TIMEOUT ||
                     prt_data[`MNF_PRT_STATUS] == `MNF_ST_LUN_FAILED)));
  a_reset_done_needs_request :
  assert property ($past(rst_n) |-> (ch_reset_done & ~$past(ch_reset_req)) == '0);
  // The request seen in a short reset can be a value from before it, so the
  // first cycle after a reset checks the reset value instead
  a_reset_done_after_reset :
  assert property (!$past(rst_n) |-> ch_reset_done == '0);
  // Rebuild accumulator and stripe lookup
  //
  // The latency check starts once the read latency has passed since reset,
  // because before that $past returns values from before a short reset.
  int cycles_out_of_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < `MNF_BUF_RD_LAT) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  a_rr_req_hold :
  assert property (rr_req_valid && !rr_req_ready |=> rr_req_valid && $stable(rr_req_we) &&
                   $stable(rr_req_addr));
  a_rr_req_region :
  assert property (rr_req_valid |-> (rr_req_addr >= `MNF_REG_RCV_BASE &&
                                     rr_req_addr < `MNF_REG_SOFT_BASE) ||
                   (rr_req_addr >= `MNF_REG_RBLD_BASE &&
                    rr_req_addr < `MNF_REG_RBLD_BASE + `MNF_INFO_COLS) || regen_addr || reloc_addr ||
                   soft_copy_addr);
  a_rr_write_accumulator :
  assert property (rr_req_valid && rr_req_we |-> rr_req_addr >= `MNF_REG_RBLD_BASE || regen_addr || reloc_addr);
  a_rr_rsp_latency :
  assert property (cycles_out_of_reset == `MNF_BUF_RD_LAT |-> rr_rsp_valid == $past(
      rr_req_valid && rr_req_ready && !rr_req_we, `MNF_BUF_RD_LAT
  ));
  a_rlk_hold :
  assert property (rlk_valid && !rlk_ready |=> rlk_valid && $stable(rlk_tag));
  a_rlr_answers :
  assert property ($past(rst_n) |-> rlr_valid == $past(rlk_valid && rlk_ready));
  a_no_orphan_recovery_read :
  assert property (!orphan_take);

  // Coverage
  c_both_decoders :
  cover property (dj0_valid && dj0_ready && dj1_valid && dj1_ready);
  c_uncorrectable :
  cover property (prt_valid && prt_ready);
  c_raw :
  cover property (dmo_valid && dmo_ready && dmo_data[`MNF_DMO_RAW]);
  c_reset_done :
  cover property (|ch_reset_done);
  c_ladder_pass :
  cover property (dmo_valid && dmo_ready && dmo_data[`MNF_DMO_ADDR] >= `MNF_REG_RCV_BASE &&
                  dmo_data[`MNF_DMO_ADDR] < `MNF_REG_SOFT_BASE);
  c_soft_pass :
  cover property (dmo_valid && dmo_ready && dmo_data[`MNF_DMO_ADDR] == `MNF_REG_SOFT_BASE);
  c_recovery_read :
  cover property (rcv_valid && rcv_ready);
  c_rebuild_pass :
  cover property (dmo_valid && dmo_ready && dmo_data[`MNF_DMO_ADDR] == `MNF_REG_RBLD_BASE);

endmodule

bind mnf_rr mnf_rr_chk u_mnf_rr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cwl_valid    (cwl_valid),
    .cwl_ready    (cwl_ready),
    .cwl_data     (cwl_data),
    .dj0_valid    (dj0_valid),
    .dj0_ready    (dj0_ready),
    .dj0_data     (dj0_data),
    .dj1_valid    (dj1_valid),
    .dj1_ready    (dj1_ready),
    .dj1_data     (dj1_data),
    .dr0_valid    (dr0_valid),
    .dr0_ready    (dr0_ready),
    .dr0_data     (dr0_data),
    .dr1_valid    (dr1_valid),
    .dr1_ready    (dr1_ready),
    .dr1_data     (dr1_data),
    .dmo_valid    (dmo_valid),
    .dmo_ready    (dmo_ready),
    .dmo_data     (dmo_data),
    .prt_valid    (prt_valid),
    .prt_ready    (prt_ready),
    .prt_data     (prt_data),
    .rr_req_valid (rr_req_valid),
    .rr_req_ready (rr_req_ready),
    .rr_req_we    (rr_req_we),
    .rr_req_addr  (rr_req_addr),
    .rr_rsp_valid (rr_rsp_valid),
    .rlk_valid    (rlk_valid),
    .rlk_ready    (rlk_ready),
    .rlk_tag      (rlk_tag),
    .rlr_valid    (rlr_valid),
    .rgn_valid    (rgn_valid),
    .rgn_ready    (rgn_ready),
    .rgn_tag      (rgn_tag),
    .xrg_take_valid(xrg_take_valid),
    .xrg_take_ctx (xrg_take_ctx),
    .xrg_end_valid(xrg_end_valid),
    .rcv_valid    (rcv_valid),
    .rcv_ready    (rcv_ready),
    .rcv_data     (rcv_data),
    .msj_valid    (msj_valid),
    .msj_ready    (msj_ready),
    .msj_data     (msj_data),
    .msr_valid    (msr_valid),
    .msr_ready    (msr_ready),
    .msr_data     (msr_data),
    .ch_reset_req (ch_reset_req),
    .ch_reset_done(ch_reset_done),
    .ctx_busy     (ctx_busy_reg),
    .assigned0    (assigned0_reg),
    .assigned1    (assigned1_reg),
    .orphan_take  (orphan_take),
    .stage_dmo_push(u_out.dmo_push),
    .stage_dmo_room(u_out.dmo_in_ready),
    .stage_prt_push(u_out.result_fire && u_out.unc_now),
    .stage_prt_room(u_out.prt_in_ready),
    .rcv_result   (step_valid || fail_enter),
    .drop_take    (drop_take),
    .rbld_take    (rbld_take)
);

// Bound assertions for the recovery contexts
module mnf_rr_rcv_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] state        [4],
    input logic [ 6:0] lun          [4],
    input logic [ 6:0] read_lun     [4],
    input logic [ 1:0] flight       [4],
    input logic        rb_valid,
    input logic [ 1:0] rb_owner,
    input logic [ 3:0] rbld_mode,
    input logic [ 3:0] helper_mode,
    input logic        owner_valid,
    input logic [ 1:0] owner,
    input logic [ 3:0] soft_mode,
    input logic        step_valid,
    input logic        step_soft,
    input logic        fail_valid,
    input logic [ 4:0] pend_count,
    input logic        spill_push,
    input logic [11:0] spill_write,
    input logic [11:0] spill_read
);

  localparam logic [3:0] C_IDLE = 4'd0;
  localparam logic [3:0] C_MS_JOB = 4'd4;
  localparam logic [3:0] C_MS_RUN = 4'd5;
  localparam logic [3:0] C_RB_WAIT = 4'd8;
  localparam logic [3:0] C_RB_LOOK = 4'd9;
  localparam logic [3:0] C_RB_ACC = 4'd11;
  localparam logic [3:0] C_RB_RESULT = 4'd13;
  localparam logic [3:0] C_UNUSED = 4'd15;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Two contexts never work on one LUN, apart from the helpers of a rebuild,
  // which only read a member die
  for (genvar a = 0; a < 4; a++) begin : g_a
    for (genvar b = a + 1; b < 4; b++) begin : g_b
      a_distinct_luns :
      assert property (state[a] != C_IDLE && state[b] != C_IDLE && !helper_mode[a] && !helper_mode[b] |->
                       lun[a] != lun[b]);
    end
    // sched takes one recovery read per LUN
    for (genvar b = 0; b < 4; b++) begin : g_read
      if (b != a) begin : g_other
        a_distinct_read_luns :
        assert property (flight[a] != 2'd0 && flight[b] != 2'd0 |-> read_lun[a] != read_lun[b]);
      end
    end
    // Only the owner of the rebuild region and its helpers read stripe members
    a_rebuild_owner :
    assert property (rbld_mode[a] && state[a] != C_IDLE && state[a] != C_RB_WAIT |->
                     rb_valid && (rb_owner == a || helper_mode[a]));
    a_rebuild_states_owned :
    assert property (state[a] >= C_RB_LOOK && state[a] <= C_RB_RESULT |->
                     rb_valid && (rb_owner == a || (helper_mode[a] && state[a] == C_RB_ACC)));
    a_state_code :
    assert property (state[a] != C_UNUSED);
    a_helper_owner :
    assert property (helper_mode[a] |-> rb_valid && rb_owner != a && rbld_mode[a]);
    // Only the owner of the soft staging region runs the min-sum steps
    a_ms_owner :
    assert property (state[a] == C_MS_JOB || state[a] == C_MS_RUN |->
                     owner_valid && owner == a && soft_mode[a]);
  end

  // The spill holds every codeword of the 512 tags and never fills
  a_spill_room :
  assert property (spill_push |-> 12'(spill_write - spill_read) < 12'd2048);

  a_ms_result_owned :
  assert property (step_valid && step_soft |-> owner_valid && state[owner] == C_MS_RUN);

  // Recovery progress, every 100,000 cycles while recovery has work
  longint cycles;
  int failures;
  int soft_steps;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles <= 0;
      failures <= 0;
      soft_steps <= 0;
    end else begin
      cycles <= cycles + 1;
      if (fail_valid) failures <= failures + 1;
      if (step_valid && step_soft) soft_steps <= soft_steps + 1;
      if (cycles % 100_000 == 99_999 &&
          (pend_count != 0 || spill_write != spill_read || state[0] != C_IDLE || state[1] != C_IDLE ||
           state[2] != C_IDLE || state[3] != C_IDLE))
        $display("[%0d] rr recovery: %0d failures, %0d min-sum results, pending %0d, spill %0d, contexts %0d %0d %0d %0d",
                 cycles + 1, failures, soft_steps, pend_count, 12'(spill_write - spill_read), state[0], state[1],
                 state[2], state[3]);
    end
  end

endmodule

bind mnf_rr_rcv mnf_rr_rcv_chk u_mnf_rr_rcv_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .state      (u_ctx.state_reg),
    .lun        (u_ctx.lun_reg),
    .read_lun   (u_ctx.read_lun_reg),
    .flight     (u_ctx.flight_reg),
    .rb_valid   (rb_valid),
    .rb_owner   (rb_owner),
    .rbld_mode  (u_ctx.rbld_reg),
    .helper_mode(u_ctx.helper_reg),
    .owner_valid(u_ctx.owner_valid_reg),
    .owner      (u_ctx.owner_reg),
    .soft_mode  (u_ctx.soft_reg),
    .step_valid (step_valid),
    .step_soft  (step_soft),
    .fail_valid (fail_valid),
    .pend_count (pend_count),
    .spill_push (u_pend.spill_push),
    .spill_write(u_pend.spill_write_reg),
    .spill_read (u_pend.spill_read_reg)
);
