`include "mnf_defs.vh"

// Recovery contexts of mnf_rr
//
// A codeword that fails its first decode waits in a pending table until one
// of four contexts is free and no other context works on its LUN. Failures
// that find the table full, or others ahead of them, wait in a spill FIFO
// in RAM deep enough for every codeword of every tag. The
// context then walks the retry ladder, one offset read per step through
// sched, and if every level fails takes one of two soft staging regions for
// three soft reads, then waits its turn at the single min-sum decoder. After
// that it may take the rebuild region and
// read the same codeword of every other page of the stripe, using the slots
// of idle contexts as extra member readers so that the reads of different
// dies overlap, and XOR the members together as they arrive. A passing step leaves the context holding its slot (or
// region) until buf reports that the codeword has gone to the host.
// REGEN_PARITY runs the same member walk four times, once per codeword, with
// an XOR context as the accumulator and no CRC check at the end. A codeword
// of a move is recovered into its relocation slot and reports its outcome
// through the lost-read path, so it never sends a dmo or a part.
module mnf_rr_rcv (
    input wire clk,
    input wire rst_n,

    // First-pass failure, from the result stage
    input  wire                     fail_valid,
    output wire [              4:0] pend_count,
    input  wire [   `MNF_TAG_W-1:0] fail_tag,
    input  wire [   `MNF_LUN_W-1:0] fail_lun,
    input  wire [   `MNF_ROW_W-1:0] fail_row,
    input  wire [              1:0] fail_cwidx,
    input  wire [              6:0] fail_iter,
    input  wire                     fail_move,
    input  wire [ `MNF_BADDR_W-1:0] fail_addr,
    input  wire                     fail_nocrc,

    // REGEN_PARITY commands
    input  wire                     rgn_valid,
    output wire                     rgn_ready,
    input  wire [   `MNF_TAG_W-1:0] rgn_tag,
    input  wire [   `MNF_LUN_W-1:0] rgn_lun,
    input  wire [   `MNF_ROW_W-1:0] rgn_row,

    // XOR context of a regeneration: taken when the walk starts, then
    // filled or given back
    input  wire [              7:0] xor_ctx_free,
    output wire                     xrg_take_valid,
    output wire [              2:0] xrg_take_ctx,
    output wire                     xrg_end_valid,
    output wire                     xrg_end_fill,
    output wire [              2:0] xrg_end_ctx,

    // Landed recovery codewords, looked up by LUN
    input  wire [   `MNF_LUN_W-1:0] find_lun,
    output wire                     find_hit,
    output wire [              1:0] find_context,
    output wire                     find_nocrc,
    input  wire                     soft_landed,

    // Outcome of a ladder decode or of the min-sum decode
    input  wire                     step_valid,
    input  wire                     step_soft,
    input  wire [              1:0] step_context,
    input  wire                     step_pass,
    input  wire [              6:0] step_iter,
    output wire                     step_final,
    output wire                     step_hold,
    output wire [   `MNF_TAG_W-1:0] step_tag,
    output wire [              1:0] step_cwidx,
    output wire [              6:0] step_iter_max,
    output wire [ `MNF_BADDR_W-1:0] step_addr,
    output wire [              1:0] soft_context,
    output wire                     step_move,

    // Recovery reads to sched
    output wire                     rcv_valid,
    input  wire                     rcv_ready,
    output wire [   `MNF_RCV_W-1:0] rcv_data,

    // Min-sum jobs
    output wire                     msj_valid,
    input  wire                     msj_ready,
    output wire [    `MNF_DJ_W-1:0] msj_data,

    // End of a recovery read in seq, and the part of one that landed nothing
    input  wire                     end_valid,
    input  wire [   `MNF_LUN_W-1:0] end_lun,
    input  wire [   `MNF_EVT_W-1:0] end_evt,
    output wire                     drop_valid,
    input  wire                     drop_ready,
    output wire [   `MNF_TAG_W-1:0] drop_tag,
    output wire [              7:0] drop_status,
    output wire [              6:0] drop_iter,
    output wire                     drop_move,
    output wire [              1:0] drop_cwidx,
    output wire [ `MNF_BADDR_W-1:0] drop_addr,

    // Slot sent to the host
    input  wire                     slot_free_valid,
    input  wire [ `MNF_BADDR_W-1:0] slot_free_addr,

    // Stripe of the command, looked up in q's command table
    output wire                     rlk_valid,
    input  wire                     rlk_ready,
    output wire [   `MNF_TAG_W-1:0] rlk_tag,
    input  wire                     rlr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `MNF_DSC_W-1:0] rlr_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Outcome of a rebuild
    output wire                     rbld_valid,
    input  wire                     rbld_ready,
    output wire                     rbld_pass,
    output wire [   `MNF_TAG_W-1:0] rbld_tag,
    output wire [              1:0] rbld_cwidx,
    output wire [              6:0] rbld_iter,

    // Rebuild accumulator
    output wire                     rr_req_valid,
    input  wire                     rr_req_ready,
    output wire                     rr_req_we,
    output wire [ `MNF_BADDR_W-1:0] rr_req_addr,
    output wire [  `MNF_WORD_W-1:0] rr_req_wdata,
    input  wire                     rr_rsp_valid,
    input  wire [  `MNF_WORD_W-1:0] rr_rsp_data,

    input  wire [`MNF_RRCFG_W-1:0] cfg_rr
);

  localparam CONTEXTS = 4;
  localparam PENDING = 16;
  localparam PEND_W = 4;
  localparam SPILL_DEPTH = 2048;
  localparam SPILL_W = 11;
  localparam TAG_W = `MNF_TAG_W;
  localparam LUN_W = `MNF_LUN_W;
  localparam ROW_W = `MNF_ROW_W;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam SOFT_READS = 3;
  localparam REGIONS = 2;
  localparam DIES = 64;
  localparam DIE_W = 6;
  localparam [ADDR_W-1:0] CW_WORDS = `MNF_CW_WORDS;

  // Stripe fields of a READ descriptor: the parity page's channel and target
  // in dword 3, the dies of the stripe in dwords 4 and 5
  localparam DSC_XOR = 8;
  localparam DSC_PARITY_CH = 96;
  localparam DSC_PARITY_TGT = 99;
  localparam DSC_DIES_LO = 128;
  // A move has its destination in dwords 3 and 4, so a MOVE with the XOR
  // flag names its source stripe in dwords 6 and 7 and the parity die in
  // dword 5
  localparam DSC_MOVE_DIES_LO = 192;
  localparam DSC_MOVE_PARITY = 160;

  localparam [3:0] C_IDLE = 4'd0;
  localparam [3:0] C_REQ = 4'd1;
  localparam [3:0] C_LAND = 4'd2;
  localparam [3:0] C_SOFT_WAIT = 4'd3;
  localparam [3:0] C_MS_JOB = 4'd4;
  localparam [3:0] C_MS_RUN = 4'd5;
  localparam [3:0] C_DMA = 4'd6;
  localparam [3:0] C_LOST = 4'd7;
  localparam [3:0] C_RB_WAIT = 4'd8;
  localparam [3:0] C_RB_LOOK = 4'd9;
  localparam [3:0] C_RB_NEXT = 4'd10;
  localparam [3:0] C_RB_ACC = 4'd11;
  localparam [3:0] C_RB_CHECK = 4'd12;
  localparam [3:0] C_RB_RESULT = 4'd13;
  localparam [3:0] C_CP_WAIT = 4'd14;
  localparam [3:0] C_CP_RUN = 4'd15;

  genvar g;
  integer i;

  // Configuration
  wire [3:0] levels = cfg_rr[`MNF_RRCFG_LEVELS];
  wire ladder_on = cfg_rr[`MNF_RRCFG_RETRY] && (levels != 4'd0);
  wire soft_on = cfg_rr[`MNF_RRCFG_SOFT];
  wire rebuild_on = cfg_rr[`MNF_RRCFG_REBUILD];

  // Pending table
  reg  [  PENDING-1:0] pend_valid_reg;
  reg  [    TAG_W-1:0] pend_tag_reg     [0:PENDING-1];
  reg  [    LUN_W-1:0] pend_lun_reg     [0:PENDING-1];
  reg  [    ROW_W-1:0] pend_row_reg     [0:PENDING-1];
  reg  [          1:0] pend_cwidx_reg   [0:PENDING-1];
  reg  [          6:0] pend_iter_reg    [0:PENDING-1];
  reg  [  PENDING-1:0] pend_move_reg;
  reg  [   ADDR_W-1:0] pend_addr_reg    [0:PENDING-1];
  reg  [  PENDING-1:0] pend_nocrc_reg;

  // Contexts
  reg  [          3:0] state_reg        [0:CONTEXTS-1];
  reg  [    TAG_W-1:0] tag_reg          [0:CONTEXTS-1];
  reg  [    LUN_W-1:0] lun_reg          [0:CONTEXTS-1];
  reg  [    LUN_W-1:0] read_lun_reg     [0:CONTEXTS-1];
  reg  [    ROW_W-1:0] row_reg          [0:CONTEXTS-1];
  reg  [          1:0] cwidx_reg        [0:CONTEXTS-1];
  reg  [          6:0] iter_reg         [0:CONTEXTS-1];
  reg  [          3:0] level_reg        [0:CONTEXTS-1];
  reg  [          1:0] read_reg         [0:CONTEXTS-1];
  reg  [ CONTEXTS-1:0] soft_reg;
  reg  [ CONTEXTS-1:0] rbld_reg;
  reg  [ CONTEXTS-1:0] member_ladder_reg;
  reg  [ CONTEXTS-1:0] parity_read_reg;
  reg  [ CONTEXTS-1:0] regen_reg;
  reg  [ CONTEXTS-1:0] claimed_reg;
  reg  [ CONTEXTS-1:0] move_reg;
  reg  [ CONTEXTS-1:0] nocrc_reg;
  reg  [   ADDR_W-1:0] move_addr_reg    [0:CONTEXTS-1];
  reg  [          7:0] lost_status_reg  [0:CONTEXTS-1];
  reg  [          1:0] flight_reg       [0:CONTEXTS-1];
  reg  [ CONTEXTS-1:0] region_reg;
  reg  [ CONTEXTS-1:0] member_reg;
  reg  [ CONTEXTS-1:0] helper_reg;

  // Min-sum decoder, held from its job to its result
  reg                  owner_valid_reg;
  reg  [          1:0] owner_reg;

  // Soft staging regions
  reg  [  REGIONS-1:0] region_valid_reg;
  reg  [          1:0] region_owner_reg [0:REGIONS-1];

  // Rebuild region, held by one context at a time
  reg                  rb_valid_reg;
  reg  [          1:0] rb_owner_reg;
  reg                  rb_look_sent_reg;
  reg  [     DIES-1:0] rb_dies_reg;
  reg  [    DIE_W-1:0] rb_parity_reg;
  reg                  rb_first_reg;
  reg                  rb_pass_reg;
  reg  [     DIES-1:0] rb_stripe_reg;
  reg  [          2:0] rb_xctx_reg;
  reg                  rb_walk_reg;
  reg                  rb_fail_reg;
  reg  [          7:0] rb_fail_status_reg;

  // Accumulate pass of a member
  reg                  acc_busy_reg;
  reg  [          1:0] acc_context_reg;

  // REGEN_PARITY waiting for a context
  reg                  rg_valid_reg;
  reg  [    TAG_W-1:0] rg_tag_reg;
  reg  [    LUN_W-1:0] rg_lun_reg;
  reg  [    ROW_W-1:0] rg_row_reg;

  wire [ CONTEXTS-1:0] context_free;
  wire [ CONTEXTS-1:0] context_req;
  wire [ CONTEXTS-1:0] context_wait_region;
  wire [ CONTEXTS-1:0] context_wait_ms;
  wire [ CONTEXTS-1:0] context_wait_rbld;
  wire [ CONTEXTS-1:0] context_wait_copy;
  wire [CONTEXTS-1:0] find_match;
  wire [CONTEXTS-1:0] end_match;
  wire [CONTEXTS-1:0] lost_match;
  wire [CONTEXTS-1:0] context_lost;
  wire [CONTEXTS-1:0] lun_conflict;
  wire [CONTEXTS-1:0] member_stop;
  wire [CONTEXTS-1:0] member_cancel;
  wire [CONTEXTS-1:0] member_end;
  wire [CONTEXTS-1:0] acc_wait;

  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_context_flags
      // A context is free again only when its last read has ended in seq
      assign context_free[g] = (state_reg[g] == C_IDLE) && (flight_reg[g] == 2'd0);
      // sched holds one recovery read per LUN, so a read waits while another
      // context has one in flight on the same LUN
      wire [CONTEXTS-1:0] other_read;
      genvar c;
      for (c = 0; c < CONTEXTS; c = c + 1) begin : g_other
        if (c == g) begin : g_self
          assign other_read[c] = 1'b0;
        end else begin : g_peer
          assign other_read[c] = (flight_reg[c] != 2'd0) && (read_lun_reg[c] == read_lun_reg[g]);
        end
      end
      assign lun_conflict[g] = |other_read;
      // Once a member of the walk has failed, the other members stop at
      // their next step
      assign member_stop[g] = rb_fail_reg && member_reg[g];
      assign context_req[g] = (state_reg[g] == C_REQ) && !lun_conflict[g] && !member_stop[g];
      // C_SOFT_WAIT waits for a region, or with the region held and all three
      // reads landed, for the decoder
      assign context_wait_region[g] = (state_reg[g] == C_SOFT_WAIT) && !soft_reg[g] && !lun_conflict[g] &&
                                      !member_stop[g];
      assign context_wait_ms[g] = (state_reg[g] == C_SOFT_WAIT) && soft_reg[g];
      assign context_wait_rbld[g] = (state_reg[g] == C_RB_WAIT) || (state_reg[g] == C_CP_WAIT);
      assign context_wait_copy[g] = (state_reg[g] == C_CP_WAIT);
      assign find_match[g] = (state_reg[g] == C_LAND) && (read_lun_reg[g] == find_lun);
      // With two reads in flight the ending one is the older, whose
      // codeword has already landed
      assign end_match[g] = end_valid && (flight_reg[g] != 2'd0) && (read_lun_reg[g] == end_lun);
      assign lost_match[g] = end_match[g] && (end_evt != `MNF_EVT_DONE) && (state_reg[g] == C_LAND) &&
                             (flight_reg[g] == 2'd1);
      assign context_lost[g] = (state_reg[g] == C_LOST);
      assign acc_wait[g] = (state_reg[g] == C_RB_ACC) && !(acc_busy_reg && (acc_context_reg == g));
      assign member_cancel[g] = member_stop[g] && ((state_reg[g] == C_REQ) || acc_wait[g] ||
                                                   ((state_reg[g] == C_SOFT_WAIT) && !soft_reg[g]));
    end
  endgenerate

  // Slot of a context and of a soft read
  function automatic [ADDR_W-1:0] slot_base(input [1:0] index);
    case (index)
      2'd0: slot_base = `MNF_REG_RCV_BASE;
      2'd1: slot_base = `MNF_REG_RCV_BASE + CW_WORDS;
      2'd2: slot_base = `MNF_REG_RCV_BASE + 2 * CW_WORDS;
      default: slot_base = `MNF_REG_RCV_BASE + 3 * CW_WORDS;
    endcase
  endfunction

  function automatic [ADDR_W-1:0] region_base(input region);
    region_base = region ? `MNF_REG_SOFT1_BASE : `MNF_REG_SOFT_BASE;
  endfunction

  function automatic [ADDR_W-1:0] soft_base(input region, input [1:0] index);
    case (index)
      2'd0: soft_base = region_base(region);
      2'd1: soft_base = region_base(region) + CW_WORDS;
      default: soft_base = region_base(region) + 2 * CW_WORDS;
    endcase
  endfunction

  // Pending entry to a free context, one a cycle. An entry whose LUN already
  // has a context waits, and entries behind it may go first.
  wire [PENDING-1:0] pend_free = ~pend_valid_reg;
  wire [PENDING-1:0] pend_put = pend_free & ~(pend_free - 1'b1);
  wire [PENDING-1:0] pend_ready;
  wire [PENDING-1:0] pend_pick = pend_ready & ~(pend_ready - 1'b1);
  wire [CONTEXTS-1:0] context_pick = context_free & ~(context_free - 1'b1);
  wire [CONTEXTS-1:0] rg_busy_lun;
  // A regeneration goes ahead of pending codewords
  wire rg_allocate = rg_valid_reg && !(|rg_busy_lun) && (|context_free);
  wire allocate = |pend_pick && |context_free && !rg_allocate;
  reg [PEND_W-1:0] pick_entry;
  reg [1:0] pick_context;

  generate
    for (g = 0; g < PENDING; g = g + 1) begin : g_pend_ready
      wire [CONTEXTS-1:0] busy_lun;
      genvar c;
      for (c = 0; c < CONTEXTS; c = c + 1) begin : g_busy
        assign busy_lun[c] = !context_free[c] && !helper_reg[c] && (lun_reg[c] == pend_lun_reg[g]);
      end
      assign pend_ready[g] = pend_valid_reg[g] && !(|busy_lun);
    end
  endgenerate

  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_rg_busy
      assign rg_busy_lun[g] = !context_free[g] && !helper_reg[g] && (lun_reg[g] == rg_lun_reg);
    end
  endgenerate

  assign rgn_ready = rst_n && !rg_valid_reg;
  wire rgn_take = rgn_valid && rgn_ready;

  always @* begin
    pick_entry   = {PEND_W{1'b0}};
    pick_context = 2'd0;
    for (i = 0; i < PENDING; i = i + 1) if (pend_pick[i]) pick_entry = i[PEND_W-1:0];
    for (i = 0; i < CONTEXTS; i = i + 1) if (context_pick[i]) pick_context = i[1:0];
  end

  // Table occupancy, for the testbench's hang dump
  reg [4:0] pend_ones;
  always @* begin
    pend_ones = 5'd0;
    for (i = 0; i < PENDING; i = i + 1) pend_ones = pend_ones + {4'd0, pend_valid_reg[i]};
  end

  assign pend_count = pend_ones;

  // Spill FIFO. We size it for every codeword of the 512 tags, so a failure
  // never waits and host codewords never wait for recovery. Entries reach
  // the table in failure order, one every three cycles at most.
  localparam RECORD_W = 1 + ADDR_W + 1 + 7 + 2 + ROW_W + LUN_W + TAG_W;

  reg  [  SPILL_W:0] spill_write_reg;
  reg  [  SPILL_W:0] spill_read_reg;
  reg                spill_fetch_reg;
  reg                spill_head_valid_reg;
  reg  [RECORD_W-1:0] spill_head_reg;
  wire [RECORD_W-1:0] spill_rdata;
  wire [RECORD_W-1:0] fail_record = {
    fail_nocrc, fail_addr, fail_move, fail_iter, fail_cwidx, fail_row, fail_lun, fail_tag
  };

  wire spill_stored = spill_write_reg != spill_read_reg;
  wire spill_empty = !spill_stored && !spill_fetch_reg && !spill_head_valid_reg;
  wire pend_full = &pend_valid_reg;
  wire fail_direct = fail_valid && spill_empty && !pend_full;
  wire spill_push = fail_valid && !fail_direct;
  wire spill_fetch = spill_stored && !spill_fetch_reg && !spill_head_valid_reg;
  wire spill_drain = spill_head_valid_reg && !pend_full;
  wire pend_enter = fail_direct || spill_drain;
  wire [RECORD_W-1:0] enter_record = spill_drain ? spill_head_reg : fail_record;

  mnf_ram_1r1w #(
      .DEPTH (SPILL_DEPTH),
      .WIDTH (RECORD_W),
      .ADDR_W(SPILL_W)
  ) u_spill (
      .clk  (clk),
      .re   (spill_fetch),
      .raddr(spill_read_reg[SPILL_W-1:0]),
      .rdata(spill_rdata),
      .we   (spill_push),
      .waddr(spill_write_reg[SPILL_W-1:0]),
      .wdata(fail_record)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      spill_write_reg      <= {(SPILL_W + 1) {1'b0}};
      spill_read_reg       <= {(SPILL_W + 1) {1'b0}};
      spill_fetch_reg      <= 1'b0;
      spill_head_valid_reg <= 1'b0;
    end else begin
      if (spill_push) spill_write_reg <= spill_write_reg + 1'b1;
      if (spill_fetch) spill_read_reg <= spill_read_reg + 1'b1;
      spill_fetch_reg <= spill_fetch;
      if (spill_fetch_reg) spill_head_valid_reg <= 1'b1;
      else if (spill_drain) spill_head_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (spill_fetch_reg) spill_head_reg <= spill_rdata;
  end

  // Recovery read requests, lowest context first
  wire [CONTEXTS-1:0] req_pick = context_req & ~(context_req - 1'b1);
  reg  [         1:0] req_context;
  always @* begin
    req_context = 2'd0;
    for (i = 0; i < CONTEXTS; i = i + 1) if (req_pick[i]) req_context = i[1:0];
  end

  wire [3:0] req_level = level_reg[req_context];
  wire [1:0] req_read = read_reg[req_context];
  wire req_soft = soft_reg[req_context];
  wire req_rbld = rbld_reg[req_context];
  wire req_default = req_rbld && !member_ladder_reg[req_context];
  reg [`MNF_RCV_W-1:0] rcv_word;

  // A stripe member is read first at the default offset, then down the
  // ladder. LEVEL stays nonzero so seq lands it in the slot without a
  // channel unit.
  always @* begin
    rcv_word                  = {`MNF_RCV_W{1'b0}};
    rcv_word[`MNF_RCV_TAG]    = tag_reg[req_context];
    rcv_word[`MNF_RCV_LUN]    = read_lun_reg[req_context];
    rcv_word[`MNF_RCV_ROW]    = row_reg[req_context];
    rcv_word[`MNF_RCV_CWIDX]  = cwidx_reg[req_context];
    rcv_word[`MNF_RCV_LEVEL]  = req_soft ? `MNF_RCV_SOFT_LEVEL : req_default ? 4'd1 : req_level + 4'd1;
    rcv_word[`MNF_RCV_ADDR]   = req_soft ? soft_base(region_reg[req_context], req_read) :
                                (move_reg[req_context] && !req_rbld) ? move_addr_reg[req_context] :
                                slot_base(req_context);
    rcv_word[`MNF_RCV_FADDR]  = cfg_rr[`MNF_RRCFG_FADDR];
    rcv_word[`MNF_RCV_FDATA]  = req_soft ? cfg_rr[`MNF_RRCFG_SOFT0+32*req_read+:32] :
                                req_default ? cfg_rr[`MNF_RRCFG_DEFAULT] :
                                cfg_rr[`MNF_RRCFG_LEVEL0+32*req_level+:32];
    rcv_word[`MNF_RCV_FDEF]   = cfg_rr[`MNF_RRCFG_DEFAULT];
  end

  assign rcv_valid = rst_n && (|context_req);
  assign rcv_data  = rcv_word;
  wire rcv_fire = rcv_valid && rcv_ready;

  // Landed codewords
  reg [1:0] find_index;
  always @* begin
    find_index = 2'd0;
    for (i = 0; i < CONTEXTS; i = i + 1) if (find_match[i]) find_index = i[1:0];
  end

  assign find_hit = |find_match;
  assign find_context = find_index;
  // The parity page's CRC slots hold the XOR of its members' CRCs. A read
  // with NO_CRC keeps it for its own ladder reads but not for stripe members.
  assign find_nocrc = parity_read_reg[find_index] || (nocrc_reg[find_index] && !rbld_reg[find_index]);

  // Step outcome. A stripe member that decodes goes into the accumulator,
  // and one that fails walks its own ladder and soft read but never a nested
  // rebuild. No member step sends anything here, nor does any step of a move.
  wire [1:0] step_index = step_soft ? owner_reg : step_context;
  wire step_rbld = rbld_reg[step_index];
  wire [6:0] iter_seen = iter_reg[step_index];
  wire [6:0] iter_max = (step_iter > iter_seen) ? step_iter : iter_seen;
  wire ladder_more = !step_soft && !step_rbld && ((level_reg[step_index] + 4'd1) < levels);
  wire go_soft = !step_soft && !step_rbld && !ladder_more && soft_on;
  wire go_rbld = !step_rbld && !ladder_more && !go_soft && rebuild_on;

  // Member steps
  wire member_ladder_more = step_rbld && !step_soft && ladder_on &&
                            (!member_ladder_reg[step_index] || ((level_reg[step_index] + 4'd1) < levels));
  wire member_go_soft = step_rbld && !step_soft && !member_ladder_more && soft_on;
  wire member_fail = step_rbld && !step_pass && !member_ladder_more && !member_go_soft;
  wire member_retry = step_valid && step_rbld && !step_pass && !member_fail;
  wire step_stop = step_rbld && rb_fail_reg;
  wire step_member_end = step_valid && step_rbld && (step_stop || member_fail);
  wire step_member_fail = step_valid && member_fail && !rb_fail_reg;

  assign step_final    = !step_pass && !step_rbld && !ladder_more && !go_soft && !go_rbld;
  assign step_hold     = step_rbld;
  assign step_tag      = tag_reg[step_index];
  assign step_cwidx    = cwidx_reg[step_index];
  assign step_iter_max = iter_max;
  assign step_addr     = step_soft ? region_base(region_reg[step_index]) : slot_base(step_index);
  assign soft_context  = owner_reg;
  assign step_move     = move_reg[step_index];

  // Soft region claim, round-robin over the waiting contexts, so every
  // context waits behind at most three others
  wire [CONTEXTS-1:0] region_grant;
  wire region_free = !(&region_valid_reg);
  wire free_region = region_valid_reg[0];
  wire region_claim = region_free && (|context_wait_region);

  mnf_rr_arb #(
      .N(CONTEXTS)
  ) u_region_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (context_wait_region),
      .advance(region_claim),
      .grant  (region_grant)
  );

  reg [1:0] region_index;
  always @* begin
    region_index = 2'd0;
    for (i = 0; i < CONTEXTS; i = i + 1) if (region_grant[i]) region_index = i[1:0];
  end

  // Decoder claim. Only the holders of the two regions can wait here, and a
  // context that has just had its result is not among them, so each waits
  // for one decode at most.
  wire [CONTEXTS-1:0] soft_pick = context_wait_ms & ~(context_wait_ms - 1'b1);
  wire soft_claim = !owner_valid_reg && (|context_wait_ms);
  reg [1:0] soft_index;
  always @* begin
    soft_index = 2'd0;
    for (i = 0; i < CONTEXTS; i = i + 1) if (soft_pick[i]) soft_index = i[1:0];
  end

  // Min-sum job of the decoder owner
  assign msj_valid = rst_n && owner_valid_reg && (state_reg[owner_reg] == C_MS_JOB);
  wire owner_nocrc = parity_read_reg[owner_reg] || (nocrc_reg[owner_reg] && !rbld_reg[owner_reg]);
  assign msj_data = {
    {(`MNF_DJ_W - 19) {1'b0}}, {2'b00, owner_reg}, !owner_nocrc, region_base(region_reg[owner_reg])
  };
  wire msj_fire = msj_valid && msj_ready;

  // A lost read ends its recovery with the status of the LUN operation. A
  // rebuild that loses a member read to a channel reset reports RBLD_ABORT.
  wire [CONTEXTS-1:0] drop_pick = context_lost & ~(context_lost - 1'b1);
  reg  [         1:0] drop_index;
  reg  [         1:0] end_index;
  reg  [         7:0] lost_status;
  always @* begin
    drop_index = 2'd0;
    end_index  = 2'd0;
    for (i = 0; i < CONTEXTS; i = i + 1) if (drop_pick[i]) drop_index = i[1:0];
    for (i = 0; i < CONTEXTS; i = i + 1) if (end_match[i]) end_index = i[1:0];
    case (end_evt)
      `MNF_EVT_ABORTED: lost_status = rbld_reg[end_index] ? `MNF_ST_RBLD_ABORT : `MNF_ST_ABORTED;
      `MNF_EVT_TIMEOUT: lost_status = `MNF_ST_TIMEOUT;
      default:          lost_status = `MNF_ST_LUN_FAILED;
    endcase
  end

  assign drop_valid  = rst_n && (|context_lost);
  assign drop_tag    = tag_reg[drop_index];
  assign drop_status = lost_status_reg[drop_index];
  assign drop_iter   = iter_reg[drop_index];
  assign drop_move   = move_reg[drop_index];
  assign drop_cwidx  = cwidx_reg[drop_index];
  assign drop_addr   = move_addr_reg[drop_index];
  wire drop_fire = drop_valid && drop_ready;

  wire [3:0] rb_state = state_reg[rb_owner_reg];
  wire acc_done;

  // A region is given back when its codeword has gone to the host, when the
  // decode fails, when a member has been accumulated from it or stopped, or
  // when its context ends on a lost read or a move's copy
  wire [REGIONS-1:0] region_release;
  wire [REGIONS-1:0] region_freed;
  generate
    for (g = 0; g < REGIONS; g = g + 1) begin : g_region_release
      wire [1:0] holder = region_owner_reg[g];
      wire freed = (state_reg[holder] == C_DMA) && slot_free_valid && (slot_free_addr == region_base(g));
      wire failed = step_valid && step_soft && !step_pass && (owner_reg == holder);
      wire dropped = drop_fire && (drop_index == holder);
      wire ended = member_end[holder] && soft_reg[holder];
      assign region_release[g] = region_valid_reg[g] && (freed || failed || dropped || ended);
      assign region_freed[g] = region_valid_reg[g] && freed;
    end
  endgenerate

  wire ms_release = step_valid && step_soft;

  // Rebuild region claim, lowest waiting context first
  wire [CONTEXTS-1:0] rb_pick = context_wait_rbld & ~(context_wait_rbld - 1'b1);
  wire rb_claim = !rb_valid_reg && (|context_wait_rbld);
  reg [1:0] rb_index;
  always @* begin
    rb_index = 2'd0;
    for (i = 0; i < CONTEXTS; i = i + 1) if (rb_pick[i]) rb_index = i[1:0];
  end


  // Stripe lookup
  assign rlk_valid = rst_n && rb_valid_reg && (rb_state == C_RB_LOOK) && !rb_look_sent_reg;
  assign rlk_tag   = tag_reg[rb_owner_reg];
  wire rlk_fire = rlk_valid && rlk_ready;
  wire rb_answer = rb_valid_reg && (rb_state == C_RB_LOOK) && rb_look_sent_reg && rlr_valid;

  wire [DIE_W-1:0] own_die = lun_reg[rb_owner_reg][LUN_W-1:1];
  wire own_lunsel = lun_reg[rb_owner_reg][0];
  wire [DIES-1:0] own_bit = {{(DIES - 1) {1'b0}}, 1'b1} << own_die;
  wire rb_move = move_reg[rb_owner_reg];
  wire [DIES-1:0] stripe_dies = (rb_move ? rlr_data[DSC_MOVE_DIES_LO+:DIES] : rlr_data[DSC_DIES_LO+:DIES]) &
                                ~own_bit;
  wire rb_regen = regen_reg[rb_owner_reg];
  wire stripe_named = (rlr_data[DSC_XOR] || rb_regen) && (stripe_dies != {DIES{1'b0}});

  // A regeneration needs a stripe and a context that reads free
  wire [2:0] answer_xctx = rlr_data[`MNF_DSC_XCTX];
  wire rg_answer = rb_answer && rb_regen;
  wire rg_start = rg_answer && stripe_named && xor_ctx_free[answer_xctx];
  wire [7:0] rg_refuse_status = !stripe_named ? `MNF_ST_INVALID : `MNF_ST_INV_CTX;

  // Next member, lowest die first
  wire [DIES-1:0] die_pick = rb_dies_reg & ~(rb_dies_reg - 1'b1);
  reg [DIE_W-1:0] die_index;
  always @* begin
    die_index = {DIE_W{1'b0}};
    for (i = 0; i < DIES; i = i + 1) if (die_pick[i]) die_index = i[DIE_W-1:0];
  end

  // The owner reads a member itself when it is free, and otherwise an idle
  // context that no pending codeword wants takes the member as a helper.
  // Helpers read with the owner's tag and row into their own slots.
  wire rb_next = rb_valid_reg && rb_walk_reg && (rb_state == C_RB_NEXT) && (flight_reg[rb_owner_reg] == 2'd0);
  wire walk_more = (rb_dies_reg != {DIES{1'b0}}) && !rb_fail_reg;
  wire rb_member = rb_next && walk_more;
  wire helper_spawn = rb_valid_reg && rb_walk_reg && walk_more && !rb_next && (|context_free) && !allocate &&
                      !rg_allocate;
  wire member_send = rb_member || helper_spawn;
  wire [1:0] member_context = rb_member ? rb_owner_reg : pick_context;

  // The walk ends once every member reader is back
  wire rb_done = rb_next && !walk_more && (member_reg == {CONTEXTS{1'b0}});
  wire rb_check = rb_done && !rb_fail_reg && !rb_regen;
  wire rg_walked = rb_done && !rb_fail_reg && rb_regen;
  wire rg_next_cw = rg_walked && (cwidx_reg[rb_owner_reg] != 2'd3);
  wire rg_filled = rg_walked && (cwidx_reg[rb_owner_reg] == 2'd3);
  wire rb_failed = rb_done && rb_fail_reg;
  wire rb_fail_result = rb_failed && !rb_regen && (rb_fail_status_reg == `MNF_ST_UNCORR);

  // Member failures. The first one decides the status, and a lost read
  // wins over an uncorrectable member in the same cycle.
  wire [CONTEXTS-1:0] member_lost = lost_match & member_reg;
  wire walk_fail = rb_walk_reg && !rb_fail_reg && ((|member_lost) || step_member_fail);
  wire [7:0] walk_fail_status = (|member_lost) ? lost_status : `MNF_ST_UNCORR;

  // Accumulate passes, one member at a time, lowest waiting context first
  wire [CONTEXTS-1:0] acc_ready = acc_wait & ~member_stop;
  wire [CONTEXTS-1:0] acc_pick = acc_ready & ~(acc_ready - 1'b1);
  wire acc_start = !acc_busy_reg && (|acc_pick);
  reg [1:0] acc_index;
  always @* begin
    acc_index = 2'd0;
    for (i = 0; i < CONTEXTS; i = i + 1) if (acc_pick[i]) acc_index = i[1:0];
  end
  wire [ADDR_W-1:0] acc_source = soft_reg[acc_index] ? region_base(region_reg[acc_index]) : slot_base(acc_index);
  wire acc_member_done = acc_done && acc_busy_reg;

  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_member_end
      assign member_end[g] = (step_member_end && (step_index == g)) || member_lost[g] || member_cancel[g] ||
                             (acc_member_done && (acc_context_reg == g));
    end
  endgenerate

  // The soft read of a move is corrected in the soft region, so it is
  // copied to the relocation slot under the rebuild region's accumulator
  wire copy_start = rb_valid_reg && (rb_state == C_CP_WAIT);
  wire acc_crc_ok;
  wire [1:0] rb_cwidx = cwidx_reg[rb_owner_reg];
  wire [ADDR_W-1:0] regen_acc = `MNF_REG_XOR_BASE + {2'd0, rb_xctx_reg, 9'd0} + {7'd0, rb_xctx_reg, 4'd0} +
                                {5'd0, rb_cwidx, 7'd0} + {10'd0, rb_cwidx, 2'd0};

  mnf_rr_rbld u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_acc   (acc_start || copy_start),
      .start_check (rb_check),
      .first       (rb_first_reg || copy_start),
      .src_addr    (copy_start ? region_base(region_reg[rb_owner_reg]) : acc_source),
      .acc_addr    (rb_regen ? regen_acc : rb_move ? move_addr_reg[rb_owner_reg] : `MNF_REG_RBLD_BASE),
      .done        (acc_done),
      .crc_ok      (acc_crc_ok),
      .rr_req_valid(rr_req_valid),
      .rr_req_ready(rr_req_ready),
      .rr_req_we   (rr_req_we),
      .rr_req_addr (rr_req_addr),
      .rr_req_wdata(rr_req_wdata),
      .rr_rsp_valid(rr_rsp_valid),
      .rr_rsp_data (rr_rsp_data)
  );

  // Rebuild outcome
  assign rbld_valid = rst_n && rb_valid_reg && (rb_state == C_RB_RESULT) && !rb_move;
  wire rb_move_end = rb_valid_reg && (rb_state == C_RB_RESULT) && rb_move;
  assign rbld_pass  = rb_pass_reg;
  assign rbld_tag   = tag_reg[rb_owner_reg];
  assign rbld_cwidx = cwidx_reg[rb_owner_reg];
  assign rbld_iter  = iter_reg[rb_owner_reg];
  wire rbld_fire = rbld_valid && rbld_ready;

  wire rb_freed = rb_valid_reg && (rb_state == C_DMA) && slot_free_valid &&
                  (slot_free_addr == `MNF_REG_RBLD_BASE);
  wire rb_release = rb_freed || (rbld_fire && !rb_pass_reg) ||
                    (drop_fire && rb_valid_reg && (rb_owner_reg == drop_index));

  // XOR context of a regeneration
  assign xrg_take_valid = rg_start;
  assign xrg_take_ctx   = answer_xctx;
  assign xrg_end_valid  = drop_fire && regen_reg[drop_index] && claimed_reg[drop_index];
  assign xrg_end_fill   = drop_status == `MNF_ST_OK;
  assign xrg_end_ctx    = rb_xctx_reg;

  // Pending table update
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {PENDING{1'b0}};
    end else begin
      pend_valid_reg <= (pend_valid_reg | (pend_enter ? pend_put : {PENDING{1'b0}})) &
                        ~(allocate ? pend_pick : {PENDING{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PENDING; i = i + 1) begin
      if (pend_enter && pend_put[i]) begin
        {pend_nocrc_reg[i], pend_addr_reg[i], pend_move_reg[i], pend_iter_reg[i], pend_cwidx_reg[i],
         pend_row_reg[i], pend_lun_reg[i], pend_tag_reg[i]} <= enter_record;
      end
    end
  end

  // Context steps
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        state_reg[i]  <= C_IDLE;
        flight_reg[i] <= 2'd0;
      end
      soft_reg         <= {CONTEXTS{1'b0}};
      rbld_reg         <= {CONTEXTS{1'b0}};
      member_ladder_reg <= {CONTEXTS{1'b0}};
      member_reg       <= {CONTEXTS{1'b0}};
      helper_reg       <= {CONTEXTS{1'b0}};
      rb_walk_reg      <= 1'b0;
      rb_fail_reg      <= 1'b0;
      acc_busy_reg     <= 1'b0;
      acc_context_reg  <= 2'd0;
      parity_read_reg  <= {CONTEXTS{1'b0}};
      owner_valid_reg  <= 1'b0;
      owner_reg        <= 2'd0;
      region_valid_reg <= {REGIONS{1'b0}};
      region_owner_reg[0] <= 2'd0;
      region_owner_reg[1] <= 2'd0;
      rb_valid_reg     <= 1'b0;
      rb_owner_reg     <= 2'd0;
      rb_look_sent_reg <= 1'b0;
      rb_first_reg     <= 1'b0;
      rb_pass_reg      <= 1'b0;
      regen_reg        <= {CONTEXTS{1'b0}};
      claimed_reg      <= {CONTEXTS{1'b0}};
      move_reg         <= {CONTEXTS{1'b0}};
      nocrc_reg        <= {CONTEXTS{1'b0}};
      rg_valid_reg     <= 1'b0;
    end else begin
      if (rgn_take) rg_valid_reg <= 1'b1;
      if (rg_allocate) begin
        rg_valid_reg <= 1'b0;
        state_reg[pick_context] <= C_RB_WAIT;
        soft_reg[pick_context] <= 1'b0;
        rbld_reg[pick_context] <= 1'b0;
        parity_read_reg[pick_context] <= 1'b0;
        regen_reg[pick_context] <= 1'b1;
        claimed_reg[pick_context] <= 1'b0;
        move_reg[pick_context] <= 1'b0;
        nocrc_reg[pick_context] <= 1'b0;
      end

      if (allocate) begin
        state_reg[pick_context] <= ladder_on ? C_REQ : soft_on ? C_SOFT_WAIT : C_RB_WAIT;
        soft_reg[pick_context]  <= 1'b0;
        rbld_reg[pick_context]  <= 1'b0;
        parity_read_reg[pick_context] <= 1'b0;
        regen_reg[pick_context] <= 1'b0;
        move_reg[pick_context]  <= pend_move_reg[pick_entry];
        nocrc_reg[pick_context] <= pend_nocrc_reg[pick_entry];
      end

      if (rcv_fire) state_reg[req_context] <= C_LAND;

      if (soft_landed && find_hit) begin
        state_reg[find_index] <= (read_reg[find_index] == SOFT_READS - 1) ? C_SOFT_WAIT : C_REQ;
      end

      if (step_valid) begin
        if (step_rbld && step_pass) state_reg[step_index] <= C_RB_ACC;
        else if (step_rbld) state_reg[step_index] <= member_ladder_more ? C_REQ : C_SOFT_WAIT;
        else if (step_pass && step_move) state_reg[step_index] <= step_soft ? C_CP_WAIT : C_LOST;
        else if (step_pass) state_reg[step_index] <= C_DMA;
        else if (ladder_more) state_reg[step_index] <= C_REQ;
        else if (go_soft) state_reg[step_index] <= C_SOFT_WAIT;
        else if (go_rbld) state_reg[step_index] <= C_RB_WAIT;
        else state_reg[step_index] <= step_move ? C_LOST : C_IDLE;
      end

      if (region_claim) begin
        region_valid_reg[free_region] <= 1'b1;
        region_owner_reg[free_region] <= region_index;
        region_reg[region_index] <= free_region;
        soft_reg[region_index] <= 1'b1;
        state_reg[region_index] <= C_REQ;
      end

      if (soft_claim) begin
        owner_valid_reg <= 1'b1;
        owner_reg <= soft_index;
        state_reg[soft_index] <= C_MS_JOB;
      end

      if (msj_fire) state_reg[owner_reg] <= C_MS_RUN;

      // Rebuild
      if (rb_claim) begin
        rb_valid_reg <= 1'b1;
        rb_owner_reg <= rb_index;
        rb_look_sent_reg <= 1'b0;
        rb_first_reg <= 1'b1;
        rb_pass_reg <= 1'b0;
        rb_walk_reg <= 1'b0;
        rb_fail_reg <= 1'b0;
        if (!context_wait_copy[rb_index]) begin
          soft_reg[rb_index]  <= 1'b0;
          state_reg[rb_index] <= C_RB_LOOK;
        end
      end
      if (copy_start) state_reg[rb_owner_reg] <= C_CP_RUN;
      if (acc_done && (rb_state == C_CP_RUN)) state_reg[rb_owner_reg] <= C_LOST;
      if (rb_move_end) state_reg[rb_owner_reg] <= C_LOST;
      if (rlk_fire) rb_look_sent_reg <= 1'b1;
      if (rb_answer && !rb_regen) state_reg[rb_owner_reg] <= stripe_named ? C_RB_NEXT : C_RB_RESULT;
      if (rg_answer) state_reg[rb_owner_reg] <= rg_start ? C_RB_NEXT : C_LOST;
      if ((rb_answer && !rb_regen && stripe_named) || rg_start) begin
        rb_walk_reg <= 1'b1;
        rbld_reg[rb_owner_reg] <= 1'b1;
      end
      if (rg_start) begin
        claimed_reg[rb_owner_reg] <= 1'b1;
        rb_first_reg <= 1'b1;
      end

      // Member readers
      if (member_send) begin
        rbld_reg[member_context] <= 1'b1;
        member_reg[member_context] <= 1'b1;
        member_ladder_reg[member_context] <= 1'b0;
        parity_read_reg[member_context] <= (die_index == rb_parity_reg);
        state_reg[member_context] <= C_REQ;
      end
      if (helper_spawn) begin
        helper_reg[pick_context]  <= 1'b1;
        soft_reg[pick_context]    <= 1'b0;
        regen_reg[pick_context]   <= 1'b0;
        claimed_reg[pick_context] <= 1'b0;
        move_reg[pick_context]    <= 1'b0;
        nocrc_reg[pick_context]   <= 1'b0;
      end
      if (walk_fail) begin
        rb_fail_reg <= 1'b1;
        rb_fail_status_reg <= walk_fail_status;
      end
      if (acc_start) begin
        acc_busy_reg <= 1'b1;
        acc_context_reg <= acc_index;
        rb_first_reg <= 1'b0;
      end
      if (acc_member_done) acc_busy_reg <= 1'b0;

      // End of the walk
      if (rb_check) state_reg[rb_owner_reg] <= C_RB_CHECK;
      if (rg_next_cw) rb_first_reg <= 1'b1;
      if (rb_done && !rg_next_cw) rb_walk_reg <= 1'b0;
      if (rg_filled) state_reg[rb_owner_reg] <= C_LOST;
      if (rb_failed) state_reg[rb_owner_reg] <= rb_fail_result ? C_RB_RESULT : C_LOST;
      if (member_retry && member_ladder_more) member_ladder_reg[step_index] <= 1'b1;

      if (acc_done && (rb_state == C_RB_CHECK)) begin
        rb_pass_reg <= acc_crc_ok;
        state_reg[rb_owner_reg] <= C_RB_RESULT;
      end
      if (rbld_fire) state_reg[rb_owner_reg] <= rb_pass_reg ? C_DMA : C_IDLE;

      for (i = 0; i < CONTEXTS; i = i + 1) begin
        if ((state_reg[i] == C_DMA) && !soft_reg[i] && !rbld_reg[i] && slot_free_valid &&
            (slot_free_addr == slot_base(i[1:0])))
          state_reg[i] <= C_IDLE;
      end
      for (i = 0; i < REGIONS; i = i + 1) begin
        if (region_freed[i]) state_reg[region_owner_reg[i]] <= C_IDLE;
      end
      if (rb_freed) state_reg[rb_owner_reg] <= C_IDLE;
      for (i = 0; i < CONTEXTS; i = i + 1) begin
        if (lost_match[i] && !member_reg[i]) state_reg[i] <= C_LOST;
        if (member_end[i]) begin
          state_reg[i]  <= helper_reg[i] ? C_IDLE : C_RB_NEXT;
          member_reg[i] <= 1'b0;
          helper_reg[i] <= 1'b0;
        end
        if ((rcv_fire && (req_context == i[1:0])) && !end_match[i])
          flight_reg[i] <= flight_reg[i] + 2'd1;
        else if (end_match[i] && !(rcv_fire && (req_context == i[1:0])))
          flight_reg[i] <= flight_reg[i] - 2'd1;
      end
      if (drop_fire) state_reg[drop_index] <= C_IDLE;
      if (ms_release) owner_valid_reg <= 1'b0;
      for (i = 0; i < REGIONS; i = i + 1) begin
        if (region_release[i]) begin
          region_valid_reg[i] <= 1'b0;
          soft_reg[region_owner_reg[i]] <= 1'b0;
        end
      end
      if (rb_release) rb_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rgn_take) begin
      rg_tag_reg <= rgn_tag;
      rg_lun_reg <= rgn_lun;
      rg_row_reg <= rgn_row;
    end
    if (rg_allocate) begin
      tag_reg[pick_context]      <= rg_tag_reg;
      lun_reg[pick_context]      <= rg_lun_reg;
      read_lun_reg[pick_context] <= rg_lun_reg;
      row_reg[pick_context]      <= rg_row_reg;
      cwidx_reg[pick_context]    <= 2'd0;
      iter_reg[pick_context]     <= 7'd0;
      level_reg[pick_context]    <= 4'd0;
    end
    if (allocate) begin
      tag_reg[pick_context]      <= pend_tag_reg[pick_entry];
      lun_reg[pick_context]      <= pend_lun_reg[pick_entry];
      read_lun_reg[pick_context] <= pend_lun_reg[pick_entry];
      row_reg[pick_context]      <= pend_row_reg[pick_entry];
      cwidx_reg[pick_context]    <= pend_cwidx_reg[pick_entry];
      iter_reg[pick_context]     <= pend_iter_reg[pick_entry];
      level_reg[pick_context]    <= 4'd0;
      move_addr_reg[pick_context] <= pend_addr_reg[pick_entry];
    end
    if (soft_landed && find_hit) read_reg[find_index] <= read_reg[find_index] + 2'd1;
    // Member decodes do not count towards the codeword's iterations
    if (step_valid && !step_rbld) begin
      iter_reg[step_index] <= iter_max;
      if (ladder_more) level_reg[step_index] <= level_reg[step_index] + 4'd1;
    end
    if (member_retry && member_ladder_more)
      level_reg[step_index] <= member_ladder_reg[step_index] ? level_reg[step_index] + 4'd1 : 4'd0;
    if (region_claim) read_reg[region_index] <= 2'd0;
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      if (lost_match[i]) lost_status_reg[i] <= lost_status;
    end
    if (rg_answer && !rg_start) lost_status_reg[rb_owner_reg] <= rg_refuse_status;
    if (rb_failed) lost_status_reg[rb_owner_reg] <= rb_fail_status_reg;
    if (rg_filled) lost_status_reg[rb_owner_reg] <= `MNF_ST_OK;
    // A move's outcome: OK once its codeword is in the relocation slot
    if (step_valid && step_move && !step_rbld && (step_pass || step_final))
      lost_status_reg[step_index] <= step_pass ? `MNF_ST_OK : `MNF_ST_UNCORR;
    if (rb_move_end) lost_status_reg[rb_owner_reg] <= rb_pass_reg ? `MNF_ST_OK : `MNF_ST_UNCORR;
    if (rb_answer) begin
      rb_dies_reg   <= stripe_dies;
      rb_stripe_reg <= stripe_dies;
      rb_xctx_reg   <= answer_xctx;
      // The regenerated die itself is never walked, so no member is read as
      // the parity page
      rb_parity_reg <= rb_regen ? own_die :
                       rb_move ? rlr_data[DSC_MOVE_PARITY+:DIE_W] :
                       {rlr_data[DSC_PARITY_CH+:3], rlr_data[DSC_PARITY_TGT+:3]};
    end
    if (rg_next_cw) begin
      rb_dies_reg <= rb_stripe_reg;
      cwidx_reg[rb_owner_reg] <= rb_cwidx + 2'd1;
    end
    if (member_send) begin
      rb_dies_reg <= rb_dies_reg & ~die_pick;
      read_lun_reg[member_context] <= {die_index, own_lunsel};
    end
    if (helper_spawn) begin
      tag_reg[pick_context]   <= tag_reg[rb_owner_reg];
      lun_reg[pick_context]   <= {die_index, own_lunsel};
      row_reg[pick_context]   <= row_reg[rb_owner_reg];
      cwidx_reg[pick_context] <= rb_cwidx;
      iter_reg[pick_context]  <= 7'd0;
      level_reg[pick_context] <= 4'd0;
    end
  end

endmodule
