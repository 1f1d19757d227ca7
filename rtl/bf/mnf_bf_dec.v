`include "mnf_defs.vh"

// Decode engine of the bit-flipping decoder
//
// Runs the iterations of one codeword, four circulant columns per cycle, in a
// five-stage pipeline: memory read, syndrome select and rotate, count and
// flip, rotate back and memory write, syndrome update. The received word stays
// in its own memory while the decisions alternate between two memories from
// one iteration to the next. A group's syndrome update lands four groups after
// its read, so every group decides on a syndrome that lacks the three before it.
module mnf_bf_dec #(
    parameter CIRC  = `MNF_CIRC,
    parameter MEM_W = 3
) (
    input wire clk,
    input wire rst_n,

    // Start
    input  wire                           start,
    input  wire [`MNF_BASE_ROWS*CIRC-1:0] start_syndrome,
    input  wire                           start_zero,
    input  wire [                    7:0] start_max_iter,
    input  wire [              MEM_W-1:0] start_y_mem,
    input  wire [              MEM_W-1:0] start_xa_mem,
    input  wire [              MEM_W-1:0] start_xb_mem,
    output wire                           idle,

    // Result
    output wire             done,
    input  wire             done_ack,
    output wire [MEM_W-1:0] done_final_mem,
    output wire [      7:0] done_iter,
    output wire [     11:0] done_flips,
    output wire             done_synz,

    // Memories
    output wire              mem_re,
    output wire              mem_x_re,
    output wire [ MEM_W-1:0] mem_y_sel,
    output wire [ MEM_W-1:0] mem_x_sel,
    output wire [       5:0] mem_raddr,
    input  wire [4*CIRC-1:0] mem_y_rdata,
    input  wire [4*CIRC-1:0] mem_x_rdata,
    output wire              mem_we,
    output wire [ MEM_W-1:0] mem_w_sel,
    output wire [       5:0] mem_waddr,
    output wire [4*CIRC-1:0] mem_wdata
);

  localparam ROWS = `MNF_BASE_ROWS;
  localparam LANES = 4;
  localparam ENTRIES = 16;
  localparam ENTRY_W = 13;
  localparam GROUP_W = ENTRIES * ENTRY_W;
  localparam [5:0] LAST_GROUP = 6'd35;
  localparam [5:0] DECIDE_PHASE = 6'd38;
  localparam [5:0] ZERO_PHASE = 6'd41;
  localparam [5:0] SPEC_ZERO_PHASE = 6'd2;
  localparam [5:0] DRAIN_END_PHASE = 6'd6;
  localparam [11:0] FLIPS_MAX = 12'd4095;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_TEST = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  reg [2:0] state_reg;
  reg [7:0] iter_reg;
  reg [7:0] max_iter_reg;
  reg [1:0] level_reg;
  reg [5:0] phase_reg;
  reg spec_reg;
  reg flipped_reg;
  reg [11:0] flips_reg;
  reg [7:0] result_iter_reg;
  reg synz_reg;
  reg [MEM_W-1:0] y_mem_reg;
  reg [MEM_W-1:0] xa_mem_reg;
  reg [MEM_W-1:0] xb_mem_reg;
  reg [ROWS*CIRC-1:0] syndrome_reg;
  reg [ROWS-1:0] row_nonzero_reg;

  wire zero_now = ~|row_nonzero_reg;
  wire abort_now = (state_reg == ST_RUN) && spec_reg && (phase_reg == SPEC_ZERO_PHASE) && zero_now;
  wire issue = (state_reg == ST_RUN) && (phase_reg <= LAST_GROUP) && !abort_now;
  wire odd_iter = iter_reg[0];

  // Pipeline registers
  reg a_valid_reg;
  reg [5:0] a_group_reg;
  reg [GROUP_W-1:0] a_entries_reg;
  reg a_first_reg;
  reg [MEM_W-1:0] a_wmem_reg;

  reg b_valid_reg;
  reg [5:0] b_group_reg;
  reg [GROUP_W-1:0] b_entries_reg;
  reg [MEM_W-1:0] b_wmem_reg;
  reg [LANES*CIRC-1:0] b_x_reg;
  reg [LANES*CIRC-1:0] b_y_reg;
  reg [ENTRIES*CIRC-1:0] b_check_reg;

  reg c_valid_reg;
  reg [5:0] c_group_reg;
  reg [GROUP_W-1:0] c_entries_reg;
  reg [MEM_W-1:0] c_wmem_reg;
  reg [LANES*CIRC-1:0] c_flip_reg;
  reg [LANES*CIRC-1:0] c_xnew_reg;

  reg d_valid_reg;
  reg [GROUP_W-1:0] d_entries_reg;
  reg [ENTRIES*CIRC-1:0] d_update_reg;

  reg e_valid_reg;
  wire [10:0] group_flips;

  wire c_any_flip = c_valid_reg && (|c_flip_reg);
  wire iter_flipped = flipped_reg || c_any_flip;
  wire stop_stall = !iter_flipped && (level_reg == 2'd2);
  wire stop_max = (iter_reg == max_iter_reg);
  wire [         1:0] next_level = ((iter_reg == 8'd1) || !iter_flipped) && (level_reg != 2'd2) ? level_reg + 2'd1 : level_reg;
  wire [12:0] flips_sum = {1'b0, flips_reg} + {2'd0, group_flips};

  function [CIRC-1:0] row_select;
    input [ROWS*CIRC-1:0] rows;
    input [3:0] row;
    begin
      case (row)
        4'd0: row_select = rows[0*CIRC+:CIRC];
        4'd1: row_select = rows[1*CIRC+:CIRC];
        4'd2: row_select = rows[2*CIRC+:CIRC];
        4'd3: row_select = rows[3*CIRC+:CIRC];
        4'd4: row_select = rows[4*CIRC+:CIRC];
        4'd5: row_select = rows[5*CIRC+:CIRC];
        4'd6: row_select = rows[6*CIRC+:CIRC];
        4'd7: row_select = rows[7*CIRC+:CIRC];
        4'd8: row_select = rows[8*CIRC+:CIRC];
        4'd9: row_select = rows[9*CIRC+:CIRC];
        4'd10: row_select = rows[10*CIRC+:CIRC];
        4'd11: row_select = rows[11*CIRC+:CIRC];
        default: row_select = {CIRC{1'b0}};
      endcase
    end
  endfunction

  assign idle = (state_reg == ST_IDLE);
  assign done = (state_reg == ST_DONE);
  assign done_final_mem = (result_iter_reg == 8'd0) ? y_mem_reg : result_iter_reg[0] ? xa_mem_reg : xb_mem_reg;
  assign done_iter = result_iter_reg;
  assign done_flips = flips_reg;
  assign done_synz = synz_reg;

  assign mem_re = issue;
  assign mem_x_re = issue && (iter_reg != 8'd1);
  assign mem_y_sel = y_mem_reg;
  assign mem_x_sel = odd_iter ? xb_mem_reg : xa_mem_reg;
  assign mem_raddr = phase_reg;
  assign mem_we = c_valid_reg;
  assign mem_w_sel = c_wmem_reg;
  assign mem_waddr = c_group_reg;
  assign mem_wdata = c_xnew_reg;

  // Group table
  wire [GROUP_W-1:0] group_entries;

  mnf_bf_table #(
      .ENTRIES(LAST_GROUP + 1),
      .WIDTH  (GROUP_W),
      .INDEX_W(6)
  ) u_table (
      .index(phase_reg),
      .entry(group_entries)
  );

  // Iteration control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      iter_reg        <= 8'd0;
      max_iter_reg    <= 8'd0;
      level_reg       <= 2'd0;
      phase_reg       <= 6'd0;
      spec_reg        <= 1'b0;
      flipped_reg     <= 1'b0;
      result_iter_reg <= 8'd0;
      synz_reg        <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            max_iter_reg    <= start_max_iter;
            iter_reg        <= 8'd1;
            level_reg       <= 2'd0;
            phase_reg       <= 6'd0;
            spec_reg        <= 1'b0;
            flipped_reg     <= 1'b0;
            result_iter_reg <= 8'd0;
            synz_reg        <= start_zero;
            if (start_zero || (start_max_iter == 8'd0)) state_reg <= ST_DONE;
            else state_reg <= ST_RUN;
          end
        end

        ST_RUN: begin
          phase_reg <= phase_reg + 6'd1;
          if (c_any_flip) flipped_reg <= 1'b1;
          // The next iteration starts before the zero test of the last one
          // is known. On a zero syndrome its first two groups are dropped;
          // they cannot flip anything and only write the memory being freed.
          if (phase_reg == SPEC_ZERO_PHASE && spec_reg) begin
            spec_reg <= 1'b0;
            if (zero_now) begin
              state_reg       <= ST_DRAIN;
              result_iter_reg <= iter_reg - 8'd1;
              synz_reg        <= 1'b1;
            end
          end
          if (phase_reg == DECIDE_PHASE) begin
            if (stop_stall || stop_max) begin
              state_reg <= ST_TEST;
            end else begin
              phase_reg   <= 6'd0;
              iter_reg    <= iter_reg + 8'd1;
              level_reg   <= next_level;
              flipped_reg <= 1'b0;
              spec_reg    <= 1'b1;
            end
          end
        end

        ST_TEST: begin
          phase_reg <= phase_reg + 6'd1;
          if (phase_reg == ZERO_PHASE) begin
            state_reg       <= ST_DONE;
            result_iter_reg <= iter_reg;
            synz_reg        <= zero_now;
          end
        end

        ST_DRAIN: begin
          phase_reg <= phase_reg + 6'd1;
          if (phase_reg == DRAIN_END_PHASE) state_reg <= ST_DONE;
        end

        default: begin
          if (done_ack) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start && idle) begin
      y_mem_reg  <= start_y_mem;
      xa_mem_reg <= start_xa_mem;
      xb_mem_reg <= start_xb_mem;
    end
  end

  // Flip count
  always @(posedge clk) begin
    if (!rst_n) begin
      flips_reg <= 12'd0;
    end else if (start && idle) begin
      flips_reg <= 12'd0;
    end else if (e_valid_reg) begin
      flips_reg <= flips_sum[12] ? FLIPS_MAX : flips_sum[11:0];
    end
  end

  // Stage valids
  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= issue;
      b_valid_reg <= a_valid_reg;
      c_valid_reg <= b_valid_reg;
      d_valid_reg <= c_valid_reg;
      e_valid_reg <= d_valid_reg;
    end
  end

  // Stage A, table and memory read
  always @(posedge clk) begin
    a_group_reg   <= phase_reg;
    a_entries_reg <= group_entries;
    a_first_reg   <= (iter_reg == 8'd1);
    a_wmem_reg    <= odd_iter ? xa_mem_reg : xb_mem_reg;
  end

  // Stage B, syndrome snapshot
  always @(posedge clk) begin
    b_group_reg   <= a_group_reg;
    b_entries_reg <= a_entries_reg;
    b_wmem_reg    <= a_wmem_reg;
    b_y_reg       <= mem_y_rdata;
    b_x_reg       <= a_first_reg ? mem_y_rdata : mem_x_rdata;
  end

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_check
      wire [ENTRY_W-1:0] column_entry = a_entries_reg[entry*ENTRY_W+:ENTRY_W];
      wire [CIRC-1:0] selected = row_select(syndrome_reg, column_entry[11:8]);
      wire [CIRC-1:0] rotated;

      mnf_bf_rot #(
          .WIDTH   (CIRC),
          .AMOUNT_W(8),
          .LEFT    (1)
      ) u_rot (
          .data  (selected),
          .amount(column_entry[7:0]),
          .result(rotated)
      );

      always @(posedge clk) begin
        b_check_reg[entry*CIRC+:CIRC] <= column_entry[12] ? rotated : {CIRC{1'b0}};
      end
    end
  endgenerate

  // Stage C, count and flip
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CIRC-1:0] check0 = b_check_reg[(4*lane+0)*CIRC+:CIRC];
      wire [CIRC-1:0] check1 = b_check_reg[(4*lane+1)*CIRC+:CIRC];
      wire [CIRC-1:0] check2 = b_check_reg[(4*lane+2)*CIRC+:CIRC];
      wire [CIRC-1:0] check3 = b_check_reg[(4*lane+3)*CIRC+:CIRC];
      wire [CIRC-1:0] differ = b_x_reg[lane*CIRC+:CIRC] ^ b_y_reg[lane*CIRC+:CIRC];
      wire [2:0] weight = {2'd0, b_entries_reg[(4*lane+0)*ENTRY_W+12]}
                        + {2'd0, b_entries_reg[(4*lane+1)*ENTRY_W+12]}
                        + {2'd0, b_entries_reg[(4*lane+2)*ENTRY_W+12]}
                        + {2'd0, b_entries_reg[(4*lane+3)*ENTRY_W+12]};
      wire [2:0] lowered = weight - {1'b0, level_reg};
      wire [2:0] threshold = (weight < {1'b0, level_reg} + 3'd2) ? 3'd2 : lowered;

      // At least two, three and four unsatisfied checks, bit by bit
      wire [CIRC-1:0] two_or_more = (check0 & check1) | (check0 & check2) | (check0 & check3)
                                  | (check1 & check2) | (check1 & check3) | (check2 & check3);
      wire [CIRC-1:0] three_or_more = (check0 & check1 & check2) | (check0 & check1 & check3)
                                    | (check0 & check2 & check3) | (check1 & check2 & check3);
      wire [CIRC-1:0] all_four = check0 & check1 & check2 & check3;
      wire [CIRC-1:0] flip = (threshold == 3'd2) ? two_or_more
                           : (threshold == 3'd3) ? (three_or_more | (differ & two_or_more))
                           : (all_four | (differ & three_or_more));

      always @(posedge clk) begin
        c_flip_reg[lane*CIRC+:CIRC] <= b_valid_reg ? flip : {CIRC{1'b0}};
        c_xnew_reg[lane*CIRC+:CIRC] <= b_x_reg[lane*CIRC+:CIRC] ^ flip;
      end
    end
  endgenerate

  always @(posedge clk) begin
    c_group_reg   <= b_group_reg;
    c_entries_reg <= b_entries_reg;
    c_wmem_reg    <= b_wmem_reg;
  end

  // Stage D, rotate back and write
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_update
      wire entry_valid = c_entries_reg[entry*ENTRY_W+12];
      wire [7:0] shift = c_entries_reg[entry*ENTRY_W+:8];
      wire [CIRC-1:0] rotated;

      mnf_bf_rot #(
          .WIDTH   (CIRC),
          .AMOUNT_W(8),
          .LEFT    (0)
      ) u_rot (
          .data  (c_flip_reg[(entry/4)*CIRC+:CIRC]),
          .amount(shift),
          .result(rotated)
      );

      always @(posedge clk) begin
        d_update_reg[entry*CIRC+:CIRC] <= entry_valid ? rotated : {CIRC{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    d_entries_reg <= c_entries_reg;
  end

  mnf_bf_popcount #(
      .WIDTH(LANES * CIRC)
  ) u_popcount (
      .clk  (clk),
      .bits (c_flip_reg),
      .count(group_flips)
  );

  // Stage E, syndrome update
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [ENTRIES-1:0] hit;
      wire [CIRC-1:0] merged[0:ENTRIES];
      assign merged[0] = {CIRC{1'b0}};

      genvar slot;
      for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_slot
        assign hit[slot] = d_entries_reg[slot*ENTRY_W+12] && (d_entries_reg[slot*ENTRY_W+8+:4] == row);
        assign merged[slot+1] = merged[slot] ^ ({CIRC{hit[slot]}} & d_update_reg[slot*CIRC+:CIRC]);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          syndrome_reg[row*CIRC+:CIRC] <= {CIRC{1'b0}};
          row_nonzero_reg[row] <= 1'b0;
        end else begin
          if (start && idle) syndrome_reg[row*CIRC+:CIRC] <= start_syndrome[row*CIRC+:CIRC];
          else if (d_valid_reg)
            syndrome_reg[row*CIRC+:CIRC] <= syndrome_reg[row*CIRC+:CIRC] ^ merged[ENTRIES];
          row_nonzero_reg[row] <= |syndrome_reg[row*CIRC+:CIRC];
        end
      end
    end
  endgenerate

endmodule
