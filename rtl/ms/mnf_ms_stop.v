`include "mnf_defs.vh"

// Stop test and final columns of the min-sum decoder
//
// Every layer keeps a flag that is set when its parity checks held in the
// read engine and cleared when a later write flips a hard decision in one of
// its columns. An iteration stops the decode when every flag is set or the
// iteration limit is reached. In the last iteration a column is marked final
// after its last write.
module mnf_ms_stop #(
    parameter LANES = 256
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire running,
    input wire finished,
    input wire [4:0] iter,
    input wire [4:0] max_iter,

    // R3
    input wire             r3_done,
    input wire [      3:0] r3_layer,
    input wire [LANES-1:0] syndrome,

    // W3
    input wire       w3_valid,
    input wire       w3_last,
    input wire [3:0] w3_layer,
    input wire [7:0] w3_column,
    input wire       w3_changed,

    output wire                      stop,
    output wire                      iter_end,
    output wire                      final_pass,
    output wire [`MNF_BASE_COLS-1:0] final_cols
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mnf_ms_order.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LAYERS = `MNF_BASE_ROWS;
  localparam COLS = `MNF_BASE_COLS;

  reg [LAYERS-1:0] layer_ok_reg;
  reg test_pending_reg;
  reg defer_valid_reg;
  reg defer_ok_reg;
  reg [COLS-1:0] final_reg;

  // Layers of the written column
  wire [LAYERS-1:0] w3_layers;

  mnf_const_table #(
      .ENTRIES(COLS),
      .WIDTH  (LAYERS),
      .INDEX_W(8),
      .TABLE  (MS_COLUMN_LAYERS)
  ) u_column_layers (
      .index(w3_column),
      .entry(w3_layers)
  );

  // Stop test
  wire [LAYERS-1:0] clear_mask = (w3_valid && w3_changed) ? w3_layers : {LAYERS{1'b0}};
  wire [LAYERS-1:0] layer_ok_cleared = layer_ok_reg & ~clear_mask;

  assign iter_end = w3_valid && w3_last && (w3_layer == LAYERS - 1);
  assign stop = running && iter_end && ((&layer_ok_cleared) || (iter == max_iter));

  // Layer flags. Layer 0 of the next iteration can finish its read phase
  // before the stop test of this one, which must see flag 0 as it was, so the
  // new flag waits in defer_ok_reg until the test. No write in between can
  // clear it: those columns were all written before layer 0 read them.
  wire r3_syndrome_ok = (syndrome == {LANES{1'b0}});
  wire defer = r3_done && (r3_layer == 4'd0) && test_pending_reg && !iter_end;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      layer_ok_reg     <= {LAYERS{1'b0}};
      test_pending_reg <= 1'b0;
      defer_valid_reg  <= 1'b0;
      defer_ok_reg     <= 1'b0;
    end else begin
      layer_ok_reg <= layer_ok_cleared;
      if (r3_done && !defer) layer_ok_reg[r3_layer] <= r3_syndrome_ok;
      if (iter_end && defer_valid_reg) layer_ok_reg[0] <= defer_ok_reg;

      if (r3_done && r3_layer == LAYERS - 1) test_pending_reg <= 1'b1;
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
  wire [LAYERS-1:0] later_layers = w3_layers >> (w3_layer + 4'd1);
  wire final_write = final_pass && w3_valid && (later_layers == {LAYERS{1'b0}});

  assign final_pass = running && (iter == max_iter) && (max_iter >= 5'd2);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      final_reg <= {COLS{1'b0}};
    end else if (finished) begin
      final_reg <= {COLS{1'b1}};
    end else if (final_write) begin
      final_reg[w3_column] <= 1'b1;
    end
  end

  assign final_cols = final_reg;

endmodule
