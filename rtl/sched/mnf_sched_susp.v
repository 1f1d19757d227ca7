`include "mnf_defs.vh"

// Program and erase suspend
//
// A LUN whose program or erase is running, and which has a read that could go
// at once, gets a SUSPEND once the operation has run the minimum time and has
// been suspended fewer than the maximum number of times. While suspended it
// takes up to SUSP_READS plain reads, one at a time, and then, or as soon as
// no read can go, a RESUME. seq answers every SUSPEND and RESUME, also after
// the operation has finished, so the state here only moves on those answers.
// An aged write is suspended like any other, and the maximum count is what
// bounds its delay.
//
// The minimum time is counted exactly from the confirm of the write (10h, 15h
// or D0h), and the same confirm of a cache page sets the cycle from which the
// next page of its chain may be staged, CACHE_LEAD before its expected end.
// We keep that lead point twice. The moved one shifts by the time the LUN
// spends suspended and is the one a plain next page waits for. An aged next
// page waits only for the fixed one, so the suspensions for reads fetched
// after it cannot keep it out.
module mnf_sched_susp (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire        enable,
    input wire [23:0] min_time,
    input wire [ 3:0] max_count,
    input wire [ 3:0] max_reads,
    input wire [23:0] cache_lead,
    input wire [31:0] t_prog,

    // LUN operations sent, stage 2
    input wire                     push,
    input wire [   `MNF_LUN_W-1:0] push_lun,
    input wire [`MNF_LOP_OP_W-1:0] push_op,
    input wire                     push_last,
    input wire [   `MNF_TAG_W-1:0] push_tag,
    input wire                     push_cache,

    // confirm of a write on the die, stage 0
    input wire                  confirm_valid,
    input wire [`MNF_LUN_W-1:0] confirm_lun,

    // final events, stage 2
    input wire                  final_valid,
    input wire [`MNF_LUN_W-1:0] final_lun,
    input wire                  final_write,

    // SUSPENDED and RESUMED, stage 0
    input wire                  answer_valid,
    input wire [`MNF_LUN_W-1:0] answer_lun,
    input wire                  answer_resumed,
    input wire                  answer_held,

    // per-LUN conditions
    input wire [`MNF_NLUN-1:0] read_ready,
    input wire [`MNF_NLUN-1:0] no_stage,
    input wire [`MNF_NLUN-1:0] barrier,

    // per-LUN results
    output wire [           `MNF_NLUN-1:0] suspend_ok,
    output wire [           `MNF_NLUN-1:0] resume_ok,
    output wire [           `MNF_NLUN-1:0] read_ok,
    output wire [           `MNF_NLUN-1:0] busy,
    output wire [           `MNF_NLUN-1:0] running,
    output wire [           `MNF_NLUN-1:0] stage_ok,
    output wire [           `MNF_NLUN-1:0] stage_aged_ok,
    output wire [`MNF_NLUN*`MNF_TAG_W-1:0] run_tag
);

  localparam NLUN = `MNF_NLUN;
  localparam TAG_W = `MNF_TAG_W;
  localparam [1:0] ST_NONE = 2'd0;
  localparam [1:0] ST_SENT = 2'd1;
  localparam [1:0] ST_ON = 2'd2;
  localparam [1:0] ST_RES_SENT = 2'd3;

  localparam LUN_W = `MNF_LUN_W;
  localparam TIME_W = 25;

  reg [1:0] state_reg[0:NLUN-1];
  reg [3:0] count_reg[0:NLUN-1];
  reg [3:0] reads_reg[0:NLUN-1];
  reg [TAG_W-1:0] tag_reg[0:NLUN-1];
  reg [TIME_W-1:0] deadline_reg[0:NLUN-1];
  reg [TIME_W-1:0] lead_deadline_reg[0:NLUN-1];
  reg [NLUN-1:0] lead_armed_reg;
  reg [NLUN-1:0] lead_due_reg;
  reg [TIME_W-1:0] moved_deadline_reg[0:NLUN-1];
  reg [NLUN-1:0] moved_armed_reg;
  reg [NLUN-1:0] moved_due_reg;
  reg [NLUN-1:0] moved_frozen_reg;
  reg [NLUN-1:0] armed_reg;
  reg [NLUN-1:0] ripe_reg;
  reg [NLUN-1:0] run_reg;
  reg [NLUN-1:0] rd_busy_reg;
  reg [NLUN-1:0] confirm_wait_reg;
  reg [NLUN-1:0] cache_run_reg;
  reg [NLUN-1:0] behind_reg;
  reg [3:0] wseq_reg[0:NLUN-1];
  reg [1:0] wpart_reg[0:NLUN-1];
  reg [2:0] owed_reg[0:NLUN-1];
  reg cache_load_reg;
  reg [LUN_W-1:0] cache_lun_reg;
  reg cache_value_reg;

  wire push_write = (push_op == `MNF_LOPC_PROGRAM) || (push_op == `MNF_LOPC_ERASE);
  wire push_read = (push_op == `MNF_LOPC_READ);
  wire push_suspend = (push_op == `MNF_LOPC_SUSPEND);
  wire push_resume = (push_op == `MNF_LOPC_RESUME);
  integer i;

  // Final events owed by the writes in seq before the page or group that
  // the push completes
  wire [3:0] owed_before = wseq_reg[push_lun] - {2'b00, wpart_reg[push_lun]};
  wire wseq_up = push && push_write;
  wire wseq_down = final_valid && final_write && (wseq_reg[final_lun] != 4'd0);

  // Deadlines
  //
  // The deadline is taken one cycle after the confirm, so a minimum of 0 or
  // 1 is already due then and makes the LUN ripe at once. Otherwise the
  // equality compare hits exactly once, because a deadline is less than
  // half the counter's range ahead.
  reg [TIME_W-1:0] time_reg;
  reg arm_valid_reg;
  reg [LUN_W-1:0] arm_lun_reg;
  reg [TIME_W-1:0] arm_time_reg;

  wire [TIME_W-1:0] arm_deadline = arm_time_reg + {1'b0, min_time};
  wire arm_due = (min_time[23:1] == 23'd0);
  wire [NLUN-1:0] hit;

  // Lead time of the next cache page
  //
  // The wait from a confirm to the lead point is LTIM_TPROG less CACHE_LEAD,
  // clipped at zero and below half the counter's range like the minimum time.
  reg [23:0] lead_wait_reg;
  wire [32:0] lead_diff = {1'b0, t_prog} - {9'd0, cache_lead};
  wire [TIME_W-1:0] lead_deadline = arm_time_reg + {1'b0, lead_wait_reg};
  wire lead_now = (lead_wait_reg[23:1] == 23'd0);
  wire [NLUN-1:0] lead_hit;

  wire [NLUN-1:0] moved_hit;

  // While suspended the moved register holds the time left to its point,
  // negative once that has passed, and the resume adds the cycle back.
  wire moved_resume = answer_valid && answer_resumed && moved_frozen_reg[answer_lun];
  wire [TIME_W-1:0] moved_left = moved_deadline_reg[answer_lun];
  wire moved_left_due = moved_left[TIME_W-1] || (moved_left[TIME_W-2:1] == {(TIME_W - 2) {1'b0}});

  always @(posedge clk) begin
    if (lead_diff[32]) lead_wait_reg <= 24'd0;
    else if (lead_diff[31:24] != 8'd0) lead_wait_reg <= 24'hff_ffff;
    else lead_wait_reg <= lead_diff[23:0];
  end

  genvar gl;
  generate
    for (gl = 0; gl < NLUN; gl = gl + 1) begin : g_lun
      wire idle_state = (state_reg[gl] == ST_NONE);
      wire on_state = (state_reg[gl] == ST_ON);
      assign suspend_ok[gl] = enable && idle_state && run_reg[gl] && !behind_reg[gl] && read_ready[gl] &&
                              no_stage[gl] && !barrier[gl] && ripe_reg[gl] &&
                              (count_reg[gl] < max_count);
      assign resume_ok[gl] = on_state && !rd_busy_reg[gl] &&
                             ((reads_reg[gl] >= max_reads) || !read_ready[gl] || barrier[gl]);
      assign read_ok[gl] = on_state && !rd_busy_reg[gl] && (reads_reg[gl] < max_reads) &&
                           !barrier[gl];
      assign busy[gl] = !idle_state;
      assign running[gl] = run_reg[gl];
      assign run_tag[gl*TAG_W+:TAG_W] = tag_reg[gl];
      assign hit[gl] = armed_reg[gl] && (deadline_reg[gl] == time_reg);
      assign lead_hit[gl] = lead_armed_reg[gl] && (lead_deadline_reg[gl] == time_reg);
      assign moved_hit[gl] = moved_armed_reg[gl] && (moved_deadline_reg[gl] == time_reg);
      assign stage_ok[gl] = moved_due_reg[gl];
      assign stage_aged_ok[gl] = lead_due_reg[gl];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg <= {TIME_W{1'b0}};
      arm_valid_reg <= 1'b0;
      cache_load_reg <= 1'b0;
      run_reg <= {NLUN{1'b0}};
      armed_reg <= {NLUN{1'b0}};
      ripe_reg <= {NLUN{1'b0}};
      lead_armed_reg <= {NLUN{1'b0}};
      lead_due_reg <= {NLUN{1'b0}};
      moved_armed_reg <= {NLUN{1'b0}};
      moved_due_reg <= {NLUN{1'b0}};
      moved_frozen_reg <= {NLUN{1'b0}};
      rd_busy_reg <= {NLUN{1'b0}};
      confirm_wait_reg <= {NLUN{1'b0}};
      cache_run_reg <= {NLUN{1'b0}};
      behind_reg <= {NLUN{1'b0}};
      for (i = 0; i < NLUN; i = i + 1) begin
        state_reg[i] <= ST_NONE;
        count_reg[i] <= 4'd0;
        reads_reg[i] <= 4'd0;
        wseq_reg[i] <= 4'd0;
        wpart_reg[i] <= 2'd0;
        owed_reg[i] <= 3'd0;
      end
    end else begin
      time_reg <= time_reg + 1'b1;

      // deadlines, from the write's confirm
      arm_valid_reg <= confirm_valid && confirm_wait_reg[confirm_lun];
      if (confirm_valid) confirm_wait_reg[confirm_lun] <= 1'b0;
      for (i = 0; i < NLUN; i = i + 1) begin
        if (hit[i]) begin
          armed_reg[i] <= 1'b0;
          if (run_reg[i]) ripe_reg[i] <= 1'b1;
        end
      end
      if (arm_valid_reg && !confirm_wait_reg[arm_lun_reg]) begin
        armed_reg[arm_lun_reg] <= !arm_due;
        if (arm_due && run_reg[arm_lun_reg]) ripe_reg[arm_lun_reg] <= 1'b1;
      end

      // lead point, from the same confirm
      for (i = 0; i < NLUN; i = i + 1) begin
        if (lead_hit[i]) begin
          lead_armed_reg[i] <= 1'b0;
          lead_due_reg[i] <= 1'b1;
        end
      end
      for (i = 0; i < NLUN; i = i + 1) begin
        if (moved_hit[i]) begin
          moved_armed_reg[i] <= 1'b0;
          moved_due_reg[i] <= 1'b1;
        end
      end
      if (push && push_suspend && (moved_armed_reg[push_lun] || moved_due_reg[push_lun])) begin
        moved_frozen_reg[push_lun] <= 1'b1;
        moved_armed_reg[push_lun] <= 1'b0;
        moved_due_reg[push_lun] <= 1'b0;
      end
      if (moved_resume) begin
        moved_frozen_reg[answer_lun] <= 1'b0;
        moved_armed_reg[answer_lun] <= !moved_left_due;
        moved_due_reg[answer_lun] <= moved_left_due;
      end
      if (arm_valid_reg && !confirm_wait_reg[arm_lun_reg]) begin
        lead_armed_reg[arm_lun_reg] <= !lead_now;
        lead_due_reg[arm_lun_reg] <= lead_now;
        moved_armed_reg[arm_lun_reg] <= !lead_now;
        moved_due_reg[arm_lun_reg] <= lead_now;
        moved_frozen_reg[arm_lun_reg] <= 1'b0;
      end

      // operations sent
      //
      // A page or group sent behind a cache page or group (15h) that is still
      // in seq leaves the final events of the one before it to come, which
      // must not end the new one. Until the last of them the LUN is not
      // suspended, because the new page or group sits in the die's cache
      // registers. We count the writes in seq and the members of the group
      // being sent to know how many of those events are owed.
      if (push && push_write) wpart_reg[push_lun] <= push_last ? 2'd0 : wpart_reg[push_lun] + 2'd1;
      if (wseq_up && !(wseq_down && (final_lun == push_lun))) wseq_reg[push_lun] <= wseq_reg[push_lun] + 4'd1;
      if (wseq_down && !(wseq_up && (final_lun == push_lun))) wseq_reg[final_lun] <= wseq_reg[final_lun] - 4'd1;
      if (push && push_write && push_last) begin
        run_reg[push_lun] <= 1'b1;
        behind_reg[push_lun] <= (owed_before != 4'd0);
        owed_reg[push_lun] <= owed_before[2:0];
        ripe_reg[push_lun] <= 1'b0;
        count_reg[push_lun] <= 4'd0;
        confirm_wait_reg[push_lun] <= 1'b1;
        armed_reg[push_lun] <= 1'b0;
        lead_armed_reg[push_lun] <= 1'b0;
        lead_due_reg[push_lun] <= 1'b0;
        moved_armed_reg[push_lun] <= 1'b0;
        moved_due_reg[push_lun] <= 1'b0;
        moved_frozen_reg[push_lun] <= 1'b0;
      end
      if (push && push_read && (state_reg[push_lun] == ST_ON)) begin
        rd_busy_reg[push_lun] <= 1'b1;
        reads_reg[push_lun]   <= reads_reg[push_lun] + 1'b1;
      end
      if (push && push_suspend) begin
        state_reg[push_lun] <= ST_SENT;
        count_reg[push_lun] <= count_reg[push_lun] + 1'b1;
        reads_reg[push_lun] <= 4'd0;
      end
      if (push && push_resume) state_reg[push_lun] <= ST_RES_SENT;

      // The cache page flag is written one cycle after the push, because the
      // cache bit is the latest signal of stage 2. The same push clears
      // ripe_reg, which cannot be set again before that write lands, so no
      // SUSPEND sees the old flag.
      cache_load_reg <= push && push_write && push_last;
      if (cache_load_reg) cache_run_reg[cache_lun_reg] <= cache_value_reg;

      // final events
      //
      // When the page before a cache page ends, the cache page is in the
      // array with its cache register empty and keeps its minimum time. A
      // 10h page behind a cache page ends with the page before it, so that
      // event ends its minimum time too.
      // The members of a group end together, so the first event of a group
      // ends it and the others only count down.
      if (final_valid && final_write && (owed_reg[final_lun] != 3'd0))
        owed_reg[final_lun] <= owed_reg[final_lun] - 3'd1;
      if (final_valid && final_write) begin
        if (owed_reg[final_lun] == 3'd1) behind_reg[final_lun] <= 1'b0;
        else if (owed_reg[final_lun] == 3'd0) run_reg[final_lun] <= 1'b0;
        if (!behind_reg[final_lun] || !cache_run_reg[final_lun]) begin
          ripe_reg[final_lun] <= 1'b0;
          confirm_wait_reg[final_lun] <= 1'b0;
          armed_reg[final_lun] <= 1'b0;
        end
      end
      if (final_valid && !final_write) rd_busy_reg[final_lun] <= 1'b0;

      // answers
      //
      // A SUSPEND can reach the die after its write has ended, because seq
      // sees the end only at its next poll. The die then shows the SUSP bit
      // clear with SUSPENDED, and we take the write as ended, so that no
      // further SUSPEND goes out for it before its final event.
      if (answer_valid && !answer_resumed && (state_reg[answer_lun] == ST_SENT))
        state_reg[answer_lun] <= ST_ON;
      if (answer_valid && !answer_resumed && !answer_held) begin
        run_reg[answer_lun] <= 1'b0;
        ripe_reg[answer_lun] <= 1'b0;
        armed_reg[answer_lun] <= 1'b0;
        confirm_wait_reg[answer_lun] <= 1'b0;
      end
      if (answer_valid && answer_resumed && (state_reg[answer_lun] == ST_RES_SENT))
        state_reg[answer_lun] <= ST_NONE;
    end
  end

  always @(posedge clk) begin
    arm_lun_reg   <= confirm_lun;
    cache_lun_reg <= push_lun;
    cache_value_reg <= push_cache;
    arm_time_reg  <= time_reg;
    if (push && push_write && push_last) tag_reg[push_lun] <= push_tag;
    if (arm_valid_reg) deadline_reg[arm_lun_reg] <= arm_deadline;
    if (arm_valid_reg) lead_deadline_reg[arm_lun_reg] <= lead_deadline;
    if (push && push_suspend) moved_deadline_reg[push_lun] <= moved_deadline_reg[push_lun] - time_reg;
    if (moved_resume) moved_deadline_reg[answer_lun] <= moved_left + time_reg;
    if (arm_valid_reg) moved_deadline_reg[arm_lun_reg] <= lead_deadline;
  end

endmodule
