// Read DQ training windows of one channel
//
// A training context sweeps one tap value for all eight DQ bits and reads the
// pattern once per tap. We compare each sample with the pattern, follow the
// longest run of passing taps per bit, and once the sweep has reached the last
// tap drive each bit whose window was found at the middle of that run. Bits
// without a window, and every bit before the first sweep or after firmware
// writes CH_DLY_TAP, take their tap from the register. The trained target is
// marked as passed when every bit found a window and as failed otherwise.
`include "mnf_seq_phase.vh"

module mnf_seq_train (
    input  wire        clk,
    input  wire        rst_n,
    // sweep
    input  wire        start,
    input  wire [ 2:0] target,
    input  wire        sweep,
    input  wire [ 3:0] tap,
    input  wire        step,
    input  wire [63:0] sample,
    // result
    input  wire [31:0] cfg_dly_tap,
    output wire [31:0] dly_tap,
    output wire [31:0] taps,
    output wire [ 7:0] found,
    output wire [23:0] result
);

  localparam [3:0] LAST_TAP = 4'd15;
  localparam [63:0] EXPECTED = {4{`MNF_TRAIN_PATTERN}};

  reg [31:0] run_start_reg;
  reg [39:0] run_length_reg;
  reg [31:0] best_start_reg;
  reg [39:0] best_length_reg;
  reg valid_reg;
  reg [31:0] cfg_prev_reg;
  reg [2:0] target_reg;
  reg finish_reg;
  reg [7:0] target_pass_reg;
  reg [7:0] target_fail_reg;
  reg [31:0] center;
  reg [7:0] window;
  reg [39:0] half;

  // Bit b passes when it matches in all eight bytes
  wire [63:0] match = ~(sample ^ EXPECTED);
  wire [ 7:0] pass = match[7:0] & match[15:8] & match[23:16] & match[31:24] &
                     match[39:32] & match[47:40] & match[55:48] & match[63:56];

  // Runs of passing taps
  integer dq;
  reg [39:0] length_next;
  reg [31:0] start_next;
  reg [7:0] longer;
  always @* begin
    for (dq = 0; dq < 8; dq = dq + 1) begin
      length_next[5*dq+:5] = run_length_reg[5*dq+:5] + 5'd1;
      start_next[4*dq+:4]  = (run_length_reg[5*dq+:5] == 5'd0) ? tap : run_start_reg[4*dq+:4];
      longer[dq]           = length_next[5*dq+:5] > best_length_reg[5*dq+:5];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_start_reg   <= 32'd0;
      run_length_reg  <= 40'd0;
      best_start_reg  <= 32'd0;
      best_length_reg <= 40'd0;
      valid_reg       <= 1'b0;
      cfg_prev_reg    <= 32'd0;
      target_reg      <= 3'd0;
      finish_reg      <= 1'b0;
      target_pass_reg <= 8'd0;
      target_fail_reg <= 8'd0;
    end else begin
      cfg_prev_reg <= cfg_dly_tap;
      finish_reg   <= step && (tap == LAST_TAP);
      if (finish_reg) begin
        target_pass_reg[target_reg] <= (window == 8'hff);
        target_fail_reg[target_reg] <= (window != 8'hff);
      end
      if (start) begin
        run_length_reg  <= 40'd0;
        best_length_reg <= 40'd0;
        valid_reg       <= 1'b0;
        target_reg      <= target;
      end else if (step) begin
        if (tap == LAST_TAP) valid_reg <= 1'b1;
        for (dq = 0; dq < 8; dq = dq + 1) begin
          if (pass[dq]) begin
            run_length_reg[5*dq+:5] <= length_next[5*dq+:5];
            run_start_reg[4*dq+:4]  <= start_next[4*dq+:4];
            if (longer[dq]) begin
              best_length_reg[5*dq+:5] <= length_next[5*dq+:5];
              best_start_reg[4*dq+:4]  <= start_next[4*dq+:4];
            end
          end else begin
            run_length_reg[5*dq+:5] <= 5'd0;
          end
        end
      end else if (cfg_dly_tap != cfg_prev_reg) begin
        // a write of CH_DLY_TAP takes the taps back from training
        valid_reg <= 1'b0;
      end
    end
  end

  // Middle of the widest window
  always @* begin
    for (dq = 0; dq < 8; dq = dq + 1) begin
      window[dq]      = (best_length_reg[5*dq+:5] != 5'd0);
      half[5*dq+:5]   = (best_length_reg[5*dq+:5] - 5'd1) >> 1;
      center[4*dq+:4] = best_start_reg[4*dq+:4] + half[5*dq+:4];
    end
  end

  reg [31:0] tap_out;
  always @* begin
    for (dq = 0; dq < 8; dq = dq + 1) begin
      if (sweep) tap_out[4*dq+:4] = tap;
      else if (valid_reg && window[dq]) tap_out[4*dq+:4] = center[4*dq+:4];
      else tap_out[4*dq+:4] = cfg_dly_tap[4*dq+:4];
    end
  end

  assign dly_tap  = tap_out;
  assign taps     = center;
  assign found    = window;
  assign result   = {target_fail_reg, target_pass_reg, valid_reg ? window : 8'd0};

endmodule
