`include "mnf_defs.vh"

// Read recovery and codeword job manager
//
// Every landed codeword becomes a job. Jobs wait in one queue in arrival
// order and are handed to whichever bit-flipping decoder has room, each
// decoder having its own one-job slot in front of it, so both stay busy. A
// decode result turns into a DMA-out job. A failed codeword gives its unit
// back at once and, with recovery on, goes to mnf_rr_rcv, whose offset reads
// and stripe member reads land here again and are decoded the same way. Raw
// transfers skip the decoders.
module mnf_rr (
    input wire clk,
    input wire rst_n,

    // Codeword landed, per channel
    input  wire [           `MNF_NCH-1:0] cwl_valid,
    output wire [           `MNF_NCH-1:0] cwl_ready,
    input  wire [`MNF_NCH*`MNF_CWL_W-1:0] cwl_data,
    input  wire [           `MNF_NCH-1:0] rcl_valid,
    output wire [           `MNF_NCH-1:0] rcl_ready,
    input  wire [`MNF_NCH*`MNF_CWL_W-1:0] rcl_data,

    // Decoders
    output wire                 dj0_valid,
    input  wire                 dj0_ready,
    output wire [`MNF_DJ_W-1:0] dj0_data,
    input  wire                 dr0_valid,
    output wire                 dr0_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // syndrome, flip count and CRC flags are for the testbench
    input  wire [`MNF_DR_W-1:0] dr0_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 dj1_valid,
    input  wire                 dj1_ready,
    output wire [`MNF_DJ_W-1:0] dj1_data,
    input  wire                 dr1_valid,
    output wire                 dr1_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MNF_DR_W-1:0] dr1_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Min-sum decoder
    output wire                 msj_valid,
    input  wire                 msj_ready,
    output wire [`MNF_DJ_W-1:0] msj_data,
    input  wire                 msr_valid,
    output wire                 msr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MNF_DR_W-1:0] msr_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Recovery reads and recovery slots
    output wire                    rcv_valid,
    input  wire                    rcv_ready,
    output wire [  `MNF_RCV_W-1:0] rcv_data,
    input  wire                    slot_free_valid,
    input  wire [`MNF_BADDR_W-1:0] slot_free_addr,
    input  wire                    rcv_end_valid,
    input  wire [  `MNF_LUN_W-1:0] rcv_end_lun,
    input  wire [  `MNF_EVT_W-1:0] rcv_end_evt,

    // DMA out and completion parts
    output wire                  dmo_valid,
    input  wire                  dmo_ready,
    output wire [`MNF_DMO_W-1:0] dmo_data,
    output wire                  prt_valid,
    input  wire                  prt_ready,
    output wire [`MNF_PRT_W-1:0] prt_data,

    // Decode verdict of a relocation slot, always taken, and the drop of a
    // move that failed, which completes it
    output wire                  mvd_valid,
    output wire                  mvd_slot,
    output wire                  mvd_fail,
    input  wire                  mvx_valid,
    input  wire                  mvx_slot,
    input  wire [`MNF_TAG_W-1:0] mvx_tag,
    input  wire [           7:0] mvx_status,

    // Rebuild accumulator and stripe lookup
    output wire                    rr_req_valid,
    input  wire                    rr_req_ready,
    output wire                    rr_req_we,
    output wire [`MNF_BADDR_W-1:0] rr_req_addr,
    output wire [ `MNF_WORD_W-1:0] rr_req_wdata,
    input  wire                    rr_rsp_valid,
    input  wire [ `MNF_WORD_W-1:0] rr_rsp_data,
    output wire                    rlk_valid,
    input  wire                    rlk_ready,
    output wire [  `MNF_TAG_W-1:0] rlk_tag,
    input  wire                    rlr_valid,
    input  wire [  `MNF_DSC_W-1:0] rlr_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            31:0] cfg_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`MNF_RRCFG_W-1:0] cfg_rr,

    // REGEN_PARITY from sched, and the XOR context it fills
    input  wire                    rgn_valid,
    output wire                    rgn_ready,
    input  wire [  `MNF_TAG_W-1:0] rgn_tag,
    input  wire [  `MNF_LUN_W-1:0] rgn_lun,
    input  wire [  `MNF_ROW_W-1:0] rgn_row,
    input  wire [             7:0] xor_ctx_free,
    output wire                    xrg_take_valid,
    output wire [             2:0] xrg_take_ctx,
    output wire                    xrg_end_valid,
    output wire                    xrg_end_fill,
    output wire [             2:0] xrg_end_ctx,

    // Channel soft reset
    input  wire [`MNF_NCH-1:0] ch_reset_req,
    output wire [`MNF_NCH-1:0] ch_reset_done
);

  localparam NCH = `MNF_NCH;
  localparam CWL_W = `MNF_CWL_W;
  localparam CH_W = `MNF_CH_W;
  localparam QUEUE_W = CH_W + CWL_W;
  localparam QUEUE_DEPTH = 16;
  localparam RQ_DEPTH = 4;
  localparam IDS = 16;
  localparam ID_W = 4;
  localparam CTX_W = `MNF_TAG_W + `MNF_BADDR_W + 2 + CH_W;
  localparam INFO_W = 5 + `MNF_ROW_W + `MNF_LUN_W;
  localparam JOBS_W = 6;
  localparam [6:0] ITER_MAX = 7'd127;

  // Landed codewords into the queues. Recovery reads land on their own
  // ports into a short queue of their own, so a full main queue never holds
  // up a recovery.
  wire [  NCH-1:0] cwl_grant;
  wire [  NCH-1:0] cwl_req;
  wire             queue_in_ready;
  wire             cwl_take = |cwl_req;
  reg  [CWL_W-1:0] queue_in_cwl;
  reg  [ CH_W-1:0] queue_in_channel;
  wire [  NCH-1:0] rcl_grant;
  wire [  NCH-1:0] rcl_req;
  wire             rq_in_ready;
  wire             rcl_take = |rcl_req;
  reg  [CWL_W-1:0] rq_in_cwl;
  reg  [ CH_W-1:0] rq_in_channel;

  assign cwl_req = cwl_valid & {NCH{queue_in_ready && rst_n}};
  assign rcl_req = rcl_valid & {NCH{rq_in_ready && rst_n}};

  integer port;
  always @(*) begin
    queue_in_cwl     = {CWL_W{1'b0}};
    queue_in_channel = {CH_W{1'b0}};
    rq_in_cwl        = {CWL_W{1'b0}};
    rq_in_channel    = {CH_W{1'b0}};
    for (port = 0; port < NCH; port = port + 1) begin
      if (cwl_grant[port]) begin
        queue_in_cwl     = cwl_data[port*CWL_W+:CWL_W];
        queue_in_channel = port[CH_W-1:0];
      end
      if (rcl_grant[port]) begin
        rq_in_cwl     = rcl_data[port*CWL_W+:CWL_W];
        rq_in_channel = port[CH_W-1:0];
      end
    end
  end

  assign cwl_ready = cwl_grant & cwl_req;
  assign rcl_ready = rcl_grant & rcl_req;

  mnf_rr_arb #(
      .N(NCH)
  ) u_cwl_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cwl_req),
      .advance(cwl_take),
      .grant  (cwl_grant)
  );

  mnf_rr_arb #(
      .N(NCH)
  ) u_rcl_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rcl_req),
      .advance(rcl_take),
      .grant  (rcl_grant)
  );

  wire               queue_valid;
  wire               queue_pop;
  wire [QUEUE_W-1:0] queue_head;
  wire               rq_valid;
  wire               rq_pop;
  wire [QUEUE_W-1:0] rq_head;
  // Occupancy counts of the FIFOs are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        4:0] queue_count;
  wire [        2:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH),
      .CNT_W(5)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cwl_take),
      .s_ready(queue_in_ready),
      .s_data ({queue_in_channel, queue_in_cwl}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      .count  (queue_count)
  );

  mnf_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(RQ_DEPTH),
      .CNT_W(3)
  ) u_rcv_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rcl_take),
      .s_ready(rq_in_ready),
      .s_data ({rq_in_channel, rq_in_cwl}),
      .m_valid(rq_valid),
      .m_ready(rq_pop),
      .m_data (rq_head),
      .count  (rq_count)
  );

  // The top bit of the raw length is never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ CWL_W-1:0] head_cwl = queue_head[CWL_W-1:0];
  wire    [ CWL_W-1:0] rq_cwl = rq_head[CWL_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [  CH_W-1:0] head_channel = queue_head[QUEUE_W-1-:CH_W];
  wire    [  CH_W-1:0] rq_channel = rq_head[QUEUE_W-1-:CH_W];
  wire                 head_raw = head_cwl[`MNF_CWL_RAW];
  wire                 find_hit;
  wire    [       1:0] find_context;
  wire                 find_nocrc;
  // Soft reads are only counted here, mnf_ms loads them itself. A recovery
  // read that no context waits for is dropped.
  wire                 rq_soft = rq_cwl[`MNF_CWL_ADDR] >= `MNF_REG_SOFT_BASE;
  wire                 soft_take = rq_valid && rq_soft && find_hit;
  wire                 orphan_take = rq_valid && !find_hit;
  wire                 rq_decode = rq_valid && !rq_soft && find_hit;
  wire                 main_decode = queue_valid && !head_raw;
  wire                 pick_rcv = rq_decode;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ CWL_W-1:0] job_cwl = pick_rcv ? rq_cwl : head_cwl;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [  CH_W-1:0] job_channel = pick_rcv ? rq_channel : head_channel;

  // Job contexts by decode ID
  reg     [   IDS-1:0] ctx_busy_reg;
  reg     [ CTX_W-1:0] ctx_reg                                               [0:IDS-1];
  reg     [INFO_W-1:0] info_reg                                              [0:IDS-1];
  wire    [   IDS-1:0] ctx_free = ~ctx_busy_reg;
  wire    [   IDS-1:0] ctx_pick = ctx_free & ~(ctx_free - 1'b1);
  wire                 ctx_any = |ctx_free;
  reg     [  ID_W-1:0] ctx_pick_id;

  integer              id_index;
  always @(*) begin
    ctx_pick_id = {ID_W{1'b0}};
    for (id_index = 0; id_index < IDS; id_index = id_index + 1) begin
      if (ctx_pick[id_index]) ctx_pick_id = id_index[ID_W-1:0];
    end
  end

  // Decoder slots
  reg slot0_valid_reg;
  reg slot1_valid_reg;
  reg [`MNF_DJ_W-1:0] slot0_data_reg;
  reg [`MNF_DJ_W-1:0] slot1_data_reg;
  reg [2:0] assigned0_reg;
  reg [2:0] assigned1_reg;
  reg tie_reg;

  wire dj0_fire = slot0_valid_reg && dj0_ready;
  wire dj1_fire = slot1_valid_reg && dj1_ready;
  wire slot0_open = !slot0_valid_reg;
  wire slot1_open = !slot1_valid_reg;
  wire prefer0 = (assigned0_reg < assigned1_reg) || ((assigned0_reg == assigned1_reg) && !tie_reg);
  wire dispatch = (rq_decode || main_decode) && ctx_any && (slot0_open || slot1_open);
  wire to_slot0 = slot0_open && (!slot1_open || prefer0);
  wire to_slot1 = dispatch && !to_slot0;

  wire [`MNF_DJ_W-1:0] job_data;
  assign job_data = {
    {(`MNF_DJ_W - 19) {1'b0}},
    ctx_pick_id,
    !job_cwl[`MNF_CWL_NOCRC] && !(pick_rcv && find_nocrc),
    job_cwl[`MNF_CWL_ADDR]
  };

  assign dj0_valid = rst_n && slot0_valid_reg;
  assign dj0_data = slot0_data_reg;
  assign dj1_valid = rst_n && slot1_valid_reg;
  assign dj1_data = slot1_data_reg;

  // Results
  wire                  out_space;
  // Only the testbench's hang dump reads these two
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           4:0] pend_count;
  reg  [           4:0] host_flight_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           5:0] result_req;
  wire [           5:0] result_grant;
  wire                  raw_take = result_grant[0];
  wire                  dr0_take = result_grant[1];
  wire                  dr1_take = result_grant[2];
  wire                  msr_take = result_grant[3];
  wire                  drop_take = result_grant[4];
  wire                  rbld_take = result_grant[5];
  wire                  rbld_valid;
  wire                  rbld_pass;
  wire [`MNF_TAG_W-1:0] rbld_tag;
  wire [           1:0] rbld_cwidx;
  wire [           6:0] rbld_iter;
  wire                  drop_valid;
  wire [`MNF_TAG_W-1:0] drop_tag;
  wire [           7:0] drop_status;
  wire [           6:0] drop_iter;
  wire                  result_take = |result_grant;

  // Decode results are registered at the block edge, because the decoders'
  // valid arrives late in the cycle. A result waits one cycle at most, far
  // below the decode time of the next one.
  reg                  dr0_held_reg;
  reg                  dr1_held_reg;
  reg                  msr_held_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`MNF_DR_W-1:0] dr0_held_data_reg;
  reg  [`MNF_DR_W-1:0] dr1_held_data_reg;
  reg  [`MNF_DR_W-1:0] msr_held_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      dr0_held_reg <= 1'b0;
      dr1_held_reg <= 1'b0;
      msr_held_reg <= 1'b0;
    end else begin
      if (dr0_valid && dr0_ready) dr0_held_reg <= 1'b1;
      else if (dr0_take) dr0_held_reg <= 1'b0;
      if (dr1_valid && dr1_ready) dr1_held_reg <= 1'b1;
      else if (dr1_take) dr1_held_reg <= 1'b0;
      if (msr_valid && msr_ready) msr_held_reg <= 1'b1;
      else if (msr_take) msr_held_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dr0_valid && dr0_ready) dr0_held_data_reg <= dr0_data;
    if (dr1_valid && dr1_ready) dr1_held_data_reg <= dr1_data;
    if (msr_valid && msr_ready) msr_held_data_reg <= msr_data;
  end

  // Result stage. The granted result is registered and handled in the next
  // cycle, so no path runs from a requester through the arbiter into the
  // context tables. The decoder's ID is freed at the grant, which is safe
  // because a new job can write the context no earlier than the cycle in
  // which the stage reads it.
  reg                   stage_valid_reg;
  reg                   stage_raw_reg;
  reg                   stage_decoded_reg;
  reg                   stage_msr_reg;
  reg                   stage_drop_reg;
  reg                   stage_rbld_reg;
  reg  [      ID_W-1:0] stage_id_reg;
  reg                   stage_pass_reg;
  reg  [           6:0] stage_iter_reg;
  reg  [     CWL_W-1:0] stage_cwl_reg;
  reg  [`MNF_TAG_W-1:0] stage_drop_tag_reg;
  reg  [           7:0] stage_drop_status_reg;
  reg  [           6:0] stage_drop_iter_reg;
  reg                   stage_drop_move_reg;
  reg  [           1:0] stage_drop_cwidx_reg;
  reg  [`MNF_BADDR_W-1:0] stage_drop_addr_reg;
  reg                   stage_rbld_pass_reg;
  reg  [`MNF_TAG_W-1:0] stage_rbld_tag_reg;
  reg  [           1:0] stage_rbld_cwidx_reg;
  reg  [           6:0] stage_rbld_iter_reg;
  wire                  drop_move;
  wire [           1:0] drop_cwidx;
  wire [`MNF_BADDR_W-1:0] drop_addr;

  // A lost read or a rebuild outcome is not granted while a decode result is
  // in the stage. Their handshakes reach mnf_rr_rcv at the grant and the
  // stage's step or failure one cycle later, and the recovery unit expects
  // at most one of them per cycle.
  wire stage_rcv = stage_decoded_reg || stage_msr_reg;

  assign result_req = {rbld_valid && !stage_rcv, drop_valid && !stage_rcv, msr_held_reg, dr1_held_reg, dr0_held_reg,
                       queue_valid && head_raw} & {6{out_space && rst_n}};

  mnf_rr_arb #(
      .N(6)
  ) u_result_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (result_req),
      .advance(result_take),
      .grant  (result_grant)
  );

  assign dr0_ready = rst_n && !dr0_held_reg;
  assign dr1_ready = rst_n && !dr1_held_reg;
  assign msr_ready = rst_n && !msr_held_reg;
  assign queue_pop = raw_take || (dispatch && !pick_rcv);
  assign rq_pop = soft_take || orphan_take || (dispatch && pick_rcv);

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MNF_DR_W-1:0] take_dr = msr_take ? msr_held_data_reg : dr1_take ? dr1_held_data_reg : dr0_held_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ID_W-1:0] take_id = take_dr[`MNF_DR_ID];
  wire [7:0] take_iter = take_dr[`MNF_DR_ITER];
  wire decoded_take = dr0_take || dr1_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg   <= 1'b0;
      stage_raw_reg     <= 1'b0;
      stage_decoded_reg <= 1'b0;
      stage_msr_reg     <= 1'b0;
      stage_drop_reg    <= 1'b0;
      stage_rbld_reg    <= 1'b0;
    end else begin
      stage_valid_reg   <= result_take;
      stage_raw_reg     <= raw_take;
      stage_decoded_reg <= decoded_take;
      stage_msr_reg     <= msr_take;
      stage_drop_reg    <= drop_take;
      stage_rbld_reg    <= rbld_take;
    end
  end

  // The fields are loaded every cycle and only read in the cycle after a grant
  always @(posedge clk) begin
    stage_id_reg          <= take_id;
    stage_pass_reg        <= take_dr[`MNF_DR_PASS];
    stage_iter_reg        <= (take_iter > {1'b0, ITER_MAX}) ? ITER_MAX : take_iter[6:0];
    stage_cwl_reg         <= head_cwl;
    stage_drop_tag_reg    <= drop_tag;
    stage_drop_status_reg <= drop_status;
    stage_drop_iter_reg   <= drop_iter;
    stage_drop_move_reg   <= drop_move;
    stage_drop_cwidx_reg  <= drop_cwidx;
    stage_drop_addr_reg   <= drop_addr;
    stage_rbld_pass_reg   <= rbld_pass;
    stage_rbld_tag_reg    <= rbld_tag;
    stage_rbld_cwidx_reg  <= rbld_cwidx;
    stage_rbld_iter_reg   <= rbld_iter;
  end

  // Result in the stage
  wire [ID_W-1:0] result_id = stage_id_reg;
  wire [CTX_W-1:0] result_ctx = ctx_reg[result_id];
  wire result_pass = stage_pass_reg;
  wire [`MNF_TAG_W-1:0] result_tag = result_ctx[CTX_W-1-:`MNF_TAG_W];
  wire [`MNF_BADDR_W-1:0] result_addr = result_ctx[CH_W+2+:`MNF_BADDR_W];
  wire [1:0] result_cwidx = result_ctx[CH_W+:2];
  wire [CH_W-1:0] result_channel = result_ctx[CH_W-1:0];
  wire result_decoded = stage_decoded_reg;
  wire [INFO_W-1:0] result_info = info_reg[result_id];
  wire result_nocrc = result_info[INFO_W-1];
  wire result_norcv = result_info[INFO_W-2];
  wire result_rcv = result_info[INFO_W-3];
  wire [1:0] result_context = result_info[INFO_W-4-:2];
  wire [`MNF_ROW_W-1:0] result_row = result_info[`MNF_LUN_W+:`MNF_ROW_W];
  wire [`MNF_LUN_W-1:0] result_lun = result_info[`MNF_LUN_W-1:0];
  wire [6:0] result_iter7 = stage_iter_reg;
  wire                    recovery_on = (cfg_rr[`MNF_RRCFG_RETRY] && (cfg_rr[`MNF_RRCFG_LEVELS] != 4'd0)) ||
                                        cfg_rr[`MNF_RRCFG_SOFT] || cfg_rr[`MNF_RRCFG_REBUILD];

  // A read with NO_RCV ends uncorrectable after its first decode
  wire result_recover = recovery_on && !result_norcv;

  // Codewords of moves, and the drop of a lost recovery read
  reg  [       IDS-1:0] ctx_move_reg;
  wire                  result_move = result_decoded && ctx_move_reg[result_id];
  wire                  move_recover;

  // Outcome of this result
  wire step_valid = (result_decoded && result_rcv) || stage_msr_reg;
  wire step_final;
  wire step_hold;
  wire [`MNF_TAG_W-1:0] step_tag;
  wire [1:0] step_cwidx;
  wire [6:0] step_iter_max;
  wire [`MNF_BADDR_W-1:0] step_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] soft_context;
  /* verilator lint_on UNUSEDSIGNAL */
  wire step_move;
  wire first_fail = result_decoded && !result_rcv && !result_pass && !result_move;
  wire fail_enter = (first_fail || move_recover) && result_recover;

  mnf_rr_rcv u_rcv (
      .clk            (clk),
      .rst_n          (rst_n),
      .fail_valid     (fail_enter),
      .pend_count     (pend_count),
      .fail_tag       (result_tag),
      .fail_lun       (result_lun),
      .fail_row       (result_row),
      .fail_cwidx     (result_cwidx),
      .fail_iter      (result_iter7),
      .fail_move      (result_move),
      .fail_addr      (result_addr),
      .fail_nocrc     (result_nocrc),
      .rgn_valid      (rgn_valid),
      .rgn_ready      (rgn_ready),
      .rgn_tag        (rgn_tag),
      .rgn_lun        (rgn_lun),
      .rgn_row        (rgn_row),
      .xor_ctx_free   (xor_ctx_free),
      .xrg_take_valid (xrg_take_valid),
      .xrg_take_ctx   (xrg_take_ctx),
      .xrg_end_valid  (xrg_end_valid),
      .xrg_end_fill   (xrg_end_fill),
      .xrg_end_ctx    (xrg_end_ctx),
      .find_lun       (rq_cwl[`MNF_CWL_LUN]),
      .find_hit       (find_hit),
      .find_context   (find_context),
      .find_nocrc     (find_nocrc),
      .soft_landed    (soft_take),
      .step_valid     (step_valid),
      .step_soft      (stage_msr_reg),
      .step_context   (result_context),
      .step_pass      (result_pass),
      .step_iter      (result_iter7),
      .step_final     (step_final),
      .step_hold      (step_hold),
      .step_tag       (step_tag),
      .step_cwidx     (step_cwidx),
      .step_iter_max  (step_iter_max),
      .step_addr      (step_addr),
      .soft_context   (soft_context),
      .step_move      (step_move),
      .rcv_valid      (rcv_valid),
      .rcv_ready      (rcv_ready),
      .rcv_data       (rcv_data),
      .msj_valid      (msj_valid),
      .msj_ready      (msj_ready),
      .msj_data       (msj_data),
      .end_valid      (rcv_end_valid),
      .end_lun        (rcv_end_lun),
      .end_evt        (rcv_end_evt),
      .drop_valid     (drop_valid),
      .drop_ready     (drop_take),
      .drop_tag       (drop_tag),
      .drop_status    (drop_status),
      .drop_iter      (drop_iter),
      .drop_move      (drop_move),
      .drop_cwidx     (drop_cwidx),
      .drop_addr      (drop_addr),
      .slot_free_valid(slot_free_valid),
      .slot_free_addr (slot_free_addr),
      .rlk_valid      (rlk_valid),
      .rlk_ready      (rlk_ready),
      .rlk_tag        (rlk_tag),
      .rlr_valid      (rlr_valid),
      .rlr_data       (rlr_data),
      .rbld_valid     (rbld_valid),
      .rbld_ready     (rbld_take),
      .rbld_pass      (rbld_pass),
      .rbld_tag       (rbld_tag),
      .rbld_cwidx     (rbld_cwidx),
      .rbld_iter      (rbld_iter),
      .rr_req_valid   (rr_req_valid),
      .rr_req_ready   (rr_req_ready),
      .rr_req_we      (rr_req_we),
      .rr_req_addr    (rr_req_addr),
      .rr_req_wdata   (rr_req_wdata),
      .rr_rsp_valid   (rr_rsp_valid),
      .rr_rsp_data    (rr_rsp_data),
      .cfg_rr         (cfg_rr)
  );

  wire outputs_empty;

  mnf_rr_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .result_fire   (stage_valid_reg),
      .raw_take      (stage_raw_reg),
      .drop_take     (stage_drop_reg),
      .rbld_take     (stage_rbld_reg),
      .head_cwl      (stage_cwl_reg),
      .first_fail    (first_fail),
      .result_move   (result_move),
      .result_pass   (result_pass),
      .result_recover(result_recover),
      .result_tag    (result_tag),
      .result_addr   (result_addr),
      .result_cwidx  (result_cwidx),
      .result_iter7  (result_iter7),
      .move_recover  (move_recover),
      .step_valid    (step_valid),
      .step_final    (step_final),
      .step_hold     (step_hold),
      .step_move     (step_move),
      .step_tag      (step_tag),
      .step_cwidx    (step_cwidx),
      .step_iter_max (step_iter_max),
      .step_addr     (step_addr),
      .rbld_pass     (stage_rbld_pass_reg),
      .rbld_tag      (stage_rbld_tag_reg),
      .rbld_cwidx    (stage_rbld_cwidx_reg),
      .rbld_iter     (stage_rbld_iter_reg),
      .drop_tag      (stage_drop_tag_reg),
      .drop_status   (stage_drop_status_reg),
      .drop_iter     (stage_drop_iter_reg),
      .drop_move     (stage_drop_move_reg),
      .drop_cwidx    (stage_drop_cwidx_reg),
      .drop_addr     (stage_drop_addr_reg),
      .mvd_valid     (mvd_valid),
      .mvd_slot      (mvd_slot),
      .mvd_fail      (mvd_fail),
      .mvx_valid     (mvx_valid),
      .mvx_slot      (mvx_slot),
      .mvx_tag       (mvx_tag),
      .mvx_status    (mvx_status),
      .dmo_valid     (dmo_valid),
      .dmo_ready     (dmo_ready),
      .dmo_data      (dmo_data),
      .prt_valid     (prt_valid),
      .prt_ready     (prt_ready),
      .prt_data      (prt_data),
      .out_space     (out_space),
      .outputs_empty (outputs_empty)
  );

  wire job_move = (job_cwl[`MNF_CWL_PURPOSE] == `MNF_PURP_MOVE) && !pick_rcv;

  // Host codewords in the slots and decoders
  wire host_dispatch = dispatch && !pick_rcv;
  wire host_result = result_decoded && !result_rcv;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_flight_reg <= 5'd0;
    end else if (host_dispatch && !host_result) begin
      host_flight_reg <= host_flight_reg + 5'd1;
    end else if (host_result && !host_dispatch) begin
      host_flight_reg <= host_flight_reg - 5'd1;
    end
  end

  // Slot and context bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      slot0_valid_reg <= 1'b0;
      slot1_valid_reg <= 1'b0;
      assigned0_reg   <= 3'd0;
      assigned1_reg   <= 3'd0;
      tie_reg         <= 1'b0;
      ctx_busy_reg    <= {IDS{1'b0}};
      ctx_move_reg    <= {IDS{1'b0}};
    end else begin
      if (dispatch && to_slot0) slot0_valid_reg <= 1'b1;
      else if (dj0_fire) slot0_valid_reg <= 1'b0;
      if (to_slot1) slot1_valid_reg <= 1'b1;
      else if (dj1_fire) slot1_valid_reg <= 1'b0;

      if (dispatch && to_slot0 && !dr0_take) assigned0_reg <= assigned0_reg + 3'd1;
      else if (!(dispatch && to_slot0) && dr0_take) assigned0_reg <= assigned0_reg - 3'd1;
      if (to_slot1 && !dr1_take) assigned1_reg <= assigned1_reg + 3'd1;
      else if (!to_slot1 && dr1_take) assigned1_reg <= assigned1_reg - 3'd1;

      if (dispatch && (assigned0_reg == assigned1_reg) && slot0_open && slot1_open)
        tie_reg <= !tie_reg;

      if (dispatch) ctx_move_reg[ctx_pick_id] <= job_move;
      ctx_busy_reg <= (ctx_busy_reg | (dispatch ? ctx_pick : {IDS{1'b0}}))
                    & ~(decoded_take ? ({{(IDS - 1) {1'b0}}, 1'b1} << take_id) : {IDS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (dispatch && to_slot0) slot0_data_reg <= job_data;
    if (to_slot1) slot1_data_reg <= job_data;
    if (dispatch) begin
      ctx_reg[ctx_pick_id] <= {
        job_cwl[`MNF_CWL_TAG], job_cwl[`MNF_CWL_ADDR], job_cwl[`MNF_CWL_CWIDX], job_channel
      };
      info_reg[ctx_pick_id] <= {
        job_cwl[`MNF_CWL_NOCRC],
        job_cwl[`MNF_CWL_NORCV],
        pick_rcv,
        find_context,
        job_cwl[`MNF_CWL_ROW],
        job_cwl[`MNF_CWL_LUN]
      };
    end
  end

  // Jobs held per channel, for the soft reset. The output FIFOs carry no
  // channel, so a reset also waits for them to drain.
  reg  [JOBS_W-1:0] jobs_reg                                                   [0:NCH-1];
  reg  [   NCH-1:0] reset_done_reg;

  genvar channel;
  generate
    for (channel = 0; channel < NCH; channel = channel + 1) begin : g_channel
      // A host and a recovery codeword can arrive in the same cycle, and a
      // soft read can leave beside a decoded result, so both sides are sums.
      wire [1:0] arrive = {1'b0, cwl_valid[channel] && cwl_ready[channel]} +
                          {1'b0, rcl_valid[channel] && rcl_ready[channel]};
      wire [1:0] leave = {1'b0, raw_take && (head_channel == channel)} +
                         {1'b0, (soft_take || orphan_take) && (rq_channel == channel)} +
                         {1'b0, result_decoded && (result_channel == channel)};

      always @(posedge clk) begin
        if (!rst_n) begin
          jobs_reg[channel]       <= {JOBS_W{1'b0}};
          reset_done_reg[channel] <= 1'b0;
        end else begin
          jobs_reg[channel] <= jobs_reg[channel] + {{(JOBS_W - 2) {1'b0}}, arrive} - {{(JOBS_W - 2) {1'b0}}, leave};
          reset_done_reg[channel] <= ch_reset_req[channel] && (jobs_reg[channel] == {JOBS_W{1'b0}}) && outputs_empty;
        end
      end
    end
  endgenerate

  assign ch_reset_done = reset_done_reg;

endmodule
