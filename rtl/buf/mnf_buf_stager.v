// Program stager
//
// Sixteen job slots run staging jobs side by side. A host job looks up its
// descriptor, takes the four units of its channel one at a time as they free,
// reads each scatter entry as soon as its unit is in and the page's 512
// metadata bytes once all four are, and when all 528 words are in the buffer
// without error runs the encode job and then, with XEN, the XOR accumulation
// before std goes to sched. A relocation job encodes its slot in place, and
// an XOR-context job copies the context into four units and encodes it. A job
// for a LUN that already has a staged program waiting for seq is the next
// plane of a group, and it starts on its units ahead of the other new jobs of
// its channel.
`include "mnf_defs.vh"

module mnf_buf_stager #(
    parameter SLOTS  = 16,
    parameter SLOT_W = 4
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [              `MNF_NCH-1:0] ch_reset_req,
    output wire [              `MNF_NCH-1:0] chan_busy,
    // sched
    input  wire                              stg_valid,
    output wire                              stg_ready,
    // Reserved fields and the job-done error bit are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `MNF_STG_W-1:0] stg_data,
    output wire                              std_valid,
    input  wire                              std_ready,
    output wire [            `MNF_STD_W-1:0] std_data,
    // std entering the output slice
    output wire                              std_push,
    output wire [            `MNF_STD_W-1:0] std_push_data,
    // Parts to q
    output wire                              prt_valid,
    input  wire                              prt_ready,
    output wire [            `MNF_PRT_W-1:0] prt_data,
    // Encoder and XOR
    output wire                              ej_valid,
    input  wire                              ej_ready,
    output wire [             `MNF_EJ_W-1:0] ej_data,
    input  wire                              ejd_valid,
    output wire                              ejd_ready,
    input  wire [             `MNF_JD_W-1:0] ejd_data,
    output wire                              xj_valid,
    input  wire                              xj_ready,
    output wire [             `MNF_XJ_W-1:0] xj_data,
    input  wire                              xjd_valid,
    output wire                              xjd_ready,
    input  wire [             `MNF_JD_W-1:0] xjd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                       7:0] xor_ctx_pending,
    // Units of staged programs that seq has not taken yet
    input  wire [`MNF_NCH*`MNF_UNITS_CH-1:0] staged_units,
    // Unit allocator
    output wire [              `MNF_NCH-1:0] stage_req,
    input  wire [              `MNF_NCH-1:0] stage_grant,
    input  wire [  `MNF_NCH*`MNF_UNIT_W-1:0] stage_unit,
    output wire                              stage_free_valid,
    output wire [             `MNF_CH_W-1:0] stage_free_chan,
    output wire [         `MNF_UNITS_CH-1:0] stage_free_mask,
    // Descriptor lookup
    output wire                              lkp_valid,
    input  wire                              lkp_ready,
    output wire [            `MNF_TAG_W-1:0] lkp_tag,
    output wire [                SLOT_W-1:0] lkp_slot,
    input  wire                              lkr_valid,
    input  wire [                SLOT_W-1:0] lkr_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `MNF_DSC_W-1:0] lkr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // AXI read bursts
    output wire                              ar_valid,
    input  wire                              ar_ready,
    output wire [                      63:0] ar_addr,
    output wire [                       7:0] ar_len,
    output wire                              ar_meta,
    output wire [                SLOT_W-1:0] ar_slot,
    output wire [          `MNF_BADDR_W-1:0] ar_dest,
    output wire [  SLOTS*4*`MNF_BADDR_W-1:0] slot_unit_base,
    input  wire                              beat_valid,
    input  wire [                SLOT_W-1:0] beat_slot,
    input  wire                              err_valid,
    input  wire [                SLOT_W-1:0] err_slot
);

  localparam NCH = `MNF_NCH;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam TAG_W = `MNF_TAG_W;
  localparam UNIT_W = `MNF_UNIT_W;
  localparam UNITS = `MNF_UNITS_CH;
  localparam [9:0] PAGE_BEATS = 10'd528;
  localparam [ADDR_W-1:0] RELOC_BASE = `MNF_REG_RELOC_BASE;
  localparam [ADDR_W-1:0] RELOC_SIZE = 14'd576;
  localparam [ADDR_W-1:0] CW_WORDS = `MNF_CW_WORDS;
  localparam [2:0] META_ENTRY = 3'd4;
  localparam [6:0] META_LAST_START = 7'd112;

  // Slot states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_ALLOC = 4'd1;
  localparam [3:0] ST_LOOKUP = 4'd2;
  localparam [3:0] ST_LOOKUP_WAIT = 4'd3;
  localparam [3:0] ST_FETCH = 4'd4;
  localparam [3:0] ST_LAND = 4'd5;
  localparam [3:0] ST_ENC = 4'd6;
  localparam [3:0] ST_ENC_WAIT = 4'd7;
  localparam [3:0] ST_XOR = 4'd8;
  localparam [3:0] ST_XOR_WAIT = 4'd9;
  localparam [3:0] ST_FREE = 4'd10;
  localparam [3:0] ST_PART = 4'd11;
  localparam [3:0] ST_DONE = 4'd12;
  localparam [3:0] ST_XWAIT = 4'd13;
  localparam [3:0] ST_DRAIN = 4'd14;

  // Slot state
  reg [         3:0] state_reg [  0:SLOTS-1];
  reg [   TAG_W-1:0] tag_reg   [  0:SLOTS-1];
  reg [         2:0] chan_reg  [  0:SLOTS-1];
  reg [         3:0] lun_reg   [  0:SLOTS-1];
  reg [         1:0] src_reg   [  0:SLOTS-1];
  reg [         2:0] ctx_reg   [  0:SLOTS-1];
  reg [   SLOTS-1:0] xen_reg;
  reg [   SLOTS-1:0] nocrc_reg;
  reg [   SLOTS-1:0] err_reg;
  reg [   SLOTS-1:0] abort_reg;
  reg [   SLOTS-1:0] half_reg;
  reg [         2:0] entry_reg [  0:SLOTS-1];
  reg [         9:0] beats_reg [  0:SLOTS-1];
  reg [         9:0] issued_reg[  0:SLOTS-1];
  reg [         2:0] count_reg [  0:SLOTS-1];
  reg [   UNITS-1:0] units_reg [  0:SLOTS-1];
  reg [ADDR_W*4-1:0] base_reg  [  0:SLOTS-1];
  reg [        63:0] sg_reg    [0:SLOTS*4-1];
  reg [        63:0] meta_reg  [  0:SLOTS-1];

  function [ADDR_W-1:0] unit_base;
    input [2:0] chan;
    input [UNIT_W-1:0] unit;
    begin
      unit_base = {1'b0, chan, 10'd0} + {4'd0, chan, 7'd0} + {4'd0, unit, 7'd0} +
          {7'd0, unit, 4'd0};
    end
  endfunction


  // A host job with XEN was counted as a member when q fetched it, so it
  // ends with an ACC or, after an error, a CANCEL
  reg [SLOTS-1:0] stripe_member;

  always @(*) begin : member_view
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      stripe_member[s] = xen_reg[s] && (src_reg[s] == `MNF_SRC_HOST);
    end
  end

  // State views
  reg [SLOTS-1:0] in_lookup;
  reg [SLOTS-1:0] in_fetch;
  reg [SLOTS-1:0] in_enc;
  reg [SLOTS-1:0] in_xor;
  reg [SLOTS-1:0] in_free;
  reg [SLOTS-1:0] in_part;
  reg [SLOTS-1:0] in_done;
  reg [SLOTS-1:0] idle_slot;
  reg [SLOTS-1:0] want_unit;
  reg [SLOTS-1:0] partial;
  reg [SLOTS-1:0] cut_short;
  reg [SLOTS-1:0] ejd_hit;
  reg [SLOTS-1:0] xjd_hit;
  reg [  NCH-1:0] busy_chan;

  always @(*) begin : slot_views
    integer s;
    busy_chan = {NCH{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      in_lookup[s] = state_reg[s] == ST_LOOKUP;
      want_unit[s] = (count_reg[s] != 3'd4) &&
          ((state_reg[s] == ST_ALLOC) || (state_reg[s] == ST_FETCH));
      partial[s] = want_unit[s] && (count_reg[s] != 3'd0);
      cut_short[s] = partial[s] && ch_reset_req[chan_reg[s]];
      in_fetch[s] = (state_reg[s] == ST_FETCH) && !cut_short[s] &&
          ((count_reg[s] == 3'd4) || (entry_reg[s] < count_reg[s]));
      in_enc[s] = state_reg[s] == ST_ENC;
      in_xor[s] = state_reg[s] == ST_XOR;
      in_free[s] = state_reg[s] == ST_FREE;
      in_part[s] = state_reg[s] == ST_PART;
      in_done[s] = state_reg[s] == ST_DONE;
      idle_slot[s] = state_reg[s] == ST_IDLE;
      ejd_hit[s]   = ejd_valid && (state_reg[s] == ST_ENC_WAIT) &&
          (tag_reg[s] == ejd_data[`MNF_JD_TAG]);
      xjd_hit[s]   = xjd_valid && (state_reg[s] == ST_XOR_WAIT) &&
          (tag_reg[s] == xjd_data[`MNF_JD_TAG]);
      if (!idle_slot[s] && (src_reg[s] != `MNF_SRC_RELOC)) busy_chan[chan_reg[s]] = 1'b1;
    end
  end

  assign chan_busy = busy_chan;
  assign ejd_ready = 1'b1;
  assign xjd_ready = 1'b1;

  // New job into the lowest idle slot
  reg [SLOT_W-1:0] new_slot;

  always @(*) begin : idle_pick
    integer s;
    new_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (idle_slot[s]) new_slot = s[SLOT_W-1:0];
    end
  end

  wire       stg_take = stg_valid && stg_ready;
  wire [1:0] stg_src = stg_data[`MNF_STG_SRC];
  wire       stg_rslot = stg_data[`MNF_STG_RSLOT];

  assign stg_ready = |idle_slot;

  // Unit grants
  //
  // A slot that holds part of its four units gets every unit of its channel
  // until it has all four, so at most one job per channel holds a part set.
  // Two part sets could otherwise hold every unit between them while each
  // waits for the other. Among the jobs that wait for their first unit, the
  // next plane of a group goes first and the others start in turn.
  reg  [    SLOTS-1:0] alloc_hit;
  wire [      NCH-1:0] alloc_req;
  reg  [NCH*SLOTS-1:0] chan_start;
  reg  [NCH*SLOTS-1:0] chan_fill;
  wire [NCH*SLOTS-1:0] chan_hit;
  reg  [    SLOTS-1:0] later_reg;

  always @(*) begin : unit_want
    integer c;
    integer s;
    for (c = 0; c < NCH; c = c + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        chan_start[c*SLOTS+s] = want_unit[s] && (count_reg[s] == 3'd0) && (chan_reg[s] == c[2:0]);
        chan_fill[c*SLOTS+s]  = partial[s] && (chan_reg[s] == c[2:0]);
      end
    end
  end

  genvar pick_chan;
  generate
    for (pick_chan = 0; pick_chan < NCH; pick_chan = pick_chan + 1) begin : g_pick
      mnf_buf_unit_pick #(
          .SLOTS(SLOTS)
      ) u_pick (
          .clk  (clk),
          .rst_n(rst_n),
          .start(chan_start[pick_chan*SLOTS+:SLOTS]),
          .fill (chan_fill[pick_chan*SLOTS+:SLOTS]),
          .later(later_reg),
          .cut  (ch_reset_req[pick_chan]),
          .grant(stage_grant[pick_chan]),
          .req  (alloc_req[pick_chan]),
          .hit  (chan_hit[pick_chan*SLOTS+:SLOTS])
      );
    end
  endgenerate

  always @(*) begin : unit_grant
    integer c;
    alloc_hit = {SLOTS{1'b0}};
    for (c = 0; c < NCH; c = c + 1) alloc_hit = alloc_hit | chan_hit[c*SLOTS+:SLOTS];
  end

  // Next plane of a group
  //
  // The units of a staged program carry its LUN from the std push until seq
  // takes it or they are freed. sched stages the next member of a group only
  // once the member before it is staged, and that member waits for the next
  // one's std before it goes to seq, so a job that finds a staged program of
  // its own LUN is a later plane. The flag is registered, so it comes a cycle
  // after the slot starts waiting for its first unit.
  reg [      3:0] unit_lun  [0:NCH*UNITS-1];
  reg [SLOTS-1:0] lun_staged;

  always @(*) begin : later_match
    integer s;
    integer u;
    for (s = 0; s < SLOTS; s = s + 1) begin
      lun_staged[s] = 1'b0;
      for (u = 0; u < UNITS; u = u + 1) begin
        if (staged_units[chan_reg[s]*UNITS+u] && (unit_lun[chan_reg[s]*UNITS+u] == lun_reg[s])) begin
          lun_staged[s] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : later_flag
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!rst_n) later_reg[s] <= 1'b0;
      else later_reg[s] <= lun_staged[s] && (state_reg[s] == ST_ALLOC) && (count_reg[s] == 3'd0);
    end
  end

  assign stage_req = alloc_req;

  // Lookup pick
  wire [ SLOTS-1:0] lookup_grant;
  reg  [SLOT_W-1:0] lookup_index;
  wire [ SLOTS-1:0] lookup_take = lookup_grant & {SLOTS{lkp_ready}};

  mnf_rr_arb #(
      .N(SLOTS)
  ) u_lookup_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_lookup),
      .advance(lkp_ready),
      .grant  (lookup_grant)
  );

  always @(*) begin : lookup_pick
    integer s;
    lookup_index = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (lookup_grant[s]) lookup_index = s[SLOT_W-1:0];
    end
  end

  assign lkp_valid = |in_lookup;
  assign lkp_tag   = tag_reg[lookup_index];
  assign lkp_slot  = lookup_index;

  // Burst engine
  //
  // One burst is built at a time in four steps (pick a slot, load its
  // pointer, work out the burst, send it), so no cycle holds both the slot
  // mux and the page-address increment. Four cycles a burst is far more
  // than the AR rate needs.
  localparam [1:0] F_PICK = 2'd0;
  localparam [1:0] F_LOAD = 2'd1;
  localparam [1:0] F_CALC = 2'd2;
  localparam [1:0] F_SEND = 2'd3;

  wire [ SLOTS-1:0] fetch_grant;
  reg  [SLOT_W-1:0] fetch_index;
  reg  [       1:0] fetch_step_reg;
  reg  [SLOT_W-1:0] fetch_slot_reg;
  reg  [      63:0] fetch_ptr_reg;
  reg  [ADDR_W-1:0] fetch_base_reg;
  reg               fetch_meta_reg;
  reg               fetch_half_reg;
  reg  [      63:0] burst_addr_reg;
  reg  [       7:0] burst_len_reg;
  reg  [ADDR_W-1:0] burst_dest_reg;
  reg               burst_final_reg;
  reg               burst_to_half_reg;
  reg  [ SLOTS-1:0] fetch_take;

  mnf_rr_arb #(
      .N(SLOTS)
  ) u_fetch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_fetch),
      .advance(fetch_step_reg == F_PICK),
      .grant  (fetch_grant)
  );

  always @(*) begin : fetch_pick
    integer s;
    fetch_index = {SLOT_W{1'b0}};
    fetch_take  = {SLOTS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (fetch_grant[s]) fetch_index = s[SLOT_W-1:0];
    end
    if ((fetch_step_reg == F_SEND) && ar_ready) fetch_take[fetch_slot_reg] = 1'b1;
  end

  // The burst engine holds its slot from the pick to the send
  reg [SLOTS-1:0] fetch_busy;

  always @(*) begin : fetch_hold
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      fetch_busy[s] = (fetch_step_reg != F_PICK) && (fetch_slot_reg == s[SLOT_W-1:0]);
    end
  end

  wire [2:0] load_entry = entry_reg[fetch_slot_reg];
  wire [6:0] fetch_off = fetch_ptr_reg[11:5];
  wire [7:0] fetch_rest = 8'd128 - {1'b0, fetch_off};
  wire [63:0] fetch_next_page = {fetch_ptr_reg[63:12] + 52'd1, 12'd0};
  wire meta_split = fetch_off > META_LAST_START;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_step_reg <= F_PICK;
    end else begin
      case (fetch_step_reg)
        F_PICK:  if (|in_fetch) fetch_step_reg <= F_LOAD;
        F_LOAD:  fetch_step_reg <= F_CALC;
        F_CALC:  fetch_step_reg <= F_SEND;
        default: if (ar_ready) fetch_step_reg <= F_PICK;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fetch_step_reg == F_PICK) fetch_slot_reg <= fetch_index;
    if (fetch_step_reg == F_LOAD) begin
      fetch_meta_reg <= load_entry == META_ENTRY;
      fetch_half_reg <= half_reg[fetch_slot_reg];
      fetch_ptr_reg  <= (load_entry == META_ENTRY) ? meta_reg[fetch_slot_reg] :
          sg_reg[{fetch_slot_reg, load_entry[1:0]}];
      fetch_base_reg <= base_reg[fetch_slot_reg][load_entry[1:0]*ADDR_W+:ADDR_W];
    end
    if (fetch_step_reg == F_CALC) begin
      burst_addr_reg    <= fetch_ptr_reg;
      burst_len_reg     <= {1'b0, ~fetch_off};
      burst_dest_reg    <= fetch_base_reg;
      burst_final_reg   <= 1'b0;
      burst_to_half_reg <= 1'b0;
      if (!fetch_meta_reg) begin
        if (!fetch_half_reg) begin
          burst_to_half_reg <= fetch_off != 7'd0;
        end else begin
          burst_addr_reg <= fetch_next_page;
          burst_len_reg  <= {1'b0, fetch_off} - 8'd1;
          burst_dest_reg <= fetch_base_reg + {{(ADDR_W - 8) {1'b0}}, fetch_rest};
        end
      end else begin
        burst_dest_reg <= {ADDR_W{1'b0}};
        if (!fetch_half_reg) begin
          if (meta_split) begin
            burst_to_half_reg <= 1'b1;
          end else begin
            burst_len_reg   <= 8'd15;
            burst_final_reg <= 1'b1;
          end
        end else begin
          burst_addr_reg  <= fetch_next_page;
          burst_len_reg   <= {1'b0, fetch_off} - {1'b0, META_LAST_START} - 8'd1;
          burst_dest_reg  <= {{(ADDR_W - 4) {1'b0}}, fetch_rest[3:0]};
          burst_final_reg <= 1'b1;
        end
      end
    end
  end

  assign ar_valid = fetch_step_reg == F_SEND;
  assign ar_meta  = fetch_meta_reg;
  assign ar_slot  = fetch_slot_reg;
  assign ar_dest  = burst_dest_reg;
  assign ar_len   = burst_len_reg;
  assign ar_addr  = burst_addr_reg;

  generate
    genvar slot_index;
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_base
      assign slot_unit_base[slot_index*4*ADDR_W+:4*ADDR_W] = base_reg[slot_index];
    end
  endgenerate

  // Encode job pick
  wire [    SLOTS-1:0] enc_grant;
  reg  [   SLOT_W-1:0] enc_index;
  wire                 ej_slice_ready;
  wire [    SLOTS-1:0] enc_take = enc_grant & {SLOTS{ej_slice_ready}};
  reg  [`MNF_EJ_W-1:0] ej_pick;

  mnf_rr_arb #(
      .N(SLOTS)
  ) u_enc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_enc),
      .advance(ej_slice_ready),
      .grant  (enc_grant)
  );

  always @(*) begin : enc_pick
    integer s;
    enc_index = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (enc_grant[s]) enc_index = s[SLOT_W-1:0];
    end
    ej_pick                = {`MNF_EJ_W{1'b0}};
    ej_pick[`MNF_EJ_TAG]   = tag_reg[enc_index];
    ej_pick[`MNF_EJ_NOCRC] = nocrc_reg[enc_index];
    ej_pick[`MNF_EJ_CW0]   = base_reg[enc_index][0*ADDR_W+:ADDR_W];
    ej_pick[`MNF_EJ_CW1]   = base_reg[enc_index][1*ADDR_W+:ADDR_W];
    ej_pick[`MNF_EJ_CW2]   = base_reg[enc_index][2*ADDR_W+:ADDR_W];
    ej_pick[`MNF_EJ_CW3]   = base_reg[enc_index][3*ADDR_W+:ADDR_W];
  end

  mnf_skid #(
      .WIDTH(`MNF_EJ_W)
  ) u_ej_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(|in_enc),
      .s_ready(ej_slice_ready),
      .s_data (ej_pick),
      .m_valid(ej_valid),
      .m_ready(ej_ready),
      .m_data (ej_data)
  );

  // XOR job pick
  wire [    SLOTS-1:0] xor_grant;
  reg  [   SLOT_W-1:0] xor_index;
  wire                 xj_slice_ready;
  wire [    SLOTS-1:0] xor_take = xor_grant & {SLOTS{xj_slice_ready}};
  reg  [`MNF_XJ_W-1:0] xj_pick;

  mnf_rr_arb #(
      .N(SLOTS)
  ) u_xor_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_xor),
      .advance(xj_slice_ready),
      .grant  (xor_grant)
  );

  always @(*) begin : xor_pick
    integer s;
    xor_index = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (xor_grant[s]) xor_index = s[SLOT_W-1:0];
    end
    xj_pick = {`MNF_XJ_W{1'b0}};
    xj_pick[`MNF_XJ_TAG] = tag_reg[xor_index];
    xj_pick[`MNF_XJ_CTX] = ctx_reg[xor_index];
    xj_pick[`MNF_XJ_MODE] = (src_reg[xor_index] == `MNF_SRC_XOR) ? `MNF_XMODE_COPY :
        err_reg[xor_index] ? `MNF_XMODE_CANCEL : `MNF_XMODE_ACC;
    xj_pick[`MNF_XJ_CW0] = base_reg[xor_index][0*ADDR_W+:ADDR_W];
    xj_pick[`MNF_XJ_CW1] = base_reg[xor_index][1*ADDR_W+:ADDR_W];
    xj_pick[`MNF_XJ_CW2] = base_reg[xor_index][2*ADDR_W+:ADDR_W];
    xj_pick[`MNF_XJ_CW3] = base_reg[xor_index][3*ADDR_W+:ADDR_W];
  end

  mnf_skid #(
      .WIDTH(`MNF_XJ_W)
  ) u_xj_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(|in_xor),
      .s_ready(xj_slice_ready),
      .s_data (xj_pick),
      .m_valid(xj_valid),
      .m_ready(xj_ready),
      .m_data (xj_data)
  );

  // Part pick, INPAR after accumulation or HOST_BUS after an AXI error
  wire [     SLOTS-1:0] part_grant;
  reg  [    SLOT_W-1:0] part_index;
  wire                  prt_slice_ready;
  wire [     SLOTS-1:0] part_take = part_grant & {SLOTS{prt_slice_ready}};
  reg  [`MNF_PRT_W-1:0] prt_pick;

  mnf_rr_arb #(
      .N(SLOTS)
  ) u_part_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_part),
      .advance(prt_slice_ready),
      .grant  (part_grant)
  );

  always @(*) begin : part_pick
    integer s;
    part_index = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (part_grant[s]) part_index = s[SLOT_W-1:0];
    end
    prt_pick = {`MNF_PRT_W{1'b0}};
    prt_pick[`MNF_PRT_TAG] = tag_reg[part_index];
    prt_pick[`MNF_PRT_STATUS] = abort_reg[part_index] ? `MNF_ST_ABORTED :
        err_reg[part_index] ? `MNF_ST_HOST_BUS : `MNF_ST_OK;
    prt_pick[`MNF_PRT_INPAR] = !err_reg[part_index];
    prt_pick[`MNF_PRT_COUNT] = err_reg[part_index] ? 3'd1 : 3'd0;
  end

  mnf_skid #(
      .WIDTH(`MNF_PRT_W)
  ) u_prt_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(|in_part),
      .s_ready(prt_slice_ready),
      .s_data (prt_pick),
      .m_valid(prt_valid),
      .m_ready(prt_ready),
      .m_data (prt_data)
  );

  // Staging done pick
  wire [     SLOTS-1:0] done_grant;
  reg  [    SLOT_W-1:0] done_index;
  wire                  std_slice_ready;
  wire [     SLOTS-1:0] done_take = done_grant & {SLOTS{std_slice_ready}};
  reg  [`MNF_STD_W-1:0] std_pick;

  mnf_rr_arb #(
      .N(SLOTS)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_done),
      .advance(std_slice_ready),
      .grant  (done_grant)
  );

  always @(*) begin : done_pick
    integer s;
    done_index = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (done_grant[s]) done_index = s[SLOT_W-1:0];
    end
    std_pick               = {`MNF_STD_W{1'b0}};
    std_pick[`MNF_STD_TAG] = tag_reg[done_index];
    std_pick[`MNF_STD_ERR] = err_reg[done_index];
    std_pick[`MNF_STD_CW0] = base_reg[done_index][0*ADDR_W+:ADDR_W];
    std_pick[`MNF_STD_CW1] = base_reg[done_index][1*ADDR_W+:ADDR_W];
    std_pick[`MNF_STD_CW2] = base_reg[done_index][2*ADDR_W+:ADDR_W];
    std_pick[`MNF_STD_CW3] = base_reg[done_index][3*ADDR_W+:ADDR_W];
  end

  mnf_skid #(
      .WIDTH(`MNF_STD_W)
  ) u_std_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(|in_done),
      .s_ready(std_slice_ready),
      .s_data (std_pick),
      .m_valid(std_valid),
      .m_ready(std_ready),
      .m_data (std_data)
  );

  // Unit free after an error, lowest slot first
  reg [SLOT_W-1:0] free_index;
  reg [ SLOTS-1:0] free_take;

  always @(*) begin : free_pick
    integer s;
    free_index = {SLOT_W{1'b0}};
    free_take  = {SLOTS{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (in_free[s]) free_index = s[SLOT_W-1:0];
    end
    if (|in_free) free_take[free_index] = 1'b1;
  end

  assign std_push = std_slice_ready && (|in_done);
  assign std_push_data = std_pick;

  // LUN of the units of a staged program
  always @(posedge clk) begin : unit_lun_write
    integer u;
    if (std_push) begin
      for (u = 0; u < UNITS; u = u + 1) begin
        if (units_reg[done_index][u]) unit_lun[chan_reg[done_index]*UNITS+u] <= lun_reg[done_index];
      end
    end
  end

  assign stage_free_valid = |in_free;
  assign stage_free_chan  = chan_reg[free_index];
  assign stage_free_mask  = units_reg[free_index];

  // Slot sequencing
  always @(posedge clk) begin : slot_state
    integer s;
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        state_reg[s] <= ST_IDLE;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        case (state_reg[s])
          ST_IDLE: begin
            if (stg_take && (new_slot == s[SLOT_W-1:0])) begin
              state_reg[s] <= (stg_src == `MNF_SRC_RELOC) ? ST_ENC : ST_LOOKUP;
            end
          end
          ST_XWAIT: begin
            if (ch_reset_req[chan_reg[s]]) begin
              state_reg[s] <= ST_PART;
            end else if (!xor_ctx_pending[ctx_reg[s]]) begin
              state_reg[s] <= ST_ALLOC;
            end
          end
          ST_ALLOC: begin
            if (ch_reset_req[chan_reg[s]]) begin
              state_reg[s] <= partial[s] ? ST_FREE : stripe_member[s] ? ST_XOR : ST_PART;
            end else if (alloc_hit[s]) begin
              if (src_reg[s] != `MNF_SRC_XOR) state_reg[s] <= ST_FETCH;
              else if (count_reg[s] == 3'd3) state_reg[s] <= ST_XOR;
            end
          end
          ST_LOOKUP: begin
            if (lookup_take[s]) begin
              state_reg[s] <= ST_LOOKUP_WAIT;
            end else if (ch_reset_req[chan_reg[s]]) begin
              state_reg[s] <= stripe_member[s] ? ST_XOR : ST_PART;
            end
          end
          ST_LOOKUP_WAIT: begin
            if (lkr_valid && (lkr_slot == s[SLOT_W-1:0])) begin
              state_reg[s] <= (src_reg[s] == `MNF_SRC_XOR) ? ST_XWAIT : ST_ALLOC;
            end
          end
          ST_FETCH: begin
            if (fetch_take[s] && burst_final_reg) begin
              state_reg[s] <= ST_LAND;
            end else if (cut_short[s] && !fetch_busy[s]) begin
              state_reg[s] <= ST_DRAIN;
            end
          end
          ST_DRAIN: begin
            if (beats_reg[s] == issued_reg[s]) state_reg[s] <= ST_FREE;
          end
          ST_LAND: begin
            if (beats_reg[s] == PAGE_BEATS) state_reg[s] <= err_reg[s] ? ST_FREE : ST_ENC;
          end
          ST_ENC: begin
            if (enc_take[s]) state_reg[s] <= ST_ENC_WAIT;
          end
          ST_ENC_WAIT: begin
            if (ejd_hit[s]) begin
              state_reg[s] <= (xen_reg[s] && (src_reg[s] != `MNF_SRC_XOR)) ? ST_XOR : ST_DONE;
            end
          end
          ST_XOR: begin
            if (xor_take[s]) state_reg[s] <= ST_XOR_WAIT;
          end
          ST_XOR_WAIT: begin
            if (xjd_hit[s]) begin
              state_reg[s] <= (src_reg[s] == `MNF_SRC_XOR) ? ST_ENC : ST_PART;
            end
          end
          ST_FREE: begin
            if (free_take[s]) state_reg[s] <= stripe_member[s] ? ST_XOR : ST_PART;
          end
          ST_PART: begin
            if (part_take[s]) state_reg[s] <= ST_DONE;
          end
          ST_DONE: begin
            if (done_take[s]) state_reg[s] <= ST_IDLE;
          end
          default: state_reg[s] <= ST_IDLE;
        endcase
      end
    end
  end

  // Slot contents
  always @(posedge clk) begin : slot_fields
    integer s;
    integer k;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (stg_take && (new_slot == s[SLOT_W-1:0])) begin
        tag_reg[s]   <= stg_data[`MNF_STG_TAG];
        chan_reg[s]  <= stg_data[`MNF_STG_CH];
        src_reg[s]   <= stg_src;
        ctx_reg[s]   <= stg_data[`MNF_STG_XCTX];
        xen_reg[s]   <= stg_data[`MNF_STG_XEN];
        nocrc_reg[s] <= stg_data[`MNF_STG_NOCRC];
        count_reg[s] <= 3'd0;
        units_reg[s] <= {UNITS{1'b0}};
        for (k = 0; k < 4; k = k + 1) begin
          base_reg[s][k*ADDR_W+:ADDR_W] <= RELOC_BASE + (stg_rslot ? RELOC_SIZE : {ADDR_W{1'b0}}) +
              k[1:0] * CW_WORDS;
        end
      end
      if (alloc_hit[s]) begin
        count_reg[s] <= count_reg[s] + 3'd1;
        base_reg[s][count_reg[s][1:0]*ADDR_W+:ADDR_W] <= unit_base(
            chan_reg[s], stage_unit[chan_reg[s]*UNIT_W+:UNIT_W]
        );
        units_reg[s][stage_unit[chan_reg[s]*UNIT_W+:UNIT_W]] <= 1'b1;
      end
      if (lkr_valid && (lkr_slot == s[SLOT_W-1:0]) && (state_reg[s] == ST_LOOKUP_WAIT)) begin
        sg_reg[s*4+0] <= lkr_data[`MNF_DSC_SG0];
        sg_reg[s*4+1] <= lkr_data[`MNF_DSC_SG1];
        sg_reg[s*4+2] <= lkr_data[`MNF_DSC_SG2];
        sg_reg[s*4+3] <= lkr_data[`MNF_DSC_SG3];
        meta_reg[s]   <= lkr_data[`MNF_DSC_META];
        lun_reg[s]    <= {lkr_data[`MNF_DSC_TGT], lkr_data[`MNF_DSC_LUNSEL]};
        entry_reg[s]  <= 3'd0;
        half_reg[s]   <= 1'b0;
      end
      if (fetch_take[s]) begin
        if (burst_to_half_reg) begin
          half_reg[s] <= 1'b1;
        end else begin
          half_reg[s]  <= 1'b0;
          entry_reg[s] <= entry_reg[s] + 3'd1;
        end
      end
    end
  end

  // Beat count and error of each slot
  always @(posedge clk) begin : slot_count
    integer s;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (stg_take && (new_slot == s[SLOT_W-1:0])) begin
        beats_reg[s]  <= 10'd0;
        issued_reg[s] <= 10'd0;
        err_reg[s]    <= 1'b0;
        abort_reg[s]  <= 1'b0;
      end else begin
        if (beat_valid && (beat_slot == s[SLOT_W-1:0])) beats_reg[s] <= beats_reg[s] + 10'd1;
        if (fetch_take[s]) issued_reg[s] <= issued_reg[s] + {2'd0, burst_len_reg} + 10'd1;
        if (cut_short[s]) begin
          err_reg[s]   <= 1'b1;
          abort_reg[s] <= 1'b1;
        end
        if (err_valid && (err_slot == s[SLOT_W-1:0])) err_reg[s] <= 1'b1;
        if (((state_reg[s] == ST_ALLOC) || (state_reg[s] == ST_XWAIT) ||
             ((state_reg[s] == ST_LOOKUP) && !lookup_take[s])) && ch_reset_req[chan_reg[s]]) begin
          err_reg[s]   <= 1'b1;
          abort_reg[s] <= 1'b1;
        end
      end
    end
  end

endmodule

// Unit pick of one channel
//
// The channel's next unit goes to the part set if there is one, else to a
// later plane waiting for its first unit, else to the next waiting job above
// the one that started last. The grant answers the request in the same cycle.
// We keep the turn because new jobs take the lowest idle slot, so a fixed
// lowest-slot-first order let them pass a job in a higher slot for good.
/* verilator lint_off DECLFILENAME */
module mnf_buf_unit_pick #(
    parameter SLOTS = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [SLOTS-1:0] start,
    input  wire [SLOTS-1:0] fill,
    input  wire [SLOTS-1:0] later,
    input  wire             cut,
    input  wire             grant,
    output wire             req,
    output wire [SLOTS-1:0] hit
);

  reg  [SLOTS-1:0] above_reg;

  wire [SLOTS-1:0] urgent = start & later;
  wire [SLOTS-1:0] upper = start & above_reg;
  wire [SLOTS-1:0] pool = (|fill) ? fill : (|urgent) ? urgent : (|upper) ? upper : start;
  wire [SLOTS-1:0] pick = pool & ~(pool - 1'b1);
  wire             take = grant && !cut;

  // Turn of the plain starts
  //
  // A later plane does not move the turn, so the jobs it passes keep their
  // place.
  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {SLOTS{1'b1}};
    end else if (take && !(|fill) && !(|urgent) && (|start)) begin
      above_reg <= ~(pick | (pick - 1'b1));
    end
  end

  assign req = (|pool) && !cut;
  assign hit = pick & {SLOTS{take}};

endmodule
/* verilator lint_on DECLFILENAME */
