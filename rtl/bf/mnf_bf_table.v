// Lookup of one slice of the code's column table
//
// Entry i is LDPC_COL[i*WIDTH +: WIDTH]. We build every output bit as an OR
// over the decoded index instead of indexing an array, so synthesis makes
// plain logic of the table and never a ROM the flow would refuse.
module mnf_bf_table #(
    parameter ENTRIES = 144,
    parameter WIDTH   = 52,
    parameter INDEX_W = 8
) (
    input  wire [INDEX_W-1:0] index,
    output wire [  WIDTH-1:0] entry
);

  // The generated table also holds the encoder's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "mnf_ldpc_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [ENTRIES-1:0] hit;

  genvar slot;
  genvar position;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_hit
      localparam [INDEX_W-1:0] VALUE = slot;
      assign hit[slot] = (index == VALUE);
    end

    for (position = 0; position < WIDTH; position = position + 1) begin : g_bit
      wire [ENTRIES-1:0] column;
      for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_slot
        assign column[slot] = LDPC_COL[slot*WIDTH+position];
      end
      assign entry[position] = |(hit & column);
    end
  endgenerate

endmodule
