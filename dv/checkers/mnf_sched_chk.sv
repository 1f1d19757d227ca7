// Bound assertions for mnf_sched
`include "mnf_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */
// the checker looks at a few fields of each stream only
module mnf_sched_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           tok_valid,
    input logic                           tok_ready,
    input logic [         `MNF_TOK_W-1:0] tok_data,
    input logic [           `MNF_NCH-1:0] lop_valid,
    input logic [           `MNF_NCH-1:0] lop_ready,
    input logic [`MNF_NCH*`MNF_LOP_W-1:0] lop_data,
    input logic [           `MNF_NCH-1:0] lev_valid,
    input logic [           `MNF_NCH-1:0] lev_ready,
    input logic [`MNF_NCH*`MNF_LEV_W-1:0] lev_data,
    input logic                           stg_valid,
    input logic                           stg_ready,
    input logic [         `MNF_STG_W-1:0] stg_data,
    input logic                           std_valid,
    input logic                           std_ready,
    input logic [         `MNF_STD_W-1:0] std_data,
    // the request as sched's rules see it, a cycle after the input
    input logic [           `MNF_NCH-1:0] ch_reset_req,
    input logic [           `MNF_NCH-1:0] ch_reset_done,
    // internal
    input logic                           init_busy,
    input logic                           lop_push,
    input logic [          `MNF_CH_W-1:0] lop_push_ch,
    input logic [         `MNF_LOP_W-1:0] lop_push_data,
    input logic [         `MNF_NCH*3-1:0] lop_count,
    input logic                           stg_push,
    input logic [         `MNF_STG_W-1:0] stg_push_data,
    input logic [                    1:0] stg_count,
    input logic                           disp_take,
    input logic [         `MNF_LUN_W-1:0] disp_lun,
    input logic [                    1:0] disp_cls,
    input logic                           disp_ctl,
    input logic [        `MNF_NLUN*3-1:0] lun_ops,
    input logic [          `MNF_NLUN-1:0] lun_grp,
    input logic [          `MNF_NLUN-1:0] lun_stg,
    input logic [          `MNF_NLUN-1:0] lun_sel,
    input logic [          `MNF_NLUN-1:0] lun_open,
    input logic [          `MNF_NLUN-1:0] lun_cprog,
    input logic [          `MNF_NLUN-1:0] susp_busy,
    input logic [          `MNF_NLUN-1:0] program_group,
    input logic                           pipe_tok_take,
    input logic                           pipe_tok_known,
    input logic [         `MNF_TOK_W-1:0] pipe_tok_data,
    input logic                           pipe_std_valid,
    input logic                           pipe_std_take,
    input logic                           pipe_std_hit,
    input logic [         `MNF_LUN_W-1:0] pipe_std_lun,
    input logic                           pipe_lev_take,
    input logic                           pipe_lev_final,
    input logic [         `MNF_LUN_W-1:0] pipe_lev_lun,
    input logic [         `MNF_LUN_W-1:0] pipe_s2_lun,
    input logic                           disp_abort,
    input logic                           abort_push,
    input logic [                    2:0] abort_count,
    input logic                           prt_valid,
    input logic                           prt_ready,
    input logic [         `MNF_PRT_W-1:0] prt_data,
    input logic                           mvx_valid,
    input logic [         `MNF_TAG_W-1:0] mvx_tag
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A hazard-row claim sends nothing to seq or buf, so it may go during a
  // channel reset
  wire disp_claim = !disp_ctl && (disp_cls == 2'd3);

  // Stream handshakes: valid holds until ready and the data stays put
  genvar c;
  generate
    for (c = 0; c < `MNF_NCH; c = c + 1) begin : g_ch
      a_lop_hold :
      assert property (lop_valid[c] && !lop_ready[c] |=> lop_valid[c] && $stable(
          lop_data[c*`MNF_LOP_W+:`MNF_LOP_W]
      ));
      a_lev_hold :
      assert property (lev_valid[c] && !lev_ready[c] |=> lev_valid[c] && $stable(
          lev_data[c*`MNF_LEV_W+:`MNF_LEV_W]
      ));
      a_lop_fifo_room :
      assert property (lop_push && (lop_push_ch == c) |-> lop_count[c*3+:3] < 3'd4);
      // during a reset a pick only drops a queued command
      a_reset_no_dispatch :
      assert property (disp_take && !disp_claim && (disp_lun[`MNF_LUN_W-1:4] == c) && ch_reset_req[c] |->
                       disp_abort && !disp_ctl);
      a_reset_done_held :
      assert property (ch_reset_done[c] |-> ch_reset_req[c]);
    end
  endgenerate

  a_tok_hold :
  assert property (tok_valid && !tok_ready |=> tok_valid && $stable(tok_data));
  a_std_hold :
  assert property (std_valid && !std_ready |=> std_valid && $stable(std_data));
  a_stg_hold :
  assert property (stg_valid && !stg_ready |=> stg_valid && $stable(stg_data));
  a_stg_fifo_room :
  assert property (stg_push |-> stg_count < 2'd2);
  a_prt_hold :
  assert property (prt_valid && !prt_ready |=> prt_valid && $stable(prt_data));
  a_abort_fifo_room :
  assert property (abort_push |-> abort_count < 3'd4);
  // a dropped command sends nothing to seq or buf
  a_abort_silent :
  assert property (abort_push |-> !lop_push && !stg_push);
  a_abort_status :
  assert property (prt_valid |-> prt_data[`MNF_PRT_STATUS] == `MNF_ST_ABORTED);

  // Nothing fetched before a channel reset is queued when it is done
  //
  // Each token taken by the pipeline is stamped with its channel's reset
  // count, which steps after the first cycle of every request, as the epoch
  // bit does. A command leaves the queues with its LUN operation, staging
  // job, dropped part or move drop. The source read of a move carries the
  // move's tag but leaves the program queued, so it does not count.
  localparam int NTAG = 1 << `MNF_TAG_W;
  int unsigned reset_count[`MNF_NCH];
  bit queued[NTAG];
  bit queued_move[NTAG];
  int unsigned queued_stamp[NTAG];
  int queued_ch[NTAG];
  logic [`MNF_NCH-1:0] req_prev;
  logic [`MNF_NCH-1:0] done_prev;

  wire [`MNF_TAG_W-1:0] pipe_tok_tag = pipe_tok_data[`MNF_TOK_TAG];
  wire pipe_tok_move = (pipe_tok_data[`MNF_TOK_OPCODE] == `MNF_OP_MOVE);
  wire [`MNF_CH_W-1:0] pipe_tok_ch = pipe_tok_move ? pipe_tok_data[`MNF_TOK_DCH] : pipe_tok_data[`MNF_TOK_CH];
  wire [`MNF_TAG_W-1:0] push_tag = lop_push_data[`MNF_LOP_TAG];
  wire push_move_read = (lop_push_data[`MNF_LOP_PURPOSE] == `MNF_PURP_MOVE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NTAG; t++) queued[t] <= 1'b0;
      for (int x = 0; x < `MNF_NCH; x++) reset_count[x] <= 0;
      req_prev  <= '0;
      done_prev <= '0;
    end else begin
      if (pipe_tok_take && pipe_tok_known) begin
        queued[pipe_tok_tag] <= 1'b1;
        queued_move[pipe_tok_tag] <= pipe_tok_move;
        queued_stamp[pipe_tok_tag] <= reset_count[pipe_tok_ch];
        queued_ch[pipe_tok_tag] <= int'(pipe_tok_ch);
      end
      if (lop_push && !(queued_move[push_tag] && push_move_read)) queued[push_tag] <= 1'b0;
      if (stg_push) queued[stg_push_data[`MNF_STG_TAG]] <= 1'b0;
      if (prt_valid && prt_ready) queued[prt_data[`MNF_PRT_TAG]] <= 1'b0;
      if (mvx_valid) queued[mvx_tag] <= 1'b0;

      for (int x = 0; x < `MNF_NCH; x++) begin
        if (ch_reset_req[x] && !req_prev[x]) reset_count[x] <= reset_count[x] + 1;
        if (ch_reset_done[x] && !done_prev[x]) begin
          int stale;
          stale = -1;
          for (int t = 0; t < NTAG; t++)
            if (queued[t] && queued_ch[t] == x && queued_stamp[t] != reset_count[x]) stale = t;
          a_reset_done_clean :
          assert (stale < 0)
          else $error("ch_reset_done[%0d] with tag %0d fetched before the reset still queued", x, stale);
        end
      end
      req_prev  <= ch_reset_req;
      done_prev <= ch_reset_done;
    end
  end

  // Nothing is taken while the LUN table is being cleared
  a_init_quiet :
  assert property (init_busy |-> !pipe_tok_take && !pipe_std_take && !pipe_lev_take && !disp_take);

  // One operation per LUN in seq, except the members of a multi-plane group,
  // the SUSPEND and RESUME overlays and the reads taken while suspended
  wire [`MNF_LUN_W-1:0] push_lun = {
    lop_push_ch, lop_push_data[`MNF_LOP_TGT], lop_push_data[`MNF_LOP_LUNSEL]
  };
  wire push_overlay = (lop_push_data[`MNF_LOP_OP] == `MNF_LOPC_SUSPEND) ||
                      (lop_push_data[`MNF_LOP_OP] == `MNF_LOPC_RESUME);
  wire push_read = (lop_push_data[`MNF_LOP_OP] == `MNF_LOPC_READ);
  // A cache read may follow the one read in seq, and CACHE_END the last one
  wire push_close = (lop_push_data[`MNF_LOP_OP] == `MNF_LOPC_CACHE_END);
  a_one_op_per_lun :
  assert property (lop_push |-> (lun_ops[push_lun*3+:3] == 3'd0) || lun_open[push_lun] ||
                   push_overlay || (push_read && susp_busy[push_lun]) ||
                   (push_read && lop_push_data[`MNF_LOP_CACHE] && (lun_ops[push_lun*3+:3] == 3'd1)) ||
                   (push_close && (lun_ops[push_lun*3+:3] == 3'd1)) ||
                   (lop_push_data[`MNF_LOP_STAGED] && lun_cprog[push_lun]));

  // A program is staged only for a LUN that can take it at once, which
  // includes the next member of an open group and the page behind a cache
  // program page
  a_stage_idle :
  assert property (stg_push |-> !lun_stg[pipe_s2_lun] &&
                   (lun_grp[pipe_s2_lun] || lun_cprog[pipe_s2_lun] ||
                    ((lun_ops[pipe_s2_lun*3+:3] == 3'd0) && !lun_open[pipe_s2_lun])) &&
                   (stg_push_data[`MNF_STG_CH] == pipe_s2_lun[`MNF_LUN_W-1:4]));

  // Nothing new for a LUN while the other LUN of its target forms a program
  // group, because the group's lock would hold whatever it takes
  a_pair_quiet_lop :
  assert property (lop_push && !lop_push_data[`MNF_LOP_STAGED] && !lun_open[push_lun] |->
                   !program_group[push_lun^1]);
  a_pair_quiet_stage :
  assert property (stg_push && !lun_grp[pipe_s2_lun] |-> !program_group[pipe_s2_lun^1]);

  // A dispatch never picks a LUN whose previous pick is still in the pipeline
  a_pick_interlock :
  assert property (disp_take |-> !lun_sel[disp_lun]);

  // Final events only for LUNs with an operation outstanding
  a_final_has_op :
  assert property (pipe_lev_take && pipe_lev_final |-> lun_ops[pipe_lev_lun*3+:3] != 3'd0);

  // Every staging result matches an outstanding staging job
  a_std_known :
  assert property (pipe_std_take |-> pipe_std_hit);

  // A std of a channel in reset is taken in the first cycle that no LUN
  // event goes ahead of it. Waiting for room in the channel's queue would
  // hold every later std in buf's output until the reset, which needs the
  // std, is done.
  a_reset_std_taken :
  assert property (pipe_std_valid && pipe_std_hit && ch_reset_req[pipe_std_lun[`MNF_LUN_W-1:4]] &&
                   !pipe_lev_take && !init_busy |-> pipe_std_take);

  // REGEN_PARITY is not scheduled yet, and such a token would never
  // complete, so a test that sends one fails here.
  a_tok_opcode_built :
  assert property (pipe_tok_take |-> pipe_tok_known);

  // Operation and event trace of one channel, with +sched_trace=<channel>
  int trace_ch;
  longint unsigned trace_cycle;

  initial begin
    trace_ch = -1;
    void'($value$plusargs("sched_trace=%d", trace_ch));
    trace_cycle = 0;
  end

  logic [`MNF_LOP_W-1:0] trace_lop;
  logic [`MNF_LEV_W-1:0] trace_lev;

  always_comb begin
    trace_lop = lop_data[trace_ch[2:0]*`MNF_LOP_W+:`MNF_LOP_W];
    trace_lev = lev_data[trace_ch[2:0]*`MNF_LEV_W+:`MNF_LEV_W];
  end

  always @(posedge clk) begin
    trace_cycle <= trace_cycle + 1;
    if (rst_n && trace_ch >= 0) begin
      if (lop_valid[trace_ch] && lop_ready[trace_ch]) begin
        $display("[sched %0d] lop tag %0d op %0d lun %0d row %05h mask %h last %0d staged %0d",
                 trace_cycle, trace_lop[`MNF_LOP_TAG], trace_lop[`MNF_LOP_OP],
                 trace_lop[`MNF_LOP_TGT] * 2 + trace_lop[`MNF_LOP_LUNSEL], trace_lop[`MNF_LOP_ROW],
                 trace_lop[`MNF_LOP_CWMASK], trace_lop[`MNF_LOP_LAST], trace_lop[`MNF_LOP_STAGED]);
      end
      if (lev_valid[trace_ch] && lev_ready[trace_ch]) begin
        $display("[sched %0d] lev tag %0d lun %0d evt %0d", trace_cycle, trace_lev[`MNF_LEV_TAG],
                 trace_lev[`MNF_LEV_LUN], trace_lev[`MNF_LEV_EVT]);
      end
      if (stg_valid && stg_ready && stg_data[`MNF_STG_CH] == trace_ch[2:0]) begin
        $display("[sched %0d] stg tag %0d", trace_cycle, stg_data[`MNF_STG_TAG]);
      end
      if (std_valid && std_ready) begin
        $display("[sched %0d] std tag %0d err %0d", trace_cycle, std_data[`MNF_STD_TAG],
                 std_data[`MNF_STD_ERR]);
      end
    end
  end

  // Coverage of the main paths
  c_recovery_read :
  cover property (lop_push && (lop_push_data[`MNF_LOP_PURPOSE] == `MNF_PURP_RCV));
  c_group :
  cover property (lop_push && !lop_push_data[`MNF_LOP_LAST]);
  c_staged :
  cover property (lop_push && lop_push_data[`MNF_LOP_STAGED]);
  c_suspend :
  cover property (lop_push && (lop_push_data[`MNF_LOP_OP] == `MNF_LOPC_SUSPEND));
  c_stage_error :
  cover property (std_valid && std_ready && std_data[`MNF_STD_ERR]);
  c_dropped :
  cover property (prt_valid && prt_ready);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mnf_sched mnf_sched_chk u_mnf_sched_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tok_valid     (tok_valid),
    .tok_ready     (tok_ready),
    .tok_data      (tok_data),
    .lop_valid     (lop_valid),
    .lop_ready     (lop_ready),
    .lop_data      (lop_data),
    .lev_valid     (lev_valid),
    .lev_ready     (lev_ready),
    .lev_data      (lev_data),
    .stg_valid     (stg_valid),
    .stg_ready     (stg_ready),
    .stg_data      (stg_data),
    .std_valid     (std_valid),
    .std_ready     (std_ready),
    .std_data      (std_data),
    .ch_reset_req  (reset_req_reg),
    .ch_reset_done (ch_reset_done),
    .init_busy     (init_busy),
    .lop_push      (lop_push),
    .lop_push_ch   (lop_push_ch),
    .lop_push_data (lop_push_data),
    .lop_count     (lop_count),
    .stg_push      (stg_push),
    .stg_push_data (stg_push_data),
    .stg_count     (stg_count),
    .disp_take     (disp_take),
    .disp_lun      (disp_lun),
    .disp_cls      (disp_cls),
    .disp_ctl      (disp_ctl),
    .lun_ops       (lun_ops),
    .lun_grp       (lun_grp),
    .lun_stg       (lun_stg),
    .lun_sel       (lun_sel),
    .lun_open      (lun_open),
    .lun_cprog     (lun_cprog),
    .susp_busy     (susp_busy),
    .program_group (program_group),
    .pipe_tok_take (u_pipe.take_tok),
    .pipe_tok_known(u_pipe.tok_known),
    .pipe_tok_data (u_pipe.tok_data),
    .pipe_std_valid(u_pipe.std_valid),
    .pipe_std_take (u_pipe.take_std),
    .pipe_std_hit  (u_pipe.std_hit),
    .pipe_std_lun  (u_pipe.std_lun),
    .pipe_lev_take (u_pipe.take_lev),
    .pipe_lev_final(u_pipe.lev_final),
    .pipe_lev_lun  (u_pipe.lun0),
    .pipe_s2_lun   (u_pipe.s2_lun_reg),
    .disp_abort    (disp_abort),
    .abort_push    (abort_push),
    .abort_count   (abort_count),
    .prt_valid     (prt_valid),
    .prt_ready     (prt_ready),
    .prt_data      (prt_data),
    .mvx_valid     (mvx_valid),
    .mvx_tag       (mvx_tag)
);

// Suspend minimum time, against cycle counts kept here
module mnf_sched_susp_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  confirm_take,
    input logic [`MNF_LUN_W-1:0] confirm_lun,
    input logic [          23:0] min_time,
    input logic                  start,
    input logic [`MNF_LUN_W-1:0] start_lun,
    input logic                  final_write,
    input logic [`MNF_LUN_W-1:0] final_lun,
    input logic [ `MNF_NLUN-1:0] ripe,
    input logic [ `MNF_NLUN-1:0] run
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A write turns ripe exactly max(SUSP_MIN_TIME, 1) + 1 cycles after its
  // confirm is taken, if it is still running then
  longint unsigned now;
  longint unsigned due_cycle[`MNF_NLUN];
  logic [`MNF_NLUN-1:0] live;
  logic [`MNF_NLUN-1:0] may_ripe;
  logic [`MNF_NLUN-1:0] must_ripe;

  always @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      live <= '0;
    end else begin
      now <= now + 1;
      if (confirm_take) begin
        live[confirm_lun] <= 1'b1;
        due_cycle[confirm_lun] <= now + ((min_time > 24'd1) ? 64'(min_time) : 64'd1) + 1;
      end
      if (start) live[start_lun] <= 1'b0;
      if (final_write) live[final_lun] <= 1'b0;
    end
  end

  always_comb begin
    for (int l = 0; l < `MNF_NLUN; l++) begin
      may_ripe[l]  = live[l] && (now >= due_cycle[l]);
      must_ripe[l] = live[l] && run[l] && (now == due_cycle[l]);
    end
  end

  genvar l;
  generate
    for (l = 0; l < `MNF_NLUN; l = l + 1) begin : g_lun
      a_ripe_not_early :
      assert property (ripe[l] |-> may_ripe[l]);
      a_ripe_on_time :
      assert property (must_ripe[l] |-> ripe[l]);
    end
  endgenerate

  // Only a running write can be ripe
  a_ripe_running :
  assert property ((ripe & ~run) == '0);

endmodule

module mnf_sched_pipe_chk #(
    parameter MARK_W = 11
) (
    input logic              clk,
    input logic              rst_n,
    input logic              row_valid,
    input logic              write_dispatch,
    input logic              write_leave,
    input logic [       3:0] write_flight,
    input logic              claim,
    input logic [MARK_W-1:0] overflow_in,
    input logic [MARK_W-1:0] overflow_out,
    input logic              read_queued,
    input logic [MARK_W-1:0] overflow_mark,
    input logic [MARK_W-1:0] write_mark,
    input logic [MARK_W-1:0] oldest_write,
    input logic [MARK_W-1:0] head_write
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Writes in flight never wrap. A group has at most four, and a chained
  // group can be loaded behind one that is still in seq.
  a_flight_leave :
  assert property (write_leave |-> write_flight != 4'd0);
  a_flight_group :
  assert property (write_dispatch |-> write_flight < 4'd8);

  // A claim takes an overflowed write, and no more than 512 wait
  a_claim_overflowed :
  assert property (claim |-> overflow_in != overflow_out);
  a_overflow_bound :
  assert property (row_valid |-> MARK_W'(overflow_in - overflow_out) <= MARK_W'(512));

  // The marks of the read at the head stay between four behind and 514
  // ahead of the counts they are compared with, the window in which the
  // sign of the difference is exact
  function automatic logic in_window(logic [MARK_W-1:0] mark, logic [MARK_W-1:0] count);
    logic [MARK_W-1:0] lead;
    lead = mark - count;
    return (lead <= MARK_W'(514)) || (lead >= MARK_W'((1 << MARK_W) - 4));
  endfunction

  a_overflow_mark_window :
  assert property (row_valid && read_queued |-> in_window(overflow_mark, overflow_out));
  a_oldest_mark_window :
  assert property (row_valid && read_queued |-> in_window(write_mark, oldest_write));
  a_head_mark_window :
  assert property (row_valid && read_queued |-> in_window(write_mark, head_write));

endmodule

bind mnf_sched_susp mnf_sched_susp_chk u_mnf_sched_susp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .confirm_take(confirm_valid && confirm_wait_reg[confirm_lun]),
    .confirm_lun (confirm_lun),
    .min_time    (min_time),
    .start       (push && push_write && push_last),
    .start_lun   (push_lun),
    // the cache page behind the page that ends keeps its own minimum time
    .final_write (final_valid && final_write && !(behind_reg[final_lun] && cache_run_reg[final_lun])),
    .final_lun   (final_lun),
    .ripe        (ripe_reg),
    .run         (run_reg)
);

bind mnf_sched_pipe mnf_sched_pipe_chk #(
    .MARK_W(MARK_W)
) u_mnf_sched_pipe_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .row_valid     (s2_valid_reg && (s2_ev_reg != EV_NONE)),
    .write_dispatch(ev_disp && (s2_cls_reg == CLS_WRITE)),
    .write_leave   (write_leave && !ev_drop),
    .write_flight  (cur_wflight),
    .claim         (claim_go && hz_ok),
    .overflow_in   (cur_ovf_in),
    .overflow_out  (cur_ovf_out),
    .read_queued   (mid[LS_RNE]),
    .overflow_mark (mid[LS_RMARK+:MARK_W]),
    .write_mark    (mid[LS_RSEQ+:MARK_W]),
    .oldest_write  (oldest_write),
    .head_write    (mid[LS_WDISP+:MARK_W])
);

// Move wait counts, against the moves followed by tag. Every move takes one
// count of its source LUN at fetch and gives it back once, when its source
// data is decided: the source read has ended and rr's final verdict is in,
// or the read ended without data, was cut before it left or was dropped from
// the recovery table. The counts go back in fetch order per source LUN.
module mnf_sched_move_chk #(
    parameter MOVES_W = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic [`MNF_TAG_W-1:0] push_tag,
    input logic [`MNF_LUN_W-1:0] push_lun,
    input logic                  sent,
    input logic [`MNF_TAG_W-1:0] sent_tag,
    input logic                  final_valid,
    input logic [`MNF_TAG_W-1:0] final_tag,
    input logic [`MNF_LUN_W-1:0] final_lun,
    input logic [`MNF_EVT_W-1:0] final_evt,
    input logic                  verdict,
    input logic                  verdict_slot,
    input logic                  verdict_fail,
    input logic [           1:0] cut,
    input logic                  dropped,
    input logic [`MNF_TAG_W-1:0] dropped_tag,
    input logic [           1:0] release_valid,
    input logic [`MNF_TAG_W-1:0] slot_tag0,
    input logic [`MNF_TAG_W-1:0] slot_tag1,
    input logic [`MNF_LUN_W-1:0] slot_lun0,
    input logic [`MNF_LUN_W-1:0] slot_lun1,
    input logic [           1:0] slot_valid,
    // slot flags, shown at the end of a run
    input logic [          19:0] slot_flags,
    input logic [ `MNF_NLUN-1:0] lun_wait,
    input logic [ `MNF_NLUN-1:0] lun_hold,
    input logic                  row_valid,
    input logic [`MNF_LUN_W-1:0] row_lun,
    input logic [   MOVES_W-1:0] row_open
);

  localparam int NTAG = 1 << `MNF_TAG_W;
  // cycles from the decision to the release of the oldest move of a LUN
  localparam int RELEASE_BOUND = 3;

  bit pending[NTAG];
  int pending_lun[NTAG];
  bit read_sent[NTAG];
  bit read_end[NTAG];
  bit read_ok[NTAG];
  bit recovering[NTAG];
  bit final_verdict[NTAG];
  bit given_up[NTAG];
  int decided_wait[NTAG];
  int open[`MNF_NLUN];
  int order[`MNF_NLUN][$];
  logic [1:0] slot_valid_prev;
  logic [`MNF_TAG_W-1:0] slot_tag_prev[2];
  logic [`MNF_TAG_W-1:0] slot_tag[2];
  logic [`MNF_LUN_W-1:0] slot_lun[2];

  assign slot_tag = '{slot_tag0, slot_tag1};
  assign slot_lun = '{slot_lun0, slot_lun1};

  function automatic bit decided(int t);
    return given_up[t] || (read_end[t] && (!read_ok[t] || final_verdict[t]));
  endfunction

  // Two releases and a fetch can land in one cycle, so the bookkeeping
  // takes blocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NTAG; t++) pending[t] = 1'b0;
      for (int l = 0; l < `MNF_NLUN; l++) begin
        open[l] = 0;
        order[l].delete();
      end
      slot_valid_prev <= 2'b00;
    end else begin
      // The design counts read at this edge come from the cycle before
      if (row_valid) begin
        a_move_count_open :
        assert (int'(row_open) == open[row_lun])
        else $error("LUN %0d holds %0d move counts, %0d moves are undecided", row_lun, row_open,
                    open[row_lun]);
        // 32 moves waiting for a slot and two in the slots
        a_move_count_bound :
        assert (row_open <= MOVES_W'(34))
        else $error("LUN %0d holds %0d move counts", row_lun, row_open);
      end

      // A slot is given up only after its count
      for (int e = 0; e < 2; e++) begin
        if (slot_valid_prev[e] && !slot_valid[e]) begin
          a_move_count_released :
          assert (!pending[slot_tag_prev[e]])
          else $error("move tag %0d left its slot with its count still held", slot_tag_prev[e]);
        end
      end

      // Releases of this cycle, judged on the events of the cycles before
      for (int e = 0; e < 2; e++) begin
        if (release_valid[e]) begin
          int t;
          int l;
          t = int'(slot_tag[e]);
          l = int'(slot_lun[e]);
          a_move_count_once :
          assert (slot_valid[e] && pending[t] && pending_lun[t] == l)
          else $error("move tag %0d gives back a count of LUN %0d that it does not hold", t, l);
          a_move_release_decided :
          assert (decided(t))
          else $error("move tag %0d gives back its count before its source data is decided (read %0b/%0b, verdict %0b, recovering %0b)",
                      t, read_sent[t], read_end[t], final_verdict[t], recovering[t]);
          a_move_release_order :
          assert (order[l].size() > 0 && order[l][0] == t)
          else $error("move tag %0d gives back its count of LUN %0d ahead of an older move", t, l);
          foreach (order[l][i])
            if (order[l][i] == t) begin
              order[l].delete(i);
              break;
            end
          pending[t] = 1'b0;
          open[l] = open[l] - 1;
        end
      end

      // Progress of the moves in the slots
      if (sent) read_sent[sent_tag] = 1'b1;
      if (final_valid && pending[final_tag] && read_sent[final_tag] && !read_end[final_tag] &&
          int'(final_lun) == pending_lun[final_tag]) begin
        read_end[final_tag] = 1'b1;
        read_ok[final_tag]  = (final_evt == `MNF_EVT_DONE);
      end
      if (verdict) begin
        int t;
        t = int'(slot_tag[verdict_slot]);
        if (verdict_fail && !recovering[t]) recovering[t] = 1'b1;
        else final_verdict[t] = 1'b1;
      end
      for (int e = 0; e < 2; e++) if (cut[e]) given_up[slot_tag[e]] = 1'b1;
      if (dropped) given_up[dropped_tag] = 1'b1;

      // The oldest undecided move of a LUN that is decided goes at once
      for (int e = 0; e < 2; e++) begin
        int t;
        int l;
        t = int'(slot_tag[e]);
        l = int'(slot_lun[e]);
        if (slot_valid[e] && pending[t] && decided(t) && order[l].size() > 0 && order[l][0] == t) begin
          decided_wait[t]++;
          a_move_release_prompt :
          assert (decided_wait[t] <= RELEASE_BOUND)
          else $error("move tag %0d of LUN %0d is decided and oldest, but has not given back its count", t, l);
        end
      end

      if (push) begin
        int t;
        t = int'(push_tag);
        a_move_count_new :
        assert (!pending[t])
        else $error("move tag %0d fetched while its last count is held", t);
        pending[t] = 1'b1;
        pending_lun[t] = int'(push_lun);
        read_sent[t] = 1'b0;
        read_end[t] = 1'b0;
        read_ok[t] = 1'b0;
        recovering[t] = 1'b0;
        final_verdict[t] = 1'b0;
        given_up[t] = 1'b0;
        decided_wait[t] = 0;
        open[push_lun] = open[push_lun] + 1;
        order[push_lun].push_back(t);
      end

      slot_valid_prev <= slot_valid;
      slot_tag_prev[0] <= slot_tag0;
      slot_tag_prev[1] <= slot_tag1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Moves left holding a count, for a run that ends in a hang, and at the
  // cycle given by +move_dump_at
  longint cycles;
  longint dump_at = -1;

  initial void'($value$plusargs("move_dump_at=%d", dump_at));

  always @(posedge clk) begin
    if (!rst_n) cycles <= 0;
    else cycles <= cycles + 1;
    if (rst_n && cycles == dump_at) show_moves();
  end

  final show_moves();

  function automatic void show_moves();
    for (int l = 0; l < `MNF_NLUN; l++)
      if (lun_wait[l] || lun_hold[l] || open[l] != 0)
        $display("%m: LUN %0d write head waits for a move %0b, copy-back hold %0b, %0d moves undecided", l,
                 lun_wait[l], lun_hold[l], open[l]);
    for (int e = 0; e < 2; e++)
      if (slot_valid[e])
        $display("%m: slot %0d tag %0d source LUN %0d, read wait %0b run %0b done %0b, verdict %0b, released %0b, copy-back %0b, recovering %0b, doomed %0b%0b, staged %0b",
                 e, slot_tag[e], slot_lun[e], slot_flags[e], slot_flags[2+e], slot_flags[4+e], slot_flags[6+e],
                 slot_flags[8+e], slot_flags[10+e], slot_flags[12+e], slot_flags[14+e], slot_flags[16+e],
                 slot_flags[18+e]);
    for (int t = 0; t < NTAG; t++)
      if (pending[t])
        $display("%m: move tag %0d of LUN %0d still holds its count (source read sent %0b ended %0b ok %0b, first verdict %0b, final verdict %0b, given up %0b, %0d older moves of the LUN)",
                 t, pending_lun[t], read_sent[t], read_end[t], read_ok[t], recovering[t], final_verdict[t],
                 given_up[t], order_position(t));
  endfunction

  function automatic int order_position(int t);
    foreach (order[pending_lun[t]][i]) if (order[pending_lun[t]][i] == t) return i;
    return -1;
  endfunction

endmodule

bind mnf_sched mnf_sched_move_chk u_mnf_sched_move_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (tok_s_valid && tok_s_ready && tok_move),
    .push_tag     (tok_s_data[`MNF_TOK_TAG]),
    .push_lun     ({tok_s_data[`MNF_TOK_CH], tok_s_data[`MNF_TOK_TGT], tok_s_data[`MNF_TOK_LUNSEL]}),
    .sent         (u_pipe.ev_move_read),
    .sent_tag     (u_pipe.s2_tag_reg),
    .final_valid  (fin_valid),
    .final_tag    (fin_tag),
    .final_lun    (fin_lun),
    .final_evt    (fin_evt),
    .verdict      (mvd_valid),
    .verdict_slot (mvd_slot),
    .verdict_fail (mvd_fail),
    .cut          (u_move.read_cut),
    .dropped      (rcv_drop && rcv_drop_move),
    .dropped_tag  (rcv_drop_tag),
    .release_valid(move_release_valid),
    .slot_tag0    (u_move.tag_reg[0]),
    .slot_tag1    (u_move.tag_reg[1]),
    .slot_lun0    (move_release_lun0),
    .slot_lun1    (move_release_lun1),
    .slot_valid   (u_move.valid_reg),
    .slot_flags   ({
      u_move.staged_reg,
      u_move.doom_dst_reg,
      u_move.doom_src_reg,
      u_move.recover_reg,
      u_move.copyback_reg,
      u_move.released_reg,
      u_move.verdict_reg,
      u_move.read_done_reg,
      u_move.read_run_reg,
      u_move.read_wait_reg
    }),
    .lun_wait     (lun_move_wait),
    .lun_hold     (move_hold),
    .row_valid    (u_pipe.s2_valid_reg),
    .row_lun      (u_pipe.s2_lun_reg),
    .row_open     (u_pipe.s2_moves_open)
);

// Open groups of reads and erases. seq holds a member that goes with LAST
// clear until the next member of its LUN arrives, so when seq takes one,
// that member must already be queued behind it or the LUN's group must still
// be open in sched, which then sends it. Programs are left out, because a
// staged member waits in sched for the next one's job instead.
module mnf_sched_group_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           lop_push,
    input logic [          `MNF_CH_W-1:0] lop_push_ch,
    input logic [         `MNF_LOP_W-1:0] lop_push_data,
    input logic [           `MNF_NCH-1:0] lop_valid,
    input logic [           `MNF_NCH-1:0] lop_ready,
    input logic [`MNF_NCH*`MNF_LOP_W-1:0] lop_data,
    input logic [          `MNF_NLUN-1:0] lun_grp
);

  localparam int LUN_CH_W = `MNF_LUN_W - `MNF_CH_W;

  // LUN within the channel of every operation queued for seq
  int queued[`MNF_NCH][$];

  function automatic int local_lun(logic [`MNF_LOP_W-1:0] op);
    return int'(op[`MNF_LOP_TGT]) * 2 + int'(op[`MNF_LOP_LUNSEL]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < `MNF_NCH; c++) queued[c].delete();
    end else begin
      for (int c = 0; c < `MNF_NCH; c++) begin
        if (lop_valid[c] && lop_ready[c]) begin
          logic [`MNF_LOP_W-1:0] op;
          int lun;
          bit behind;
          op = lop_data[c*`MNF_LOP_W+:`MNF_LOP_W];
          lun = local_lun(op);
          if (queued[c].size() > 0) void'(queued[c].pop_front());
          behind = lop_push && (int'(lop_push_ch) == c) && (local_lun(lop_push_data) == lun);
          foreach (queued[c][i]) if (queued[c][i] == lun) behind = 1'b1;
          if (!op[`MNF_LOP_LAST] && ((op[`MNF_LOP_OP] == `MNF_LOPC_READ) || (op[`MNF_LOP_OP] == `MNF_LOPC_ERASE))) begin
            a_group_member_follows :
            assert (behind || lun_grp[c*(1<<LUN_CH_W)+lun])
            else $error("channel %0d LUN %0d: seq takes tag %0d (op %0d) with LAST clear, but no later member is queued or due",
                        c, lun, op[`MNF_LOP_TAG], op[`MNF_LOP_OP]);
          end
        end
      end
      if (lop_push) queued[lop_push_ch].push_back(local_lun(lop_push_data));
    end
  end

endmodule

bind mnf_sched mnf_sched_group_chk u_mnf_sched_group_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lop_push     (lop_push),
    .lop_push_ch  (lop_push_ch),
    .lop_push_data(lop_push_data),
    .lop_valid    (lop_valid),
    .lop_ready    (lop_ready),
    .lop_data     (lop_data),
    .lun_grp      (lun_grp)
);
