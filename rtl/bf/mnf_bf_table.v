// Lookup of one slice of the code's column table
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

  mnf_const_table #(
      .ENTRIES(ENTRIES),
      .WIDTH  (WIDTH),
      .INDEX_W(INDEX_W),
      .TABLE  (LDPC_COL[ENTRIES*WIDTH-1:0])
  ) u_table (
      .index(index),
      .entry(entry)
  );

endmodule
