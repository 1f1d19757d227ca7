`include "mnf_defs.vh"

// Scheduler: per-LUN queues and the channel dispatch
//
// Commands wait in one linked list per LUN and class (read, write, other)
// held in mnf_sched_pipe, which handles one event per cycle. Here we pick
// the next dispatch: round-robin over the LUNs of each channel, reads first
// within a LUN, then round-robin over the channels, and we hold back LUNs
// covered by a mode-switch or target Set Features barrier until it has run.
// A read may follow a read still in seq as a cache read, and CACHE_END
// closes such a sequence before the LUN takes anything else.
module mnf_sched (
    input wire clk,
    input wire rst_n,

    input  wire                  tok_valid,
    output wire                  tok_ready,
    input  wire [`MNF_TOK_W-1:0] tok_data,

    output wire [           `MNF_NCH-1:0] lop_valid,
    input  wire [           `MNF_NCH-1:0] lop_ready,
    output wire [`MNF_NCH*`MNF_LOP_W-1:0] lop_data,

    input  wire [           `MNF_NCH-1:0] lev_valid,
    output wire [           `MNF_NCH-1:0] lev_ready,
    input  wire [`MNF_NCH*`MNF_LEV_W-1:0] lev_data,

    output wire                  stg_valid,
    input  wire                  stg_ready,
    output wire [`MNF_STG_W-1:0] stg_data,

    input  wire                  std_valid,
    output wire                  std_ready,
    input  wire [`MNF_STD_W-1:0] std_data,

    input  wire                  rcv_valid,
    output wire                  rcv_ready,
    input  wire [`MNF_RCV_W-1:0] rcv_data,
    output wire                  rcv_end_valid,
    output wire [`MNF_LUN_W-1:0] rcv_end_lun,
    output wire [`MNF_EVT_W-1:0] rcv_end_evt,

    // decode verdict of a relocation slot
    input wire mvd_valid,
    input wire mvd_slot,
    input wire mvd_fail,

    // a dropped move, for its completion
    output wire                  mvx_valid,
    output wire                  mvx_slot,
    output wire [`MNF_TAG_W-1:0] mvx_tag,
    output wire [           7:0] mvx_status,

    // REGEN_PARITY, handed to rr, which walks the stripe itself
    output wire                  rgn_valid,
    input  wire                  rgn_ready,
    output wire [`MNF_TAG_W-1:0] rgn_tag,
    output wire [`MNF_LUN_W-1:0] rgn_lun,
    output wire [`MNF_ROW_W-1:0] rgn_row,

    /* verilator lint_off UNUSEDSIGNAL */
    // cache program and the opcode fields are used elsewhere
    input wire [           31:0] cfg_ctrl,
    input wire [`MNF_SCFG_W-1:0] cfg_sched,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire [`MNF_NCH-1:0] ch_reset_req,
    output wire [`MNF_NCH-1:0] ch_reset_done,

    // completions of the commands dropped at a channel reset
    output wire                  prt_valid,
    input  wire                  prt_ready,
    output wire [`MNF_PRT_W-1:0] prt_data,

    // XOR member dropped at a channel reset, no ready
    output wire       xcn_valid,
    output wire [2:0] xcn_ctx
);

  localparam NCH = `MNF_NCH;
  localparam NLUN = `MNF_NLUN;
  localparam LUNS_CH = `MNF_NLUN_CH;
  localparam LUN_CH_W = `MNF_LUN_CH_W;
  localparam CH_W = `MNF_CH_W;
  localparam LUN_W = `MNF_LUN_W;
  localparam [1:0] CLS_READ = 2'd0;
  localparam [1:0] CLS_WRITE = 2'd1;
  localparam [1:0] CLS_OTHER = 2'd2;
  localparam [1:0] CTL_RECOVERY = 2'd2;
  localparam RCV_ENTRIES = 6;
  localparam MARK_W = `MNF_TAG_W + 2;

  genvar gc;
  genvar gl;
  integer                   i;

  // ---------------------------------------------------------------------
  // Configuration at the block edge
  //
  // The registers load in reset too, so they hold the inputs' value by the
  // first cycle out of reset. A write to SCHED_CTRL or SUSP_CFG takes effect
  // a cycle later, which no rule here depends on.

  /* verilator lint_off UNUSEDSIGNAL */
  reg     [`MNF_SCFG_W-1:0] cfg_sched_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                       cfg_susp_en_reg;

  always @(posedge clk) begin
    cfg_sched_reg   <= cfg_sched;
    cfg_susp_en_reg <= cfg_ctrl[`MNF_CTRL_SUSP_EN];
  end

  // ---------------------------------------------------------------------
  // Input slices

  wire                  tok_s_valid;
  wire                  tok_s_ready;
  wire [`MNF_TOK_W-1:0] tok_s_data;

  mnf_skid #(
      .WIDTH(`MNF_TOK_W)
  ) u_tok_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tok_valid),
      .s_ready(tok_ready),
      .s_data (tok_data),
      .m_valid(tok_s_valid),
      .m_ready(tok_s_ready),
      .m_data (tok_s_data)
  );

  wire                  std_s_valid;
  wire                  std_s_ready;
  wire [`MNF_STD_W-1:0] std_s_data;

  mnf_skid #(
      .WIDTH(`MNF_STD_W)
  ) u_std_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(std_valid),
      .s_ready(std_ready),
      .s_data (std_data),
      .m_valid(std_s_valid),
      .m_ready(std_s_ready),
      .m_data (std_s_data)
  );

  wire [           NCH-1:0] lev_s_valid;
  wire [           NCH-1:0] lev_s_ready;
  wire [NCH*`MNF_LEV_W-1:0] lev_s_data;

  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_lev
      mnf_skid #(
          .WIDTH(`MNF_LEV_W)
      ) u_lev_skid (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(lev_valid[gc]),
          .s_ready(lev_ready[gc]),
          .s_data (lev_data[gc*`MNF_LEV_W+:`MNF_LEV_W]),
          .m_valid(lev_s_valid[gc]),
          .m_ready(lev_s_ready[gc]),
          .m_data (lev_s_data[gc*`MNF_LEV_W+:`MNF_LEV_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Event pipeline

  wire disp_valid;
  wire [LUN_W-1:0] disp_lun;
  wire [1:0] disp_cls;
  wire disp_take;
  wire [NCH*3-1:0] lop_count;
  wire lop_push;
  wire [CH_W-1:0] lop_push_ch;
  wire [`MNF_LOP_W-1:0] lop_push_data;
  wire lop_copyback;
  // A copy-back program goes as a lone page, never as a cache page
  wire [`MNF_LOP_W-1:0] copyback_bit = {{(`MNF_LOP_W - 1) {1'b0}}, lop_copyback};
  wire [`MNF_LOP_W-1:0] lop_push_word = (lop_push_data & ~(copyback_bit << `MNF_LOP_CACHE)) |
                                        (copyback_bit << `MNF_LOP_COPYBACK);
  wire lop_write_last;
  wire [1:0] stg_count;
  wire stg_push;
  reg [`MNF_STG_W-1:0] stg_push_data;
  wire [NLUN*3-1:0] lun_ops;
  wire [NLUN-1:0] lun_grp;
  wire [NLUN*2-1:0] lun_grp_cls;
  wire [NLUN-1:0] lun_stg;
  wire [NLUN-1:0] lun_sel;
  wire [NLUN*3-1:0] lun_rdy;
  wire [NLUN*2-1:0] lun_ne;
  wire [NLUN-1:0] lun_wprog;
  wire [NLUN-1:0] lun_wmore;
  wire [NLUN-1:0] lun_bar;
  wire [NLUN-1:0] lun_barch;
  wire [NLUN-1:0] lun_claim;
  wire [NLUN-1:0] lun_slot;
  wire [NLUN-1:0] lun_form;
  wire [NLUN-1:0] lun_forming;
  wire [NLUN-1:0] lun_aged;
  wire [NLUN-1:0] lun_chain;
  wire [NLUN-1:0] lun_cache;
  wire [NLUN-1:0] lun_cprog;
  wire [NLUN-1:0] lun_wfollow;
  wire [NLUN-1:0] lun_rot;
  wire conf_valid;
  wire [LUN_W-1:0] conf_lun;
  wire [NLUN-1:0] lun_pair_wait;
  wire [NLUN-1:0] lun_form_wait;
  /* verilator lint_off UNUSEDSIGNAL */
  // group open at seq, read by the bound checker only
  wire [NLUN-1:0] lun_open;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NCH-1:0] ch_room;
  wire stg_room;
  wire [NCH-1:0] ch_quiet;
  wire init_busy;
  wire fin_valid;
  wire fin_write;
  wire [LUN_W-1:0] fin_lun;
  wire ans_valid;
  wire ans_resumed;
  wire ans_held;
  wire [LUN_W-1:0] ans_lun;
  wire disp_ctl;
  wire [`MNF_TAG_W-1:0] disp_tag;
  wire [NLUN-1:0] susp_busy;
  wire [`MNF_RCV_W-1:0] disp_rcv;
  wire [NLUN-1:0] write_running;
  wire [NLUN-1:0] no_program_group;
  wire [NLUN-1:0] lun_wmove;
  wire disp_drop;
  wire disp_rot;
  wire [`MNF_TAG_W-1:0] fin_tag;
  wire [`MNF_EVT_W-1:0] fin_evt;
  wire [LUN_W-1:0] rcv_query_lun;
  reg rcv_found;
  reg rcv_marked;
  reg rcv_preset;
  reg rcv_unheld;
  reg [`MNF_ROW_W-1:0] rcv_row;
  reg [MARK_W-1:0] rcv_overflow_mark;
  reg [MARK_W-1:0] rcv_write_mark;
  wire rcv_mark_valid;
  wire [MARK_W-1:0] rcv_mark_overflow;
  wire [MARK_W-1:0] rcv_mark_write;
  wire [NLUN-1:0] lun_rcv_held;
  wire [MARK_W-1:0] move_mark_overflow;
  wire [MARK_W-1:0] move_mark_write;
  reg [NLUN*2-1:0] move_release;
  wire [NLUN-1:0] lun_move_wait;
  wire pipe_tok_valid;
  wire pipe_tok_ready;
  wire [`MNF_STG_W-1:0] stg_pipe_data;
  wire disp_abort;
  wire [NLUN*3-1:0] lun_head_epoch;
  wire [NCH-1:0] ch_old_flight;
  wire [1:0] abort_flight;
  wire abort_push;
  wire [`MNF_TAG_W-1:0] abort_tag;
  wire [2:0] abort_parts;
  reg [NCH-1:0] epoch_reg;
  reg [NCH-1:0] reset_req_reg;
  reg [NCH-1:0] reset_seen_reg;
  wire [NCH-1:0] reset_start = reset_req_reg & ~reset_seen_reg;
  wire [NCH-1:0] pick_valid;
  wire [NCH*LUN_CH_W-1:0] pick_lun;
  wire [NCH*2-1:0] pick_cls;
  wire [NCH-1:0] pick_ctl;
  wire [NCH-1:0] ch_grant;
  wire pipe_rcv_end_valid;
  wire [LUN_W-1:0] pipe_rcv_end_lun;
  wire [`MNF_EVT_W-1:0] pipe_rcv_end_evt;

  mnf_sched_pipe u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .tok_valid        (pipe_tok_valid),
      .tok_ready        (pipe_tok_ready),
      .tok_data         (tok_s_data),
      .lev_valid        (lev_s_valid),
      .lev_ready        (lev_s_ready),
      .lev_data         (lev_s_data),
      .std_valid        (std_s_valid),
      .std_ready        (std_s_ready),
      .std_data         (std_s_data),
      .disp_valid       (disp_valid),
      .disp_lun         (disp_lun),
      .disp_cls         (disp_cls),
      .disp_ctl         (disp_ctl),
      .disp_tag         (disp_tag),
      .disp_rcv         (disp_rcv),
      .disp_drop        (disp_drop),
      .disp_abort       (disp_abort),
      .disp_rot         (disp_rot),
      .disp_take        (disp_take),
      .lop_count        (lop_count),
      .lop_push         (lop_push),
      .lop_push_ch      (lop_push_ch),
      .lop_push_data    (lop_push_data),
      .lop_write_last   (lop_write_last),
      .lop_copyback     (lop_copyback),
      .stg_count        (stg_count),
      .stg_push         (stg_push),
      .stg_push_data    (stg_pipe_data),
      .cfg_mplane       (cfg_sched_reg[`MNF_SCFG_MPLANE]),
      .cfg_cache_read   (cfg_sched_reg[`MNF_SCFG_CACHE_RD]),
      .cfg_cache_prog   (cfg_sched_reg[`MNF_SCFG_CACHE_PG]),
      .no_group         (susp_busy),
      .no_program_group (no_program_group),
      .cfg_aging        (cfg_sched_reg[`MNF_SCFG_AGING]),
      .lun_ops          (lun_ops),
      .lun_grp          (lun_grp),
      .lun_grp_cls      (lun_grp_cls),
      .lun_stg          (lun_stg),
      .lun_sel          (lun_sel),
      .lun_rdy          (lun_rdy),
      .lun_ne           (lun_ne),
      .lun_wprog        (lun_wprog),
      .lun_wmore        (lun_wmore),
      .lun_bar          (lun_bar),
      .lun_barch        (lun_barch),
      .lun_claim        (lun_claim),
      .lun_slot         (lun_slot),
      .lun_form         (lun_form),
      .lun_forming      (lun_forming),
      .lun_open         (lun_open),
      .lun_aged         (lun_aged),
      .lun_chain        (lun_chain),
      .lun_cache        (lun_cache),
      .lun_cprog        (lun_cprog),
      .lun_wfollow      (lun_wfollow),
      .lun_rot          (lun_rot),
      .lun_wmove        (lun_wmove),
      .lun_pair_wait    (lun_pair_wait),
      .lun_form_wait    (lun_form_wait),
      .ch_reset_req     (reset_req_reg),
      .ch_epoch         (epoch_reg),
      .ch_room          (ch_room),
      .stg_room         (stg_room),
      .ch_quiet         (ch_quiet),
      .init_busy        (init_busy),
      .lun_head_epoch   (lun_head_epoch),
      .ch_old_flight    (ch_old_flight),
      .abort_flight     (abort_flight),
      .abort_push       (abort_push),
      .abort_tag        (abort_tag),
      .abort_parts      (abort_parts),
      .xcn_valid        (xcn_valid),
      .xcn_ctx          (xcn_ctx),
      .fin_valid        (fin_valid),
      .fin_write        (fin_write),
      .fin_lun          (fin_lun),
      .fin_tag          (fin_tag),
      .fin_evt          (fin_evt),
      .ans_valid        (ans_valid),
      .ans_resumed      (ans_resumed),
      .ans_held         (ans_held),
      .ans_lun          (ans_lun),
      .conf_valid       (conf_valid),
      .conf_lun         (conf_lun),
      .rcv_end_valid    (pipe_rcv_end_valid),
      .rcv_end_lun      (pipe_rcv_end_lun),
      .rcv_end_evt      (pipe_rcv_end_evt),
      .rcv_query_lun    (rcv_query_lun),
      .rcv_found        (rcv_found),
      .rcv_marked       (rcv_marked),
      .rcv_preset       (rcv_preset),
      .rcv_unheld       (rcv_unheld),
      .rcv_row          (rcv_row),
      .rcv_overflow_mark(rcv_overflow_mark),
      .rcv_write_mark   (rcv_write_mark),
      .rcv_mark_valid   (rcv_mark_valid),
      .rcv_mark_overflow(rcv_mark_overflow),
      .rcv_mark_write   (rcv_mark_write),
      .lun_rcv_held     (lun_rcv_held),
      .move_mark_overflow(move_mark_overflow),
      .move_mark_write  (move_mark_write),
      .move_release     (move_release),
      .lun_move_wait    (lun_move_wait)
  );

  // ---------------------------------------------------------------------
  // Output queues

  wire [`MNF_LOP_W-1:0] lop_head[0:NCH-1];
  wire [`MNF_LOP_W-1:0] copyback_mask = {{(`MNF_LOP_W - 1) {1'b0}}, 1'b1} << `MNF_LOP_COPYBACK;
  wire [`MNF_LOP_W-1:0] last_mask = {{(`MNF_LOP_W - 1) {1'b0}}, 1'b1} << `MNF_LOP_LAST;

  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_lop
      /* verilator lint_off PINCONNECTEMPTY */
      mnf_fifo #(
          .WIDTH(`MNF_LOP_W),
          .DEPTH(4),
          .CNT_W(3)
      ) u_lop_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(lop_push && (lop_push_ch == gc)),
          .s_ready(),
          .s_data (lop_push_word),
          .m_valid(lop_valid[gc]),
          .m_ready(lop_ready[gc]),
          .m_data (lop_head[gc]),
          .count  (lop_count[gc*3+:3])
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // A channel reset ends every copy-back on the die, so the operations
      // queued here when it ran go out without COPYBACK (00h-30h and
      // 80h-10h). seq takes nothing while the reset runs.
      reg [2:0] strip_reg;

      always @(posedge clk) begin
        if (!rst_n) strip_reg <= 3'd0;
        else if (reset_req_reg[gc]) strip_reg <= lop_count[gc*3+:3];
        else if (lop_valid[gc] && lop_ready[gc] && (strip_reg != 3'd0)) strip_reg <= strip_reg - 3'd1;
      end

      // Queued reads and erases also go with LAST set. The reset drops the
      // next member of their group from its list, and seq would wait for it
      // with the LUN open for good. A head that seq has already seen and
      // refused keeps its word, because the stream must hold until taken.
      reg shown_reg;
      wire strip = (strip_reg != 3'd0);
      wire [3:0] head_op = lop_head[gc][`MNF_LOP_OP];
      wire alone = strip && !shown_reg && ((head_op == `MNF_LOPC_READ) || (head_op == `MNF_LOPC_ERASE));

      always @(posedge clk) begin
        if (!rst_n) shown_reg <= 1'b0;
        else if (lop_valid[gc] && lop_ready[gc]) shown_reg <= 1'b0;
        else if (lop_valid[gc] && !alone) shown_reg <= 1'b1;
      end

      assign lop_data[gc*`MNF_LOP_W+:`MNF_LOP_W] = (lop_head[gc] & ~(strip ? copyback_mask : {`MNF_LOP_W{1'b0}})) |
                                                  (alone ? last_mask : {`MNF_LOP_W{1'b0}});
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  // room is reserved in stage 0, so the queues are never pushed when full
  mnf_fifo #(
      .WIDTH(`MNF_STG_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_stg_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stg_push),
      .s_ready(),
      .s_data (stg_push_data),
      .m_valid(stg_valid),
      .m_ready(stg_ready),
      .m_data (stg_data),
      .count  (stg_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Barriers, one per channel

  reg  [     NCH-1:0] bar_act_reg;
  reg  [     NCH-1:0] bar_sent_reg;
  reg  [     NCH-1:0] bar_chscope_reg;
  reg  [LUN_CH_W-1:0] bar_lun_reg     [0:NCH-1];

  wire [    NLUN-1:0] lun_idle;
  wire [    NLUN-1:0] lun_free;
  wire [    NLUN-1:0] in_scope;
  wire [    NLUN-1:0] scope_busy;
  wire [     NCH-1:0] scope_idle;

  generate
    for (gl = 0; gl < NLUN; gl = gl + 1) begin : g_scope
      localparam CH = gl / LUNS_CH;
      localparam integer LOCAL_I = gl % LUNS_CH;
      localparam [LUN_CH_W-1:0] LOCAL = LOCAL_I[LUN_CH_W-1:0];
      assign lun_free[gl] = (lun_ops[gl*3+:3] == 3'd0) && !lun_grp[gl] && !lun_slot[gl] &&
                            !susp_busy[gl] && !lun_cache[gl];
      assign lun_idle[gl] = lun_free[gl] && !lun_stg[gl] && !lun_sel[gl];
      assign in_scope[gl] = bar_act_reg[CH] &&
                            (bar_chscope_reg[CH] || (bar_lun_reg[CH][LUN_CH_W-1:1] == LOCAL[LUN_CH_W-1:1]));
      assign scope_busy[gl] = in_scope[gl] && !lun_idle[gl];
    end
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_scope_ch
      assign scope_idle[gc] = !(|scope_busy[gc*LUNS_CH+:LUNS_CH]);
    end
  endgenerate

  reg [LUN_CH_W-1:0] bar_first[0:NCH-1];
  reg [     NCH-1:0] bar_any;

  always @* begin
    for (i = 0; i < NCH; i = i + 1) begin
      bar_any[i]   = |lun_bar[i*LUNS_CH+:LUNS_CH];
      bar_first[i] = {LUN_CH_W{1'b0}};
    end
    for (i = NLUN - 1; i >= 0; i = i - 1) begin
      if (lun_bar[i]) bar_first[i/LUNS_CH] = i[LUN_CH_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bar_act_reg <= {NCH{1'b0}};
      bar_sent_reg <= {NCH{1'b0}};
      bar_chscope_reg <= {NCH{1'b0}};
      for (i = 0; i < NCH; i = i + 1) bar_lun_reg[i] <= {LUN_CH_W{1'b0}};
    end else begin
      for (i = 0; i < NCH; i = i + 1) begin
        if (!bar_act_reg[i]) begin
          if (bar_any[i]) begin
            bar_act_reg[i] <= 1'b1;
            bar_sent_reg[i] <= 1'b0;
            bar_lun_reg[i] <= bar_first[i];
            bar_chscope_reg[i] <= lun_barch[{i[CH_W-1:0], bar_first[i]}];
          end
        end else if (!bar_sent_reg[i]) begin
          if (disp_take && !disp_ctl && (disp_lun == {i[CH_W-1:0], bar_lun_reg[i]}) &&
              (disp_cls == CLS_OTHER)) begin
            bar_sent_reg[i] <= 1'b1;
          end
        end else if (lun_idle[{i[CH_W-1:0], bar_lun_reg[i]}]) begin
          bar_act_reg[i] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Suspend and resume

  wire [NLUN-1:0] suspend_ok;
  wire [NLUN-1:0] resume_ok;
  wire [NLUN-1:0] susp_read_ok;
  wire [NLUN-1:0] lead_ok;
  wire [NLUN-1:0] lead_aged_ok;
  wire [NLUN*`MNF_TAG_W-1:0] run_tag;
  wire [NLUN-1:0] lun_read_ready;

  generate
    for (gl = 0; gl < NLUN; gl = gl + 1) begin : g_read_ready
      assign lun_read_ready[gl] = lun_rdy[gl*3];
    end
  endgenerate

  mnf_sched_susp u_susp (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (cfg_susp_en_reg),
      .min_time      (cfg_sched_reg[`MNF_SCFG_SUSP_MIN]),
      .max_count     (cfg_sched_reg[`MNF_SCFG_SUSP_MAX]),
      .max_reads     (cfg_sched_reg[`MNF_SCFG_SUSP_RDS]),
      .cache_lead    (cfg_sched_reg[`MNF_SCFG_LEAD]),
      .t_prog        (cfg_sched_reg[`MNF_SCFG_TPROG]),
      .push          (lop_push),
      .push_lun      ({lop_push_ch, lop_push_data[`MNF_LOP_TGT], lop_push_data[`MNF_LOP_LUNSEL]}),
      .push_op       (lop_push_data[`MNF_LOP_OP]),
      .push_last     (lop_write_last),
      .push_tag      (lop_push_data[`MNF_LOP_TAG]),
      .push_cache    (lop_push_data[`MNF_LOP_CACHE] && !lop_copyback),
      .confirm_valid (conf_valid),
      .confirm_lun   (conf_lun),
      .final_valid   (fin_valid),
      .final_lun     (fin_lun),
      .final_write   (fin_write),
      .answer_valid  (ans_valid),
      .answer_lun    (ans_lun),
      .answer_resumed(ans_resumed),
      .answer_held   (ans_held),
      .read_ready    (lun_read_ready),
      .no_stage      (~lun_slot),
      .barrier       (in_scope),
      .suspend_ok    (suspend_ok),
      .resume_ok     (resume_ok),
      .read_ok       (susp_read_ok),
      .busy          (susp_busy),
      .running       (write_running),
      .stage_ok      (lead_ok),
      .stage_aged_ok (lead_aged_ok),
      .run_tag       (run_tag)
  );

  // ---------------------------------------------------------------------
  // Recovery reads and move source reads. rr keeps at most four in flight
  // and the moves have two slots, so six entries never turn a read away for
  // long. An entry is marked with its LUN's write counts in the first event
  // of that LUN after it arrives, and goes only once marked and not held.
  // Only the first entry of a LUN is marked, held and picked, because the
  // pipe keeps one hold per LUN.
  //
  // A move source read brings the marks of its fetch. rr's reads of a LUN
  // go before its move source read, because the source read can wait for
  // writes that wait for a move verdict, and that verdict for rr. Only while
  // a copy-back holds the LUN does its source read come first.
  //
  // An rr read of a move in a slot is never held. Its source read went
  // with no earlier write of its page pending, and waiting for a later one
  // can close a loop through the move's own program.

  wire [NLUN-1:0] lun_move_read;
  wire [`MNF_RCV_W-1:0] move_read_word;
  wire [MARK_W-1:0] move_read_overflow;
  wire [MARK_W-1:0] move_read_write;
  reg [NLUN-1:0] lun_move_loaded;
  reg [RCV_ENTRIES-1:0] rcv_busy_reg;
  reg [RCV_ENTRIES-1:0] rcv_marked_reg;
  reg [RCV_ENTRIES-1:0] rcv_preset_reg;
  reg [RCV_ENTRIES-1:0] rcv_unheld_reg;
  wire rcv_move_tag;
  wire [RCV_ENTRIES*2-1:0] rcv_rank;
  reg [`MNF_RCV_W-1:0] rcv_entry_reg[0:RCV_ENTRIES-1];
  reg [MARK_W-1:0] rcv_overflow_reg[0:RCV_ENTRIES-1];
  reg [MARK_W-1:0] rcv_write_reg[0:RCV_ENTRIES-1];
  wire [RCV_ENTRIES-1:0] rcv_free = ~rcv_busy_reg;
  wire [RCV_ENTRIES-1:0] rcv_pick = rcv_free & ~(rcv_free - 1'b1);
  wire [RCV_ENTRIES-1:0] rcv_first;
  wire [RCV_ENTRIES-1:0] rcv_move;
  wire [RCV_ENTRIES-1:0] rcv_hit;
  wire [RCV_ENTRIES-1:0] rcv_query_hit;
  wire [NLUN-1:0] lun_rcv;
  wire [NLUN-1:0] lun_rcv_new;
  wire [NLUN-1:0] lun_rcv_move;
  wire rcv_take = disp_take && disp_ctl && (disp_cls == CTL_RECOVERY);
  reg [`MNF_RCV_W-1:0] rcv_out;

  // Move source reads enter from mnf_sched_move when rr offers nothing, one
  // LUN a cycle, chosen a cycle ahead. A copy-back move is decided when its
  // read is loaded, and the read of another move of that LUN is not loaded
  // until the copy-back program is taken, or it could go between the two and
  // overwrite the page register.
  //
  // One move read per LUN is in the table at a time. The entries are not in
  // fetch order, and the older move of a LUN should read first, because its
  // younger one gives back its count on the LUN only after it.
  wire [NLUN-1:0] move_hold;
  reg move_load_valid_reg;
  reg [LUN_W-1:0] move_load_lun_reg;
  reg move_load_any;
  reg [LUN_W-1:0] move_load_lun;
  wire [NLUN-1:0] move_load_ok = lun_move_read & ~move_hold & ~lun_move_loaded;
  wire move_load = move_load_valid_reg && move_load_ok[move_load_lun_reg] && !rcv_valid && (|rcv_free);

  always @* begin
    move_load_any = 1'b0;
    move_load_lun = {LUN_W{1'b0}};
    for (i = NLUN - 1; i >= 0; i = i - 1) begin
      if (move_load_ok[i]) begin
        move_load_any = 1'b1;
        move_load_lun = i[LUN_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) move_load_valid_reg <= 1'b0;
    else move_load_valid_reg <= move_load_any && !move_load;
    move_load_lun_reg <= move_load_lun;
  end

  assign rcv_ready = rst_n && (|rcv_free);

  generate
    for (gc = 0; gc < RCV_ENTRIES; gc = gc + 1) begin : g_rcv_move
      assign rcv_move[gc] = (rcv_entry_reg[gc][`MNF_RCV_LEVEL] == 4'd0);
      assign rcv_rank[gc*2+:2] = !rcv_move[gc] ? 2'd1 : move_hold[rcv_entry_reg[gc][`MNF_RCV_LUN]] ? 2'd2 : 2'd0;
    end
    for (gc = 0; gc < RCV_ENTRIES; gc = gc + 1) begin : g_rcv_hit
      wire [RCV_ENTRIES-1:0] ahead;
      for (gl = 0; gl < RCV_ENTRIES; gl = gl + 1) begin : g_ahead
        if (gl < gc) begin : g_lower
          assign ahead[gl] = rcv_busy_reg[gl] && (rcv_rank[gl*2+:2] >= rcv_rank[gc*2+:2]) &&
                             (rcv_entry_reg[gl][`MNF_RCV_LUN] == rcv_entry_reg[gc][`MNF_RCV_LUN]);
        end else if (gl > gc) begin : g_upper
          assign ahead[gl] = rcv_busy_reg[gl] && (rcv_rank[gl*2+:2] > rcv_rank[gc*2+:2]) &&
                             (rcv_entry_reg[gl][`MNF_RCV_LUN] == rcv_entry_reg[gc][`MNF_RCV_LUN]);
        end else begin : g_self
          assign ahead[gl] = 1'b0;
        end
      end
      assign rcv_first[gc] = rcv_busy_reg[gc] && !(|ahead);
      // The entry is matched against its own channel's pick and grant
      // rather than disp_lun, which comes only after the channel arbiter.
      wire [LUN_W-1:0] entry_lun = rcv_entry_reg[gc][`MNF_RCV_LUN];
      wire [CH_W-1:0] entry_ch = entry_lun[LUN_W-1-:CH_W];
      assign rcv_hit[gc] = rcv_first[gc] && rcv_marked_reg[gc] && !lun_rcv_held[entry_lun] &&
                           ch_grant[entry_ch] &&
                           (pick_lun[entry_ch*LUN_CH_W+:LUN_CH_W] == entry_lun[LUN_CH_W-1:0]);
      assign rcv_query_hit[gc] = rcv_first[gc] && (rcv_entry_reg[gc][`MNF_RCV_LUN] == rcv_query_lun);
    end
    for (gl = 0; gl < NLUN; gl = gl + 1) begin : g_rcv_lun
      wire [RCV_ENTRIES-1:0] match;
      wire [RCV_ENTRIES-1:0] fresh;
      wire [RCV_ENTRIES-1:0] move;
      for (gc = 0; gc < RCV_ENTRIES; gc = gc + 1) begin : g_match
        assign match[gc] = rcv_first[gc] && rcv_marked_reg[gc] && (rcv_entry_reg[gc][`MNF_RCV_LUN] == gl);
        assign fresh[gc] = rcv_first[gc] && !rcv_marked_reg[gc] && (rcv_entry_reg[gc][`MNF_RCV_LUN] == gl);
        assign move[gc] = match[gc] && rcv_move[gc];
      end
      assign lun_rcv[gl] = (|match) && !lun_rcv_held[gl];
      assign lun_rcv_new[gl] = |fresh;
      assign lun_rcv_move[gl] = |move;
    end
  endgenerate

  always @* begin
    lun_move_loaded = {NLUN{1'b0}};
    for (i = 0; i < RCV_ENTRIES; i = i + 1) begin
      if (rcv_busy_reg[i] && rcv_move[i]) lun_move_loaded[rcv_entry_reg[i][`MNF_RCV_LUN]] = 1'b1;
    end
  end

  always @* begin
    rcv_out = {`MNF_RCV_W{1'b0}};
    rcv_found = 1'b0;
    rcv_marked = 1'b0;
    rcv_preset = 1'b0;
    rcv_unheld = 1'b0;
    rcv_row = {`MNF_ROW_W{1'b0}};
    rcv_overflow_mark = {MARK_W{1'b0}};
    rcv_write_mark = {MARK_W{1'b0}};
    for (i = 0; i < RCV_ENTRIES; i = i + 1) begin
      if (rcv_hit[i]) rcv_out = rcv_out | rcv_entry_reg[i];
      if (rcv_query_hit[i]) begin
        rcv_found = 1'b1;
        rcv_marked = rcv_marked_reg[i];
        rcv_preset = rcv_preset_reg[i];
        rcv_unheld = rcv_unheld_reg[i];
        rcv_row = rcv_entry_reg[i][`MNF_RCV_ROW];
        rcv_overflow_mark = rcv_overflow_reg[i];
        rcv_write_mark = rcv_write_reg[i];
      end
    end
  end

  assign disp_rcv = rcv_out;

  // Entries of a channel in reset
  //
  // They leave the table one a cycle without going to seq. rr hears ABORTED
  // for a recovery read, as if seq had aborted it, and a move source read
  // ends its move the same way. A final event's rcv_end goes first, because
  // the port has no ready.
  wire [RCV_ENTRIES-1:0] rcv_reset;
  wire [RCV_ENTRIES*CH_W-1:0] rcv_ch;
  reg [NCH-1:0] rcv_left;
  reg [LUN_W-1:0] rcv_drop_lun;
  reg [`MNF_TAG_W-1:0] rcv_drop_tag;
  reg rcv_drop_move;

  generate
    for (gc = 0; gc < RCV_ENTRIES; gc = gc + 1) begin : g_rcv_reset
      /* verilator lint_off UNUSEDSIGNAL */
      // only the channel bits
      wire [LUN_W-1:0] lun = rcv_entry_reg[gc][`MNF_RCV_LUN];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rcv_ch[gc*CH_W+:CH_W] = lun[LUN_W-1-:CH_W];
      // An entry taken in the last requested cycle arrives after the done,
      // so the input must still be high for a drop.
      assign rcv_reset[gc] = rcv_busy_reg[gc] && reset_req_reg[rcv_ch[gc*CH_W+:CH_W]] &&
                             ch_reset_req[rcv_ch[gc*CH_W+:CH_W]];
    end
  endgenerate

  wire [RCV_ENTRIES-1:0] rcv_drop_pick = rcv_reset & ~(rcv_reset - 1'b1);
  wire rcv_drop = (|rcv_reset) && !pipe_rcv_end_valid;

  always @* begin
    rcv_drop_lun = {LUN_W{1'b0}};
    rcv_drop_tag = {`MNF_TAG_W{1'b0}};
    rcv_drop_move = 1'b0;
    rcv_left = {NCH{1'b0}};
    for (i = 0; i < RCV_ENTRIES; i = i + 1) begin
      if (rcv_drop_pick[i]) begin
        rcv_drop_lun = rcv_entry_reg[i][`MNF_RCV_LUN];
        rcv_drop_tag = rcv_entry_reg[i][`MNF_RCV_TAG];
        rcv_drop_move = rcv_move[i];
      end
      if (rcv_busy_reg[i]) rcv_left[rcv_ch[i*CH_W+:CH_W]] = 1'b1;
    end
  end

  assign rcv_end_valid = pipe_rcv_end_valid || (rcv_drop && !rcv_drop_move);
  assign rcv_end_lun = pipe_rcv_end_valid ? pipe_rcv_end_lun : rcv_drop_lun;
  assign rcv_end_evt = pipe_rcv_end_valid ? pipe_rcv_end_evt : `MNF_EVT_ABORTED;

  always @(posedge clk) begin
    if (!rst_n) begin
      rcv_busy_reg   <= {RCV_ENTRIES{1'b0}};
      rcv_marked_reg <= {RCV_ENTRIES{1'b0}};
    end else begin
      rcv_busy_reg <= (rcv_busy_reg | (((rcv_valid && rcv_ready) || move_load) ? rcv_pick : {RCV_ENTRIES{1'b0}})) &
                      ~(rcv_take ? rcv_hit : {RCV_ENTRIES{1'b0}}) & ~(rcv_drop ? rcv_drop_pick : {RCV_ENTRIES{1'b0}});
      for (i = 0; i < RCV_ENTRIES; i = i + 1) begin
        if (((rcv_valid && rcv_ready) || move_load) && rcv_pick[i]) rcv_marked_reg[i] <= 1'b0;
        if (rcv_mark_valid && rcv_query_hit[i]) rcv_marked_reg[i] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < RCV_ENTRIES; i = i + 1) begin
      if (rcv_valid && rcv_ready && rcv_pick[i]) begin
        rcv_entry_reg[i] <= rcv_data;
        rcv_preset_reg[i] <= 1'b0;
        rcv_unheld_reg[i] <= rcv_move_tag;
      end
      if (move_load && rcv_pick[i]) begin
        rcv_preset_reg[i] <= 1'b1;
        rcv_unheld_reg[i] <= 1'b0;
        rcv_entry_reg[i] <= move_read_word;
        rcv_overflow_reg[i] <= move_read_overflow;
        rcv_write_reg[i] <= move_read_write;
      end
      if (rcv_mark_valid && rcv_query_hit[i]) begin
        rcv_overflow_reg[i] <= rcv_mark_overflow;
        rcv_write_reg[i] <= rcv_mark_write;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Moves. A move token waits while the queue of moves without a slot is
  // full, because slots are granted in fetch order.

  wire tok_move = (tok_s_data[`MNF_TOK_OPCODE] == `MNF_OP_MOVE);
  wire move_push_ready;
  wire [NLUN-1:0] move_go;
  wire [NLUN-1:0] move_drop;
  wire move_write_take = disp_take && !disp_ctl && (disp_cls == CLS_WRITE) && lun_wmove[disp_lun];
  wire stage_slot;
  wire move_drop_valid;
  wire move_drop_slot;
  wire [`MNF_TAG_W-1:0] move_drop_tag;
  wire [7:0] move_drop_status;
  wire [NCH-1:0] move_left;
  wire [1:0] move_release_valid;
  wire [LUN_W-1:0] move_release_lun0;
  wire [LUN_W-1:0] move_release_lun1;

  // Moves whose source data is decided, counted per source LUN
  always @* begin
    move_release = {NLUN * 2{1'b0}};
    for (i = 0; i < NLUN; i = i + 1) begin
      move_release[i*2+:2] = {1'b0, move_release_valid[0] && (move_release_lun0 == i[LUN_W-1:0])} +
                             {1'b0, move_release_valid[1] && (move_release_lun1 == i[LUN_W-1:0])};
    end
  end

  wire tok_regen = (tok_s_data[`MNF_TOK_OPCODE] == `MNF_OP_REGEN_PAR);

  assign pipe_tok_valid = tok_s_valid && !tok_regen && (!tok_move || move_push_ready);
  assign tok_s_ready = tok_regen ? rgn_ready : pipe_tok_ready;
  assign rgn_valid = tok_s_valid && tok_regen;
  assign rgn_tag = tok_s_data[`MNF_TOK_TAG];
  assign rgn_lun = {tok_s_data[`MNF_TOK_CH], tok_s_data[`MNF_TOK_TGT], tok_s_data[`MNF_TOK_LUNSEL]};
  assign rgn_row = tok_s_data[`MNF_TOK_ROW];

  mnf_sched_move u_move (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(tok_s_valid && tok_s_ready && tok_move),
      .push_ready(move_push_ready),
      .push_tag(tok_s_data[`MNF_TOK_TAG]),
      .push_src_lun({
        tok_s_data[`MNF_TOK_CH], tok_s_data[`MNF_TOK_TGT], tok_s_data[`MNF_TOK_LUNSEL]
      }),
      .push_src_row(tok_s_data[`MNF_TOK_ROW]),
      .push_dst_lun({
        tok_s_data[`MNF_TOK_DCH], tok_s_data[`MNF_TOK_DTGT], tok_s_data[`MNF_TOK_DLUNSEL]
      }),
      .push_dst_row(tok_s_data[`MNF_TOK_DROW]),
      .push_overflow_mark(move_mark_overflow),
      .push_write_mark(move_mark_write),
      .lun_read(lun_move_read),
      .read_lun(move_load_lun_reg),
      .read_word(move_read_word),
      .read_overflow_mark(move_read_overflow),
      .read_write_mark(move_read_write),
      .read_take(move_load),
      .lookup_tag(rcv_data[`MNF_RCV_TAG]),
      .lookup_hit(rcv_move_tag),
      .release_valid(move_release_valid),
      .release_lun0(move_release_lun0),
      .release_lun1(move_release_lun1),
      .verdict_valid(mvd_valid),
      .verdict_slot(mvd_slot),
      .verdict_fail(mvd_fail),
      .final_valid(fin_valid),
      .final_tag(fin_tag),
      .final_lun(fin_lun),
      .final_evt(fin_evt),
      .lun_go(move_go),
      .lun_drop(move_drop),
      .write_take(move_write_take),
      .write_lun(disp_lun),
      .stage_tag(stg_pipe_data[`MNF_STG_TAG]),
      .stage_slot(stage_slot),
      .drop_valid(move_drop_valid),
      .drop_slot(move_drop_slot),
      .drop_tag(move_drop_tag),
      .drop_status(move_drop_status),
      .lun_wmove(lun_wmove),
      .lun_hold(move_hold),
      .lop_tag(lop_push_data[`MNF_LOP_TAG]),
      .lop_op(lop_push_data[`MNF_LOP_OP]),
      .lop_purpose(lop_push_data[`MNF_LOP_PURPOSE]),
      .lop_copyback(lop_copyback),
      .ch_reset_req(reset_req_reg),
      .ch_reset_start(reset_start),
      .read_abort(rcv_drop && rcv_drop_move),
      .read_abort_tag(rcv_drop_tag),
      .ch_move_left(move_left)
  );

  // The drop reaches rr two cycles on, when stage 2 takes the program out of
  // its list
  reg [1:0] mvx_valid_reg;
  reg [1:0] mvx_slot_reg;
  reg [`MNF_TAG_W-1:0] mvx_tag_reg[0:1];
  reg [7:0] mvx_status_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) mvx_valid_reg <= 2'b00;
    else mvx_valid_reg <= {mvx_valid_reg[0], move_drop_valid};
    mvx_slot_reg <= {mvx_slot_reg[0], move_drop_slot};
    mvx_tag_reg[0] <= move_drop_tag;
    mvx_tag_reg[1] <= mvx_tag_reg[0];
    mvx_status_reg[0] <= move_drop_status;
    mvx_status_reg[1] <= mvx_status_reg[0];
  end

  assign mvx_valid = mvx_valid_reg[1];
  assign mvx_slot = mvx_slot_reg[1];
  assign mvx_tag = mvx_tag_reg[1];
  assign mvx_status = mvx_status_reg[1];

  always @* begin
    stg_push_data = stg_pipe_data;
    stg_push_data[`MNF_STG_RSLOT] = (stg_pipe_data[`MNF_STG_SRC] == `MNF_SRC_RELOC) && stage_slot;
  end

  // Program groups and the other LUN of the target
  //
  // From its first plane to its last, a program group locks the other LUN of
  // its target out of the bus, and it needs every unit of the channel to
  // stage its next member. So the other LUN must not hold or later take units
  // while the group is open. We start a program group only when the other LUN
  // has nothing in seq but a running program or erase, and give the other LUN
  // nothing new until the group's last member has gone to seq. Picks of the
  // two LUNs of a target never overlap in the pipeline, so that the check in
  // stage 2 sees every operation of the other LUN.

  wire [NLUN-1:0] program_group;
  wire [NLUN-1:0] other_group;
  wire [NLUN-1:0] other_sel;
  wire [NLUN-1:0] other_wait;

  generate
    for (gl = 0; gl < NLUN; gl = gl + 1) begin : g_pair
      localparam OTHER = gl ^ 1;
      assign program_group[gl] = (lun_grp[gl] && (lun_grp_cls[gl*2+:2] == CLS_WRITE)) || lun_form[gl];
      assign other_group[gl] = program_group[OTHER];
      assign other_sel[gl] = lun_sel[OTHER];
      // A barrier over the target ends the wait, because the waiting
      // program cannot go until the barrier is over.
      assign other_wait[gl] = lun_pair_wait[OTHER] && !in_scope[OTHER];
      assign no_program_group[gl] = lun_slot[OTHER] || lun_stg[OTHER] || lun_sel[OTHER] ||
                                    lun_grp[OTHER] || lun_form[OTHER] || susp_busy[OTHER] ||
                                    ((lun_ops[OTHER*3+:3] != 3'd0) && !write_running[OTHER]);
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Commands dropped at a channel reset
  //
  // Each channel's epoch bit flips when its reset starts, and every command
  // carries the bit of its fetch. While the reset runs, a list head of the
  // older epoch is picked like a dispatch and leaves its list without an
  // operation, and its ABORTED part goes to q. Commands fetched during the
  // reset wait behind them.
  //
  // ch_reset_req is registered here, and sched takes it from reset_req_reg
  // everywhere but the two gates noted at ch_reset_done and the recovery
  // drops, because the input cannot reach the dispatch pick in one cycle.
  // sched then sees each request a cycle late at both ends, as if q had
  // raised and dropped it a cycle later. q allows this because it waits for
  // ch_reset_done and starts no new request while a done is still high.

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_req_reg <= {NCH{1'b0}};
      reset_seen_reg <= {NCH{1'b0}};
      epoch_reg <= {NCH{1'b0}};
    end else begin
      reset_req_reg <= ch_reset_req;
      reset_seen_reg <= reset_req_reg;
      epoch_reg <= epoch_reg ^ reset_start;
    end
  end

  wire [NLUN-1:0] old_read;
  wire [NLUN-1:0] old_write;
  wire [NLUN-1:0] old_other;
  wire [NCH-1:0] old_left;
  wire [2:0] abort_count;
  wire abort_room = ({1'b0, abort_count} + {2'b00, abort_flight}) < 4'd4;

  generate
    for (gl = 0; gl < NLUN; gl = gl + 1) begin : g_old
      localparam CH = gl / LUNS_CH;
      assign old_read[gl] = lun_ne[gl*2] && (lun_head_epoch[gl*3] != epoch_reg[CH]);
      assign old_write[gl] = lun_ne[gl*2+1] && (lun_head_epoch[gl*3+1] != epoch_reg[CH]);
      assign old_other[gl] = lun_rdy[gl*3+2] && (lun_head_epoch[gl*3+2] != epoch_reg[CH]);
    end
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_old_ch
      assign old_left[gc] = |(old_read[gc*LUNS_CH+:LUNS_CH] | old_write[gc*LUNS_CH+:LUNS_CH] |
                              old_other[gc*LUNS_CH+:LUNS_CH]) || ch_old_flight[gc] || rcv_left[gc] ||
                            move_left[gc];
    end
  endgenerate

  reg [`MNF_PRT_W-1:0] abort_part;

  always @* begin
    abort_part = {`MNF_PRT_W{1'b0}};
    abort_part[`MNF_PRT_TAG] = abort_tag;
    abort_part[`MNF_PRT_STATUS] = `MNF_ST_ABORTED;
    abort_part[`MNF_PRT_COUNT] = abort_parts;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // room is reserved in stage 0
  mnf_fifo #(
      .WIDTH(`MNF_PRT_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_abort_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(abort_push),
      .s_ready(),
      .s_data (abort_part),
      .m_valid(prt_valid),
      .m_ready(prt_ready),
      .m_data (prt_data),
      .count  (abort_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Dispatch pick

  wire [NLUN-1:0] elig_claim;
  wire [NLUN-1:0] elig_recovery;
  wire [NLUN-1:0] elig_read;
  wire [NLUN-1:0] elig_write;
  wire [NLUN-1:0] elig_other;
  wire [NLUN-1:0] elig_suspend;
  wire [NLUN-1:0] elig_resume;
  wire [NLUN-1:0] elig_close;
  wire [NLUN-1:0] elig_rot;

  generate
    for (gl = 0; gl < NLUN; gl = gl + 1) begin : g_elig
      localparam CH = gl / LUNS_CH;
      localparam integer LOCAL_I = gl % LUNS_CH;
      localparam [LUN_CH_W-1:0] LOCAL = LOCAL_I[LUN_CH_W-1:0];
      wire base = !lun_sel[gl] && !lun_stg[gl] && !reset_req_reg[CH] && ch_room[CH] && !init_busy &&
                  !other_group[gl] && !other_sel[gl];
      wire grp_read = lun_grp[gl] && (lun_grp_cls[gl*2+:2] == CLS_READ);
      wire grp_write = lun_grp[gl] && (lun_grp_cls[gl*2+:2] == CLS_WRITE);
      wire owner = bar_act_reg[CH] && (bar_lun_reg[CH] == LOCAL);
      // Group members go even if a later write now holds their block,
      // because the die is waiting for the rest of the group.
      // A LUN whose program waits for this one to be quiet takes no new
      // operation, but its open groups, suspended reads and resume go on.
      wire start = lun_free[gl] && !in_scope[gl] && !other_wait[gl];
      // seq takes a read member off its queue once the die has its 32h, but
      // reports every member only after the whole group's data is out, so
      // the members go without waiting for a final event.
      wire read_member = grp_read && lun_ne[gl*2];
      // A cache read stops when the write head has aged, so that the write
      // is not kept waiting behind a long chain.
      wire chain = cfg_sched_reg[`MNF_SCFG_CACHE_RD] && lun_chain[gl] && !lun_grp[gl] && !lun_slot[gl] &&
                   !susp_busy[gl] && !in_scope[gl] && !lun_aged[gl] && !other_wait[gl];
      wire [LUNS_CH-1:0] forming_ch = lun_forming[CH*LUNS_CH+:LUNS_CH];
      wire form_elsewhere = |(forming_ch & ~({{(LUNS_CH - 1) {1'b0}}, 1'b1} << LOCAL_I));
      // A copy-back move keeps its LUN from its source read to its program.
      // Its source read is decided as copy-back when it enters the recovery
      // entries, but the hold starts only once that read has left them. Until
      // then an open cache read, read group, suspend or barrier of the LUN
      // must be able to end, or it would keep the LUN from the source read
      // for good. The program then goes even under a barrier that this LUN
      // owns, because that barrier waits for the hold to end. A barrier of
      // another LUN runs first, as for any write.
      wire held = move_hold[gl] && !lun_move_loaded[gl];
      wire copyback_go = held && owner && lun_free[gl] && !other_wait[gl];
      wire drop = reset_req_reg[CH] && !lun_sel[gl] && !init_busy && abort_room;
      // A held read head rotates to the tail of its list whatever the LUN
      // is doing, and the pick takes that as a read
      assign elig_rot[gl] = base && !held && !grp_read && lun_rot[gl];
      assign elig_read[gl] = (drop && old_read[gl]) || elig_rot[gl] ||
                             (base && !held && (grp_read ? read_member :
                                                ((start || susp_read_ok[gl] || chain) && lun_rdy[gl*3])));
      assign elig_close[gl] = base && lun_cache[gl] && (lun_ops[gl*3+:3] <= 3'd1) &&
                              !(chain && lun_rdy[gl*3]);
      // The next cache page or group is staged while the page or group
      // before it is the LUN's only operation in seq, no read waits and the
      // running one is within CACHE_LEAD of its expected end, unless the
      // next one has aged. A read posted before the lead point therefore
      // finds the running page with empty cache registers, which can be
      // suspended. The last page or group of a chain waits for the one
      // before it to finish and then goes with 10h on an idle LUN. Behind a
      // 15h it could not be suspended, because seq reports the one before
      // it only when both have left the array. We take the next group to be
      // as large as the running one when we judge whether it is the last.
      // A held read does not count, but one that may still rotate might
      // uncover an issuable read behind it. An aged page takes the lead
      // point that suspensions do not move, and once it is due no new
      // suspension starts, so the reads fetched after it cannot keep it out.
      wire cache_chain = lun_cprog[gl] && !lun_grp[gl] && !lun_slot[gl] && !lun_cache[gl] && !in_scope[gl] &&
                         !other_wait[gl] && lun_wprog[gl] && lun_wmore[gl] && lun_wfollow[gl];
      wire cache_aged = cache_chain && lun_aged[gl] && lead_aged_ok[gl];
      wire cache_next = cache_chain && !susp_busy[gl] &&
                        (cache_aged || (lead_ok[gl] && !lun_rdy[gl*3] && !lun_rot[gl]));
      // a move program waits at the head until its slot is decoded
      // A write without a hazard entry claims one before it is dropped, and
      // a move waits for its source read to end, because rr may still be
      // filling its slot.
      assign elig_write[gl] = (drop && old_write[gl] && lun_rdy[gl*3+1] && (!lun_wmove[gl] || move_drop[gl])) ||
                              (base && !lun_move_wait[gl] && (!lun_wprog[gl] || stg_room) &&
                               (!lun_wmove[gl] || move_go[gl] || move_drop[gl]) &&
                               (grp_write ? lun_ne[gl*2+1] :
                                ((start || cache_next || copyback_go) && lun_rdy[gl*3+1] &&
                                 !(lun_pair_wait[gl] && no_program_group[gl]) &&
                                 !(lun_form_wait[gl] && form_elsewhere))));
      assign elig_other[gl] = (drop && old_other[gl]) ||
                              (base && !held && lun_free[gl] && lun_rdy[gl*3+2] && !other_wait[gl] &&
                               (lun_bar[gl] ? (owner && scope_idle[CH] && !bar_sent_reg[CH]) : !in_scope[gl]));
      assign elig_claim[gl] = (lun_claim[gl] || lun_rcv_new[gl]) && !lun_sel[gl] && !init_busy;
      assign elig_recovery[gl] = base && (!held || lun_rcv_move[gl]) && lun_rcv[gl] && start;
      assign elig_suspend[gl] = base && !held && suspend_ok[gl] && !other_wait[gl] && !cache_aged;
      assign elig_resume[gl] = base && resume_ok[gl];
    end
  endgenerate

  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_pick
      mnf_sched_pick #(
          .LUNS (LUNS_CH),
          .LUN_W(LUN_CH_W)
      ) u_pick (
          .clk(clk),
          .rst_n(rst_n),
          .claim(elig_claim[gc*LUNS_CH+:LUNS_CH]),
          .recovery(elig_recovery[gc*LUNS_CH+:LUNS_CH]),
          .read(elig_read[gc*LUNS_CH+:LUNS_CH]),
          .write(elig_write[gc*LUNS_CH+:LUNS_CH]),
          .other(elig_other[gc*LUNS_CH+:LUNS_CH]),
          .aged(lun_aged[gc*LUNS_CH+:LUNS_CH]),
          .suspend(elig_suspend[gc*LUNS_CH+:LUNS_CH]),
          .resume(elig_resume[gc*LUNS_CH+:LUNS_CH]),
          .close(elig_close[gc*LUNS_CH+:LUNS_CH]),
          .take(disp_take && ch_grant[gc]),
          .valid(pick_valid[gc]),
          .lun(pick_lun[gc*LUN_CH_W+:LUN_CH_W]),
          .cls(pick_cls[gc*2+:2]),
          .ctl(pick_ctl[gc])
      );
    end
  endgenerate

  mnf_rr_arb #(
      .N(NCH)
  ) u_ch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pick_valid),
      .advance(disp_take),
      .grant  (ch_grant)
  );

  reg [    CH_W-1:0] disp_ch;
  reg [LUN_CH_W-1:0] disp_local;
  reg [         1:0] disp_cls_sel;
  reg                disp_ctl_sel;

  // Per-channel lookups, in parallel with the channel arbiter
  wire [NCH*`MNF_TAG_W-1:0] pick_tag;
  wire [NCH-1:0] pick_drop;
  wire [NCH-1:0] pick_rot;

  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_pick_look
      localparam [CH_W-1:0] CH_ID = gc;
      wire [LUN_W-1:0] lun = {CH_ID, pick_lun[gc*LUN_CH_W+:LUN_CH_W]};
      assign pick_tag[gc*`MNF_TAG_W+:`MNF_TAG_W] = run_tag[lun*`MNF_TAG_W+:`MNF_TAG_W];
      assign pick_drop[gc] = lun_wmove[lun] && move_drop[lun];
      assign pick_rot[gc] = elig_rot[lun];
    end
  endgenerate

  // The grant is one-hot, so the selects are plain OR trees
  reg [`MNF_TAG_W-1:0] disp_tag_sel;
  reg disp_drop_sel;
  reg disp_rot_sel;

  always @* begin
    disp_ch = {CH_W{1'b0}};
    disp_local = {LUN_CH_W{1'b0}};
    disp_cls_sel = CLS_READ;
    disp_ctl_sel = 1'b0;
    disp_tag_sel = {`MNF_TAG_W{1'b0}};
    disp_drop_sel = 1'b0;
    disp_rot_sel = 1'b0;
    for (i = 0; i < NCH; i = i + 1) begin
      if (ch_grant[i]) begin
        disp_ch = disp_ch | i[CH_W-1:0];
        disp_local = disp_local | pick_lun[i*LUN_CH_W+:LUN_CH_W];
        disp_cls_sel = disp_cls_sel | pick_cls[i*2+:2];
        disp_ctl_sel = disp_ctl_sel | pick_ctl[i];
        disp_tag_sel = disp_tag_sel | pick_tag[i*`MNF_TAG_W+:`MNF_TAG_W];
        disp_drop_sel = disp_drop_sel | pick_drop[i];
        disp_rot_sel = disp_rot_sel | (pick_rot[i] && !pick_ctl[i] && (pick_cls[i*2+:2] == CLS_READ));
      end
    end
  end

  assign disp_valid = |pick_valid;
  assign disp_lun = {disp_ch, disp_local};
  assign disp_cls = disp_cls_sel;
  assign disp_ctl = disp_ctl_sel;
  assign disp_tag = disp_tag_sel;
  assign disp_drop = disp_drop_sel;
  assign disp_rot = disp_rot_sel;
  assign disp_abort = |(ch_grant & reset_req_reg);

  // ---------------------------------------------------------------------
  // Channel soft reset share: no dispatch while requested, done once no
  // staging or LUN operation of the channel is left inside sched and every
  // command fetched before the reset has been dropped and its part sent.

  wire parts_out = (abort_count == 3'd0) && (abort_flight == 2'd0);

  // The epoch flips at the end of the first cycle of the request, so the old
  // heads show only from the second. The input gates the done so that it
  // falls with the request, not a cycle after.
  assign ch_reset_done = ch_reset_req & reset_req_reg & reset_seen_reg & ch_quiet & ~old_left & {NCH{parts_out}};

endmodule
