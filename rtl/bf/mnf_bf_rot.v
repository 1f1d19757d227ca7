// Rotation of one circulant word
//
// With LEFT = 0, bit i of result is bit (i + amount) mod WIDTH of data (rotr);
// with LEFT = 1 it is bit (i - amount) mod WIDTH (rotl).
module mnf_bf_rot #(
    parameter WIDTH = 256,
    parameter AMOUNT_W = 8,
    parameter LEFT = 0
) (
    input  wire [   WIDTH-1:0] data,
    input  wire [AMOUNT_W-1:0] amount,
    output wire [   WIDTH-1:0] result
);

  // A shift of the doubled word is one barrel shifter in synthesis and a
  // short loop in simulation, where a mux tree of slices is not
  wire [2*WIDTH-1:0] doubled = {data, data};

  // Rotations are modulo WIDTH, which is a power of two
  localparam SHIFT_W = $clog2(WIDTH);
  wire [SHIFT_W-1:0] shift = amount[SHIFT_W-1:0];

  // Only one half of the shifted double word is used
  /* verilator lint_off UNUSEDSIGNAL */
  generate
    if (LEFT != 0) begin : g_left
      wire [2*WIDTH-1:0] shifted = doubled << shift;
      assign result = shifted[2*WIDTH-1:WIDTH];
    end else begin : g_right
      wire [2*WIDTH-1:0] shifted = doubled >> shift;
      assign result = shifted[WIDTH-1:0];
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
