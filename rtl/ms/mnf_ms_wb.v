`include "mnf_defs.vh"

// Write-back engine of the min-sum decoder
//
// Reads the final posteriors one column per cycle, writes the hard decisions
// of words 0 to 131 to the buffer and, on the same stream, runs the eight
// sector CRCs, the syndrome of all 144 columns and the count of bits that
// differ from the channel decision. dr goes out once all of that is done.
module mnf_ms_wb (
    input wire clk,
    input wire rst_n,

    // Job
    input  wire                    start,
    input  wire [`MNF_BADDR_W-1:0] start_addr,
    input  wire                    start_crc,
    input  wire [             3:0] start_id,
    input  wire [             4:0] start_iter,
    output wire                    idle,

    // Posterior and channel decision memories
    output wire                      mem_re,
    output wire [               7:0] mem_addr,
    input  wire [   `MNF_CIRC-1:0] p_sign,
    input  wire [   `MNF_CIRC-1:0] hd_rdata,

    // Buffer write
    output wire                    wr_req_valid,
    input  wire                    wr_req_ready,
    output wire [`MNF_BADDR_W-1:0] wr_req_addr,
    output wire [ `MNF_WORD_W-1:0] wr_req_wdata,

    // Decode result
    output wire                 dr_valid,
    input  wire                 dr_ready,
    output wire [`MNF_DR_W-1:0] dr_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mnf_ldpc_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = `MNF_CIRC;
  localparam COLS = `MNF_BASE_COLS;
  localparam ROWS = `MNF_BASE_ROWS;
  localparam WORDS = `MNF_CW_INFO_WORDS;
  localparam DATA_WORDS = `MNF_CW_DATA_WORDS;
  localparam SECTORS = 8;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_W = 8 + `MNF_WORD_W;
  localparam CHUNKS = 8;
  localparam [31:0] CRC_INIT = 32'hffffffff;
  localparam [11:0] FLIPS_MAX = 12'd4095;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_SUM = 2'd2;
  localparam [1:0] ST_RESULT = 2'd3;

  reg [1:0] state_reg;
  reg [`MNF_BADDR_W-1:0] base_reg;
  reg crc_en_reg;
  reg [3:0] id_reg;
  reg [4:0] iter_reg;
  reg [7:0] read_count_reg;
  reg [7:0] write_count_reg;
  reg [7:0] sum_count_reg;

  // Stages
  reg read_valid_reg;
  reg [7:0] read_index_reg;
  reg word_valid_reg;
  reg [7:0] word_index_reg;
  reg [LANES-1:0] word_data_reg;
  reg [LANES-1:0] word_diff_reg;
  reg [51:0] word_column_reg;
  reg rot_valid_reg;
  reg [4*LANES-1:0] rot_data_reg;
  reg [15:0] rot_rows_reg;
  reg [3:0] rot_use_reg;
  reg [6*CHUNKS-1:0] chunk_reg;
  reg count_valid_reg;
  reg [8:0] count_reg;

  reg [LANES*ROWS-1:0] syndrome_reg;
  reg [11:0] flips_reg;

  // CRC state
  reg [31:0] crc_reg;
  reg [32*SECTORS-1:0] sector_crc_reg;
  reg [SECTORS-1:0] crc_ok_reg;

  reg dr_valid_reg;
  reg [`MNF_DR_W-1:0] dr_data_reg;

  // The credit count keeps the FIFO from filling, so s_ready is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fifo_valid;
  wire [FIFO_W-1:0] fifo_data;
  wire [2:0] fifo_count;
  wire write_fire = fifo_valid && wr_req_ready;
  wire [2:0] in_flight = fifo_count + {2'd0, read_valid_reg} + {2'd0, word_valid_reg};
  wire read_now = (state_reg == ST_RUN) && (read_count_reg != COLS) && (in_flight < FIFO_DEPTH);
  wire result_free = !dr_valid_reg || dr_ready;
  wire writes_done = (write_count_reg == WORDS) && !write_fire;

  assign idle = (state_reg == ST_IDLE) && !dr_valid_reg;
  assign mem_re = read_now;
  assign mem_addr = read_count_reg;

  assign wr_req_valid = fifo_valid;
  assign wr_req_addr = base_reg + {6'd0, fifo_data[FIFO_W-1-:8]};
  assign wr_req_wdata = fifo_data[`MNF_WORD_W-1:0];

  assign dr_valid = dr_valid_reg;
  assign dr_data = dr_data_reg;

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      read_count_reg  <= 8'd0;
      write_count_reg <= 8'd0;
      sum_count_reg   <= 8'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg       <= ST_RUN;
            read_count_reg  <= 8'd0;
            write_count_reg <= 8'd0;
            sum_count_reg   <= 8'd0;
          end
        end
        ST_RUN: begin
          if (read_now) read_count_reg <= read_count_reg + 8'd1;
          if (write_fire) write_count_reg <= write_count_reg + 8'd1;
          if (count_valid_reg) sum_count_reg <= sum_count_reg + 8'd1;
          if (sum_count_reg == COLS && writes_done) state_reg <= ST_SUM;
        end
        ST_SUM: state_reg <= ST_RESULT;
        default: begin
          if (result_free) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start && state_reg == ST_IDLE) begin
      base_reg   <= start_addr;
      crc_en_reg <= start_crc;
      id_reg     <= start_id;
      iter_reg   <= start_iter;
    end
  end

  // Column table
  wire [51:0] column_entry;

  mnf_const_table #(
      .ENTRIES(COLS),
      .WIDTH  (52),
      .INDEX_W(8),
      .TABLE  (LDPC_COL)
  ) u_column_table (
      .index(read_index_reg),
      .entry(column_entry)
  );

  // S1, decisions and the column's table entry
  wire [LANES-1:0] decision = p_sign;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg  <= 1'b0;
      word_valid_reg  <= 1'b0;
      rot_valid_reg   <= 1'b0;
      count_valid_reg <= 1'b0;
    end else begin
      read_valid_reg  <= read_now;
      word_valid_reg  <= read_valid_reg;
      rot_valid_reg   <= word_valid_reg;
      count_valid_reg <= rot_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_index_reg  <= read_count_reg;
    word_index_reg  <= read_index_reg;
    word_data_reg   <= decision;
    word_diff_reg   <= decision ^ hd_rdata;
    word_column_reg <= column_entry;
  end

  // S2, rotations for the syndrome and chunk counts
  genvar entry;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
      wire [LANES-1:0] rotated;

      mnf_ms_rot #(
          .LANES   (LANES),
          .LANE_LOG(0),
          .AMOUNT_W(8),
          .LEFT    (0)
      ) u_rot (
          .data  (word_data_reg),
          .amount(word_column_reg[entry*13+:8]),
          .result(rotated)
      );

      always @(posedge clk) begin
        rot_data_reg[entry*LANES+:LANES] <= rotated;
        rot_rows_reg[entry*4+:4]         <= word_column_reg[entry*13+8+:4];
        rot_use_reg[entry]               <= word_column_reg[entry*13+12];
      end
    end
  endgenerate

  function [5:0] count32;
    input [31:0] value;
    integer index;
    begin
      count32 = 6'd0;
      for (index = 0; index < 32; index = index + 1) count32 = count32 + {5'd0, value[index]};
    end
  endfunction

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      always @(posedge clk) begin
        chunk_reg[chunk*6+:6] <= count32(word_diff_reg[chunk*32+:32]);
      end
    end
  endgenerate

  // S3, syndrome rows and the word's count
  wire [8:0] count_sum = ({3'd0, chunk_reg[0+:6]} + {3'd0, chunk_reg[6+:6]}) +
      ({3'd0, chunk_reg[12+:6]} + {3'd0, chunk_reg[18+:6]}) +
      (({3'd0, chunk_reg[24+:6]} + {3'd0, chunk_reg[30+:6]}) +
      ({3'd0, chunk_reg[36+:6]} + {3'd0, chunk_reg[42+:6]}));

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [LANES-1:0] term0 = (rot_use_reg[0] && rot_rows_reg[3:0] == row) ? rot_data_reg[0+:LANES] : {LANES{1'b0}};
      wire [LANES-1:0] term1 = (rot_use_reg[1] && rot_rows_reg[7:4] == row) ? rot_data_reg[LANES+:LANES] : {LANES{1'b0}};
      wire [LANES-1:0] term2 = (rot_use_reg[2] && rot_rows_reg[11:8] == row) ? rot_data_reg[2*LANES+:LANES] : {LANES{1'b0}};
      wire [LANES-1:0] term3 = (rot_use_reg[3] && rot_rows_reg[15:12] == row) ? rot_data_reg[3*LANES+:LANES] : {LANES{1'b0}};

      always @(posedge clk) begin
        if (start && state_reg == ST_IDLE) begin
          syndrome_reg[row*LANES+:LANES] <= {LANES{1'b0}};
        end else if (rot_valid_reg) begin
          syndrome_reg[row*LANES+:LANES] <= syndrome_reg[row*LANES+:LANES] ^ term0 ^ term1 ^ term2 ^ term3;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    count_reg <= count_sum;
  end

  // S4, corrected bits, saturating
  wire [12:0] flips_sum = {1'b0, flips_reg} + {4'd0, count_reg};

  always @(posedge clk) begin
    if (start && state_reg == ST_IDLE) begin
      flips_reg <= 12'd0;
    end else if (count_valid_reg) begin
      flips_reg <= flips_sum[12] ? FLIPS_MAX : flips_sum[11:0];
    end
  end

  // Buffer writes through a small FIFO
  mnf_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH),
      .CNT_W(3)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(word_valid_reg && (word_index_reg < WORDS)),
      .s_ready(fifo_ready),
      .s_data ({word_index_reg, word_data_reg}),
      .m_valid(fifo_valid),
      .m_ready(wr_req_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  // Sector CRCs
  wire [31:0] crc_start = (word_index_reg[3:0] == 4'd0) ? CRC_INIT : crc_reg;
  wire [31:0] crc_data_next;
  wire [ 2:0] sector_even = {word_index_reg[1:0], 1'b0};
  wire [ 2:0] sector_odd = {word_index_reg[1:0], 1'b1};
  wire [31:0] slot_even_next;
  wire [31:0] slot_odd_next;
  wire        is_data = (word_index_reg < DATA_WORDS);
  wire        is_meta = (word_index_reg >= DATA_WORDS) && (word_index_reg < WORDS);

  mnf_crc32 #(
      .DATA_W(`MNF_WORD_W)
  ) u_crc_data (
      .crc_in (crc_start),
      .data   (word_data_reg),
      .crc_out(crc_data_next)
  );

  mnf_crc32 #(
      .DATA_W(96)
  ) u_crc_slot_even (
      .crc_in (sector_crc_reg[sector_even*32+:32]),
      .data   (word_data_reg[95:0]),
      .crc_out(slot_even_next)
  );

  mnf_crc32 #(
      .DATA_W(96)
  ) u_crc_slot_odd (
      .crc_in (sector_crc_reg[sector_odd*32+:32]),
      .data   (word_data_reg[223:128]),
      .crc_out(slot_odd_next)
  );

  always @(posedge clk) begin
    if (word_valid_reg && is_data) begin
      crc_reg <= crc_data_next;
      if (word_index_reg[3:0] == 4'd15) sector_crc_reg[word_index_reg[6:4]*32+:32] <= crc_data_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      crc_ok_reg <= {SECTORS{1'b0}};
    end else if (start && state_reg == ST_IDLE) begin
      crc_ok_reg <= {SECTORS{1'b0}};
    end else if (word_valid_reg && is_meta) begin
      crc_ok_reg[sector_even] <= (~slot_even_next == word_data_reg[127:96]);
      crc_ok_reg[sector_odd]  <= (~slot_odd_next == word_data_reg[255:224]);
    end
  end

  // Result
  reg synz_reg;

  always @(posedge clk) begin
    if (state_reg == ST_SUM) synz_reg <= (syndrome_reg == {LANES * ROWS{1'b0}});
  end

  wire       pass = synz_reg && (!crc_en_reg || (&crc_ok_reg));
  wire [7:0] crc_ok_field = crc_en_reg ? crc_ok_reg : {SECTORS{1'b1}};

  always @(posedge clk) begin
    if (!rst_n) begin
      dr_valid_reg <= 1'b0;
    end else if (state_reg == ST_RESULT && result_free) begin
      dr_valid_reg <= 1'b1;
    end else if (dr_ready) begin
      dr_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_RESULT && result_free) begin
      dr_data_reg                <= {`MNF_DR_W{1'b0}};
      dr_data_reg[`MNF_DR_ID]    <= id_reg;
      dr_data_reg[`MNF_DR_PASS]  <= pass;
      dr_data_reg[`MNF_DR_SYNZ]  <= synz_reg;
      dr_data_reg[`MNF_DR_ITER]  <= {3'd0, iter_reg};
      dr_data_reg[`MNF_DR_FLIPS] <= flips_reg;
      dr_data_reg[`MNF_DR_CRCOK] <= crc_ok_field;
    end
  end

endmodule
