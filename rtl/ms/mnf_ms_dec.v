`include "mnf_defs.vh"

// Layered min-sum iterations of the soft decoder
//
// A read engine walks the twelve layers one entry per cycle, forms the
// variable-to-check messages Q = P - R_old and keeps the two smallest
// magnitudes per lane. A write engine then adds the new check messages back
// into the posteriors of that layer while the read engine moves on. A column
// is never read while an earlier layer still owes it a write, so the result is
// that of plain sequential layered decoding. Decoding starts with the load:
// a column that has not been written yet is read from the channel memory.
// In an iteration known to be the last, each column is marked final after its
// last write, so the write-back can trail the write engine.
module mnf_ms_dec (
    input wire clk,
    input wire rst_n,

    // Control
    input  wire                      start,
    input  wire [               4:0] start_max_iter,
    input  wire [               3:0] start_norm,
    output wire                      busy,
    output wire                      done,
    output wire [               4:0] done_iter,
    output wire                      last_iter,
    output wire [`MNF_BASE_COLS-1:0] final_cols,

    // Channel memory, mapped to posteriors
    input  wire [`MNF_BASE_COLS-1:0] loaded,
    input  wire                      ch_blocked,
    output wire                      ch_re,
    input  wire [   `MNF_CIRC*8-1:0] ch_posterior,

    // Posterior memory, with its read pins one cycle ahead
    output wire                   p_re,
    output wire [            7:0] p_raddr,
    output wire                   p_read_ahead,
    output wire [            7:0] p_raddr_ahead,
    input  wire [`MNF_CIRC*8-1:0] p_rdata,
    output wire                   p_we,
    output wire [            7:0] p_waddr,
    output wire [`MNF_CIRC*8-1:0] p_wdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mnf_ms_order.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = `MNF_CIRC;
  localparam P_W = 8;
  localparam MAG_W = 5;
  localparam POS_W = 6;
  localparam LAYERS = `MNF_BASE_ROWS;
  localparam COLS = `MNF_BASE_COLS;
  localparam ENTRIES = 47;
  localparam TOTAL = LAYERS * ENTRIES;
  localparam ENTRY_W = 10;
  localparam WORD_W = LANES * P_W;
  localparam Q_W = WORD_W + LANES;
  localparam STATE_W = LANES * (2 * MAG_W + POS_W + 1);
  localparam N1_LO = 0;
  localparam N2_LO = LANES * MAG_W;
  localparam IDX_LO = 2 * LANES * MAG_W;
  localparam PROD_LO = 2 * LANES * MAG_W + LANES * POS_W;
  localparam [MAG_W-1:0] MAG_MAX = 5'd31;
  localparam [POS_W-1:0] LAST_POS = ENTRIES - 1;
  localparam signed [P_W:0] P_MAX = 9'sd127;
  localparam signed [P_W:0] P_MIN = -9'sd127;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // Entry orders and column layers, decoded as logic
  wire [ENTRY_W-1:0] rd_entry_next;
  wire [15:0] rd_lookup;
  wire [ENTRY_W-1:0] wr_step_next;
  wire [POS_W+15:0] wr_lookup;
  wire [7:0] w3_column;
  wire [LAYERS-1:0] w3_layers;

  mnf_const_table #(
      .ENTRIES(TOTAL),
      .WIDTH  (16),
      .INDEX_W(ENTRY_W),
      .TABLE  (MS_READ_ORDER)
  ) u_read_order (
      .index(rd_entry_next),
      .entry(rd_lookup)
  );

  mnf_const_table #(
      .ENTRIES(TOTAL),
      .WIDTH  (POS_W + 16),
      .INDEX_W(ENTRY_W),
      .TABLE  (MS_WRITE_ORDER)
  ) u_write_order (
      .index(wr_step_next),
      .entry(wr_lookup)
  );

  mnf_const_table #(
      .ENTRIES(COLS),
      .WIDTH  (LAYERS),
      .INDEX_W(8),
      .TABLE  (MS_COLUMN_LAYERS)
  ) u_column_layers (
      .index(w3_column),
      .entry(w3_layers)
  );

  reg [1:0] state_reg;
  reg [4:0] max_iter_reg;
  reg [3:0] norm_reg;
  reg [4:0] iter_reg;

  // Issue pointer of the read engine
  reg [ENTRY_W-1:0] rd_entry_reg;
  reg [3:0] rd_layer_reg;
  reg [1:0] rd_slot_reg;
  reg [POS_W-1:0] rd_pos_reg;
  reg [4:0] rd_iter_reg;
  reg [7:0] rd_column_reg;
  reg [7:0] rd_shift_reg;

  // Columns read and not yet written back, and columns written at all
  reg [COLS-1:0] pending_reg;
  reg [COLS-1:0] written_reg;
  reg [LAYERS-1:0] layer_ok_reg;
  reg test_pending_reg;
  reg defer_valid_reg;
  reg defer_ok_reg;

  // Read pipeline
  reg r1_valid_reg, r2_valid_reg, r3_valid_reg;
  reg r1_first_reg, r2_first_reg;
  reg r1_channel_reg;
  reg r1_last_reg, r2_last_reg, r3_last_reg;
  reg [POS_W-1:0] r1_pos_reg, r2_pos_reg, r3_pos_reg;
  reg [3:0] r1_layer_reg, r2_layer_reg, r3_layer_reg;
  reg [1:0] r1_slot_reg, r2_slot_reg, r3_slot_reg;
  reg [ENTRY_W-1:0] r1_entry_reg, r2_entry_reg, r3_entry_reg;
  reg [7:0] r1_shift_reg;
  reg [WORD_W-1:0] r2_p_reg;
  reg [LANES-1:0] r2_sign_reg;
  reg [WORD_W-1:0] r3_q_reg;
  reg [LANES-1:0] r3_psign_reg;

  // Layer accumulation
  reg [LANES*MAG_W-1:0] min1_reg, min2_reg;
  reg [LANES*POS_W-1:0] index_reg;
  reg [LANES-1:0] prod_reg;
  reg [LANES-1:0] syndrome_reg;

  // Finished layer, before and after normalization
  reg done_valid_reg;
  reg [3:0] done_layer_reg;
  reg [1:0] done_slot_reg;
  reg [LANES*MAG_W-1:0] done_min1_reg, done_min2_reg;
  reg [LANES*POS_W-1:0] done_index_reg;
  reg [LANES-1:0] done_prod_reg;
  reg norm_valid_reg;
  reg [3:0] norm_layer_reg;
  reg [1:0] norm_slot_reg;
  reg [STATE_W-1:0] norm_state_reg;

  // Old layer states for R_old
  reg [STATE_W-1:0] cur_old_reg;
  reg [STATE_W-1:0] next_old_reg;
  reg prefetch_reg;
  reg [3:0] prefetch_layer_reg;
  reg prefetch_data_reg;

  // Write engine
  reg wr_active_reg;
  reg [3:0] wr_layer_reg;
  reg [1:0] wr_slot_reg;
  reg [POS_W-1:0] wr_count_reg;
  reg [ENTRY_W-1:0] wr_step_reg;
  reg [POS_W-1:0] wr_pos_reg;
  reg [7:0] wr_column_reg;
  reg [7:0] wr_shift_reg;
  reg [STATE_W-1:0] wr_state_reg;
  reg w1_valid_reg, w2_valid_reg, w3_valid_reg;
  reg w1_last_reg, w2_last_reg, w3_last_reg;
  reg [3:0] w1_layer_reg, w2_layer_reg, w3_layer_reg;
  reg [7:0] w1_column_reg, w2_column_reg, w3_column_reg;
  reg [7:0] w1_shift_reg, w2_shift_reg;
  reg [LANES*MAG_W-1:0] w1_mag_reg;
  reg [LANES-1:0] w1_prod_reg;
  reg [WORD_W-1:0] w2_p_reg;
  reg [LANES-1:0] w2_old_reg;
  reg [WORD_W-1:0] w3_p_reg;
  reg w3_changed_reg;

  reg done_reg;
  reg [COLS-1:0] final_reg;

  wire running = (state_reg == ST_RUN);
  wire stop;

  // Issue of the read engine. Reads of the next iteration may start before
  // the stop test of this one; they touch only the Q and sign memories.
  wire rd_last = (rd_pos_reg == LAST_POS);
  wire tail_busy = (r1_valid_reg && r1_last_reg) || (r2_valid_reg && r2_last_reg) ||
      (r3_valid_reg && r3_last_reg) || done_valid_reg || norm_valid_reg;
  wire rd_channel = !written_reg[rd_column_reg];
  wire rd_issue = running && (rd_iter_reg <= max_iter_reg) && loaded[rd_column_reg] &&
      !pending_reg[rd_column_reg] && !(rd_channel && ch_blocked) && !(rd_last && tail_busy);

  assign rd_entry_next = (rd_entry_reg == TOTAL - 1) ? {ENTRY_W{1'b0}} : rd_entry_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      rd_entry_reg  <= {ENTRY_W{1'b0}};
      rd_layer_reg  <= 4'd0;
      rd_slot_reg   <= 2'd0;
      rd_pos_reg    <= {POS_W{1'b0}};
      rd_iter_reg   <= 5'd1;
      rd_column_reg <= MS_READ_ORDER[15:8];
      rd_shift_reg  <= MS_READ_ORDER[7:0];
    end else if (rd_issue) begin
      rd_entry_reg  <= rd_entry_next;
      rd_column_reg <= rd_lookup[15:8];
      rd_shift_reg  <= rd_lookup[7:0];
      if (rd_last) begin
        rd_pos_reg   <= {POS_W{1'b0}};
        rd_layer_reg <= (rd_layer_reg == LAYERS - 1) ? 4'd0 : rd_layer_reg + 4'd1;
        rd_slot_reg  <= (rd_slot_reg == 2'd2) ? 2'd0 : rd_slot_reg + 2'd1;
        if (rd_layer_reg == LAYERS - 1) rd_iter_reg <= rd_iter_reg + 5'd1;
      end else begin
        rd_pos_reg <= rd_pos_reg + 1'b1;
      end
    end
  end

  assign p_re = rd_issue && !rd_channel;
  assign ch_re = rd_issue && rd_channel;
  assign p_raddr = rd_column_reg;

  // The posterior and sign memories read in every cycle of a decode, a
  // superset of the issued reads, and get their pins a cycle ahead from
  // flops. The issue test has a deep cone, and the posterior memory alone
  // has 64 macros on the read enable. An unissued read is never used.
  wire read_ahead = (start && start_max_iter != 5'd0) || running;
  wire [7:0] rd_column_ahead = start ? MS_READ_ORDER[15:8] : rd_issue ? rd_lookup[15:8] :
      rd_column_reg;
  wire [ENTRY_W-1:0] rd_entry_ahead = start ? {ENTRY_W{1'b0}} : rd_issue ? rd_entry_next :
      rd_entry_reg;

  assign p_read_ahead  = read_ahead;
  assign p_raddr_ahead = rd_column_ahead;

  // Sign memory, sign of Q per entry from the iteration before
  wire [LANES-1:0] sign_rdata;
  wire [LANES-1:0] r3_qsign;

  mnf_ram_1r1w #(
      .DEPTH     (TOTAL),
      .WIDTH     (LANES),
      .ADDR_W    (ENTRY_W),
      .EARLY_READ(1)
  ) u_sign_ram (
      .clk  (clk),
      .re   (read_ahead),
      .raddr(rd_entry_ahead),
      .rdata(sign_rdata),
      .we   (r3_valid_reg),
      .waddr(r3_entry_reg),
      .wdata(r3_qsign)
  );

  // R1, posterior from either memory, rotated into check order
  wire [WORD_W-1:0] p_source = r1_channel_reg ? ch_posterior : p_rdata;
  wire [WORD_W-1:0] p_rotated;

  mnf_ms_rot #(
      .LANES   (LANES),
      .LANE_LOG(3),
      .AMOUNT_W(8),
      .LEFT    (0)
  ) u_rot_read (
      .data  (p_source),
      .amount(r1_shift_reg),
      .result(p_rotated)
  );

  always @(posedge clk) begin
    if (!rst_n || start) begin
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
      r3_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= rd_issue;
      r2_valid_reg <= r1_valid_reg;
      r3_valid_reg <= r2_valid_reg;
    end
  end

  always @(posedge clk) begin
    r1_first_reg   <= (rd_iter_reg == 5'd1);
    r1_channel_reg <= rd_channel;
    r1_last_reg    <= rd_last;
    r1_pos_reg     <= rd_pos_reg;
    r1_layer_reg   <= rd_layer_reg;
    r1_slot_reg    <= rd_slot_reg;
    r1_entry_reg   <= rd_entry_reg;
    r1_shift_reg   <= rd_shift_reg;
    r2_first_reg   <= r1_first_reg;
    r2_last_reg    <= r1_last_reg;
    r2_pos_reg     <= r1_pos_reg;
    r2_layer_reg   <= r1_layer_reg;
    r2_slot_reg    <= r1_slot_reg;
    r2_entry_reg   <= r1_entry_reg;
    r2_p_reg       <= p_rotated;
    r2_sign_reg    <= sign_rdata;
    r3_last_reg    <= r2_last_reg;
    r3_pos_reg     <= r2_pos_reg;
    r3_layer_reg   <= r2_layer_reg;
    r3_slot_reg    <= r2_slot_reg;
    r3_entry_reg   <= r2_entry_reg;
  end

  // R2, Q = P - R_old
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_read_lane
      wire signed [P_W-1:0] p = r2_p_reg[lane*P_W+:P_W];
      wire [MAG_W-1:0] n1 = cur_old_reg[N1_LO+lane*MAG_W+:MAG_W];
      wire [MAG_W-1:0] n2 = cur_old_reg[N2_LO+lane*MAG_W+:MAG_W];
      wire [POS_W-1:0] index = cur_old_reg[IDX_LO+lane*POS_W+:POS_W];
      wire prod = cur_old_reg[PROD_LO+lane];
      wire [MAG_W-1:0] mag = r2_first_reg ? {MAG_W{1'b0}} : (r2_pos_reg == index) ? n2 : n1;
      wire negative = r2_sign_reg[lane] ^ prod;
      wire signed [P_W:0] r_old = negative ? -$signed({4'd0, mag}) : $signed({4'd0, mag});
      wire signed [P_W:0] q_full = {p[P_W-1], p} - r_old;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [P_W:0] q_sat = (q_full > P_MAX) ? P_MAX : (q_full < P_MIN) ? P_MIN : q_full;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        r3_q_reg[lane*P_W+:P_W] <= q_sat[P_W-1:0];
        r3_psign_reg[lane]      <= p[P_W-1];
      end
    end
  endgenerate

  // Old state swaps in when a layer's first entry enters R2
  always @(posedge clk) begin
    if (r1_valid_reg && r1_pos_reg == {POS_W{1'b0}}) cur_old_reg <= next_old_reg;
  end

  // R3, two smallest magnitudes, sign product and layer syndrome
  wire [LANES*MAG_W-1:0] min1_next, min2_next;
  wire [LANES*POS_W-1:0] index_next;
  wire [LANES-1:0] prod_next;
  wire r3_start = (r3_pos_reg == {POS_W{1'b0}});
  wire [LANES-1:0] syndrome_next = (r3_start ? {LANES{1'b0}} : syndrome_reg) ^ r3_psign_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_min_lane
      wire signed [P_W-1:0] q = r3_q_reg[lane*P_W+:P_W];
      wire [P_W-1:0] absolute = q[P_W-1] ? -q : q;
      wire [MAG_W-1:0] mag = (absolute > {3'd0, MAG_MAX}) ? MAG_MAX : absolute[MAG_W-1:0];
      wire [MAG_W-1:0] min1 = r3_start ? MAG_MAX : min1_reg[lane*MAG_W+:MAG_W];
      wire [MAG_W-1:0] min2 = r3_start ? MAG_MAX : min2_reg[lane*MAG_W+:MAG_W];
      wire [POS_W-1:0] index = r3_start ? {POS_W{1'b0}} : index_reg[lane*POS_W+:POS_W];
      wire prod = r3_start ? 1'b0 : prod_reg[lane];
      wire below1 = (mag < min1);
      wire below2 = (mag < min2);

      assign r3_qsign[lane] = q[P_W-1];
      assign min1_next[lane*MAG_W+:MAG_W] = below1 ? mag : min1;
      assign min2_next[lane*MAG_W+:MAG_W] = below1 ? min1 : below2 ? mag : min2;
      assign index_next[lane*POS_W+:POS_W] = below1 ? r3_pos_reg : index;
      assign prod_next[lane] = prod ^ q[P_W-1];
    end
  endgenerate

  always @(posedge clk) begin
    if (r3_valid_reg) begin
      min1_reg     <= min1_next;
      min2_reg     <= min2_next;
      index_reg    <= index_next;
      prod_reg     <= prod_next;
      syndrome_reg <= syndrome_next;
    end
  end

  // Q memory, three layer slots of 64 entries
  wire [Q_W-1:0] q_rdata;
  wire wr_issue = wr_active_reg;

  mnf_ram_1r1w #(
      .DEPTH (192),
      .WIDTH (Q_W),
      .ADDR_W(8)
  ) u_q_ram (
      .clk  (clk),
      .re   (wr_issue),
      .raddr({wr_slot_reg, wr_pos_reg}),
      .rdata(q_rdata),
      .we   (r3_valid_reg),
      .waddr({r3_slot_reg, r3_pos_reg}),
      .wdata({r3_psign_reg, r3_q_reg})
  );

  // Finished layer
  wire r3_done = r3_valid_reg && r3_last_reg;

  always @(posedge clk) begin
    if (r3_done) begin
      done_layer_reg <= r3_layer_reg;
      done_slot_reg  <= r3_slot_reg;
      done_min1_reg  <= min1_next;
      done_min2_reg  <= min2_next;
      done_index_reg <= index_next;
      done_prod_reg  <= prod_next;
    end
  end

  // Normalization by shift and add, n = (min * norm) >> 4
  wire [STATE_W-1:0] norm_state_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_norm_lane
      wire [MAG_W-1:0] min1 = done_min1_reg[lane*MAG_W+:MAG_W];
      wire [MAG_W-1:0] min2 = done_min2_reg[lane*MAG_W+:MAG_W];
      // The low four bits are the fraction dropped by the floor
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MAG_W+3:0] product1 = (norm_reg[0] ? {4'd0, min1} : 9'd0) +
          (norm_reg[1] ? {3'd0, min1, 1'b0} : 9'd0) + (norm_reg[2] ? {2'd0, min1, 2'd0} : 9'd0) +
          (norm_reg[3] ? {1'd0, min1, 3'd0} : 9'd0);
      wire [MAG_W+3:0] product2 = (norm_reg[0] ? {4'd0, min2} : 9'd0) +
          (norm_reg[1] ? {3'd0, min2, 1'b0} : 9'd0) + (norm_reg[2] ? {2'd0, min2, 2'd0} : 9'd0) +
          (norm_reg[3] ? {1'd0, min2, 3'd0} : 9'd0);
      /* verilator lint_on UNUSEDSIGNAL */

      assign norm_state_next[N1_LO+lane*MAG_W+:MAG_W] = product1[MAG_W+3:4];
      assign norm_state_next[N2_LO+lane*MAG_W+:MAG_W] = product2[MAG_W+3:4];
      assign norm_state_next[IDX_LO+lane*POS_W+:POS_W] = done_index_reg[lane*POS_W+:POS_W];
      assign norm_state_next[PROD_LO+lane] = done_prod_reg[lane];
    end
  endgenerate

  // A layer is handed over in the cycle of the last issue of the layer
  // before, because W0 has already picked that entry's message magnitude.
  // After the stop nothing more is handed over.
  wire wr_last = (wr_count_reg == LAST_POS);
  wire handoff = running && norm_valid_reg && (!wr_active_reg || wr_last);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      done_valid_reg <= 1'b0;
      norm_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= r3_done || (done_valid_reg && norm_valid_reg && !handoff);
      if (done_valid_reg && (!norm_valid_reg || handoff)) norm_valid_reg <= 1'b1;
      else if (handoff) norm_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (done_valid_reg && (!norm_valid_reg || handoff)) begin
      norm_layer_reg <= done_layer_reg;
      norm_slot_reg  <= done_slot_reg;
      norm_state_reg <= norm_state_next;
    end
  end

  // Layer state memory, written at hand-off and read ahead for the next layer
  wire [STATE_W-1:0] state_rdata;
  wire state_read = prefetch_reg && !handoff;

  mnf_ram_sp #(
      .DEPTH (LAYERS),
      .WIDTH (STATE_W),
      .MACRO (0),
      .ADDR_W(8)
  ) u_state_ram (
      .clk  (clk),
      .en   (handoff || state_read),
      .we   (handoff),
      .addr ({4'd0, handoff ? norm_layer_reg : prefetch_layer_reg}),
      .wdata(norm_state_reg),
      .rdata(state_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n || start) begin
      prefetch_reg      <= 1'b0;
      prefetch_data_reg <= 1'b0;
    end else begin
      prefetch_data_reg <= state_read;
      if (r1_valid_reg && r1_pos_reg == {POS_W{1'b0}}) prefetch_reg <= 1'b1;
      else if (state_read) prefetch_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg && r1_pos_reg == {POS_W{1'b0}}) begin
      prefetch_layer_reg <= (r1_layer_reg == LAYERS - 1) ? 4'd0 : r1_layer_reg + 4'd1;
    end
    if (prefetch_data_reg) next_old_reg <= state_rdata;
  end

  // Write engine issue, one step of the write order per cycle
  assign wr_step_next = (wr_step_reg == TOTAL - 1) ? {ENTRY_W{1'b0}} : wr_step_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || start || stop) begin
      wr_active_reg <= 1'b0;
    end else if (handoff) begin
      wr_active_reg <= 1'b1;
    end else if (wr_issue && wr_last) begin
      wr_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      wr_step_reg   <= {ENTRY_W{1'b0}};
      wr_pos_reg    <= MS_WRITE_ORDER[16+:POS_W];
      wr_column_reg <= MS_WRITE_ORDER[15:8];
      wr_shift_reg  <= MS_WRITE_ORDER[7:0];
    end else if (wr_issue) begin
      wr_step_reg   <= wr_step_next;
      wr_pos_reg    <= wr_lookup[16+:POS_W];
      wr_column_reg <= wr_lookup[15:8];
      wr_shift_reg  <= wr_lookup[7:0];
    end
  end

  always @(posedge clk) begin
    if (handoff) begin
      wr_layer_reg <= norm_layer_reg;
      wr_slot_reg  <= norm_slot_reg;
      wr_count_reg <= {POS_W{1'b0}};
      wr_state_reg <= norm_state_reg;
    end else if (wr_issue) begin
      wr_count_reg <= wr_count_reg + 1'b1;
    end
  end

  // A stop drops the entries of the next iteration already in the pipeline
  always @(posedge clk) begin
    if (!rst_n || start || stop) begin
      w1_valid_reg <= 1'b0;
      w2_valid_reg <= 1'b0;
      w3_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= wr_issue;
      w2_valid_reg <= w1_valid_reg;
      w3_valid_reg <= w2_valid_reg;
    end
  end

  always @(posedge clk) begin
    w1_last_reg   <= wr_last;
    w1_layer_reg  <= wr_layer_reg;
    w1_column_reg <= wr_column_reg;
    w1_shift_reg  <= wr_shift_reg;
    w2_last_reg   <= w1_last_reg;
    w2_layer_reg  <= w1_layer_reg;
    w2_column_reg <= w1_column_reg;
    w2_shift_reg  <= w1_shift_reg;
    w3_last_reg   <= w2_last_reg;
    w3_layer_reg  <= w2_layer_reg;
    w3_column_reg <= w2_column_reg;
  end

  // W0, message magnitude and sign product of the entry
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_issue_lane
      wire [MAG_W-1:0] n1 = wr_state_reg[N1_LO+lane*MAG_W+:MAG_W];
      wire [MAG_W-1:0] n2 = wr_state_reg[N2_LO+lane*MAG_W+:MAG_W];
      wire [POS_W-1:0] index = wr_state_reg[IDX_LO+lane*POS_W+:POS_W];

      always @(posedge clk) begin
        w1_mag_reg[lane*MAG_W+:MAG_W] <= (wr_pos_reg == index) ? n2 : n1;
        w1_prod_reg[lane]             <= wr_state_reg[PROD_LO+lane];
      end
    end
  endgenerate

  // W1, P = Q + R_new
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_write_lane
      wire signed [P_W-1:0] q = q_rdata[lane*P_W+:P_W];
      wire [MAG_W-1:0] mag = w1_mag_reg[lane*MAG_W+:MAG_W];
      wire negative = q[P_W-1] ^ w1_prod_reg[lane];
      wire signed [P_W:0] r_new = negative ? -$signed({4'd0, mag}) : $signed({4'd0, mag});
      wire signed [P_W:0] p_full = {q[P_W-1], q} + r_new;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [P_W:0] p_sat = (p_full > P_MAX) ? P_MAX : (p_full < P_MIN) ? P_MIN : p_full;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        w2_p_reg[lane*P_W+:P_W] <= p_sat[P_W-1:0];
        w2_old_reg[lane]        <= q_rdata[WORD_W+lane];
      end
    end
  endgenerate

  // W2, decision change and rotation back to column order
  wire [WORD_W-1:0] p_unrotated;
  wire [ LANES-1:0] w2_sign;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sign_lane
      assign w2_sign[lane] = w2_p_reg[lane*P_W+P_W-1];
    end
  endgenerate

  mnf_ms_rot #(
      .LANES   (LANES),
      .LANE_LOG(3),
      .AMOUNT_W(8),
      .LEFT    (1)
  ) u_rot_write (
      .data  (w2_p_reg),
      .amount(w2_shift_reg),
      .result(p_unrotated)
  );

  always @(posedge clk) begin
    w3_p_reg       <= p_unrotated;
    w3_changed_reg <= |(w2_sign ^ w2_old_reg);
  end

  // W3, posterior write, scoreboard and layer flags
  assign p_we = w3_valid_reg;
  assign p_waddr = w3_column_reg;
  assign p_wdata = w3_p_reg;
  assign w3_column = w3_column_reg;

  wire [LAYERS-1:0] clear_mask = (w3_valid_reg && w3_changed_reg) ? w3_layers : {LAYERS{1'b0}};
  wire [LAYERS-1:0] layer_ok_cleared = layer_ok_reg & ~clear_mask;
  wire iter_end = w3_valid_reg && w3_last_reg && (w3_layer_reg == LAYERS - 1);
  assign stop = running && iter_end && ((&layer_ok_cleared) || (iter_reg == max_iter_reg));

  always @(posedge clk) begin
    if (!rst_n || start) begin
      pending_reg <= {COLS{1'b0}};
      written_reg <= {COLS{1'b0}};
    end else begin
      if (rd_issue) pending_reg[rd_column_reg] <= 1'b1;
      if (w3_valid_reg) begin
        pending_reg[w3_column_reg] <= 1'b0;
        written_reg[w3_column_reg] <= 1'b1;
      end
    end
  end

  // Layer flags. Layer 0 of the next iteration can finish its read phase
  // before the stop test of this one, which must see flag 0 as it was, so the
  // new flag waits in defer_ok_reg until the test. No write in between can
  // clear it: those columns were all written before layer 0 read them.
  wire r3_syndrome_ok = (syndrome_next == {LANES{1'b0}});
  wire defer = r3_done && (r3_layer_reg == 4'd0) && test_pending_reg && !iter_end;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      layer_ok_reg     <= {LAYERS{1'b0}};
      test_pending_reg <= 1'b0;
      defer_valid_reg  <= 1'b0;
      defer_ok_reg     <= 1'b0;
    end else begin
      layer_ok_reg <= layer_ok_cleared;
      if (r3_done && !defer) layer_ok_reg[r3_layer_reg] <= r3_syndrome_ok;
      if (iter_end && defer_valid_reg) layer_ok_reg[0] <= defer_ok_reg;

      if (r3_done && r3_layer_reg == LAYERS - 1) test_pending_reg <= 1'b1;
      else if (iter_end) test_pending_reg <= 1'b0;

      if (defer) begin
        defer_valid_reg <= 1'b1;
        defer_ok_reg    <= r3_syndrome_ok;
      end else if (iter_end) begin
        defer_valid_reg <= 1'b0;
      end
    end
  end

  // Final decisions. With a limit of one iteration the load and the channel
  // reads still run in the last iteration, so only later ones are marked.
  wire final_pass = running && (iter_reg == max_iter_reg) && (max_iter_reg >= 5'd2);
  wire [LAYERS-1:0] later_layers = w3_layers >> (w3_layer_reg + 4'd1);
  wire final_write = final_pass && w3_valid_reg && (later_layers == {LAYERS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || start) begin
      final_reg <= {COLS{1'b0}};
    end else if (state_reg == ST_DONE) begin
      final_reg <= {COLS{1'b1}};
    end else if (final_write) begin
      final_reg[w3_column_reg] <= 1'b1;
    end
  end

  // Iterations and stop
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      iter_reg  <= 5'd0;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            iter_reg  <= (start_max_iter == 5'd0) ? 5'd0 : 5'd1;
            state_reg <= (start_max_iter == 5'd0) ? ST_DONE : ST_RUN;
          end
        end
        ST_RUN: begin
          if (stop) state_reg <= ST_DRAIN;
          else if (iter_end) iter_reg <= iter_reg + 5'd1;
        end
        ST_DRAIN: begin
          if (!r1_valid_reg && !r2_valid_reg && !r3_valid_reg) state_reg <= ST_DONE;
        end
        default: begin
          done_reg  <= 1'b1;
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      max_iter_reg <= start_max_iter;
      norm_reg     <= start_norm;
    end
  end

  assign busy = (state_reg != ST_IDLE);
  assign done = done_reg;
  assign done_iter = iter_reg;
  assign last_iter = final_pass;
  assign final_cols = final_reg;

endmodule
