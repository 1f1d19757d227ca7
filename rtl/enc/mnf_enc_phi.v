`include "mnf_defs.vh"

// One slice of the dense phi^-1 product
//
// The module takes CHUNK_W bits of input block k, starting at bit
// chunk_index * CHUNK_W, and returns their share of every output block i.
// Bit n of output i is the XOR over the chunk's bits b of
// chunk[b] & a_ik[(chunk_index * CHUNK_W + b - n) mod CIRC], where a_ik is the
// first row of block (i, k). The caller walks all chunks of all k and XORs
// the slices, so the product costs no more than a CHUNK_W-input tree per bit.
module mnf_enc_phi #(
    parameter CIRC = `MNF_CIRC,
    parameter CHUNK_W = 32,
    parameter CHUNK_INDEX_W = 3
) (
    input  wire [              1:0] block,
    input  wire [CHUNK_INDEX_W-1:0] chunk_index,
    input  wire [      CHUNK_W-1:0] chunk,
    output wire [       3*CIRC-1:0] product
);

  /* verilator lint_off UNUSEDPARAM */
  // Each module uses only part of the generated table
  `include "mnf_ldpc_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAX_GAP = 3;

  genvar out_block;
  genvar bit_index;
  genvar term;
  generate
    for (out_block = 0; out_block < MAX_GAP; out_block = out_block + 1) begin : g_out
      if (out_block < LDPC_GAP) begin : g_used
        wire [  CIRC-1:0] first_row = LDPC_PHI_INV[(out_block*LDPC_GAP+{30'd0, block})*CIRC+:CIRC];
        wire [2*CIRC-1:0] doubled = {first_row, first_row};
        wire [  CIRC-1:0] aligned = doubled[chunk_index*CHUNK_W+:CIRC];

        for (bit_index = 0; bit_index < CIRC; bit_index = bit_index + 1) begin : g_bit
          wire [CHUNK_W-1:0] taps;
          for (term = 0; term < CHUNK_W; term = term + 1) begin : g_term
            assign taps[term] = aligned[(term-bit_index+CIRC)%CIRC];
          end
          assign product[out_block*CIRC+bit_index] = ^(taps & chunk);
        end
      end else begin : g_unused
        assign product[out_block*CIRC+:CIRC] = {CIRC{1'b0}};
      end
    end
  endgenerate

endmodule
