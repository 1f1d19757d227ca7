// Normalized layer state, n = (min * norm) >> 4 by shift and add
module mnf_ms_norm #(
    parameter LANES = 256,
    parameter MAG_W = 5,
    parameter POS_W = 6
) (
    input  wire [                        3:0] norm,
    input  wire [            LANES*MAG_W-1:0] min1,
    input  wire [            LANES*MAG_W-1:0] min2,
    input  wire [            LANES*POS_W-1:0] index,
    input  wire [                  LANES-1:0] prod,
    output wire [LANES*(2*MAG_W+POS_W+1)-1:0] state
);

  localparam N1_LO = 0;
  localparam N2_LO = LANES * MAG_W;
  localparam IDX_LO = 2 * LANES * MAG_W;
  localparam PROD_LO = 2 * LANES * MAG_W + LANES * POS_W;

  function [MAG_W-1:0] scale;
    input [MAG_W-1:0] value;
    input [3:0] factor;
    // The low four bits are the fraction dropped by the floor
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MAG_W+3:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      product = (factor[0] ? {4'd0, value} : {(MAG_W + 4) {1'b0}}) +
          (factor[1] ? {3'd0, value, 1'b0} : {(MAG_W + 4) {1'b0}}) +
          (factor[2] ? {2'd0, value, 2'd0} : {(MAG_W + 4) {1'b0}}) +
          (factor[3] ? {1'd0, value, 3'd0} : {(MAG_W + 4) {1'b0}});
      scale = product[MAG_W+3:4];
    end
  endfunction

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_norm_lane
      assign state[N1_LO+lane*MAG_W+:MAG_W] = scale(min1[lane*MAG_W+:MAG_W], norm);
      assign state[N2_LO+lane*MAG_W+:MAG_W] = scale(min2[lane*MAG_W+:MAG_W], norm);
      assign state[IDX_LO+lane*POS_W+:POS_W] = index[lane*POS_W+:POS_W];
      assign state[PROD_LO+lane] = prod[lane];
    end
  endgenerate

endmodule
