`include "mnf_defs.vh"

// Finished layers of the min-sum decoder, between the two engines
//
// The check-node result of a layer is registered when its last entry leaves
// R3, normalized, and held until the write engine takes it. At that hand-off
// the state is also written to the layer state memory, from which the state
// of the next layer is read ahead as R_old for the read engine.
module mnf_ms_layer #(
    parameter LANES = 256,
    parameter MAG_W = 5,
    parameter POS_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire running,
    input wire [3:0] norm,

    // Read engine
    input  wire                               r1_valid,
    input  wire [                  POS_W-1:0] r1_pos,
    input  wire [                        3:0] r1_layer,
    input  wire                               r3_done,
    input  wire [                        3:0] r3_layer,
    input  wire [                        1:0] r3_slot,
    input  wire [            LANES*MAG_W-1:0] min1_next,
    input  wire [            LANES*MAG_W-1:0] min2_next,
    input  wire [            LANES*POS_W-1:0] index_next,
    input  wire [                  LANES-1:0] prod_next,
    output wire [LANES*(2*MAG_W+POS_W+1)-1:0] old_state,
    output wire                               done_valid,
    output wire                               norm_valid,

    // Write engine
    input  wire                               wr_active,
    input  wire                               wr_last,
    output wire                               handoff,
    output wire [                        3:0] handoff_layer,
    output wire [                        1:0] handoff_slot,
    output wire [LANES*(2*MAG_W+POS_W+1)-1:0] handoff_state
);

  localparam LAYERS = `MNF_BASE_ROWS;
  localparam STATE_W = LANES * (2 * MAG_W + POS_W + 1);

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

  reg [STATE_W-1:0] cur_old_reg;
  reg [STATE_W-1:0] next_old_reg;
  reg prefetch_reg;
  reg [3:0] prefetch_layer_reg;
  reg prefetch_data_reg;

  wire layer_start = r1_valid && (r1_pos == {POS_W{1'b0}});

  // Finished layer
  always @(posedge clk) begin
    if (r3_done) begin
      done_layer_reg <= r3_layer;
      done_slot_reg  <= r3_slot;
      done_min1_reg  <= min1_next;
      done_min2_reg  <= min2_next;
      done_index_reg <= index_next;
      done_prod_reg  <= prod_next;
    end
  end

  // Normalization
  wire [STATE_W-1:0] norm_state_next;

  mnf_ms_norm #(
      .LANES(LANES),
      .MAG_W(MAG_W),
      .POS_W(POS_W)
  ) u_norm (
      .norm (norm),
      .min1 (done_min1_reg),
      .min2 (done_min2_reg),
      .index(done_index_reg),
      .prod (done_prod_reg),
      .state(norm_state_next)
  );

  // A layer is handed over in the cycle of the last issue of the layer
  // before, because W0 has already picked that entry's message magnitude.
  // After the stop nothing more is handed over.
  assign handoff = running && norm_valid_reg && (!wr_active || wr_last);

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
      if (layer_start) prefetch_reg <= 1'b1;
      else if (state_read) prefetch_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (layer_start) begin
      prefetch_layer_reg <= (r1_layer == LAYERS - 1) ? 4'd0 : r1_layer + 4'd1;
    end
    if (prefetch_data_reg) next_old_reg <= state_rdata;
  end

  // Old state swaps in when a layer's first entry enters R2
  always @(posedge clk) begin
    if (layer_start) cur_old_reg <= next_old_reg;
  end

  assign old_state = cur_old_reg;
  assign done_valid = done_valid_reg;
  assign norm_valid = norm_valid_reg;
  assign handoff_layer = norm_layer_reg;
  assign handoff_slot = norm_slot_reg;
  assign handoff_state = norm_state_reg;

endmodule
