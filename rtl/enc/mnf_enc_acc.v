`include "mnf_defs.vh"

// Row accumulator of the encoder
//
// Every information word is rotated by the four shifts of its base column and
// XORed into the four row sums, so after word 131 the twelve rows hold A s
// and C s. The last word's sums leave on out_rows in the same cycle, and the
// first word of a codeword overwrites the rows instead of adding to them.
module mnf_enc_acc #(
    parameter CIRC = `MNF_CIRC,
    parameter COLUMN_W = 52
) (
    input  wire                           clk,
    input  wire                           in_valid,
    input  wire [               CIRC-1:0] in_word,
    input  wire [           COLUMN_W-1:0] in_column,
    input  wire                           in_first,
    input  wire                           in_last,
    output wire                           out_valid,
    output wire [`MNF_BASE_ROWS*CIRC-1:0] out_rows
);

  localparam ROWS = `MNF_BASE_ROWS;
  localparam ENTRIES = 4;
  localparam ENTRY_W = 13;
  localparam ENTRY_VALID = 12;

  reg [ROWS*CIRC-1:0] rows_reg;
  reg [ROWS*CIRC-1:0] rows_next;
  wire [ENTRIES*CIRC-1:0] rotated;

  // Column shifts
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      mnf_enc_rotr #(
          .WIDTH   (CIRC),
          .AMOUNT_W(`MNF_SHIFT_W)
      ) u_rotr (
          .data  (in_word),
          .amount(in_column[entry*ENTRY_W+:`MNF_SHIFT_W]),
          .result(rotated[entry*CIRC+:CIRC])
      );
    end
  endgenerate

  // Row sums
  integer row;
  integer index;
  always @* begin
    for (row = 0; row < ROWS; row = row + 1) begin
      rows_next[row*CIRC+:CIRC] = in_first ? {CIRC{1'b0}} : rows_reg[row*CIRC+:CIRC];
      for (index = 0; index < ENTRIES; index = index + 1) begin
        if (in_column[index*ENTRY_W+ENTRY_VALID] &&
            (in_column[index*ENTRY_W+`MNF_SHIFT_W+:4] == row[3:0])) begin
          rows_next[row*CIRC+:CIRC] = rows_next[row*CIRC+:CIRC] ^ rotated[index*CIRC+:CIRC];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) rows_reg <= rows_next;
  end

  assign out_valid = in_valid && in_last;
  assign out_rows  = rows_next;

endmodule
