// Right rotation of one circulant word, bit i of result is bit (i + amount) mod WIDTH of data
module mnf_enc_rotr #(
    parameter WIDTH = 256,
    parameter AMOUNT_W = 8
) (
    input  wire [   WIDTH-1:0] data,
    input  wire [AMOUNT_W-1:0] amount,
    output wire [   WIDTH-1:0] result
);

  wire [2*WIDTH-1:0] doubled = {data, data};

  // Rotations are modulo WIDTH, which is a power of two
  localparam SHIFT_W = $clog2(WIDTH);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMOUNT_W-1:0] amount_all = amount;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_W:0] shift = {1'b0, amount_all[SHIFT_W-1:0]};

  assign result = doubled[shift+:WIDTH];

endmodule
