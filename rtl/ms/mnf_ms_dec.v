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
module mnf_ms_dec #(
    parameter LANES = `MNF_CIRC
) (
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
    input  wire [       LANES*8-1:0] ch_posterior,

    // Posterior memory, with its read pins one cycle ahead
    output wire               p_re,
    output wire [        7:0] p_raddr,
    output wire               p_read_ahead,
    output wire [        7:0] p_raddr_ahead,
    input  wire [LANES*8-1:0] p_rdata,
    output wire               p_we,
    output wire [        7:0] p_waddr,
    output wire [LANES*8-1:0] p_wdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mnf_ms_order.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  localparam [POS_W-1:0] LAST_POS = ENTRIES - 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // Entry orders and column layers, decoded as logic
  wire [ENTRY_W-1:0] rd_entry_next;
  wire [15:0] rd_lookup;
  wire [ENTRY_W-1:0] wr_step_next;
  wire [POS_W+15:0] wr_lookup;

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
  reg [WORD_W-1:0] w3_p_reg;
  reg w3_changed_reg;

  reg done_reg;

  wire running = (state_reg == ST_RUN);
  wire stop;
  wire iter_end;

  // Finished layers
  wire done_valid;
  wire norm_valid;
  wire handoff;
  wire [3:0] handoff_layer;
  wire [1:0] handoff_slot;
  wire [STATE_W-1:0] handoff_state;
  wire [STATE_W-1:0] old_state;

  // Issue of the read engine. Reads of the next iteration may start before
  // the stop test of this one; they touch only the Q and sign memories.
  wire rd_last = (rd_pos_reg == LAST_POS);
  wire tail_busy = (r1_valid_reg && r1_last_reg) || (r2_valid_reg && r2_last_reg) ||
      (r3_valid_reg && r3_last_reg) || done_valid || norm_valid;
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

  // R2 and R3, check-node lanes
  wire [LANES*MAG_W-1:0] min1_next;
  wire [LANES*MAG_W-1:0] min2_next;
  wire [LANES*POS_W-1:0] index_next;
  wire [LANES-1:0] prod_next;
  wire [LANES-1:0] syndrome_next;
  wire [WORD_W-1:0] r3_q;
  wire [LANES-1:0] r3_psign;

  mnf_ms_check #(
      .LANES(LANES),
      .P_W  (P_W),
      .MAG_W(MAG_W),
      .POS_W(POS_W)
  ) u_check (
      .clk          (clk),
      .r2_p         (r2_p_reg),
      .r2_sign      (r2_sign_reg),
      .r2_first     (r2_first_reg),
      .r2_pos       (r2_pos_reg),
      .old_state    (old_state),
      .r3_valid     (r3_valid_reg),
      .r3_pos       (r3_pos_reg),
      .r3_q         (r3_q),
      .r3_psign     (r3_psign),
      .r3_qsign     (r3_qsign),
      .min1_next    (min1_next),
      .min2_next    (min2_next),
      .index_next   (index_next),
      .prod_next    (prod_next),
      .syndrome_next(syndrome_next)
  );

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
      .wdata({r3_psign, r3_q})
  );

  // Finished layer, normalization and hand-off
  wire r3_done = r3_valid_reg && r3_last_reg;
  wire wr_last = (wr_count_reg == LAST_POS);

  mnf_ms_layer #(
      .LANES(LANES),
      .MAG_W(MAG_W),
      .POS_W(POS_W)
  ) u_layer (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .running      (running),
      .norm         (norm_reg),
      .r1_valid     (r1_valid_reg),
      .r1_pos       (r1_pos_reg),
      .r1_layer     (r1_layer_reg),
      .r3_done      (r3_done),
      .r3_layer     (r3_layer_reg),
      .r3_slot      (r3_slot_reg),
      .min1_next    (min1_next),
      .min2_next    (min2_next),
      .index_next   (index_next),
      .prod_next    (prod_next),
      .old_state    (old_state),
      .done_valid   (done_valid),
      .norm_valid   (norm_valid),
      .wr_active    (wr_active_reg),
      .wr_last      (wr_last),
      .handoff      (handoff),
      .handoff_layer(handoff_layer),
      .handoff_slot (handoff_slot),
      .handoff_state(handoff_state)
  );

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
      wr_layer_reg <= handoff_layer;
      wr_slot_reg  <= handoff_slot;
      wr_count_reg <= {POS_W{1'b0}};
      wr_state_reg <= handoff_state;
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

  // W0 and W1, posterior lanes
  wire [WORD_W-1:0] w2_p;
  wire [ LANES-1:0] w2_old;

  mnf_ms_update #(
      .LANES(LANES),
      .P_W  (P_W),
      .MAG_W(MAG_W),
      .POS_W(POS_W)
  ) u_update (
      .clk     (clk),
      .w0_state(wr_state_reg),
      .w0_pos  (wr_pos_reg),
      .w1_q    (q_rdata),
      .w2_p    (w2_p),
      .w2_old  (w2_old)
  );

  // W2, decision change and rotation back to column order
  wire [WORD_W-1:0] p_unrotated;
  wire [ LANES-1:0] w2_sign;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sign_lane
      assign w2_sign[lane] = w2_p[lane*P_W+P_W-1];
    end
  endgenerate

  mnf_ms_rot #(
      .LANES   (LANES),
      .LANE_LOG(3),
      .AMOUNT_W(8),
      .LEFT    (1)
  ) u_rot_write (
      .data  (w2_p),
      .amount(w2_shift_reg),
      .result(p_unrotated)
  );

  always @(posedge clk) begin
    w3_p_reg       <= p_unrotated;
    w3_changed_reg <= |(w2_sign ^ w2_old);
  end

  // W3, posterior write and scoreboard
  assign p_we = w3_valid_reg;
  assign p_waddr = w3_column_reg;
  assign p_wdata = w3_p_reg;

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

  // Layer flags, stop test and final columns
  wire final_pass;

  mnf_ms_stop #(
      .LANES(LANES)
  ) u_stop (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .running   (running),
      .finished  (state_reg == ST_DONE),
      .iter      (iter_reg),
      .max_iter  (max_iter_reg),
      .r3_done   (r3_done),
      .r3_layer  (r3_layer_reg),
      .syndrome  (syndrome_next),
      .w3_valid  (w3_valid_reg),
      .w3_last   (w3_last_reg),
      .w3_layer  (w3_layer_reg),
      .w3_column (w3_column_reg),
      .w3_changed(w3_changed_reg),
      .stop      (stop),
      .iter_end  (iter_end),
      .final_pass(final_pass),
      .final_cols(final_cols)
  );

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

endmodule
