// Rotation of one circulant of LANE_W-bit lanes
//
// With LEFT = 0, lane i of result is lane (i + amount) mod LANES of data;
// with LEFT = 1 it is lane (i - amount) mod LANES.
module mnf_ms_rot #(
    parameter LANES = 256,
    parameter LANE_LOG = 3,  // at most 4
    parameter AMOUNT_W = 8,
    parameter LEFT = 0
) (
    input  wire [(LANES<<LANE_LOG)-1:0] data,
    input  wire [         AMOUNT_W-1:0] amount,
    output wire [(LANES<<LANE_LOG)-1:0] result
);

  localparam WIDTH = LANES << LANE_LOG;
  localparam SHIFT_W = $clog2(LANES);

  // A shift of the doubled word is one barrel shifter in synthesis
  wire [ 2*WIDTH-1:0] doubled = {data, data};
  // Rotations are modulo LANES, which is a power of two
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMOUNT_W-1:0] lane_amount = amount;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ SHIFT_W+3:0] bits = {4'd0, lane_amount[SHIFT_W-1:0]} << LANE_LOG;

  /* verilator lint_off UNUSEDSIGNAL */
  generate
    if (LEFT != 0) begin : g_left
      wire [2*WIDTH-1:0] shifted = doubled << bits;
      assign result = shifted[2*WIDTH-1:WIDTH];
    end else begin : g_right
      wire [2*WIDTH-1:0] shifted = doubled >> bits;
      assign result = shifted[WIDTH-1:0];
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
