`include "mnf_defs.vh"

// Write-back engine of the min-sum decoder
//
// Reads the final decisions one column per cycle, in the order in which the
// last iteration finishes the columns, and waits at a column that is not final
// yet. It writes words 0 to 131 to the buffer and, on the same stream, runs the
// eight sector CRCs, the syndrome of all 144 columns and the count of bits that
// differ from the channel decision. dr goes out once all of that is done.
module mnf_ms_wb #(
    parameter LANES = `MNF_CIRC
) (
    input wire clk,
    input wire rst_n,

    // Job
    input  wire                    start,
    input  wire [`MNF_BADDR_W-1:0] start_addr,
    input  wire                    start_crc,
    input  wire [             3:0] start_id,
    input  wire [             4:0] start_iter,
    output wire                    idle,

    // Decision and channel memories
    output wire                      mem_re,
    output wire [               7:0] mem_addr,
    input  wire [`MNF_BASE_COLS-1:0] final_cols,
    input  wire [         LANES-1:0] p_sign,
    input  wire [         LANES-1:0] hd_rdata,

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
  `include "mnf_ms_order.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = `MNF_WORD_W;
  localparam COLS = `MNF_BASE_COLS;
  localparam ROWS = `MNF_BASE_ROWS;
  localparam WORDS = `MNF_CW_INFO_WORDS;
  localparam DATA_WORDS = `MNF_CW_DATA_WORDS;
  localparam SECTORS = 8;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_W = 8 + WORD_W;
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
  reg [7:0] read_column_reg;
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
  reg crc_valid_reg;
  reg crc_shift_valid_reg;
  reg [2:0] crc_sector_reg;
  reg [2:0] crc_shift_sector_reg;
  reg [3:0] crc_distance_reg;
  reg [1:0] crc_shift_distance_reg;
  reg [31:0] crc_part_reg;
  reg [31:0] crc_shift_reg;
  reg [32*SECTORS-1:0] sector_crc_reg;
  reg [32*SECTORS-1:0] stored_crc_reg;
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
  wire [7:0] read_count_next = read_count_reg + 8'd1;
  wire read_now = (state_reg == ST_RUN) && (read_count_reg != COLS) && (in_flight < FIFO_DEPTH) &&
      final_cols[read_column_reg];
  wire result_free = !dr_valid_reg || dr_ready;
  wire writes_done = (write_count_reg == WORDS) && !write_fire;

  assign idle = (state_reg == ST_IDLE) && !dr_valid_reg;
  assign mem_re = read_now;
  assign mem_addr = read_column_reg;

  assign wr_req_valid = fifo_valid;
  assign wr_req_addr = base_reg + {6'd0, fifo_data[FIFO_W-1-:8]};
  assign wr_req_wdata = fifo_data[WORD_W-1:0];

  // A build with fewer lanes than the buffer word leaves the upper bits zero
  wire [WORD_W-1:0] word_full = {{(WORD_W - LANES) {1'b0}}, word_data_reg};
  wire [WORD_W-1:0] diff_full = {{(WORD_W - LANES) {1'b0}}, word_diff_reg};

  assign dr_valid = dr_valid_reg;
  assign dr_data  = dr_data_reg;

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
          if (read_now) read_count_reg <= read_count_next;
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

  // Write-back order
  wire [7:0] order_lookup;

  mnf_const_table #(
      .ENTRIES(COLS),
      .WIDTH  (8),
      .INDEX_W(8),
      .TABLE  (MS_WB_ORDER)
  ) u_order (
      .index(read_count_next),
      .entry(order_lookup)
  );

  always @(posedge clk) begin
    if (start && state_reg == ST_IDLE) read_column_reg <= MS_WB_ORDER[7:0];
    else if (read_now) read_column_reg <= order_lookup;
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
    read_index_reg  <= read_column_reg;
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
        chunk_reg[chunk*6+:6] <= count32(diff_full[chunk*32+:32]);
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
      .s_data ({word_index_reg, word_full}),
      .m_valid(fifo_valid),
      .m_ready(wr_req_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  // Sector CRCs. The words come out of order, so each data word's share of
  // its sector CRC is taken alone and moved to the end of the sector by the
  // zero-advance of the words that follow it and of the 12 metadata bytes.
  // The CRC is linear, so the shares add up by XOR in any order. Word 0 of a
  // sector starts from the initial value and so carries its share too.
  wire [ 2:0] word_sector = word_index_reg[6:4];
  wire [ 3:0] word_distance = 4'd15 - word_index_reg[3:0];
  wire [ 2:0] sector_even = {word_index_reg[1:0], 1'b0};
  wire [ 2:0] sector_odd = {word_index_reg[1:0], 1'b1};
  wire        is_data = (word_index_reg < DATA_WORDS);
  wire        is_meta = (word_index_reg >= DATA_WORDS) && (word_index_reg < WORDS);
  wire [31:0] crc_part;
  wire [31:0] meta_even;
  wire [31:0] meta_odd;

  mnf_crc32 #(
      .DATA_W(WORD_W)
  ) u_crc_data (
      .crc_in ((word_index_reg[3:0] == 4'd0) ? CRC_INIT : 32'd0),
      .data   (word_full),
      .crc_out(crc_part)
  );

  mnf_crc32 #(
      .DATA_W(96)
  ) u_crc_slot_even (
      .crc_in (32'd0),
      .data   (word_full[95:0]),
      .crc_out(meta_even)
  );

  mnf_crc32 #(
      .DATA_W(96)
  ) u_crc_slot_odd (
      .crc_in (32'd0),
      .data   (word_full[223:128]),
      .crc_out(meta_odd)
  );

  // Zero-advance by 8 and 4 words, then by 2 and 1 words and the metadata
  wire [31:0] advance8;
  wire [31:0] advance4;
  wire [31:0] advance2;
  wire [31:0] advance1;
  wire [31:0] advance_meta;
  wire [31:0] after8 = crc_distance_reg[3] ? advance8 : crc_part_reg;
  wire [31:0] after4 = crc_distance_reg[2] ? advance4 : after8;
  wire [31:0] after2 = crc_shift_distance_reg[1] ? advance2 : crc_shift_reg;
  wire [31:0] after1 = crc_shift_distance_reg[0] ? advance1 : after2;

  mnf_crc32 #(
      .DATA_W(8 * WORD_W)
  ) u_advance8 (
      .crc_in (crc_part_reg),
      .data   ({8 * WORD_W{1'b0}}),
      .crc_out(advance8)
  );

  mnf_crc32 #(
      .DATA_W(4 * WORD_W)
  ) u_advance4 (
      .crc_in (after8),
      .data   ({4 * WORD_W{1'b0}}),
      .crc_out(advance4)
  );

  mnf_crc32 #(
      .DATA_W(2 * WORD_W)
  ) u_advance2 (
      .crc_in (crc_shift_reg),
      .data   ({2 * WORD_W{1'b0}}),
      .crc_out(advance2)
  );

  mnf_crc32 #(
      .DATA_W(WORD_W)
  ) u_advance1 (
      .crc_in (after2),
      .data   ({WORD_W{1'b0}}),
      .crc_out(advance1)
  );

  mnf_crc32 #(
      .DATA_W(96)
  ) u_advance_meta (
      .crc_in (after1),
      .data   (96'd0),
      .crc_out(advance_meta)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      crc_valid_reg       <= 1'b0;
      crc_shift_valid_reg <= 1'b0;
    end else begin
      crc_valid_reg       <= word_valid_reg && is_data;
      crc_shift_valid_reg <= crc_valid_reg;
    end
  end

  always @(posedge clk) begin
    crc_part_reg           <= crc_part;
    crc_sector_reg         <= word_sector;
    crc_distance_reg       <= word_distance;
    crc_shift_reg          <= after4;
    crc_shift_sector_reg   <= crc_sector_reg;
    crc_shift_distance_reg <= crc_distance_reg[1:0];
  end

  genvar sector;
  generate
    for (sector = 0; sector < SECTORS; sector = sector + 1) begin : g_sector
      wire data_hit = crc_shift_valid_reg && (crc_shift_sector_reg == sector);
      wire even_hit = word_valid_reg && is_meta && (sector_even == sector);
      wire odd_hit = word_valid_reg && is_meta && (sector_odd == sector);

      always @(posedge clk) begin
        if (start && state_reg == ST_IDLE) begin
          sector_crc_reg[sector*32+:32] <= 32'd0;
        end else begin
          sector_crc_reg[sector*32+:32] <= sector_crc_reg[sector*32+:32] ^
              (data_hit ? advance_meta : 32'd0) ^ (even_hit ? meta_even : 32'd0) ^
              (odd_hit ? meta_odd : 32'd0);
        end
        if (even_hit) stored_crc_reg[sector*32+:32] <= word_full[127:96];
        if (odd_hit) stored_crc_reg[sector*32+:32] <= word_full[255:224];
      end
    end
  endgenerate

  wire [SECTORS-1:0] crc_ok_next;

  generate
    for (sector = 0; sector < SECTORS; sector = sector + 1) begin : g_crc_ok
      assign crc_ok_next[sector] = (~sector_crc_reg[sector*32+:32] == stored_crc_reg[sector*32+:32]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      crc_ok_reg <= {SECTORS{1'b0}};
    end else if (state_reg == ST_SUM) begin
      crc_ok_reg <= crc_ok_next;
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
