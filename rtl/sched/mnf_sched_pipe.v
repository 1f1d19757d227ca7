`include "mnf_defs.vh"

// sched event pipeline and its tables
//
// Every cycle one event enters: a LUN event, a staging result, a flush of a
// staged program, a dispatch, a hazard-row claim or a new command token.
// Stage 0 picks it and reads the LUN's row from the LUN table, stage 1 takes
// the row and reads the tag's operation and link words, and stage 2 updates
// the lists and the hazard row, sends the LUN operation or staging job and
// writes the row back. Rows and links written by the stage ahead are
// forwarded from the write-back registers, so events on one LUN can follow
// each other cycle by cycle.
module mnf_sched_pipe (
    input wire clk,
    input wire rst_n,

    // command tokens
    input wire tok_valid,
    output wire tok_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // ring is not used here
    input wire [`MNF_TOK_W-1:0] tok_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // LUN events
    input  wire [           `MNF_NCH-1:0] lev_valid,
    output wire [           `MNF_NCH-1:0] lev_ready,
    input  wire [`MNF_NCH*`MNF_LEV_W-1:0] lev_data,

    // staging done
    input wire std_valid,
    output wire std_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // reserved bits
    input wire [`MNF_STD_W-1:0] std_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // dispatch choice
    input  wire                  disp_valid,
    input  wire [`MNF_LUN_W-1:0] disp_lun,
    input  wire [           1:0] disp_cls,
    input  wire                  disp_ctl,
    input  wire [`MNF_TAG_W-1:0] disp_tag,
    input  wire [`MNF_RCV_W-1:0] disp_rcv,
    input  wire                  disp_drop,
    input  wire                  disp_abort,
    input  wire                  disp_rot,
    output wire                  disp_take,

    // output queues
    input  wire [`MNF_NCH*3-1:0] lop_count,
    output reg                   lop_push,
    output reg  [ `MNF_CH_W-1:0] lop_push_ch,
    output reg  [`MNF_LOP_W-1:0] lop_push_data,
    output wire                  lop_write_last,
    input  wire                  lop_copyback,
    input  wire [           1:0] stg_count,
    output reg                   stg_push,
    output reg  [`MNF_STG_W-1:0] stg_push_data,

    // configuration
    input wire cfg_mplane,
    input wire cfg_cache_read,
    input wire cfg_cache_prog,
    input wire [`MNF_NCH-1:0] ch_reset_req,
    input wire [`MNF_NCH-1:0] ch_epoch,
    input wire [`MNF_NLUN-1:0] no_group,
    input wire [`MNF_NLUN-1:0] no_program_group,
    /* verilator lint_off UNUSEDSIGNAL */
    // aging counts in units of 256 cycles
    input wire [31:0] cfg_aging,
    /* verilator lint_on UNUSEDSIGNAL */

    // per-LUN state for the dispatch pick
    output wire [`MNF_NLUN*3-1:0] lun_ops,
    output wire [  `MNF_NLUN-1:0] lun_grp,
    output wire [`MNF_NLUN*2-1:0] lun_grp_cls,
    output wire [  `MNF_NLUN-1:0] lun_stg,
    output wire [  `MNF_NLUN-1:0] lun_sel,
    output wire [`MNF_NLUN*3-1:0] lun_rdy,
    output wire [`MNF_NLUN*2-1:0] lun_ne,
    output wire [  `MNF_NLUN-1:0] lun_wprog,
    output wire [  `MNF_NLUN-1:0] lun_wmore,
    output wire [  `MNF_NLUN-1:0] lun_bar,
    output wire [  `MNF_NLUN-1:0] lun_barch,
    output wire [  `MNF_NLUN-1:0] lun_claim,
    output wire [  `MNF_NLUN-1:0] lun_slot,
    output wire [  `MNF_NLUN-1:0] lun_form,
    output wire [  `MNF_NLUN-1:0] lun_forming,
    output wire [  `MNF_NLUN-1:0] lun_open,
    output wire [  `MNF_NLUN-1:0] lun_aged,
    output wire [  `MNF_NLUN-1:0] lun_chain,
    output wire [  `MNF_NLUN-1:0] lun_cache,
    output wire [  `MNF_NLUN-1:0] lun_cprog,
    output wire [  `MNF_NLUN-1:0] lun_wfollow,
    output wire [  `MNF_NLUN-1:0] lun_rot,
    output wire [  `MNF_NLUN-1:0] lun_wmove,
    output wire [  `MNF_NLUN-1:0] lun_pair_wait,
    output wire [  `MNF_NLUN-1:0] lun_form_wait,
    output wire [   `MNF_NCH-1:0] ch_room,
    output wire                   stg_room,
    output wire [   `MNF_NCH-1:0] ch_quiet,
    output wire                   init_busy,

    // commands dropped at a channel reset
    output wire [`MNF_NLUN*3-1:0] lun_head_epoch,
    output wire [   `MNF_NCH-1:0] ch_old_flight,
    output wire [            1:0] abort_flight,
    output wire                   abort_push,
    output wire [ `MNF_TAG_W-1:0] abort_tag,
    output wire [            2:0] abort_parts,
    // XOR member dropped, taken off its context's count
    output reg                    xcn_valid,
    output reg  [            2:0] xcn_ctx,

    // suspend bookkeeping
    output wire fin_valid,
    output wire fin_write,
    output wire [`MNF_LUN_W-1:0] fin_lun,
    output wire [`MNF_TAG_W-1:0] fin_tag,
    output wire [`MNF_EVT_W-1:0] fin_evt,
    output wire ans_valid,
    output wire ans_resumed,
    output wire ans_held,
    output wire [`MNF_LUN_W-1:0] ans_lun,
    output wire conf_valid,
    output wire [`MNF_LUN_W-1:0] conf_lun,
    output wire rcv_end_valid,
    output wire [`MNF_LUN_W-1:0] rcv_end_lun,
    output wire [`MNF_EVT_W-1:0] rcv_end_evt,

    // recovery read of the LUN in stage 2, its marks and hold
    output wire [`MNF_LUN_W-1:0] rcv_query_lun,
    input wire rcv_found,
    input wire rcv_marked,
    input wire rcv_preset,
    input wire rcv_unheld,
    input wire [`MNF_ROW_W-1:0] rcv_row,
    input wire [`MNF_TAG_W+1:0] rcv_overflow_mark,
    input wire [`MNF_TAG_W+1:0] rcv_write_mark,
    output wire rcv_mark_valid,
    output wire [`MNF_TAG_W+1:0] rcv_mark_overflow,
    output wire [`MNF_TAG_W+1:0] rcv_mark_write,
    output wire [`MNF_NLUN-1:0] lun_rcv_held,

    // move source reads: marks taken at fetch, and the wait of later writes
    output reg  [`MNF_TAG_W+1:0] move_mark_overflow,
    output reg  [`MNF_TAG_W+1:0] move_mark_write,
    input  wire [`MNF_NLUN*2-1:0] move_release,
    output wire [  `MNF_NLUN-1:0] lun_move_wait
);

  // Classes and events
  localparam [1:0] CLS_READ = 2'd0;
  localparam [1:0] CLS_WRITE = 2'd1;
  localparam [1:0] CLS_OTHER = 2'd2;
  localparam [1:0] CLS_CLAIM = 2'd3;
  localparam [1:0] CTL_RECOVERY = 2'd2;
  localparam [1:0] CTL_CLOSE = 2'd3;

  localparam [2:0] EV_NONE = 3'd0;
  localparam [2:0] EV_TOK = 3'd1;
  localparam [2:0] EV_LEV = 3'd2;
  localparam [2:0] EV_STD = 3'd3;
  localparam [2:0] EV_DISP = 3'd4;
  localparam [2:0] EV_CLAIM = 3'd5;
  localparam [2:0] EV_FLUSH = 3'd6;
  localparam [2:0] EV_CTL = 3'd7;

  localparam NLUN = `MNF_NLUN;
  localparam NCH = `MNF_NCH;
  localparam LUN_W = `MNF_LUN_W;
  localparam TAG_W = `MNF_TAG_W;
  localparam ROW_W = `MNF_ROW_W;
  localparam CW_W = `MNF_BADDR_W;
  localparam LOP_DEPTH = 4;
  localparam STG_DEPTH = 2;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;

  // Write counts and read marks wrap at four times the tag count, which
  // keeps their compares exact (see mnf_sched_look). Write fetch times are
  // in units of 256 cycles.
  localparam MARK_W = TAG_W + 2;
  localparam STAMP_W = 16;
  localparam MOVES_W = 12;
  // A chained group can be dispatched behind a group still in seq, so up to
  // eight writes of a LUN are in flight
  localparam FLIGHT_W = 4;
  localparam RCNT_W = TAG_W + 1;

  // Hazard row
  localparam HZ_ENTRIES = 8;
  localparam HZ_ENTRY_W = 48;
  localparam HZ_W = HZ_ENTRIES * HZ_ENTRY_W;
  localparam HZ_PLANE_LO = 8;
  localparam HZ_GROUP_LO = 10;
  localparam [1:0] HZ_OP_NONE = 2'd0;
  localparam [1:0] HZ_OP_ENTER = 2'd1;
  localparam [1:0] HZ_OP_LEAVE = 2'd2;

  // LUN table row
  localparam LS_RHEAD = 0;
  localparam LS_RTAIL = LS_RHEAD + TAG_W;
  localparam LS_WHEAD = LS_RTAIL + TAG_W;
  localparam LS_WTAIL = LS_WHEAD + TAG_W;
  localparam LS_OHEAD = LS_WTAIL + TAG_W;
  localparam LS_OTAIL = LS_OHEAD + TAG_W;
  localparam LS_RNE = LS_OTAIL + TAG_W;
  localparam LS_WNE = LS_RNE + 1;
  localparam LS_ONE = LS_WNE + 1;
  localparam LS_RROW = LS_ONE + 1;
  localparam LS_WROW = LS_RROW + ROW_W;
  localparam LS_WERASE = LS_WROW + ROW_W;
  localparam LS_WNOENT = LS_WERASE + 1;
  localparam LS_OBAR = LS_WNOENT + 1;
  localparam LS_OBARCH = LS_OBAR + 1;
  localparam LS_OVF_IN = LS_OBARCH + 1;
  localparam LS_OVF_OUT = LS_OVF_IN + MARK_W;
  localparam LS_RMARK = LS_OVF_OUT + MARK_W;
  localparam LS_RSEQ = LS_RMARK + MARK_W;
  localparam LS_WFETCH = LS_RSEQ + MARK_W;
  localparam LS_WDISP = LS_WFETCH + MARK_W;
  localparam LS_WBASE = LS_WDISP + MARK_W;
  localparam LS_WFLIGHT = LS_WBASE + MARK_W;
  localparam LS_GMASK = LS_WFLIGHT + FLIGHT_W;
  localparam LS_GCNT = LS_GMASK + 4;
  localparam LS_HZ = LS_GCNT + 2;
  localparam LS_WSTAMP = LS_HZ + HZ_W;
  localparam LS_WAGED = LS_WSTAMP + STAMP_W;
  localparam LS_WMOVE = LS_WAGED + 1;
  localparam LS_REPOCH = LS_WMOVE + 1;
  localparam LS_WEPOCH = LS_REPOCH + 1;
  localparam LS_OEPOCH = LS_WEPOCH + 1;
  localparam LS_RCNT = LS_OEPOCH + 1;
  localparam LS_RROT = LS_RCNT + RCNT_W;
  localparam LS_RTURN = LS_RROT + RCNT_W;
  localparam LS_WMOVES = LS_RTURN + 1;
  localparam LS_W = LS_WMOVES + MOVES_W;

  // Link word: next tag and the fields of the next command
  localparam LK_NEXT = 0;
  localparam LK_NROW = LK_NEXT + TAG_W;
  localparam LK_NERASE = LK_NROW + ROW_W;
  localparam LK_NNOENT = LK_NERASE + 1;
  localparam LK_NBAR = LK_NNOENT + 1;
  localparam LK_NBARCH = LK_NBAR + 1;
  localparam LK_NSTAMP = LK_NBARCH + 1;
  localparam LK_NMARK = LK_NSTAMP + STAMP_W;
  localparam LK_NMOVE = LK_NMARK + MARK_W;
  localparam LK_NEPOCH = LK_NMOVE + 1;
  localparam LK_NMOVES = LK_NEPOCH + 1;
  localparam LK_W = LK_NMOVES + MOVES_W;
  // read lists keep the write mark where write lists keep the fetch time
  localparam LK_NSEQ = LK_NSTAMP;

  // Operation word
  localparam OP_LOPC = 0;
  localparam OP_ROW = 4;
  localparam OP_CWMASK = 24;
  localparam OP_FADDR = 28;
  localparam OP_FDATA = 36;
  localparam OP_XEN = 68;
  localparam OP_NOCRC = 69;
  localparam OP_XCTX = 70;
  localparam OP_SRC = 73;
  localparam OP_CLS = 75;
  localparam OP_STAGE = 77;
  localparam OP_ERASE = 78;
  localparam OP_BAR = 79;
  localparam OP_BARCH = 80;
  localparam OP_NORCV = 81;
  localparam OP_EPOCH = 82;
  localparam OP_W = 83;

  genvar gc;
  integer i;

  // ---------------------------------------------------------------------
  // Per-LUN flops

  reg [3:0] ops_reg[0:NLUN-1];
  reg [1:0] grp_cls_reg[0:NLUN-1];
  reg [2:0] rdy_reg[0:NLUN-1];
  reg [1:0] ne_reg[0:NLUN-1];
  reg [NLUN-1:0] grp_reg;
  reg [NLUN-1:0] stg_reg;
  reg [NLUN-1:0] sel_reg;
  reg [NLUN-1:0] wprog_reg;
  reg [NLUN-1:0] wmore_reg;
  reg [NLUN-1:0] bar_reg;
  reg [NLUN-1:0] barch_reg;
  reg [NLUN-1:0] claim_reg;
  reg [NLUN-1:0] open_reg;
  reg [NLUN-1:0] aged_reg;
  reg [NLUN-1:0] chain_reg;
  reg [NLUN-1:0] cache_reg;
  reg [NLUN-1:0] wmove_reg;
  reg [NLUN-1:0] pair_wait_reg;
  reg [NLUN-1:0] form_wait_reg;
  reg [NLUN-1:0] rcv_held_reg;
  reg [NLUN-1:0] cprog_last_reg;
  reg [1:0] cprog_part_reg[0:NLUN-1];
  reg [2:0] cprog_size_reg[0:NLUN-1];
  reg [2:0] wqueued_reg[0:NLUN-1];
  reg [NLUN-1:0] rot_reg;
  reg [2:0] head_epoch_reg[0:NLUN-1];
  reg [MOVES_W-1:0] moves_fetched_reg[0:NLUN-1];
  reg [MOVES_W-1:0] moves_done_reg[0:NLUN-1];
  reg [MOVES_W-1:0] head_moves_reg[0:NLUN-1];

  generate
    for (gc = 0; gc < NLUN; gc = gc + 1) begin : g_lun_out
      // two chained groups make eight, which reads as seven outside
      assign lun_ops[gc*3+:3] = ops_reg[gc][3] ? 3'd7 : ops_reg[gc][2:0];
      assign lun_grp_cls[gc*2+:2] = grp_cls_reg[gc];
      assign lun_rdy[gc*3+:3] = rdy_reg[gc];
      assign lun_ne[gc*2+:2] = ne_reg[gc];
      assign lun_chain[gc] = chain_reg[gc] && (ops_reg[gc] == 4'd1);
      // The cache page or group is the LUN's only operation in seq, maybe
      // with some of its members already reported
      assign lun_cprog[gc] = cprog_last_reg[gc] && !open_reg[gc] && (ops_reg[gc] != 4'd0) &&
                             (ops_reg[gc] <= {1'b0, cprog_size_reg[gc]});
      // More writes are queued than the running page or group holds, so the
      // next one of that size is not the last of the chain
      assign lun_wfollow[gc] = wqueued_reg[gc] > cprog_size_reg[gc];
      assign lun_head_epoch[gc*3+:3] = head_epoch_reg[gc];
    end
  endgenerate

  assign lun_grp = grp_reg;
  assign lun_stg = stg_reg;
  assign lun_sel = sel_reg;
  assign lun_wprog = wprog_reg;
  assign lun_wmore = wmore_reg;
  assign lun_bar = bar_reg;
  assign lun_barch = barch_reg;
  assign lun_claim = claim_reg;
  assign lun_open = open_reg;
  assign lun_aged = aged_reg;
  assign lun_cache = cache_reg;
  assign lun_rot = rot_reg;
  assign lun_wmove = wmove_reg;
  assign lun_pair_wait = pair_wait_reg;
  assign lun_form_wait = form_wait_reg;
  assign lun_rcv_held = rcv_held_reg;

  // ---------------------------------------------------------------------
  // Stage registers

  reg                   s1_valid_reg;
  reg  [           2:0] s1_ev_reg;
  reg  [     LUN_W-1:0] s1_lun_reg;
  reg  [`MNF_RCV_W-1:0] s1_rcv_reg;
  reg  [     TAG_W-1:0] s1_tag_reg;
  reg  [           1:0] s1_cls_reg;
  reg  [`MNF_EVT_W-1:0] s1_evt_reg;
  reg                   s1_close_reg;
  reg                   s1_mk_lop_reg;
  reg                   s1_mk_stg_reg;
  reg  [      OP_W-1:0] s1_opf_reg;
  reg                   s1_std_err_reg;
  reg  [    SLOT_W-1:0] s1_std_slot_reg;
  reg                   s1_std_more_reg;
  reg                   s1_held_reg;
  reg  [    SLOT_W-1:0] s1_held_slot_reg;
  reg  [    4*CW_W-1:0] s1_std_cw_reg;
  reg                   s1_drop_reg;
  reg                   s1_abort_reg;
  reg                   s1_rot_reg;
  reg                   s1_mark_reg;

  reg                   s2_valid_reg;
  reg  [           2:0] s2_ev_reg;
  reg  [     LUN_W-1:0] s2_lun_reg;
  // tag and LUN of a recovery read already travel in s2_tag_reg and s2_lun_reg
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`MNF_RCV_W-1:0] s2_rcv_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     TAG_W-1:0] s2_tag_reg;
  reg  [           1:0] s2_cls_reg;
  reg  [`MNF_EVT_W-1:0] s2_evt_reg;
  reg                   s2_close_reg;
  reg                   s2_mk_lop_reg;
  reg                   s2_mk_stg_reg;
  reg  [      OP_W-1:0] s2_opf_reg;
  reg                   s2_std_err_reg;
  reg  [    SLOT_W-1:0] s2_std_slot_reg;
  reg                   s2_std_more_reg;
  reg                   s2_held_reg;
  reg  [    SLOT_W-1:0] s2_held_slot_reg;
  reg  [    4*CW_W-1:0] s2_std_cw_reg;
  reg                   s2_drop_reg;
  reg                   s2_abort_reg;
  reg                   s2_rot_reg;
  reg                   s2_mark_reg;
  reg  [      LS_W-1:0] s2_row_reg;

  reg                   wb_valid_reg;
  reg  [     LUN_W-1:0] wb_lun_reg;
  reg  [      LS_W-1:0] wb_row_reg;
  reg                   lw_valid_reg;
  reg  [     TAG_W-1:0] lw_addr_reg;
  reg  [      LK_W-1:0] lw_data_reg;

  reg                   init_reg;
  reg  [     LUN_W-1:0] init_addr_reg;
  reg                   turn_reg;

  // Write aging in units of 256 cycles
  reg  [          23:0] time_reg;
  wire [   STAMP_W-1:0] now = time_reg[23:8];
  wire [   STAMP_W-1:0] age_limit = (|cfg_aging[31:24]) ? 16'hffff : cfg_aging[23:8];

  assign init_busy = init_reg;

  // ---------------------------------------------------------------------
  // Tables

  wire [ LS_W-1:0] lst_rdata;
  reg              lst_re;
  reg  [LUN_W-1:0] lst_raddr;
  reg              lst_we;
  reg  [LUN_W-1:0] lst_waddr;
  reg  [ LS_W-1:0] lst_wdata;

  mnf_ram_1r1w #(
      .DEPTH (NLUN),
      .WIDTH (LS_W),
      .ADDR_W(LUN_W)
  ) u_lun_table (
      .clk  (clk),
      .re   (lst_re),
      .raddr(lst_raddr),
      .rdata(lst_rdata),
      .we   (lst_we),
      .waddr(lst_waddr),
      .wdata(lst_wdata)
  );

  wire [ OP_W-1:0] op_rdata;
  reg              op_re;
  reg  [TAG_W-1:0] op_raddr;
  reg              op_we;
  reg  [TAG_W-1:0] op_waddr;
  reg  [ OP_W-1:0] op_wdata;

  mnf_ram_1r1w #(
      .DEPTH (`MNF_NTAG),
      .WIDTH (OP_W),
      .ADDR_W(TAG_W)
  ) u_op_table (
      .clk  (clk),
      .re   (op_re),
      .raddr(op_raddr),
      .rdata(op_rdata),
      .we   (op_we),
      .waddr(op_waddr),
      .wdata(op_wdata)
  );

  wire [ LK_W-1:0] link_rdata;
  reg              link_re;
  reg  [TAG_W-1:0] link_raddr;
  reg              link_we;
  reg  [TAG_W-1:0] link_waddr;
  reg  [ LK_W-1:0] link_wdata;

  mnf_ram_1r1w #(
      .DEPTH (`MNF_NTAG),
      .WIDTH (LK_W),
      .ADDR_W(TAG_W)
  ) u_link_table (
      .clk  (clk),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(link_rdata),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

  // ---------------------------------------------------------------------
  // Operation word of a token

  // A move joins the lists of its destination LUN
  wire tok_move = (tok_data[`MNF_TOK_OPCODE] == `MNF_OP_MOVE);
  wire [LUN_W-1:0] tok_lun = tok_move ?
      {tok_data[`MNF_TOK_DCH], tok_data[`MNF_TOK_DTGT], tok_data[`MNF_TOK_DLUNSEL]} :
      {tok_data[`MNF_TOK_CH], tok_data[`MNF_TOK_TGT], tok_data[`MNF_TOK_LUNSEL]};
  wire tok_known;
  wire [1:0] map_cls;
  wire [3:0] map_lopc;
  wire map_stage;
  wire [1:0] map_src;
  wire map_xen;
  wire map_nocrc;
  wire map_norcv;
  wire map_full_page;
  wire map_erase;
  wire map_barrier;
  wire map_barrier_channel;
  reg [OP_W-1:0] tok_opf;

  mnf_sched_map u_map (
      .tok_data       (tok_data),
      .known          (tok_known),
      .cls            (map_cls),
      .lopc           (map_lopc),
      .stage          (map_stage),
      .src            (map_src),
      .xen            (map_xen),
      .nocrc          (map_nocrc),
      .norcv          (map_norcv),
      .full_page      (map_full_page),
      .erase          (map_erase),
      .barrier        (map_barrier),
      .barrier_channel(map_barrier_channel)
  );

  always @* begin
    tok_opf = {OP_W{1'b0}};
    tok_opf[OP_LOPC+:4] = map_lopc;
    tok_opf[OP_ROW+:ROW_W] = tok_move ? tok_data[`MNF_TOK_DROW] : tok_data[`MNF_TOK_ROW];
    tok_opf[OP_CWMASK+:4] = map_full_page ? 4'hf : tok_data[`MNF_TOK_CWMASK];
    tok_opf[OP_FADDR+:8] = tok_data[`MNF_TOK_FADDR];
    tok_opf[OP_FDATA+:32] = tok_data[`MNF_TOK_FDATA];
    tok_opf[OP_XEN] = map_xen;
    tok_opf[OP_NOCRC] = map_nocrc;
    tok_opf[OP_NORCV] = map_norcv;
    tok_opf[OP_XCTX+:3] = tok_data[`MNF_TOK_XCTX];
    tok_opf[OP_SRC+:2] = map_src;
    tok_opf[OP_CLS+:2] = map_cls;
    tok_opf[OP_STAGE] = map_stage;
    tok_opf[OP_ERASE] = map_erase;
    tok_opf[OP_BAR] = map_barrier;
    tok_opf[OP_BARCH] = map_barrier_channel;
    tok_opf[OP_EPOCH] = ch_epoch[tok_lun[LUN_W-1:4]];
  end

  // ---------------------------------------------------------------------
  // Stage 0: event choice

  wire [NCH-1:0] lev_grant;
  reg [`MNF_CH_W-1:0] lev_ch;
  /* verilator lint_off UNUSEDSIGNAL */
  // the status byte matters only with SUSPENDED, the reserved bits not at all
  reg [`MNF_LEV_W-1:0] lev_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire lev_any = |lev_valid;
  wire [`MNF_EVT_W-1:0] lev_evt = lev_word[`MNF_LEV_EVT];
  wire lev_final = (lev_evt == `MNF_EVT_DONE) || (lev_evt == `MNF_EVT_FAIL) ||
                   (lev_evt == `MNF_EVT_TIMEOUT) || (lev_evt == `MNF_EVT_ABORTED);

  always @* begin
    lev_ch   = {`MNF_CH_W{1'b0}};
    lev_word = lev_data[0+:`MNF_LEV_W];
    for (i = 0; i < NCH; i = i + 1) begin
      if (lev_grant[i]) begin
        lev_ch   = i[`MNF_CH_W-1:0];
        lev_word = lev_data[i*`MNF_LEV_W+:`MNF_LEV_W];
      end
    end
  end

  // Staging slots
  wire [ TAG_W-1:0] std_tag = std_data[`MNF_STD_TAG];
  wire              std_err = std_data[`MNF_STD_ERR];
  wire              std_hit;
  wire [SLOT_W-1:0] std_slot;
  wire [ LUN_W-1:0] std_lun;
  wire              std_more;
  wire              held_any;
  wire [SLOT_W-1:0] held_slot;
  wire              flush_any;
  wire [SLOT_W-1:0] flush_slot;
  wire [ LUN_W-1:0] flush_lun;
  wire [ TAG_W-1:0] flush_tag;
  wire              slot_free_any;
  wire [SLOT_W-1:0] rd_slot;
  wire              rd_open;
  wire [ TAG_W-1:0] rd_tag;
  wire [ ROW_W-1:0] rd_row;
  wire [4*CW_W-1:0] rd_cw;
  wire [   NCH-1:0] ch_slot;
  wire              slot_alloc;
  wire              form_other;
  wire [ ROW_W-1:0] slot_row;
  wire              slot_more;
  wire              slot_done;
  wire              slot_flushed;
  wire              slot_close;

  mnf_sched_slots #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (slot_alloc),
      .alloc_tag     (s2_tag_reg),
      .alloc_lun     (s2_lun_reg),
      .alloc_row     (slot_row),
      .alloc_more    (slot_more),
      .free_any      (slot_free_any),
      .std_tag       (std_tag),
      .std_hit       (std_hit),
      .std_slot      (std_slot),
      .std_lun       (std_lun),
      .std_more      (std_more),
      .held_any      (held_any),
      .held_slot     (held_slot),
      .flush_any     (flush_any),
      .flush_hold    (ch_reset_req),
      .flush_slot    (flush_slot),
      .flush_lun     (flush_lun),
      .flush_tag     (flush_tag),
      .done          (slot_done),
      .done_slot     (s2_std_slot_reg),
      .done_err      (s2_std_err_reg),
      .done_more     (s2_std_more_reg),
      .done_cw       (s2_std_cw_reg),
      .done_held     (s2_held_reg),
      .done_held_slot(s2_held_slot_reg),
      .flushed       (slot_flushed),
      .flushed_slot  (s2_std_slot_reg),
      .close         (slot_close),
      .close_lun     (s2_lun_reg),
      .rd_slot       (rd_slot),
      .rd_tag        (rd_tag),
      .rd_row        (rd_row),
      .rd_cw         (rd_cw),
      .rd_open       (rd_open),
      .query_lun     (s2_lun_reg),
      .form_other    (form_other),
      .lun_slot      (lun_slot),
      .ch_slot       (ch_slot),
      .lun_form      (lun_form),
      .lun_forming   (lun_forming)
  );

  // Room in the output queues for events already in flight
  reg [2:0] lop_flight[0:NCH-1];
  reg [NCH-1:0] room;
  reg [NCH-1:0] quiet;

  always @* begin
    for (i = 0; i < NCH; i = i + 1) begin
      lop_flight[i] = lop_count[i*3+:3] +
                      {2'b00, s1_valid_reg && s1_mk_lop_reg && (s1_lun_reg[LUN_W-1:4] == i[`MNF_CH_W-1:0])} +
                      {2'b00, s2_valid_reg && s2_mk_lop_reg && (s2_lun_reg[LUN_W-1:4] == i[`MNF_CH_W-1:0])};
      room[i] = lop_flight[i] < LOP_DEPTH;
      quiet[i] = !(s1_valid_reg && (s1_mk_lop_reg || s1_mk_stg_reg) && (s1_lun_reg[LUN_W-1:4] == i[`MNF_CH_W-1:0])) &&
                 !(s2_valid_reg && (s2_mk_lop_reg || s2_mk_stg_reg) && (s2_lun_reg[LUN_W-1:4] == i[`MNF_CH_W-1:0]));
    end
    quiet = quiet & ~ch_slot;
  end

  assign ch_room = room;
  assign ch_quiet = quiet;

  assign stg_room = (stg_count < STG_DEPTH) && slot_free_any &&
                    !(s1_valid_reg && s1_mk_stg_reg) && !(s2_valid_reg && s2_mk_stg_reg);

  // A returning job sends the held member of its group, or itself when it
  // is alone or last with nothing held.
  wire std_push = held_any || (!std_err && !std_more);
  wire std_go = std_valid && (!std_hit || !std_push || room[std_lun[LUN_W-1:4]]);
  // One flush in flight at a time, because its slot is freed in stage 2.
  wire flush_go = flush_any && room[flush_lun[LUN_W-1:4]] &&
                  !(s1_valid_reg && (s1_ev_reg == EV_FLUSH)) && !(s2_valid_reg && (s2_ev_reg == EV_FLUSH));

  reg [2:0] ev0;
  reg [LUN_W-1:0] lun0;
  reg [TAG_W-1:0] tag0;
  reg [1:0] cls0;
  reg mk_lop0;
  reg mk_stg0;
  reg drop0;
  reg abort0;
  reg rot0;
  reg take_lev;
  reg take_std;
  reg take_disp;
  reg take_tok;
  reg mark0;

  // Move marks
  //
  // A MOVE token is taken only after a mark event on its source LUN has
  // been through stage 2, which copies that LUN's overflow-in and
  // writes-fetched counts. The source read is then held like a read fetched
  // with the MOVE. Marks taken any later would count the writes fetched after
  // the move, and those wait for the move.
  wire [LUN_W-1:0] tok_src_lun = {tok_data[`MNF_TOK_CH], tok_data[`MNF_TOK_TGT], tok_data[`MNF_TOK_LUNSEL]};
  reg [1:0] mark_state_reg;
  wire mark_ready = (mark_state_reg == 2'd3);
  wire tok_go = tok_valid && (!tok_move || (mark_state_reg == 2'd0) || mark_ready);

  always @* begin
    ev0 = EV_NONE;
    lun0 = {LUN_W{1'b0}};
    tag0 = {TAG_W{1'b0}};
    cls0 = CLS_READ;
    mk_lop0 = 1'b0;
    mk_stg0 = 1'b0;
    drop0 = 1'b0;
    abort0 = 1'b0;
    rot0 = 1'b0;
    take_lev = 1'b0;
    take_std = 1'b0;
    take_disp = 1'b0;
    take_tok = 1'b0;
    mark0 = 1'b0;
    if (init_reg || !rst_n) begin
      ev0 = EV_NONE;
    end else if (lev_any) begin
      // non-final events need no table work
      take_lev = 1'b1;
      ev0 = lev_final ? EV_LEV : EV_NONE;
      lun0 = {lev_ch, lev_word[`MNF_LEV_LUN]};
      tag0 = lev_word[`MNF_LEV_TAG];
    end else if (std_go) begin
      take_std = 1'b1;
      ev0 = std_hit ? EV_STD : EV_NONE;
      lun0 = std_lun;
      tag0 = std_tag;
      mk_lop0 = std_hit && std_push;
    end else if (flush_go) begin
      ev0 = EV_FLUSH;
      lun0 = flush_lun;
      tag0 = flush_tag;
      mk_lop0 = 1'b1;
    end else if (disp_valid && (!tok_go || turn_reg)) begin
      take_disp = 1'b1;
      ev0 = disp_ctl ? EV_CTL : (disp_cls == CLS_CLAIM) ? EV_CLAIM : EV_DISP;
      lun0 = disp_lun;
      tag0 = (disp_ctl && (disp_cls == CTL_RECOVERY)) ? disp_rcv[`MNF_RCV_TAG] : disp_tag;
      cls0 = disp_cls;
      // A head dropped at a channel reset leaves its list like a dropped move.
      // A move itself is completed by rr, so it sends no part here.
      abort0 = !disp_ctl && (disp_cls != CLS_CLAIM) && disp_abort && !((disp_cls == CLS_WRITE) && disp_drop);
      drop0 = !disp_ctl && (disp_cls == CLS_WRITE) && (disp_drop || abort0);
      mk_stg0 = !disp_ctl && (disp_cls == CLS_WRITE) && wprog_reg[disp_lun] && !drop0;
      // a rotation only moves the read list
      rot0 = disp_rot;
      mk_lop0 = disp_ctl || ((disp_cls != CLS_CLAIM) && !mk_stg0 && !drop0 && !abort0 && !disp_rot);
    end else if (tok_go && tok_move && (mark_state_reg == 2'd0)) begin
      ev0 = EV_CLAIM;
      mark0 = 1'b1;
      lun0 = tok_src_lun;
      cls0 = CLS_CLAIM;
    end else if (tok_go) begin
      take_tok = 1'b1;
      ev0 = tok_known ? EV_TOK : EV_NONE;
      lun0 = tok_lun;
      tag0 = tok_data[`MNF_TOK_TAG];
      cls0 = tok_opf[OP_CLS+:2];
    end
  end

  assign lev_ready = take_lev ? lev_grant : {NCH{1'b0}};
  // The suspend table takes its LUN straight from the event word rather than
  // from lun0, whose mux also carries the dispatch LUN and would put the whole
  // pick in front of the table.
  wire [LUN_W-1:0] lev_lun = {lev_ch, lev_word[`MNF_LEV_LUN]};

  assign ans_valid = take_lev && ((lev_evt == `MNF_EVT_SUSPENDED) || (lev_evt == `MNF_EVT_RESUMED));
  assign ans_resumed = (lev_evt == `MNF_EVT_RESUMED);
  /* verilator lint_off UNUSEDSIGNAL */
  // only the SUSP bit is taken
  wire [7:0] lev_status = lev_word[`MNF_LEV_STATUS];
  /* verilator lint_on UNUSEDSIGNAL */
  assign ans_held = lev_status[`MNF_SR_SUSP];
  assign ans_lun = lev_lun;
  assign conf_valid = take_lev && (lev_evt == `MNF_EVT_BUSY);
  assign conf_lun = lev_lun;
  assign std_ready = take_std;
  assign disp_take = take_disp;
  assign tok_ready = take_tok;

  mnf_rr_arb #(
      .N(NCH)
  ) u_lev_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (lev_valid),
      .advance(take_lev),
      .grant  (lev_grant)
  );

  // ---------------------------------------------------------------------
  // Stage 1: table row, forwarded from the write-back

  wire [ LS_W-1:0] row1 = (wb_valid_reg && (wb_lun_reg == s1_lun_reg)) ? wb_row_reg : lst_rdata;
  reg  [TAG_W-1:0] head1;

  always @* begin
    case (s1_cls_reg)
      CLS_WRITE: head1 = row1[LS_WHEAD+:TAG_W];
      CLS_OTHER: head1 = row1[LS_OHEAD+:TAG_W];
      default:   head1 = row1[LS_RHEAD+:TAG_W];
    endcase
  end

  wire s1_disp = s1_valid_reg && (s1_ev_reg == EV_DISP);
  wire [TAG_W-1:0] tag1 = s1_disp ? head1 : s1_tag_reg;

  // ---------------------------------------------------------------------
  // Stage 2: list and hazard update

  wire [LS_W-1:0] cur = s2_row_reg;
  wire [LK_W-1:0] link2 = (lw_valid_reg && (lw_addr_reg == s2_tag_reg)) ? lw_data_reg : link_rdata;
  wire [OP_W-1:0] opd = op_rdata;
  wire [ROW_W-1:0] op_row = opd[OP_ROW+:ROW_W];

  wire cur_ne_read = cur[LS_RNE];
  wire cur_ne_write = cur[LS_WNE];
  wire cur_ne_other = cur[LS_ONE];
  wire [MARK_W-1:0] cur_ovf_in = cur[LS_OVF_IN+:MARK_W];
  wire [MARK_W-1:0] cur_ovf_out = cur[LS_OVF_OUT+:MARK_W];
  wire [MARK_W-1:0] cur_wfetch = cur[LS_WFETCH+:MARK_W];
  wire [MARK_W-1:0] cur_wdisp = cur[LS_WDISP+:MARK_W];
  wire [FLIGHT_W-1:0] cur_wflight = cur[LS_WFLIGHT+:FLIGHT_W];
  wire [TAG_W-1:0] cur_tail_read = cur[LS_RTAIL+:TAG_W];
  wire [TAG_W-1:0] cur_tail_write = cur[LS_WTAIL+:TAG_W];
  wire [TAG_W-1:0] cur_tail_other = cur[LS_OTAIL+:TAG_W];

  wire ev_tok = s2_valid_reg && (s2_ev_reg == EV_TOK);
  wire ev_lev = s2_valid_reg && (s2_ev_reg == EV_LEV);
  wire ev_std = s2_valid_reg && (s2_ev_reg == EV_STD);
  wire ev_disp = s2_valid_reg && (s2_ev_reg == EV_DISP) && !s2_rot_reg;
  wire ev_rot = s2_valid_reg && (s2_ev_reg == EV_DISP) && s2_rot_reg;
  wire ev_claim = s2_valid_reg && (s2_ev_reg == EV_CLAIM) && !s2_mark_reg;
  wire ev_mark = s2_valid_reg && (s2_ev_reg == EV_CLAIM) && s2_mark_reg;
  wire ev_ctl = s2_valid_reg && (s2_ev_reg == EV_CTL);
  // a recovery read is pushed like a control operation but has a final event,
  // and so has the CACHE_END that closes a cache read sequence
  wire ev_rcv = ev_ctl && (s2_cls_reg == CTL_RECOVERY);
  wire ev_close = ev_ctl && (s2_cls_reg == CTL_CLOSE);
  wire ev_ctl_only = ev_ctl && !ev_rcv && !ev_close;
  // the final event of a CACHE_END has no command behind its tag
  wire ev_lev_cmd = ev_lev && !s2_close_reg;

  // rr hears of the end of every recovery read, because one that ends
  // without DONE may have landed nothing. The source read of a move carries
  // the move's tag, whose operation word is the destination program, so its
  // final event must not count as a write.
  reg [NLUN-1:0] rcv_run_reg;
  reg [NLUN-1:0] move_run_reg;
  // Both bits of the stage 2 LUN are looked up in stage 1, with the update
  // of the event now in stage 2 forwarded, so no LUN mux sits in front of
  // fin_write and the write count.
  reg s2_rcv_run_reg;
  reg s2_move_run_reg;
  wire ev_move_read = ev_rcv && (s2_rcv_reg[`MNF_RCV_LEVEL] == 4'd0);
  wire lev_move_read = ev_lev_cmd && (s2_move_run_reg || s2_rcv_run_reg);
  wire ev_drop = ev_disp && s2_drop_reg;
  assign rcv_end_valid = ev_lev_cmd && s2_rcv_run_reg;
  assign rcv_end_lun = s2_lun_reg;
  assign rcv_end_evt = s2_evt_reg;

  assign fin_valid = ev_lev_cmd;
  assign fin_lun = s2_lun_reg;
  assign fin_write = (opd[OP_CLS+:2] == CLS_WRITE) && !lev_move_read;
  assign fin_tag = s2_tag_reg;
  assign fin_evt = s2_evt_reg;

  wire tok_write = ev_tok && (s2_cls_reg == CLS_WRITE);
  wire claim_go = ev_claim && cur_ne_write && cur[LS_WNOENT];
  wire write_leave = (ev_lev_cmd && opd[OP_CLS+:2] == CLS_WRITE && !lev_move_read) ||
                     (ev_std && s2_std_err_reg) || ev_drop;

  // Hazard row operation of this event
  reg [1:0] hz_op;
  reg hz_erase;
  reg [ROW_W-1:0] hz_row;
  wire [HZ_W-1:0] hz_new;
  wire hz_ok;

  always @* begin
    hz_op = HZ_OP_NONE;
    hz_erase = 1'b0;
    hz_row = s2_opf_reg[OP_ROW+:ROW_W];
    if (tok_write && (cur_ovf_in == cur_ovf_out)) begin
      hz_op = HZ_OP_ENTER;
      hz_erase = s2_opf_reg[OP_ERASE];
    end else if (claim_go) begin
      hz_op = HZ_OP_ENTER;
      hz_erase = cur[LS_WERASE];
      hz_row = cur[LS_WROW+:ROW_W];
    end else if (write_leave) begin
      hz_op = HZ_OP_LEAVE;
      hz_erase = opd[OP_ERASE];
      hz_row = op_row;
    end
  end

  mnf_sched_hz #(
      .ENTRIES(HZ_ENTRIES),
      .ENTRY_W(HZ_ENTRY_W),
      .ROW_W  (ROW_W)
  ) u_hz (
      .hz_in (cur[LS_HZ+:HZ_W]),
      .op    (hz_op),
      .erase (hz_erase),
      .row   (hz_row),
      .hz_out(hz_new),
      .ok    (hz_ok)
  );

  // A program that would open a group while the other LUN of its target is
  // busy is put back rather than sent alone. The LUN then waits with the
  // other LUN held off until that one is quiet, and the group starts.
  wire pair_defer;
  wire form_defer;
  wire ev_disp_go = ev_disp && !pair_defer && !form_defer;

  // Lists
  reg [LS_W-1:0] mid;
  reg tok_noent;
  reg pop_last;

  always @* begin
    mid = cur;
    mid[LS_HZ+:HZ_W] = hz_new;
    tok_noent = !hz_ok;
    pop_last = 1'b0;
    link_we = 1'b0;
    link_waddr = cur_tail_read;
    link_wdata = {LK_W{1'b0}};

    // new command at the tail of its list
    if (ev_tok) begin
      case (s2_cls_reg)
        CLS_READ: begin
          if (!cur_ne_read) begin
            mid[LS_RHEAD+:TAG_W]  = s2_tag_reg;
            mid[LS_RROW+:ROW_W]   = s2_opf_reg[OP_ROW+:ROW_W];
            mid[LS_RMARK+:MARK_W] = cur_ovf_in;
            mid[LS_RSEQ+:MARK_W]  = cur_wfetch;
            mid[LS_REPOCH]        = s2_opf_reg[OP_EPOCH];
          end else begin
            link_we = 1'b1;
            link_waddr = cur_tail_read;
            link_wdata[LK_NEXT+:TAG_W] = s2_tag_reg;
            link_wdata[LK_NROW+:ROW_W] = s2_opf_reg[OP_ROW+:ROW_W];
            link_wdata[LK_NMARK+:MARK_W] = cur_ovf_in;
            link_wdata[LK_NSEQ+:MARK_W] = cur_wfetch;
            link_wdata[LK_NEPOCH] = s2_opf_reg[OP_EPOCH];
          end
          mid[LS_RTAIL+:TAG_W] = s2_tag_reg;
          mid[LS_RNE] = 1'b1;
          mid[LS_RCNT+:RCNT_W] = cur[LS_RCNT+:RCNT_W] + 1'b1;
        end
        CLS_WRITE: begin
          mid[LS_WFETCH+:MARK_W] = cur_wfetch + 1'b1;
          if (tok_noent) mid[LS_OVF_IN+:MARK_W] = cur_ovf_in + 1'b1;
          if (!cur_ne_write) begin
            mid[LS_WHEAD+:TAG_W] = s2_tag_reg;
            mid[LS_WROW+:ROW_W] = s2_opf_reg[OP_ROW+:ROW_W];
            mid[LS_WERASE] = s2_opf_reg[OP_ERASE];
            mid[LS_WNOENT] = tok_noent;
            mid[LS_WSTAMP+:STAMP_W] = now;
            mid[LS_WAGED] = 1'b0;
            mid[LS_WMOVE] = (s2_opf_reg[OP_SRC+:2] == `MNF_SRC_RELOC);
            mid[LS_WEPOCH] = s2_opf_reg[OP_EPOCH];
            mid[LS_WMOVES+:MOVES_W] = moves_fetched_reg[s2_lun_reg];
          end else begin
            link_we = 1'b1;
            link_waddr = cur_tail_write;
            link_wdata[LK_NEXT+:TAG_W] = s2_tag_reg;
            link_wdata[LK_NROW+:ROW_W] = s2_opf_reg[OP_ROW+:ROW_W];
            link_wdata[LK_NERASE] = s2_opf_reg[OP_ERASE];
            link_wdata[LK_NNOENT] = tok_noent;
            link_wdata[LK_NSTAMP+:STAMP_W] = now;
            link_wdata[LK_NMOVE] = (s2_opf_reg[OP_SRC+:2] == `MNF_SRC_RELOC);
            link_wdata[LK_NEPOCH] = s2_opf_reg[OP_EPOCH];
            link_wdata[LK_NMOVES+:MOVES_W] = moves_fetched_reg[s2_lun_reg];
          end
          mid[LS_WTAIL+:TAG_W] = s2_tag_reg;
          mid[LS_WNE] = 1'b1;
        end
        default: begin
          if (!cur_ne_other) begin
            mid[LS_OHEAD+:TAG_W] = s2_tag_reg;
            mid[LS_OBAR] = s2_opf_reg[OP_BAR];
            mid[LS_OBARCH] = s2_opf_reg[OP_BARCH];
            mid[LS_OEPOCH] = s2_opf_reg[OP_EPOCH];
          end else begin
            link_we = 1'b1;
            link_waddr = cur_tail_other;
            link_wdata[LK_NEXT+:TAG_W] = s2_tag_reg;
            link_wdata[LK_NBAR] = s2_opf_reg[OP_BAR];
            link_wdata[LK_NBARCH] = s2_opf_reg[OP_BARCH];
            link_wdata[LK_NEPOCH] = s2_opf_reg[OP_EPOCH];
          end
          mid[LS_OTAIL+:TAG_W] = s2_tag_reg;
          mid[LS_ONE] = 1'b1;
        end
      endcase
    end

    // dispatched head leaves its list
    if (ev_disp_go) begin
      case (s2_cls_reg)
        CLS_READ: begin
          pop_last = (cur_tail_read == s2_tag_reg);
          mid[LS_RHEAD+:TAG_W] = link2[LK_NEXT+:TAG_W];
          mid[LS_RROW+:ROW_W] = link2[LK_NROW+:ROW_W];
          mid[LS_RMARK+:MARK_W] = link2[LK_NMARK+:MARK_W];
          mid[LS_RSEQ+:MARK_W] = link2[LK_NSEQ+:MARK_W];
          mid[LS_REPOCH] = link2[LK_NEPOCH];
          mid[LS_RCNT+:RCNT_W] = cur[LS_RCNT+:RCNT_W] - 1'b1;
          if (pop_last) begin
            mid[LS_RNE] = 1'b0;
            mid[LS_RTURN] = 1'b0;
          end
        end
        CLS_WRITE: begin
          pop_last = (cur_tail_write == s2_tag_reg);
          mid[LS_WDISP+:MARK_W] = cur_wdisp + 1'b1;
          mid[LS_WFLIGHT+:FLIGHT_W] = cur_wflight + 1'b1;
          if (cur_wflight == {FLIGHT_W{1'b0}}) mid[LS_WBASE+:MARK_W] = cur_wdisp;
          mid[LS_WHEAD+:TAG_W] = link2[LK_NEXT+:TAG_W];
          mid[LS_WROW+:ROW_W] = link2[LK_NROW+:ROW_W];
          mid[LS_WERASE] = link2[LK_NERASE];
          mid[LS_WNOENT] = link2[LK_NNOENT];
          mid[LS_WSTAMP+:STAMP_W] = link2[LK_NSTAMP+:STAMP_W];
          mid[LS_WAGED] = 1'b0;
          mid[LS_WMOVE] = link2[LK_NMOVE];
          mid[LS_WEPOCH] = link2[LK_NEPOCH];
          mid[LS_WMOVES+:MOVES_W] = link2[LK_NMOVES+:MOVES_W];
          if (pop_last) begin
            mid[LS_WNE] = 1'b0;
            mid[LS_WNOENT] = 1'b0;
            mid[LS_WMOVE] = 1'b0;
          end
        end
        default: begin
          pop_last = (cur_tail_other == s2_tag_reg);
          mid[LS_OHEAD+:TAG_W] = link2[LK_NEXT+:TAG_W];
          mid[LS_OBAR] = link2[LK_NBAR];
          mid[LS_OBARCH] = link2[LK_NBARCH];
          mid[LS_OEPOCH] = link2[LK_NEPOCH];
          if (pop_last) mid[LS_ONE] = 1'b0;
        end
      endcase
    end

    // Held read head to the tail
    //
    // The read behind it becomes the head, so an issuable read is not kept
    // behind one held by rule 6. The list is then out of fetch order until
    // it next empties, which the aged write rule below has to know.
    if (ev_rot) begin
      mid[LS_RHEAD+:TAG_W] = link2[LK_NEXT+:TAG_W];
      mid[LS_RROW+:ROW_W] = link2[LK_NROW+:ROW_W];
      mid[LS_RMARK+:MARK_W] = link2[LK_NMARK+:MARK_W];
      mid[LS_RSEQ+:MARK_W] = link2[LK_NSEQ+:MARK_W];
      mid[LS_REPOCH] = link2[LK_NEPOCH];
      mid[LS_RTAIL+:TAG_W] = s2_tag_reg;
      mid[LS_RTURN] = 1'b1;
      link_we = 1'b1;
      link_waddr = cur_tail_read;
      link_wdata[LK_NEXT+:TAG_W] = s2_tag_reg;
      link_wdata[LK_NROW+:ROW_W] = cur[LS_RROW+:ROW_W];
      link_wdata[LK_NMARK+:MARK_W] = cur[LS_RMARK+:MARK_W];
      link_wdata[LK_NSEQ+:MARK_W] = cur[LS_RSEQ+:MARK_W];
      link_wdata[LK_NEPOCH] = cur[LS_REPOCH];
    end
    mid[LS_RROT+:RCNT_W] = ev_rot ? cur[LS_RROT+:RCNT_W] + 1'b1 : {RCNT_W{1'b0}};

    // write left the die or was dropped
    // a dropped move is dispatched and finished in the same event
    if (write_leave) mid[LS_WFLIGHT+:FLIGHT_W] = ev_drop ? cur_wflight : cur_wflight - 1'b1;

    // write head without an entry takes one
    if (claim_go && hz_ok) begin
      mid[LS_WNOENT] = 1'b0;
      mid[LS_OVF_OUT+:MARK_W] = cur_ovf_out + 1'b1;
    end
  end

  // Hold and room on the updated row
  //
  // A read waits for the writes that overflowed the hazard row before it
  // was fetched, until each of them has claimed an entry. The hazard row
  // cannot tell which of its writes were fetched before the read, so its
  // hold only counts while such a write is still pending. The oldest
  // pending write is the first one in flight, or else the head of the write
  // list.
  wire look_held;
  wire look_room_unused;
  wire look_held_unused;
  wire look_room;
  wire claim_wait;
  wire earlier_write;
  wire head_before;
  wire mid_ne_read = mid[LS_RNE];
  wire mid_ne_write = mid[LS_WNE];
  wire mid_ne_other = mid[LS_ONE];
  wire [MARK_W-1:0] oldest_write = (mid[LS_WFLIGHT+:FLIGHT_W] != {FLIGHT_W{1'b0}}) ?
      mid[LS_WBASE+:MARK_W] : mid[LS_WDISP+:MARK_W];

  mnf_sched_look_ahead #(
      .ENTRIES(HZ_ENTRIES),
      .ENTRY_W(HZ_ENTRY_W),
      .ROW_W  (ROW_W),
      .MARK_W (MARK_W)
  ) u_look_read (
      .hz           (cur[LS_HZ+:HZ_W]),
      .op           (hz_op),
      .erase        (hz_erase),
      .op_row       (hz_row),
      .row          (mid[LS_RROW+:ROW_W]),
      .held         (look_held),
      .room         (look_room_unused),
      .overflow_out (cur_ovf_out),
      .overflow_step(claim_go && hz_ok),
      .overflow_mark(mid[LS_RMARK+:MARK_W]),
      .oldest_write (oldest_write),
      .head_write   (mid[LS_WDISP+:MARK_W]),
      .write_mark   (mid[LS_RSEQ+:MARK_W]),
      .claim_wait   (claim_wait),
      .earlier_write(earlier_write),
      .head_before  (head_before)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  mnf_sched_look_ahead #(
      .ENTRIES(HZ_ENTRIES),
      .ENTRY_W(HZ_ENTRY_W),
      .ROW_W  (ROW_W),
      .MARK_W (MARK_W)
  ) u_look_write (
      .hz           (cur[LS_HZ+:HZ_W]),
      .op           (hz_op),
      .erase        (hz_erase),
      .op_row       (hz_row),
      .row          (mid[LS_WROW+:ROW_W]),
      .held         (look_held_unused),
      .room         (look_room),
      .overflow_out ({MARK_W{1'b0}}),
      .overflow_step(1'b0),
      .overflow_mark({MARK_W{1'b0}}),
      .oldest_write ({MARK_W{1'b0}}),
      .head_write   ({MARK_W{1'b0}}),
      .write_mark   ({MARK_W{1'b0}}),
      .claim_wait   (),
      .earlier_write(),
      .head_before  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire read_held = (look_held && earlier_write) || claim_wait;

  // Hold of the next read, for a read group
  //
  // A read dispatch changes neither the hazard row nor the write counts, so
  // the read behind the head is looked up on the row as read and on its
  // link word, off the paths through the list and hazard updates.
  wire next_look_held;
  wire next_claim_wait;
  wire next_earlier_write;
  wire next_room_unused;
  wire next_head_unused;
  wire [MARK_W-1:0] cur_oldest_write = (cur_wflight != {FLIGHT_W{1'b0}}) ?
      cur[LS_WBASE+:MARK_W] : cur_wdisp;

  mnf_sched_look #(
      .ENTRIES(HZ_ENTRIES),
      .ENTRY_W(HZ_ENTRY_W),
      .ROW_W  (ROW_W),
      .MARK_W (MARK_W)
  ) u_look_next (
      .hz           (cur[LS_HZ+:HZ_W]),
      .row          (link2[LK_NROW+:ROW_W]),
      .held         (next_look_held),
      .room         (next_room_unused),
      .overflow_out (cur_ovf_out),
      .overflow_mark(link2[LK_NMARK+:MARK_W]),
      .oldest_write (cur_oldest_write),
      .head_write   (cur_wdisp),
      .write_mark   (link2[LK_NSEQ+:MARK_W]),
      .claim_wait   (next_claim_wait),
      .earlier_write(next_earlier_write),
      .head_before  (next_head_unused)
  );

  wire next_read_held = (next_look_held && next_earlier_write) || next_claim_wait;

  // A recovery read takes its marks in the first event of its LUN after it
  // arrives, a claim event that the pick asks for, and is then held like a
  // host read fetched at that point. A move source read brings the marks of
  // its fetch, which it also takes only in that event, so that its hold is
  // looked up before it can be picked.
  wire rcv_take_marks = s2_valid_reg && (s2_ev_reg != EV_NONE) && rcv_found && !rcv_marked;
  wire rcv_new_marks = rcv_take_marks && !rcv_preset;
  wire [MARK_W-1:0] rcv_overflow = rcv_new_marks ? mid[LS_OVF_IN+:MARK_W] : rcv_overflow_mark;
  wire [MARK_W-1:0] rcv_write = rcv_new_marks ? mid[LS_WFETCH+:MARK_W] : rcv_write_mark;
  wire rcv_look_held;
  wire rcv_claim_wait;
  wire rcv_earlier_write;
  wire rcv_room_unused;
  wire rcv_head_unused;

  // A recovery read from rr is not held while the oldest pending write is a
  // head that waits for a move. That move may need a relocation slot, the
  // slot may wait for a move verdict, and the verdict for an rr context that
  // this read keeps busy.
  wire [MOVES_W-1:0] s2_moves_open = moves_fetched_reg[s2_lun_reg] - moves_done_reg[s2_lun_reg];
  wire [MOVES_W-1:0] s2_moves_ahead = mid[LS_WMOVES+:MOVES_W] - moves_done_reg[s2_lun_reg];
  wire head_move_wait = mid_ne_write && (mid[LS_WFLIGHT+:FLIGHT_W] == {FLIGHT_W{1'b0}}) &&
                        (s2_moves_ahead != {MOVES_W{1'b0}}) && (s2_moves_ahead <= s2_moves_open);
  wire rcv_held = rcv_found && !rcv_unheld &&
                  ((rcv_look_held && rcv_earlier_write && (rcv_preset || !head_move_wait)) || rcv_claim_wait);

  mnf_sched_look_ahead #(
      .ENTRIES(HZ_ENTRIES),
      .ENTRY_W(HZ_ENTRY_W),
      .ROW_W  (ROW_W),
      .MARK_W (MARK_W)
  ) u_look_rcv (
      .hz           (cur[LS_HZ+:HZ_W]),
      .op           (hz_op),
      .erase        (hz_erase),
      .op_row       (hz_row),
      .row          (rcv_row),
      .held         (rcv_look_held),
      .room         (rcv_room_unused),
      .overflow_out (cur_ovf_out),
      .overflow_step(claim_go && hz_ok),
      .overflow_mark(rcv_overflow),
      .oldest_write (oldest_write),
      .head_write   (mid[LS_WDISP+:MARK_W]),
      .write_mark   (rcv_write),
      .claim_wait   (rcv_claim_wait),
      .earlier_write(rcv_earlier_write),
      .head_before  (rcv_head_unused)
  );

  assign rcv_query_lun = s2_lun_reg;
  assign rcv_mark_valid = rcv_take_marks;
  assign rcv_mark_overflow = rcv_overflow;
  assign rcv_mark_write = rcv_write;

  // Multi-plane group: the next head joins when it hits another plane of
  // the same page (or block, for erases) and can go at once.
  wire [ROW_W-1:0] next_row = link2[LK_NROW+:ROW_W];
  wire [1:0] head_plane = op_row[HZ_PLANE_LO+:2];
  wire [1:0] next_plane = next_row[HZ_PLANE_LO+:2];
  wire [3:0] mask_now = cur[LS_GMASK+:4] | (4'b0001 << head_plane);
  wire same_block_group = (op_row[ROW_W-1:HZ_GROUP_LO] == next_row[ROW_W-1:HZ_GROUP_LO]) &&
                          !mask_now[next_plane] && (cur[LS_GCNT+:2] != 2'd3);
  wire same_page = (op_row[HZ_PLANE_LO-1:0] == next_row[HZ_PLANE_LO-1:0]);
  wire program_fits = !link2[LK_NERASE] && !link2[LK_NNOENT] && same_page && !link2[LK_NMOVE] &&
                      (opd[OP_SRC+:2] != `MNF_SRC_RELOC);
  wire program_joins = program_fits && !form_other;

  // A program that would open a group while another LUN of the channel
  // forms one waits at its head instead of going alone, because a lone
  // plane costs a whole array time and a forming group lasts only a few
  // page transfers.
  assign form_defer = ev_disp && s2_mk_stg_reg && (s2_cls_reg == CLS_WRITE) && !opd[OP_ERASE] &&
                      cfg_mplane && !no_group[s2_lun_reg] && (cur_tail_write != s2_tag_reg) &&
                      same_block_group && program_fits && form_other && !grp_reg[s2_lun_reg];

  assign pair_defer = ev_disp && s2_mk_stg_reg && (s2_cls_reg == CLS_WRITE) && !opd[OP_ERASE] &&
                      cfg_mplane && !no_group[s2_lun_reg] && (cur_tail_write != s2_tag_reg) &&
                      same_block_group && program_joins && no_program_group[s2_lun_reg] &&
                      !grp_reg[s2_lun_reg] && ((ops_reg[s2_lun_reg] == 4'd0) || lun_cprog[s2_lun_reg]) &&
                      !pair_wait_reg[{s2_lun_reg[LUN_W-1:1], !s2_lun_reg[0]}];
  // A write fetched after a MOVE of this LUN never joins a group started by
  // a write fetched before it, because it must wait for the move.
  wire same_moves = (link2[LK_NMOVES+:MOVES_W] == cur[LS_WMOVES+:MOVES_W]);
  reg group_more;
  reg [LS_W-1:0] nxt;

  // A write head that has waited past the limit stays aged until it leaves.
  // It goes ahead of the reads fetched after it, but not of the older read
  // at the head of the read list, so that no write fetched after a read ever
  // passes it and the read's marks stay within reach of the counts.
  wire [STAMP_W-1:0] write_wait = now - mid[LS_WSTAMP+:STAMP_W];
  wire write_aged = mid_ne_write && (mid[LS_WAGED] || (write_wait >= age_limit));
  wire write_first = write_aged && (!mid_ne_read || (head_before && !mid[LS_RTURN]));

  // A held head may rotate while another read is queued, once per read of
  // the list between two other events of the LUN. A head that waits for a
  // hazard claim has only such reads behind it while the list is in order.
  wire [RCNT_W-1:0] mid_reads = mid[LS_RCNT+:RCNT_W];
  wire rot_next = mid_ne_read && read_held && (mid_reads > {{(RCNT_W - 1) {1'b0}}, 1'b1}) &&
                  (mid[LS_RROT+:RCNT_W] < mid_reads) && (!claim_wait || mid[LS_RTURN]);

  always @* begin
    group_more = 1'b0;
    if (ev_disp_go && !s2_abort_reg && cfg_mplane && !no_group[s2_lun_reg] && !pop_last && same_block_group) begin
      // A read group starts only on a LUN with nothing in seq, because a read
      // behind a running read goes as a cache read. Members of an open group
      // go while the first ones are still in seq.
      if (s2_cls_reg == CLS_READ)
        group_more = same_page && !next_read_held && (grp_reg[s2_lun_reg] || (ops_reg[s2_lun_reg] == 4'd0));
      else if (s2_cls_reg == CLS_WRITE && !same_moves)
        group_more = 1'b0;
      else if (s2_cls_reg == CLS_WRITE && opd[OP_ERASE])
        group_more = link2[LK_NERASE] && !link2[LK_NNOENT];
      // The next page of a cache chain may open a group, which seq loads
      // into the cache registers behind the running page or group.
      else if (s2_cls_reg == CLS_WRITE)
        group_more = program_joins && (grp_reg[s2_lun_reg] ||
                                       (!no_program_group[s2_lun_reg] &&
                                        ((ops_reg[s2_lun_reg] == 4'd0) || lun_cprog[s2_lun_reg])));
    end
    nxt = mid;
    nxt[LS_WAGED] = write_aged;
    if (ev_disp_go) begin
      nxt[LS_GMASK+:4] = group_more ? mask_now : 4'b0000;
      nxt[LS_GCNT+:2]  = group_more ? cur[LS_GCNT+:2] + 1'b1 : 2'd0;
    end
  end

  // Writes queued on the LUN, up to seven. The registered counts are taken
  // apart first, so the late dispatch decision only selects a step.
  wire [MARK_W-1:0] wqueued_cur = cur_wfetch - cur_wdisp;
  wire [3:0] wqueued_base = (wqueued_cur[MARK_W-1:4] != {(MARK_W - 4) {1'b0}}) ? 4'hf : wqueued_cur[3:0];
  wire wqueued_tok = ev_tok && (s2_cls_reg == CLS_WRITE);
  wire wqueued_pop = ev_disp_go && (s2_cls_reg == CLS_WRITE);
  wire [3:0] wqueued_up = (wqueued_base == 4'hf) ? 4'hf : wqueued_base + 4'd1;
  wire [3:0] wqueued_down = (wqueued_base == 4'h0 || wqueued_base == 4'hf) ? wqueued_base : wqueued_base - 4'd1;
  wire [3:0] wqueued_step = (wqueued_tok && !wqueued_pop) ? wqueued_up :
                            (wqueued_pop && !wqueued_tok) ? wqueued_down : wqueued_base;
  wire [2:0] wqueued_next = (wqueued_step[3] || (wqueued_step[2:0] == 3'd7)) ? 3'd7 : wqueued_step[2:0];

  // Staged programs: a held member goes when the next member's job is back,
  // with LAST only if that job failed. The last member goes alone, or on a
  // flush event after the member held before it. A held member flushed
  // after a channel reset goes with LAST clear when the next one is staged.
  wire ev_flush = s2_valid_reg && (s2_ev_reg == EV_FLUSH);
  wire std_send_held = ev_std && s2_held_reg;
  wire std_send_self = ev_std && !s2_held_reg && !s2_std_err_reg && !s2_std_more_reg;
  wire staged_push = std_send_held || std_send_self || ev_flush;
  wire staged_last = (ev_flush && !rd_open) || std_send_self || s2_std_err_reg;
  // A lone program goes as a cache page (15h) when the next write of its LUN
  // is a program and no read waits, so that page can follow at once. It goes
  // with 10h when that program is another plane of its page, which would
  // rather wait and go with the other planes as a group. A page staged
  // behind a cache page still in seq goes with 15h whatever waits behind it,
  // because with 10h it would end together with the page before it and
  // could not be suspended for a read that arrived while it was staged.
  wire [ROW_W-1:0] head_write_row = mid[LS_WROW+:ROW_W];
  wire cprog_partner = cfg_mplane && (head_write_row[ROW_W-1:HZ_GROUP_LO] == op_row[ROW_W-1:HZ_GROUP_LO]) &&
                       (head_write_row[HZ_PLANE_LO-1:0] == op_row[HZ_PLANE_LO-1:0]) &&
                       (head_write_row[HZ_PLANE_LO+:2] != op_row[HZ_PLANE_LO+:2]);
  // The last plane of a group decides like a lone page. A page or group is
  // behind a cache page when the LUN has more in seq than its own members.
  wire cprog_behind = cprog_last_reg[s2_lun_reg] &&
                      (ops_reg[s2_lun_reg] != {2'b00, cprog_part_reg[s2_lun_reg]});
  wire cprog_push = staged_push && staged_last && cfg_cache_prog &&
                    ((mid_ne_write && !mid[LS_WERASE] && !mid_ne_read && !cprog_partner) || cprog_behind);

  // LAST of a pushed program or erase for the suspend table. It leaves out
  // the read group term, whose path through the hazard row and the read
  // lookup is the longest in the unit, because only writes need it there.
  wire erase_group_more = ev_disp_go && cfg_mplane && !no_group[s2_lun_reg] && !pop_last &&
                          same_block_group && (s2_cls_reg == CLS_WRITE) && opd[OP_ERASE] && same_moves &&
                          link2[LK_NERASE] && !link2[LK_NNOENT];
  assign lop_write_last = staged_push ? staged_last : !erase_group_more;

  assign rd_slot = std_send_held ? s2_held_slot_reg : s2_std_slot_reg;
  assign slot_alloc = stg_push;
  assign slot_row = op_row;
  assign slot_more = group_more;
  assign slot_done = ev_std;
  assign slot_flushed = ev_flush;
  // the next member of a forming group was dropped, so the group ends
  assign slot_close = ev_disp && s2_abort_reg && (s2_cls_reg == CLS_WRITE);

  // Dropped at a channel reset
  assign abort_push = ev_disp && s2_abort_reg;
  assign abort_tag = s2_tag_reg;
  // q waits for one part per codeword of a read and one for anything else
  wire [3:0] abort_mask = opd[OP_CWMASK+:4];
  assign abort_parts = (s2_cls_reg != CLS_READ) ? 3'd1 :
                       {2'b00, abort_mask[0]} + {2'b00, abort_mask[1]} + {2'b00, abort_mask[2]} + {2'b00, abort_mask[3]};
  assign abort_flight = {1'b0, s1_valid_reg && s1_abort_reg} + {1'b0, s2_valid_reg && s2_abort_reg};

  always @(posedge clk) begin
    if (!rst_n) xcn_valid <= 1'b0;
    else xcn_valid <= abort_push && (s2_cls_reg == CLS_WRITE) && opd[OP_XEN];
    xcn_ctx <= opd[OP_XCTX+:3];
  end

  reg [NCH-1:0] old_flight;

  always @* begin
    for (i = 0; i < NCH; i = i + 1) begin
      old_flight[i] = (s1_valid_reg && (s1_ev_reg == EV_TOK) && (s1_lun_reg[LUN_W-1:4] == i[`MNF_CH_W-1:0]) &&
                       (s1_opf_reg[OP_EPOCH] != ch_epoch[i])) ||
                      (s2_valid_reg && (s2_ev_reg == EV_TOK) && (s2_lun_reg[LUN_W-1:4] == i[`MNF_CH_W-1:0]) &&
                       (s2_opf_reg[OP_EPOCH] != ch_epoch[i]));
    end
  end

  assign ch_old_flight = old_flight;

  // A read that follows a read still in seq continues the LUN's cache read
  // sequence. Stage 0 only picks it while exactly that one read is in seq;
  // if its final event overtakes the dispatch, the read goes plain.
  wire cache_push = ev_disp && !s2_abort_reg && (s2_cls_reg == CLS_READ) && !group_more && cfg_cache_read &&
                    chain_reg[s2_lun_reg] && (ops_reg[s2_lun_reg] != 4'd0) && !no_group[s2_lun_reg];

  // Outputs of stage 2
  always @* begin
    lop_push = 1'b0;
    lop_push_ch = s2_lun_reg[LUN_W-1:4];
    lop_push_data = {`MNF_LOP_W{1'b0}};
    lop_push_data[`MNF_LOP_TAG] = s2_tag_reg;
    lop_push_data[`MNF_LOP_OP] = opd[OP_LOPC+:4];
    lop_push_data[`MNF_LOP_TGT] = s2_lun_reg[3:1];
    lop_push_data[`MNF_LOP_LUNSEL] = s2_lun_reg[0];
    lop_push_data[`MNF_LOP_ROW] = op_row;
    lop_push_data[`MNF_LOP_CWMASK] = opd[OP_CWMASK+:4];
    lop_push_data[`MNF_LOP_LAST] = !group_more;
    lop_push_data[`MNF_LOP_CACHE] = cache_push;
    lop_push_data[`MNF_LOP_PURPOSE] = `MNF_PURP_HOST;
    lop_push_data[`MNF_LOP_FADDR] = opd[OP_FADDR+:8];
    lop_push_data[`MNF_LOP_FDATA] = opd[OP_FDATA+:32];
    lop_push_data[`MNF_LOP_NOCRC] = opd[OP_NOCRC];
    lop_push_data[`MNF_LOP_NORCV] = opd[OP_NORCV];
    if (staged_push) begin
      lop_push_data[`MNF_LOP_TAG] = rd_tag;
      lop_push_data[`MNF_LOP_OP] = `MNF_LOPC_PROGRAM;
      lop_push_data[`MNF_LOP_ROW] = rd_row;
      lop_push_data[`MNF_LOP_CWMASK] = 4'hf;
      lop_push_data[`MNF_LOP_LAST] = staged_last;
      lop_push_data[`MNF_LOP_CACHE] = cprog_push;
      lop_push_data[`MNF_LOP_FADDR] = 8'h00;
      lop_push_data[`MNF_LOP_FDATA] = 32'h0;
      lop_push_data[`MNF_LOP_STAGED] = 1'b1;
      lop_push_data[`MNF_LOP_CW0] = std_send_self ? s2_std_cw_reg[0*CW_W+:CW_W] : rd_cw[0*CW_W+:CW_W];
      lop_push_data[`MNF_LOP_CW1] = std_send_self ? s2_std_cw_reg[1*CW_W+:CW_W] : rd_cw[1*CW_W+:CW_W];
      lop_push_data[`MNF_LOP_CW2] = std_send_self ? s2_std_cw_reg[2*CW_W+:CW_W] : rd_cw[2*CW_W+:CW_W];
      lop_push_data[`MNF_LOP_CW3] = std_send_self ? s2_std_cw_reg[3*CW_W+:CW_W] : rd_cw[3*CW_W+:CW_W];
    end
    if (ev_ctl_only) begin
      lop_push_data[`MNF_LOP_OP] = (s2_cls_reg == 2'd0) ? `MNF_LOPC_SUSPEND : `MNF_LOPC_RESUME;
      lop_push_data[`MNF_LOP_ROW] = {ROW_W{1'b0}};
      lop_push_data[`MNF_LOP_CWMASK] = 4'h0;
      lop_push_data[`MNF_LOP_LAST] = 1'b1;
      lop_push_data[`MNF_LOP_FADDR] = 8'h00;
      lop_push_data[`MNF_LOP_FDATA] = 32'h0;
    end
    if (ev_close) begin
      lop_push_data[`MNF_LOP_TAG] = {TAG_W{1'b0}};
      lop_push_data[`MNF_LOP_OP] = `MNF_LOPC_CACHE_END;
      lop_push_data[`MNF_LOP_ROW] = {ROW_W{1'b0}};
      lop_push_data[`MNF_LOP_CWMASK] = 4'h0;
      lop_push_data[`MNF_LOP_LAST] = 1'b1;
      lop_push_data[`MNF_LOP_FADDR] = 8'h00;
      lop_push_data[`MNF_LOP_FDATA] = 32'h0;
    end
    if (ev_rcv) begin
      lop_push_data[`MNF_LOP_OP] = `MNF_LOPC_READ;
      lop_push_data[`MNF_LOP_ROW] = s2_rcv_reg[`MNF_RCV_ROW];
      lop_push_data[`MNF_LOP_CWMASK] = 4'd1 << s2_rcv_reg[`MNF_RCV_CWIDX];
      lop_push_data[`MNF_LOP_LAST] = 1'b1;
      lop_push_data[`MNF_LOP_PURPOSE] = `MNF_PURP_RCV;
      lop_push_data[`MNF_LOP_LEVEL] = s2_rcv_reg[`MNF_RCV_LEVEL];
      lop_push_data[`MNF_LOP_CW0] = s2_rcv_reg[`MNF_RCV_ADDR];
      lop_push_data[`MNF_LOP_FADDR] = s2_rcv_reg[`MNF_RCV_FADDR];
      lop_push_data[`MNF_LOP_FDATA] = s2_rcv_reg[`MNF_RCV_FDATA];
      lop_push_data[`MNF_LOP_FDEF] = s2_rcv_reg[`MNF_RCV_FDEF];
      lop_push_data[`MNF_LOP_NOCRC] = 1'b0;
      lop_push_data[`MNF_LOP_NORCV] = 1'b0;
      if (ev_move_read) begin
        lop_push_data[`MNF_LOP_CWMASK] = 4'hf;
        lop_push_data[`MNF_LOP_PURPOSE] = `MNF_PURP_MOVE;
        lop_push_data[`MNF_LOP_FADDR] = 8'h00;
        lop_push_data[`MNF_LOP_FDATA] = 32'h0;
        lop_push_data[`MNF_LOP_CW1] = s2_rcv_reg[`MNF_RCV_ADDR] + 14'd144;
        lop_push_data[`MNF_LOP_CW2] = s2_rcv_reg[`MNF_RCV_ADDR] + 14'd288;
        lop_push_data[`MNF_LOP_CW3] = s2_rcv_reg[`MNF_RCV_ADDR] + 14'd432;
      end
    end
    if ((ev_disp && s2_mk_lop_reg) || staged_push || ev_ctl) lop_push = 1'b1;

    stg_push = ev_disp_go && s2_mk_stg_reg;
    stg_push_data = {`MNF_STG_W{1'b0}};
    stg_push_data[`MNF_STG_TAG] = s2_tag_reg;
    stg_push_data[`MNF_STG_CH] = s2_lun_reg[LUN_W-1:4];
    stg_push_data[`MNF_STG_SRC] = opd[OP_SRC+:2];
    stg_push_data[`MNF_STG_XEN] = opd[OP_XEN];
    stg_push_data[`MNF_STG_XCTX] = opd[OP_XCTX+:3];
    stg_push_data[`MNF_STG_NOCRC] = opd[OP_NOCRC];
  end

  // ---------------------------------------------------------------------
  // Table ports

  always @* begin
    lst_re = (ev0 != EV_NONE);
    lst_raddr = lun0;
    lst_we = init_reg || (s2_valid_reg && (s2_ev_reg != EV_NONE));
    lst_waddr = init_reg ? init_addr_reg : s2_lun_reg;
    lst_wdata = init_reg ? {LS_W{1'b0}} : nxt;

    op_we = (ev0 == EV_TOK);
    // Only a token writes, so the address skips the pick mux of tag0
    op_waddr = tok_data[`MNF_TOK_TAG];
    op_wdata = tok_opf;
    op_re = s1_valid_reg && (s1_ev_reg == EV_DISP || s1_ev_reg == EV_LEV || s1_ev_reg == EV_STD);
    op_raddr = tag1;

    link_re = s1_disp;
    link_raddr = head1;
  end

  // ---------------------------------------------------------------------
  // Move wait
  //
  // Per LUN we count the MOVEs fetched with it as source and those whose
  // source data is decided. The move unit gives the counts back in fetch
  // order, so a write that took the fetched count as its mark waits while
  // the done count is behind it. The difference stays within the moves
  // outstanding, so a mark is only compared inside that window.

  wire               move_fetch = take_tok && tok_move;

  generate
    for (gc = 0; gc < NLUN; gc = gc + 1) begin : g_move_wait
      wire [MOVES_W-1:0] open = moves_fetched_reg[gc] - moves_done_reg[gc];
      wire [MOVES_W-1:0] ahead = head_moves_reg[gc] - moves_done_reg[gc];
      assign lun_move_wait[gc] = ne_reg[gc][1] && (ahead != {MOVES_W{1'b0}}) && (ahead <= open);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_state_reg <= 2'd0;
      for (i = 0; i < NLUN; i = i + 1) begin
        moves_fetched_reg[i] <= {MOVES_W{1'b0}};
        moves_done_reg[i] <= {MOVES_W{1'b0}};
      end
    end else begin
      case (mark_state_reg)
        2'd0: if (mark0) mark_state_reg <= 2'd1;
        2'd3: if (take_tok) mark_state_reg <= 2'd0;
        default: mark_state_reg <= mark_state_reg + 2'd1;
      endcase
      if (move_fetch) moves_fetched_reg[tok_src_lun] <= moves_fetched_reg[tok_src_lun] + 1'b1;
      for (i = 0; i < NLUN; i = i + 1) begin
        moves_done_reg[i] <= moves_done_reg[i] + {{(MOVES_W - 2) {1'b0}}, move_release[i*2+:2]};
      end
    end
  end

  always @(posedge clk) begin
    if (ev_mark) begin
      move_mark_overflow <= mid[LS_OVF_IN+:MARK_W];
      move_mark_write <= mid[LS_WFETCH+:MARK_W];
    end
    if (s2_valid_reg && (s2_ev_reg != EV_NONE)) head_moves_reg[s2_lun_reg] <= mid[LS_WMOVES+:MOVES_W];
  end

  // ---------------------------------------------------------------------
  // Registers

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_ev_reg <= EV_NONE;
      s2_valid_reg <= 1'b0;
      s2_ev_reg <= EV_NONE;
      wb_valid_reg <= 1'b0;
      lw_valid_reg <= 1'b0;
      init_reg <= 1'b1;
      init_addr_reg <= {LUN_W{1'b0}};
      turn_reg <= 1'b0;
      time_reg <= 24'd0;
    end else begin
      time_reg <= time_reg + 1'b1;
      s1_valid_reg <= (ev0 != EV_NONE);
      s1_ev_reg <= ev0;
      s2_valid_reg <= s1_valid_reg;
      s2_ev_reg <= s1_ev_reg;
      wb_valid_reg <= s2_valid_reg && (s2_ev_reg != EV_NONE);
      lw_valid_reg <= link_we;
      if (init_reg) begin
        init_addr_reg <= init_addr_reg + 1'b1;
        if (init_addr_reg == {LUN_W{1'b1}}) init_reg <= 1'b0;
      end
      if (disp_valid && tok_go) turn_reg <= take_tok || mark0;
    end
  end

  always @(posedge clk) begin
    s1_lun_reg <= lun0;
    s1_rcv_reg <= disp_rcv;
    s1_tag_reg <= tag0;
    s1_cls_reg <= cls0;
    s1_evt_reg <= lev_evt;
    s1_close_reg <= lev_word[`MNF_LEV_CLOSE];
    s1_mk_lop_reg <= mk_lop0;
    s1_mk_stg_reg <= mk_stg0;
    s1_opf_reg <= tok_opf;
    s1_std_err_reg <= std_err;
    s1_std_slot_reg <= (ev0 == EV_FLUSH) ? flush_slot : std_slot;
    s1_std_more_reg <= std_more;
    s1_drop_reg <= drop0;
    s1_abort_reg <= abort0;
    s1_rot_reg <= rot0;
    s1_mark_reg <= mark0;
    s1_held_reg <= held_any;
    s1_held_slot_reg <= held_slot;
    s1_std_cw_reg <= {
      std_data[`MNF_STD_CW3], std_data[`MNF_STD_CW2], std_data[`MNF_STD_CW1], std_data[`MNF_STD_CW0]
    };

    s2_lun_reg <= s1_lun_reg;
    s2_rcv_reg <= s1_rcv_reg;
    s2_tag_reg <= tag1;
    s2_cls_reg <= s1_cls_reg;
    s2_evt_reg <= s1_evt_reg;
    s2_close_reg <= s1_close_reg;
    s2_mk_lop_reg <= s1_mk_lop_reg;
    s2_mk_stg_reg <= s1_mk_stg_reg;
    s2_opf_reg <= s1_opf_reg;
    s2_std_err_reg <= s1_std_err_reg;
    s2_std_slot_reg <= s1_std_slot_reg;
    s2_std_more_reg <= s1_std_more_reg;
    s2_drop_reg <= s1_drop_reg;
    s2_abort_reg <= s1_abort_reg;
    s2_rot_reg <= s1_rot_reg;
    s2_mark_reg <= s1_mark_reg;
    s2_held_reg <= s1_held_reg;
    s2_held_slot_reg <= s1_held_slot_reg;
    s2_std_cw_reg <= s1_std_cw_reg;
    // The stage 2 forward is chosen here, a cycle ahead, to keep the wide
    // row mux and its select off the stage 2 paths.
    s2_row_reg <= (s2_valid_reg && (s2_ev_reg != EV_NONE) && (s2_lun_reg == s1_lun_reg)) ?
        nxt : row1;
    s2_rcv_run_reg <= rst_n && ((s2_lun_reg == s1_lun_reg) ?
        ((ev_rcv && !ev_move_read) || (rcv_run_reg[s1_lun_reg] && !ev_lev_cmd)) : rcv_run_reg[s1_lun_reg]);
    s2_move_run_reg <= rst_n && ((s2_lun_reg == s1_lun_reg) ?
        (ev_move_read || (move_run_reg[s1_lun_reg] && !ev_lev_cmd)) : move_run_reg[s1_lun_reg]);

    wb_lun_reg <= s2_lun_reg;
    wb_row_reg <= nxt;
    lw_addr_reg <= link_waddr;
    lw_data_reg <= link_wdata;
  end

  // Per-LUN state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NLUN; i = i + 1) begin
        ops_reg[i] <= 4'd0;
        cprog_part_reg[i] <= 2'd0;
        cprog_size_reg[i] <= 3'd1;
        wqueued_reg[i] <= 3'd0;
        grp_cls_reg[i] <= CLS_READ;
        rdy_reg[i] <= 3'b000;
        ne_reg[i] <= 2'b00;
        head_epoch_reg[i] <= 3'b000;
      end
      grp_reg <= {NLUN{1'b0}};
      stg_reg <= {NLUN{1'b0}};
      sel_reg <= {NLUN{1'b0}};
      wprog_reg <= {NLUN{1'b0}};
      wmore_reg <= {NLUN{1'b0}};
      bar_reg <= {NLUN{1'b0}};
      barch_reg <= {NLUN{1'b0}};
      claim_reg <= {NLUN{1'b0}};
      open_reg <= {NLUN{1'b0}};
      aged_reg <= {NLUN{1'b0}};
      wmove_reg <= {NLUN{1'b0}};
      pair_wait_reg <= {NLUN{1'b0}};
      form_wait_reg <= {NLUN{1'b0}};
      rcv_held_reg <= {NLUN{1'b0}};
      rcv_run_reg <= {NLUN{1'b0}};
      chain_reg <= {NLUN{1'b0}};
      cache_reg <= {NLUN{1'b0}};
      cprog_last_reg <= {NLUN{1'b0}};
      rot_reg <= {NLUN{1'b0}};
      move_run_reg <= {NLUN{1'b0}};
    end else begin
      if (ev_lev_cmd) rcv_run_reg[s2_lun_reg] <= 1'b0;
      if (ev_rcv && !ev_move_read) rcv_run_reg[s2_lun_reg] <= 1'b1;
      if (ev_lev_cmd) move_run_reg[s2_lun_reg] <= 1'b0;
      if (ev_move_read) move_run_reg[s2_lun_reg] <= 1'b1;
      if (s2_valid_reg && (s2_ev_reg != EV_NONE)) begin
        rdy_reg[s2_lun_reg] <= {
          mid_ne_other, mid_ne_write && !mid[LS_WNOENT], mid_ne_read && !read_held
        };
        ne_reg[s2_lun_reg] <= {mid_ne_write, mid_ne_read};
        wprog_reg[s2_lun_reg] <= mid_ne_write && !mid[LS_WERASE];
        wmore_reg[s2_lun_reg] <= mid_ne_write && (mid[LS_WHEAD+:TAG_W] != mid[LS_WTAIL+:TAG_W]);
        wqueued_reg[s2_lun_reg] <= wqueued_next;
        wmove_reg[s2_lun_reg] <= mid_ne_write && mid[LS_WMOVE];
        bar_reg[s2_lun_reg] <= mid_ne_other && mid[LS_OBAR];
        barch_reg[s2_lun_reg] <= mid[LS_OBARCH];
        claim_reg[s2_lun_reg] <= mid_ne_write && mid[LS_WNOENT] && look_room;
        aged_reg[s2_lun_reg] <= write_first;
        rot_reg[s2_lun_reg] <= rot_next;
        rcv_held_reg[s2_lun_reg] <= rcv_held;
        head_epoch_reg[s2_lun_reg] <= {mid[LS_OEPOCH], mid[LS_WEPOCH], mid[LS_REPOCH]};
      end
      if (ev_disp || ev_rot || ev_claim || ev_ctl) sel_reg[s2_lun_reg] <= 1'b0;
      // SUSPEND and RESUME get an answer, not a final event
      if (lop_push && !ev_ctl_only) ops_reg[s2_lun_reg] <= ops_reg[s2_lun_reg] + 1'b1;
      if (ev_lev && ops_reg[s2_lun_reg] != 4'd0) ops_reg[s2_lun_reg] <= ops_reg[s2_lun_reg] - 1'b1;
      // seq confirms a copy-back program with 10h, so nothing is staged
      // behind it as behind a cache page. The reads of a suspension leave
      // the flag alone, so the chain goes on after the RESUME.
      // Members of a group count until its last one, which sets the flag
      // for the whole group
      if (lop_push && !ev_ctl_only && !no_group[s2_lun_reg]) begin
        if (lop_push_data[`MNF_LOP_LAST]) begin
          cprog_last_reg[s2_lun_reg] <= cprog_push && !lop_copyback;
          cprog_part_reg[s2_lun_reg] <= 2'd0;
          cprog_size_reg[s2_lun_reg] <= {1'b0, cprog_part_reg[s2_lun_reg]} + 3'd1;
        end else begin
          cprog_part_reg[s2_lun_reg] <= cprog_part_reg[s2_lun_reg] + 2'd1;
        end
      end
      if (ev_disp_go) begin
        grp_reg[s2_lun_reg] <= group_more;
        grp_cls_reg[s2_lun_reg] <= s2_cls_reg;
      end
      if (ev_disp && (s2_cls_reg == CLS_WRITE)) pair_wait_reg[s2_lun_reg] <= pair_defer;
      if (ev_disp && (s2_cls_reg == CLS_WRITE)) form_wait_reg[s2_lun_reg] <= form_defer;
      if (stg_push) stg_reg[s2_lun_reg] <= 1'b1;
      if (ev_std) stg_reg[s2_lun_reg] <= 1'b0;
      if (ev_std && s2_std_err_reg) grp_reg[s2_lun_reg] <= 1'b0;
      if (lop_push && !ev_ctl_only) open_reg[s2_lun_reg] <= !lop_push_data[`MNF_LOP_LAST];

      // cache read chain: a plain host read in seq can be followed by a
      // cache read, and CACHE_END closes the sequence
      if (lop_push && !ev_ctl_only)
        chain_reg[s2_lun_reg] <= ev_disp && (s2_cls_reg == CLS_READ) && !group_more &&
                                 !grp_reg[s2_lun_reg] && !no_group[s2_lun_reg];
      if (cache_push) cache_reg[s2_lun_reg] <= 1'b1;
      if (ev_close) cache_reg[s2_lun_reg] <= 1'b0;

      // stage 0 marks a LUN picked for dispatch or claim
      if (take_disp) sel_reg[disp_lun] <= 1'b1;
    end
  end

endmodule
