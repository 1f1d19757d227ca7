// Channel sequencer
//
// mnf_seq runs the ONFI sequences of the channel's 16 LUNs, one context per
// LUN, and shares the bus between them through the phase arbiter. Operations
// from sched are queued per LUN, two deep. Read bytes are landed in order of
// issue, and events, parts and unit requests of the contexts are merged
// round-robin onto the channel's streams. The channel soft reset is run here
// as well: drain, abort, a Reset to every target in the channel's current
// mode, and from NV-DDR3 a timing-mode Set Features back to SDR.
`include "mnf_defs.vh"
`include "mnf_if_item.vh"
`include "mnf_seq_phase.vh"

module mnf_seq #(
    parameter CHANNEL = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // LUN operations and events
    input  wire                    lop_valid,
    output wire                    lop_ready,
    input  wire [  `MNF_LOP_W-1:0] lop_data,
    output wire                    lev_valid,
    input  wire                    lev_ready,
    output wire [  `MNF_LEV_W-1:0] lev_data,
    output wire                    cwl_valid,
    input  wire                    cwl_ready,
    output wire [  `MNF_CWL_W-1:0] cwl_data,
    output wire                    rcl_valid,
    input  wire                    rcl_ready,
    output wire [  `MNF_CWL_W-1:0] rcl_data,
    output wire                    prt_valid,
    input  wire                    prt_ready,
    output wire [  `MNF_PRT_W-1:0] prt_data,
    // buffer
    output wire                    ualloc_valid,
    input  wire                    ualloc_ready,
    input  wire [`MNF_BADDR_W-1:0] ualloc_addr,
    output wire                    udrop_valid,
    output wire [            55:0] udrop_addr,
    output wire                    nwr_valid,
    input  wire                    nwr_ready,
    output wire [`MNF_BADDR_W-1:0] nwr_addr,
    output wire [             2:0] nwr_beat,
    output wire [            31:0] nwr_data,
    output wire                    nwr_last,
    input  wire                    nwr_ack,
    output wire                    nrd_req_valid,
    input  wire                    nrd_req_ready,
    output wire [`MNF_BADDR_W-1:0] nrd_req_addr,
    output wire [             7:0] nrd_req_len,
    // bus engine
    output wire                    item_valid,
    input  wire                    item_ready,
    output wire [ `MNF_ITEM_W-1:0] item_data,
    input  wire                    done_valid,
    input  wire [             4:0] done_id,
    input  wire                    rd_valid,
    output wire                    rd_ready,
    input  wire [            31:0] rd_data,
    input  wire                    if_ddr,
    input  wire                    if_idle,
    input  wire [             7:0] phy_rb_n,
    // configuration
    input  wire [            31:0] cfg_ctrl,
    input  wire [  `MNF_TIM_W-1:0] cfg_tim_sdr,
    input  wire [  `MNF_TIM_W-1:0] cfg_tim_ddr,
    input  wire [ `MNF_LTIM_W-1:0] cfg_ltim,
    input  wire [             7:0] cfg_mode_faddr,
    input  wire [            31:0] cfg_mode_fdata,
    input  wire [ `MNF_SCFG_W-1:0] cfg_sched,
    input  wire [            31:0] cfg_dly_tap,
    output wire [            31:0] dly_tap,
    // channel reset and status
    input  wire                    ch_reset_req,
    output wire                    ch_reset_done,
    output wire [`MNF_NLUN_CH-1:0] lun_failed,
    output wire [            23:0] train_result
);

  localparam N = `MNF_NLUN_CH;
  localparam OP_W = 148;

  localparam [3:0] CR_IDLE = 4'd0;
  localparam [3:0] CR_DRAIN = 4'd1;
  localparam [3:0] CR_ABORT = 4'd2;
  localparam [3:0] CR_RESET = 4'd3;
  localparam [3:0] CR_WAIT = 4'd4;
  localparam [3:0] CR_SDR = 4'd5;
  localparam [3:0] CR_SDR_WAIT = 4'd6;
  localparam [3:0] CR_DONE = 4'd7;
  localparam [3:0] CR_RESTORE = 4'd8;
  localparam [3:0] CR_RESTORE_WAIT = 4'd9;

  reg  [              3:0] reset_state_reg;

  wire [   `MNF_TIM_W-1:0] tim = if_ddr ? cfg_tim_ddr : cfg_tim_sdr;

  // LUN timing copy
  // The LUN timings fan out from one q register to every context of all
  // eight channels, so each channel takes its own copy. The copy has no reset
  // because it reloads every cycle, also while q holds its timing registers
  // in reset, and the values are static while commands run.
  reg  [  `MNF_LTIM_W-1:0] ltim_reg;

  always @(posedge clk) ltim_reg <= cfg_ltim;

  // LUN queues
  wire [`MNF_LUN_CH_W-1:0] lop_lun = {lop_data[`MNF_LOP_TGT], lop_data[`MNF_LOP_LUNSEL]};
  wire [            N-1:0] queue_ready;
  wire [            N-1:0] op_valid;
  wire [            N-1:0] op_pop;
  wire [       N*OP_W-1:0] op_data;
  wire [            N-1:0] next_valid;
  wire [       N*OP_W-1:0] next_data;
  wire [            N-1:0] next_pop;
  wire                     accepting = (reset_state_reg == CR_IDLE) && !ch_reset_req;

  assign lop_ready = accepting && queue_ready[lop_lun];

  // A LUN left at a read offset gets its default back when no reset is
  // running, or in the reset's own restore step after the FFh
  wire                     restore_go = accepting || (reset_state_reg == CR_RESTORE);

  // Context signals
  wire [           N-1:0] ph_req;
  wire [           N-1:0] ph_pair;
  wire [           N-1:0] ph_lock;
  wire [ N*`MNF_PH_W-1:0] ph_params;
  wire [           N-1:0] ph_grant;
  wire [           N-1:0] die_taken;
  wire [           N-1:0] ua_req;
  wire [           N-1:0] ua_grant;
  wire [           N-1:0] drop_req;
  wire [        N*56-1:0] drop_units;
  wire [           N-1:0] drop_grant;
  wire [           N-1:0] lev_req;
  wire [N*`MNF_LEV_W-1:0] lev_words;
  wire [           N-1:0] lev_ack;
  wire [           N-1:0] prt_req;
  wire [N*`MNF_PRT_W-1:0] prt_words;
  wire [           N-1:0] prt_ack;
  wire [           N-1:0] fail_set;
  wire [           N-1:0] target_clear;
  wire [           N-1:0] ctx_busy;
  wire [           N-1:0] mode_open;
  wire [           N-1:0] internal_reset;
  wire [           N-1:0] internal_sdr;
  wire [           N-1:0] target_held;
  wire [           N-1:0] wide_wait;
  wire [           N-1:0] fresh_start;
  wire [           N-1:0] at_rest;
  wire [           N-1:0] param_early;
  wire [           N-1:0] wide_hold;
  wire [           N-1:0] wide_other;
  reg  [           N-1:0] first_in_reg;
  reg  [           N-1:0] failed_reg;
  wire [           N-1:0] train_wait;
  wire [           N-1:0] train_go;
  wire [           N-1:0] train_sweep;
  wire [         N*4-1:0] train_tap;
  wire [           N-1:0] train_step;
  wire [        N*64-1:0] train_sample;
  wire [            31:0] train_taps;
  wire [             7:0] train_found;
  wire                    phase_idle;
  wire                    land_idle;

  // Landing outputs
  wire                    stat_valid;
  wire                    data_valid;
  wire                    data_last;
  wire                    data_index;
  wire [             3:0] land_lun;
  wire [            31:0] land_word;

  // Ready/busy edges
  wire [             7:0] rb_sync;
  reg  [             7:0] rb_prev_reg;

  mnf_sync2 #(
      .WIDTH      (8),
      .RESET_VALUE(255)
  ) u_rb_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (phy_rb_n),
      .q    (rb_sync)
  );

  always @(posedge clk) begin
    if (!rst_n) rb_prev_reg <= 8'hff;
    else rb_prev_reg <= rb_sync;
  end

  wire [7:0] rb_rise = rb_sync & ~rb_prev_reg;
  wire       abort = (reset_state_reg == CR_ABORT);

  // Targets after a global reset
  // We lose every die operation in flight at a global reset, and the dies
  // may have been powered up with the block, so a target gets nothing but
  // Reset until its R/B_n has been seen high. The synchronizer reads ready
  // while it is in reset, so its first outputs are not used. A target whose
  // R/B_n stays low is let through after LTIM_TIMEOUT, and its operations
  // then end in TIMEOUT as on any hung die.
  reg  [1:0] rb_settle_reg;
  reg  [7:0] target_open_reg;
  reg  [31:0] open_wait_reg;
  reg        open_late_reg;
  wire       rb_settled = (rb_settle_reg == 2'd3);

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_settle_reg   <= 2'd0;
      target_open_reg <= 8'h00;
      open_wait_reg   <= 32'd0;
      open_late_reg   <= 1'b0;
    end else begin
      if (!rb_settled) rb_settle_reg <= rb_settle_reg + 2'd1;
      if (open_late_reg) target_open_reg <= 8'hff;
      else if (rb_settled) target_open_reg <= target_open_reg | rb_sync;

      if (target_open_reg != 8'hff) open_wait_reg <= open_wait_reg + 32'd1;
      open_late_reg <= (target_open_reg != 8'hff) && (open_wait_reg >= ltim_reg[`MNF_LTIM_TIMEOUT]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) first_in_reg <= {N{1'b0}};
    else first_in_reg <= fresh_start & (first_in_reg | ~wide_other);
  end

  genvar lun;
  generate
    for (lun = 0; lun < N; lun = lun + 1) begin : g_lun
      mnf_seq_opq #(
          .WIDTH(OP_W)
      ) u_op_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_valid   (lop_valid && accepting && (lop_lun == lun)),
          .s_ready   (queue_ready[lun]),
          .s_data    (lop_data[OP_W-1:0]),
          .head_valid(op_valid[lun]),
          .head_data (op_data[lun*OP_W+:OP_W]),
          .head_pop  (op_pop[lun]),
          .next_valid(next_valid[lun]),
          .next_data (next_data[lun*OP_W+:OP_W]),
          .next_pop  (next_pop[lun])
      );

      mnf_seq_lun #(
          .LUN(lun)
      ) u_ctx (
          .clk           (clk),
          .rst_n         (rst_n),
          .head_valid    (op_valid[lun]),
          .head_data     (op_data[lun*OP_W+:OP_W]),
          .head_pop      (op_pop[lun]),
          .next_valid    (next_valid[lun]),
          .next_data     (next_data[lun*OP_W+:OP_W]),
          .next_pop      (next_pop[lun]),
          .req           (ph_req[lun]),
          .req_pair      (ph_pair[lun]),
          .lock          (ph_lock[lun]),
          .params        (ph_params[lun*`MNF_PH_W+:`MNF_PH_W]),
          .grant         (ph_grant[lun]),
          .sibling_grant (die_taken[lun]),
          .sibling_wide  (wide_wait[lun^1]),
          .wide_wait     (wide_wait[lun]),
          .fresh_start   (fresh_start[lun]),
          .at_rest       (at_rest[lun]),
          .param_early   (param_early[lun]),
          .done_valid    (done_valid),
          .done_id       (done_id),
          .stat_valid    (stat_valid),
          .data_valid    (data_valid),
          .data_last     (data_last),
          .data_index    (data_index),
          .land_lun      (land_lun),
          .land_data     (land_word),
          .ua_req        (ua_req[lun]),
          .ua_grant      (ua_grant[lun]),
          .ua_addr       (ualloc_addr),
          .drop_req      (drop_req[lun]),
          .drop_units    (drop_units[lun*56+:56]),
          .drop_grant    (drop_grant[lun]),
          .rb_rise       (rb_rise[lun/2]),
          .lev_req       (lev_req[lun]),
          .lev_data      (lev_words[lun*`MNF_LEV_W+:`MNF_LEV_W]),
          .lev_ack       (lev_ack[lun]),
          .prt_req       (prt_req[lun]),
          .prt_data      (prt_words[lun*`MNF_PRT_W+:`MNF_PRT_W]),
          .prt_ack       (prt_ack[lun]),
          .train_wait    (train_wait[lun]),
          .train_go      (train_go[lun]),
          .train_sweep   (train_sweep[lun]),
          .train_tap     (train_tap[lun*4+:4]),
          .train_step    (train_step[lun]),
          .train_sample  (train_sample[lun*64+:64]),
          .train_taps    (train_taps),
          .train_found   (train_found),
          .failed        (failed_reg[lun]),
          .fail_set      (fail_set[lun]),
          .target_clear  (target_clear[lun]),
          .abort         (abort),
          .internal_reset(internal_reset[lun]),
          .internal_sdr  (internal_sdr[lun]),
          .restore_go    (restore_go),
          .busy          (ctx_busy[lun]),
          .mode_open     (mode_open[lun]),
          .tim           (tim),
          .ltim          (ltim_reg),
          .mode_faddr    (cfg_mode_faddr),
          .mode_fdata    (cfg_mode_fdata),
          .suspend_opcode(cfg_sched[`MNF_SCFG_SUSP_OP]),
          .resume_opcode (cfg_sched[`MNF_SCFG_RES_OP])
      );

      // Output selection on a two-LUN target
      // A 78h selects our LUN but leaves the die on the feature, parameter or
      // ID bytes that the other LUN opened after our read command, so the 00h
      // after our poll would return those bytes. Until our next read command
      // or change column, such a poll grant is passed to the context as a
      // grant of the other LUN, and its first output then goes out with
      // 06h-E0h.
      wire [3:0] own_type = ph_params[lun*`MNF_PH_W+:4];
      wire [3:0] sibling_type = ph_params[(lun^1)*`MNF_PH_W+:4];
      reg bytes_open_reg;

      always @(posedge clk) begin
        if (!rst_n) bytes_open_reg <= 1'b0;
        else if (ph_grant[lun^1] && (sibling_type == `MNF_PHT_GETF)) bytes_open_reg <= 1'b1;
        else if (ph_grant[lun] && ((own_type == `MNF_PHT_RDCMD) || (own_type == `MNF_PHT_CHGCOL)))
          bytes_open_reg <= 1'b0;
      end

      assign die_taken[lun] = ph_grant[lun^1] ||
                              (ph_grant[lun] && (own_type == `MNF_PHT_POLL) && bytes_open_reg);

      // Reset is the one command a busy target takes
      // The type, target and command fields are the low 15 bits
      wire [14:0] own_head = ph_params[lun*`MNF_PH_W+:15];
      wire reset_phase = (own_head[`MNF_PH_TYPE] == `MNF_PHT_CMD) &&
                         (own_head[`MNF_PH_CMD] == `MNF_ONFI_RESET);
      assign target_held[lun] = !target_open_reg[own_head[`MNF_PH_TGT]] && !reset_phase;

      // Target-wide commands wait for the other LUN
      // Read ID, Read Parameter Page, Get Features and Set Features are not
      // accepted while any LUN of the target is busy. A waiting one goes when
      // the other LUN is at rest or held at the first command of its next
      // operation, and that LUN stays held until it has gone. An operation
      // that was already waiting at its first command when the target-wide
      // one arrived goes first, so neither LUN can starve the other.
      wire sibling_quiet = at_rest[lun^1] || wide_wait[lun^1] ||
                           (fresh_start[lun^1] && !first_in_reg[lun^1]);
      assign wide_hold[lun] = (wide_wait[lun] && !sibling_quiet) ||
                              (fresh_start[lun] && wide_wait[lun^1] && !first_in_reg[lun]);
      assign wide_other[lun] = wide_wait[lun^1];

      assign internal_reset[lun] = (reset_state_reg == CR_RESET) && ((lun % 2) == 0);
      assign internal_sdr[lun] = (reset_state_reg == CR_SDR) && (lun == 0);
    end
  endgenerate

  // Read DQ training
  // A sweep starts only on a quiet channel and then owns the bus, because
  // every byte captured meanwhile sees the tap under test. Waiting sweeps go
  // one at a time, lowest LUN first.
  wire sweep_any = (train_sweep != {N{1'b0}});
  wire          quiet = ((ctx_busy & ~train_wait) == {N{1'b0}}) && !sweep_any && phase_idle &&
                        if_idle && land_idle && (reset_state_reg == CR_IDLE);
  wire [3:0] train_lun;
  wire [N-1:0] train_first = train_wait & ~(train_wait -{{(N - 1) {1'b0}}, 1'b1});
  wire [N-1:0] phase_allow = sweep_any ? train_sweep : {N{1'b1}};
  reg [3:0] sweep_tap;
  reg [63:0] sweep_sample;
  integer owner;
  always @* begin
    sweep_tap    = 4'd0;
    sweep_sample = 64'd0;
    for (owner = 0; owner < N; owner = owner + 1) begin
      if (train_sweep[owner]) sweep_tap = train_tap[owner*4+:4];
      if (train_step[owner]) sweep_sample = train_sample[owner*64+:64];
    end
  end

  assign train_go = quiet ? train_first : {N{1'b0}};

  mnf_seq_train u_train (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (train_go != {N{1'b0}}),
      .target     (train_lun[3:1]),
      .sweep      (sweep_any),
      .tap        (sweep_tap),
      .step       (train_step != {N{1'b0}}),
      .sample     (sweep_sample),
      .cfg_dly_tap(cfg_dly_tap),
      .dly_tap    (dly_tap),
      .taps       (train_taps),
      .found      (train_found),
      .result     (train_result)
  );

  // Phase arbiter and generator
  // A reset that meets a mode switch after its first Set Features lets it
  // finish, so every target ends in one mode before the Reset goes out.
  wire mode_running = (mode_open != {N{1'b0}});
  wire drain_mode = (reset_state_reg == CR_DRAIN) && mode_running;
  wire                 reset_hold = ((reset_state_reg == CR_DRAIN) && !mode_running) ||
                                    (reset_state_reg == CR_ABORT);
  wire land_valid;
  wire land_ready;
  wire [`MNF_LD_W-1:0] land_data;

  mnf_seq_phase #(
      .CHANNEL(CHANNEL)
  ) u_phase (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (ph_req & ~target_held & ~wide_hold & phase_allow &
                     (drain_mode ? mode_open : {N{1'b1}})),
      .req_pair     (ph_pair),
      .lock         (ph_lock),
      .params       (ph_params),
      .hold         (reset_hold),
      .grant        (ph_grant),
      .tim          (tim),
      .scramble     (cfg_ctrl[`MNF_CTRL_SCRAMBLE]),
      .item_valid   (item_valid),
      .item_ready   (item_ready),
      .item_data    (item_data),
      .done_valid   (done_valid),
      .land_valid   (land_valid),
      .land_ready   (land_ready),
      .land_data    (land_data),
      .nrd_req_valid(nrd_req_valid),
      .nrd_req_ready(nrd_req_ready),
      .nrd_req_addr (nrd_req_addr),
      .nrd_req_len  (nrd_req_len),
      .idle         (phase_idle)
  );

  // Landing
  mnf_seq_land #(
      .CHANNEL(CHANNEL)
  ) u_land (
      .clk       (clk),
      .rst_n     (rst_n),
      .land_valid(land_valid),
      .land_ready(land_ready),
      .land_data (land_data),
      .rd_valid  (rd_valid),
      .rd_ready  (rd_ready),
      .rd_data   (rd_data),
      .stat_valid(stat_valid),
      .data_valid(data_valid),
      .data_last (data_last),
      .data_index(data_index),
      .to_lun    (land_lun),
      .to_data   (land_word),
      .nwr_valid (nwr_valid),
      .nwr_ready (nwr_ready),
      .nwr_addr  (nwr_addr),
      .nwr_beat  (nwr_beat),
      .nwr_data  (nwr_data),
      .nwr_last  (nwr_last),
      .nwr_ack   (nwr_ack),
      .cwl_valid (cwl_valid),
      .cwl_ready (cwl_ready),
      .cwl_data  (cwl_data),
      .rcl_valid (rcl_valid),
      .rcl_ready (rcl_ready),
      .rcl_data  (rcl_data),
      .idle      (land_idle)
  );

  // Early units of parameter page reads
  // Only one parameter page read of the channel at a time may hold a unit
  // before its ECh. Each one waits for its other LUN to come to rest, which
  // for a cache read chain takes units, so several of them could otherwise
  // hold every unit of the channel.
  reg          early_valid_reg;
  reg  [  3:0] early_lun_reg;
  wire [N-1:0] early_pick;
  wire         early_held = early_valid_reg && param_early[early_lun_reg];
  wire         early_take = !early_held && (param_early != {N{1'b0}});
  wire [N-1:0] early_mask = early_held ? ({{(N - 1) {1'b0}}, 1'b1} << early_lun_reg) : {N{1'b0}};

  mnf_rr_arb #(
      .N(N)
  ) u_early_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (param_early),
      .advance(early_take),
      .grant  (early_pick)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      early_valid_reg <= 1'b0;
      early_lun_reg   <= 4'd0;
    end else if (early_take) begin
      early_valid_reg <= 1'b1;
      early_lun_reg   <= encode(early_pick);
    end else if (!early_held) begin
      early_valid_reg <= 1'b0;
    end
  end

  // Unit requests
  reg          ua_pending_reg;
  reg  [  3:0] ua_lun_reg;
  wire [N-1:0] ua_pick;
  wire [N-1:0] ua_open = ua_req & ~(param_early & ~early_mask);
  wire         ua_take = !ua_pending_reg && (ua_open != {N{1'b0}});
  wire         ua_fire = ua_pending_reg && ualloc_ready;

  mnf_rr_arb #(
      .N(N)
  ) u_ua_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ua_open),
      .advance(ua_take),
      .grant  (ua_pick)
  );

  function [3:0] encode;
    input [N-1:0] onehot;
    integer index;
    begin
      encode = 4'd0;
      for (index = 0; index < N; index = index + 1) begin
        if (onehot[index]) encode = index[3:0];
      end
    end
  endfunction

  assign train_lun = encode(train_first);

  always @(posedge clk) begin
    if (!rst_n) begin
      ua_pending_reg <= 1'b0;
      ua_lun_reg     <= 4'd0;
    end else if (ua_take) begin
      ua_pending_reg <= 1'b1;
      ua_lun_reg     <= encode(ua_pick);
    end else if (ua_fire) begin
      ua_pending_reg <= 1'b0;
    end
  end

  assign ualloc_valid = ua_pending_reg;
  assign ua_grant     = ua_fire ? ({{(N - 1) {1'b0}}, 1'b1} << ua_lun_reg) : {N{1'b0}};

  // Events
  reg                   lev_valid_reg;
  reg  [`MNF_LEV_W-1:0] lev_data_reg;
  wire [         N-1:0] lev_pick;
  wire                  lev_load = (!lev_valid_reg || lev_ready) && (lev_req != {N{1'b0}});

  mnf_rr_arb #(
      .N(N)
  ) u_lev_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (lev_req),
      .advance(lev_load),
      .grant  (lev_pick)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      lev_valid_reg <= 1'b0;
      lev_data_reg  <= {`MNF_LEV_W{1'b0}};
    end else if (lev_load) begin
      lev_valid_reg <= 1'b1;
      lev_data_reg  <= lev_words[encode(lev_pick)*`MNF_LEV_W+:`MNF_LEV_W];
    end else if (lev_ready) begin
      lev_valid_reg <= 1'b0;
    end
  end

  assign lev_ack   = lev_load ? lev_pick : {N{1'b0}};
  assign lev_valid = lev_valid_reg;
  assign lev_data  = lev_data_reg;

  // Completion parts
  reg                   prt_valid_reg;
  reg  [`MNF_PRT_W-1:0] prt_data_reg;
  wire [         N-1:0] prt_pick;
  wire                  prt_load = (!prt_valid_reg || prt_ready) && (prt_req != {N{1'b0}});

  mnf_rr_arb #(
      .N(N)
  ) u_prt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (prt_req),
      .advance(prt_load),
      .grant  (prt_pick)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      prt_valid_reg <= 1'b0;
      prt_data_reg  <= {`MNF_PRT_W{1'b0}};
    end else if (prt_load) begin
      prt_valid_reg <= 1'b1;
      prt_data_reg  <= prt_words[encode(prt_pick)*`MNF_PRT_W+:`MNF_PRT_W];
    end else if (prt_ready) begin
      prt_valid_reg <= 1'b0;
    end
  end

  assign prt_ack   = prt_load ? prt_pick : {N{1'b0}};
  assign prt_valid = prt_valid_reg;
  assign prt_data  = prt_data_reg;

  // Units of staged programs that were not sent
  reg          drop_valid_reg;
  reg  [ 55:0] drop_addr_reg;
  wire [N-1:0] drop_pick;
  wire         drop_take = drop_req != {N{1'b0}};

  mnf_rr_arb #(
      .N(N)
  ) u_drop_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drop_req),
      .advance(drop_take),
      .grant  (drop_pick)
  );

  always @(posedge clk) begin
    if (!rst_n) drop_valid_reg <= 1'b0;
    else drop_valid_reg <= drop_take;
    drop_addr_reg <= drop_units[encode(drop_pick)*56+:56];
  end

  assign drop_grant  = drop_take ? drop_pick : {N{1'b0}};
  assign udrop_valid = drop_valid_reg;
  assign udrop_addr  = drop_addr_reg;

  // Failed LUNs
  wire [N-1:0] clear_pair;

  genvar pair;
  generate
    for (pair = 0; pair < N; pair = pair + 2) begin : g_clear
      assign clear_pair[pair]   = target_clear[pair] || target_clear[pair+1];
      assign clear_pair[pair+1] = target_clear[pair] || target_clear[pair+1];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      failed_reg <= {N{1'b0}};
    end else if ((reset_state_reg == CR_WAIT) && (ctx_busy == {N{1'b0}})) begin
      failed_reg <= {N{1'b0}};
    end else begin
      failed_reg <= (failed_reg & ~clear_pair) | fail_set;
    end
  end

  // Channel soft reset
  // FFh keeps a die in NV-DDR3, so the Reset goes out in the channel's
  // current mode, and the way back to SDR is a timing-mode Set Features to
  // every target, run by LUN 0's context like a mode switch. FFh keeps the
  // read offset feature as well, so a LUN whose offset read was cut short
  // gets its default back in SDR before the reset is done.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_state_reg <= CR_IDLE;
    end else begin
      case (reset_state_reg)
        CR_IDLE: if (ch_reset_req) reset_state_reg <= CR_DRAIN;
        CR_DRAIN:
        if (phase_idle && if_idle && land_idle && !mode_running) reset_state_reg <= CR_ABORT;
        CR_ABORT: if (ctx_busy == {N{1'b0}}) reset_state_reg <= CR_RESET;
        CR_RESET: reset_state_reg <= CR_WAIT;
        CR_WAIT: if (ctx_busy == {N{1'b0}}) reset_state_reg <= if_ddr ? CR_SDR : CR_RESTORE;
        CR_SDR: reset_state_reg <= CR_SDR_WAIT;
        CR_SDR_WAIT:
        if ((ctx_busy == {N{1'b0}}) && phase_idle && if_idle) reset_state_reg <= CR_RESTORE;
        CR_RESTORE: reset_state_reg <= CR_RESTORE_WAIT;
        CR_RESTORE_WAIT: if (ctx_busy == {N{1'b0}}) reset_state_reg <= CR_DONE;
        default: if (!ch_reset_req) reset_state_reg <= CR_IDLE;
      endcase
    end
  end

  // The state leaves CR_DONE a cycle after the request drops
  assign ch_reset_done = (reset_state_reg == CR_DONE) && ch_reset_req;
  assign lun_failed    = failed_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the opcodes of cfg_sched and the scramble bit of CTRL are used here,
  // and training needs the target of the LUN, not the LUN
  wire unused_ok = ^{cfg_ctrl, lop_data[`MNF_LOP_W-1:OP_W], cfg_sched[71:0], cfg_sched[`MNF_SCFG_W-1:88],
                    train_lun[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
