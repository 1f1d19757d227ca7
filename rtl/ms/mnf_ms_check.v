// Check-node lanes of the read engine, R2 and R3
//
// R2 forms Q = P - R_old per lane from the old layer state, and R3 keeps the
// two smallest magnitudes of Q, the position of the smallest and the sign
// product over the entries of the layer. The state restarts at position zero.
module mnf_ms_check #(
    parameter LANES = 256,
    parameter P_W   = 8,
    parameter MAG_W = 5,
    parameter POS_W = 6
) (
    input wire clk,

    // R2
    input wire [              LANES*P_W-1:0] r2_p,
    input wire [                  LANES-1:0] r2_sign,
    input wire                               r2_first,
    input wire [                  POS_W-1:0] r2_pos,
    input wire [LANES*(2*MAG_W+POS_W+1)-1:0] old_state,

    // R3
    input  wire                   r3_valid,
    input  wire [      POS_W-1:0] r3_pos,
    output wire [  LANES*P_W-1:0] r3_q,
    output wire [      LANES-1:0] r3_psign,
    output wire [      LANES-1:0] r3_qsign,
    output wire [LANES*MAG_W-1:0] min1_next,
    output wire [LANES*MAG_W-1:0] min2_next,
    output wire [LANES*POS_W-1:0] index_next,
    output wire [      LANES-1:0] prod_next,
    output wire [      LANES-1:0] syndrome_next
);

  localparam N1_LO = 0;
  localparam N2_LO = LANES * MAG_W;
  localparam IDX_LO = 2 * LANES * MAG_W;
  localparam PROD_LO = 2 * LANES * MAG_W + LANES * POS_W;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};
  localparam signed [P_W:0] P_MAX = (1 << (P_W - 1)) - 1;
  localparam signed [P_W:0] P_MIN = -P_MAX;

  reg [LANES*P_W-1:0] r3_q_reg;
  reg [LANES-1:0] r3_psign_reg;
  reg [LANES*MAG_W-1:0] min1_reg;
  reg [LANES*MAG_W-1:0] min2_reg;
  reg [LANES*POS_W-1:0] index_reg;
  reg [LANES-1:0] prod_reg;
  reg [LANES-1:0] syndrome_reg;

  wire r3_start = (r3_pos == {POS_W{1'b0}});

  assign r3_q = r3_q_reg;
  assign r3_psign = r3_psign_reg;
  assign syndrome_next = (r3_start ? {LANES{1'b0}} : syndrome_reg) ^ r3_psign_reg;

  // R2, Q = P - R_old
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_read_lane
      wire signed [P_W-1:0] p = r2_p[lane*P_W+:P_W];
      wire [MAG_W-1:0] n1 = old_state[N1_LO+lane*MAG_W+:MAG_W];
      wire [MAG_W-1:0] n2 = old_state[N2_LO+lane*MAG_W+:MAG_W];
      wire [POS_W-1:0] index = old_state[IDX_LO+lane*POS_W+:POS_W];
      wire prod = old_state[PROD_LO+lane];
      wire [MAG_W-1:0] mag = r2_first ? {MAG_W{1'b0}} : (r2_pos == index) ? n2 : n1;
      wire negative = r2_sign[lane] ^ prod;
      wire signed [P_W:0] magnitude = $signed({{(P_W + 1 - MAG_W) {1'b0}}, mag});
      wire signed [P_W:0] r_old = negative ? -magnitude : magnitude;
      wire signed [P_W:0] q_full = {p[P_W-1], p} - r_old;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [P_W:0] q_sat = (q_full > P_MAX) ? P_MAX : (q_full < P_MIN) ? P_MIN : q_full;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        r3_q_reg[lane*P_W+:P_W] <= q_sat[P_W-1:0];
        r3_psign_reg[lane]      <= p[P_W-1];
      end
    end
  endgenerate

  // R3, two smallest magnitudes and sign product
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_min_lane
      wire signed [P_W-1:0] q = r3_q_reg[lane*P_W+:P_W];
      wire [P_W-1:0] absolute = q[P_W-1] ? -q : q;
      wire [MAG_W-1:0] mag = (absolute > {{(P_W - MAG_W) {1'b0}}, MAG_MAX}) ? MAG_MAX :
          absolute[MAG_W-1:0];
      wire [MAG_W-1:0] min1 = r3_start ? MAG_MAX : min1_reg[lane*MAG_W+:MAG_W];
      wire [MAG_W-1:0] min2 = r3_start ? MAG_MAX : min2_reg[lane*MAG_W+:MAG_W];
      wire [POS_W-1:0] index = r3_start ? {POS_W{1'b0}} : index_reg[lane*POS_W+:POS_W];
      wire prod = r3_start ? 1'b0 : prod_reg[lane];
      wire below1 = (mag < min1);
      wire below2 = (mag < min2);

      assign r3_qsign[lane] = q[P_W-1];
      assign min1_next[lane*MAG_W+:MAG_W] = below1 ? mag : min1;
      assign min2_next[lane*MAG_W+:MAG_W] = below1 ? min1 : below2 ? mag : min2;
      assign index_next[lane*POS_W+:POS_W] = below1 ? r3_pos : index;
      assign prod_next[lane] = prod ^ q[P_W-1];
    end
  endgenerate

  always @(posedge clk) begin
    if (r3_valid) begin
      min1_reg     <= min1_next;
      min2_reg     <= min2_next;
      index_reg    <= index_next;
      prod_reg     <= prod_next;
      syndrome_reg <= syndrome_next;
    end
  end

endmodule
