`include "mnf_defs.vh"

// Codeword load engine of the bit-flipping decoder
//
// Reads the 144 words of a codeword from the buffer, writes each one to its
// lane of the target memory and folds it into the codeword's syndrome as it
// arrives. The syndrome and its zero flag are held until the decode engine
// takes them, so only one loaded codeword waits at a time.
module mnf_bf_load #(
    parameter CIRC  = `MNF_CIRC,
    parameter MEM_W = 3
) (
    input wire clk,
    input wire rst_n,

    // Job start
    input  wire                    start,
    input  wire [`MNF_BADDR_W-1:0] start_addr,
    input  wire [       MEM_W-1:0] start_mem,
    output wire                    idle,

    // Loaded codeword
    output wire                           loaded,
    output wire [`MNF_BASE_ROWS*CIRC-1:0] syndrome,
    output wire                           syndrome_zero,
    input  wire                           take,

    // Buffer read port
    output wire                    rd_req_valid,
    input  wire                    rd_req_ready,
    output wire [`MNF_BADDR_W-1:0] rd_req_addr,
    input  wire                    rd_rsp_valid,
    input  wire [ `MNF_WORD_W-1:0] rd_rsp_data,

    // Memory write
    output wire             mem_we,
    output wire [MEM_W-1:0] mem_sel,
    output wire [      1:0] mem_lane,
    output wire [      5:0] mem_addr,
    output wire [ CIRC-1:0] mem_wdata
);

  localparam ROWS = `MNF_BASE_ROWS;
  localparam WORDS = `MNF_CW_WORDS;
  localparam ENTRY_W = 13;
  localparam COLUMN_W = 4 * ENTRY_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_TEST = 2'd2;
  localparam [1:0] ST_HOLD = 2'd3;

  reg [1:0] state_reg;
  reg [`MNF_BADDR_W-1:0] base_reg;
  reg [MEM_W-1:0] mem_reg;
  reg [7:0] req_count_reg;
  reg [7:0] rsp_count_reg;
  reg [2:0] test_count_reg;

  // Syndrome pipeline
  reg stage1_valid_reg;
  reg [CIRC-1:0] stage1_data_reg;
  reg [COLUMN_W-1:0] stage1_column_reg;
  reg stage2_valid_reg;
  reg [4*CIRC-1:0] stage2_rot_reg;
  reg [COLUMN_W-1:0] stage2_column_reg;
  reg [ROWS*CIRC-1:0] syndrome_reg;
  reg [ROWS-1:0] row_nonzero_reg;

  wire req_fire = rd_req_valid && rd_req_ready;
  wire last_rsp = rd_rsp_valid && (rsp_count_reg == WORDS - 1);

  assign idle = (state_reg == ST_IDLE);
  assign loaded = (state_reg == ST_HOLD);
  assign syndrome = syndrome_reg;
  assign syndrome_zero = ~|row_nonzero_reg;

  assign rd_req_valid = (state_reg == ST_RUN) && (req_count_reg != WORDS);
  assign rd_req_addr = base_reg + {6'd0, req_count_reg};

  assign mem_we = rd_rsp_valid;
  assign mem_sel = mem_reg;
  assign mem_lane = rsp_count_reg[1:0];
  assign mem_addr = rsp_count_reg[7:2];
  assign mem_wdata = rd_rsp_data[CIRC-1:0];

  // Column table
  wire [COLUMN_W-1:0] column_entries;

  mnf_bf_table #(
      .ENTRIES(WORDS),
      .WIDTH  (COLUMN_W),
      .INDEX_W(8)
  ) u_table (
      .index(rsp_count_reg),
      .entry(column_entries)
  );

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      req_count_reg  <= 8'd0;
      rsp_count_reg  <= 8'd0;
      test_count_reg <= 3'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg     <= ST_RUN;
            req_count_reg <= 8'd0;
            rsp_count_reg <= 8'd0;
          end
        end
        ST_RUN: begin
          if (req_fire) req_count_reg <= req_count_reg + 8'd1;
          if (rd_rsp_valid) rsp_count_reg <= rsp_count_reg + 8'd1;
          if (last_rsp) begin
            state_reg      <= ST_TEST;
            test_count_reg <= 3'd0;
          end
        end
        ST_TEST: begin
          // Two stages to the syndrome, one to the row flags
          test_count_reg <= test_count_reg + 3'd1;
          if (test_count_reg == 3'd3) state_reg <= ST_HOLD;
        end
        default: begin
          if (take) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start && idle) begin
      base_reg <= start_addr;
      mem_reg  <= start_mem;
    end
  end

  // Column entries and rotation
  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= rd_rsp_valid && (state_reg == ST_RUN);
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    stage1_data_reg   <= rd_rsp_data[CIRC-1:0];
    stage1_column_reg <= column_entries;
    stage2_column_reg <= stage1_column_reg;
  end

  genvar entry;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
      wire [CIRC-1:0] rotated;

      mnf_bf_rot #(
          .WIDTH   (CIRC),
          .AMOUNT_W(8),
          .LEFT    (0)
      ) u_rot (
          .data  (stage1_data_reg),
          .amount(stage1_column_reg[entry*ENTRY_W+:8]),
          .result(rotated)
      );

      always @(posedge clk) begin
        stage2_rot_reg[entry*CIRC+:CIRC] <= rotated;
      end
    end
  endgenerate

  // Syndrome accumulation
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [CIRC-1:0] update;
      wire [3:0] hit;
      genvar slot;
      for (slot = 0; slot < 4; slot = slot + 1) begin : g_hit
        assign hit[slot] = stage2_column_reg[slot*ENTRY_W+12] && (stage2_column_reg[slot*ENTRY_W+8+:4] == row);
      end
      assign update = ({CIRC{hit[0]}} & stage2_rot_reg[0*CIRC+:CIRC])
                    ^ ({CIRC{hit[1]}} & stage2_rot_reg[1*CIRC+:CIRC])
                    ^ ({CIRC{hit[2]}} & stage2_rot_reg[2*CIRC+:CIRC])
                    ^ ({CIRC{hit[3]}} & stage2_rot_reg[3*CIRC+:CIRC]);

      always @(posedge clk) begin
        if (!rst_n) begin
          syndrome_reg[row*CIRC+:CIRC] <= {CIRC{1'b0}};
          row_nonzero_reg[row] <= 1'b0;
        end else begin
          if (start && idle) syndrome_reg[row*CIRC+:CIRC] <= {CIRC{1'b0}};
          else if (stage2_valid_reg)
            syndrome_reg[row*CIRC+:CIRC] <= syndrome_reg[row*CIRC+:CIRC] ^ update;
          row_nonzero_reg[row] <= |syndrome_reg[row*CIRC+:CIRC];
        end
      end
    end
  endgenerate

endmodule
