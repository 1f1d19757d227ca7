// Posterior lanes of the write engine, W0 and W1
//
// W0 picks each lane's new check message from the layer state, the second
// minimum at the position of the first, and W1 adds it to Q to give the new
// posterior P = Q + R_new with saturation.
module mnf_ms_update #(
    parameter LANES = 256,
    parameter P_W   = 8,
    parameter MAG_W = 5,
    parameter POS_W = 6
) (
    input wire clk,

    // W0
    input wire [LANES*(2*MAG_W+POS_W+1)-1:0] w0_state,
    input wire [                  POS_W-1:0] w0_pos,

    // W1, Q and its sign from the iteration before
    input  wire [LANES*P_W+LANES-1:0] w1_q,
    output wire [      LANES*P_W-1:0] w2_p,
    output wire [          LANES-1:0] w2_old
);

  localparam WORD_W = LANES * P_W;
  localparam N1_LO = 0;
  localparam N2_LO = LANES * MAG_W;
  localparam IDX_LO = 2 * LANES * MAG_W;
  localparam PROD_LO = 2 * LANES * MAG_W + LANES * POS_W;
  localparam signed [P_W:0] P_MAX = (1 << (P_W - 1)) - 1;
  localparam signed [P_W:0] P_MIN = -P_MAX;

  reg [LANES*MAG_W-1:0] w1_mag_reg;
  reg [LANES-1:0] w1_prod_reg;
  reg [WORD_W-1:0] w2_p_reg;
  reg [LANES-1:0] w2_old_reg;

  assign w2_p   = w2_p_reg;
  assign w2_old = w2_old_reg;

  // W0, message magnitude and sign product of the entry
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_issue_lane
      wire [MAG_W-1:0] n1 = w0_state[N1_LO+lane*MAG_W+:MAG_W];
      wire [MAG_W-1:0] n2 = w0_state[N2_LO+lane*MAG_W+:MAG_W];
      wire [POS_W-1:0] index = w0_state[IDX_LO+lane*POS_W+:POS_W];

      always @(posedge clk) begin
        w1_mag_reg[lane*MAG_W+:MAG_W] <= (w0_pos == index) ? n2 : n1;
        w1_prod_reg[lane]             <= w0_state[PROD_LO+lane];
      end
    end
  endgenerate

  // W1, P = Q + R_new
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_write_lane
      wire signed [P_W-1:0] q = w1_q[lane*P_W+:P_W];
      wire [MAG_W-1:0] mag = w1_mag_reg[lane*MAG_W+:MAG_W];
      wire negative = q[P_W-1] ^ w1_prod_reg[lane];
      wire signed [P_W:0] magnitude = $signed({{(P_W + 1 - MAG_W) {1'b0}}, mag});
      wire signed [P_W:0] r_new = negative ? -magnitude : magnitude;
      wire signed [P_W:0] p_full = {q[P_W-1], q} + r_new;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [P_W:0] p_sat = (p_full > P_MAX) ? P_MAX : (p_full < P_MIN) ? P_MIN : p_full;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        w2_p_reg[lane*P_W+:P_W] <= p_sat[P_W-1:0];
        w2_old_reg[lane]        <= w1_q[WORD_W+lane];
      end
    end
  endgenerate

endmodule
