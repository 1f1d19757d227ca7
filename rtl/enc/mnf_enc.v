`include "mnf_defs.vh"

// CRC insertion and QC-LDPC encoder
//
// An encode job names four codewords. We read their 132 information words
// back to back at one per cycle, fill the sector CRCs into the metadata words
// and write those back, and fold every word into the twelve row sums. After
// a codeword's last word the sums go to the solver, which produces the twelve
// parity words while the next codeword streams in, and its words are written
// as they become ready. ejd answers once the last parity word of the job has
// been granted.
module mnf_enc #(
    parameter CIRC = `MNF_CIRC
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    ej_valid,
    output wire                    ej_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved bits of the job
    input  wire [   `MNF_EJ_W-1:0] ej_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    ejd_valid,
    input  wire                    ejd_ready,
    output wire [   `MNF_JD_W-1:0] ejd_data,
    output wire                    enc_rd_req_valid,
    input  wire                    enc_rd_req_ready,
    output wire [`MNF_BADDR_W-1:0] enc_rd_req_addr,
    input  wire                    enc_rd_rsp_valid,
    input  wire [ `MNF_WORD_W-1:0] enc_rd_rsp_data,
    output wire                    enc_wr_req_valid,
    input  wire                    enc_wr_req_ready,
    output wire [`MNF_BADDR_W-1:0] enc_wr_req_addr,
    output wire [ `MNF_WORD_W-1:0] enc_wr_req_wdata
);

  /* verilator lint_off UNUSEDPARAM */
  // Each module uses only part of the generated table
  `include "mnf_ldpc_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = `MNF_BADDR_W;
  localparam WORD_W = `MNF_WORD_W;
  localparam TAG_W = `MNF_TAG_W;
  localparam ROWS = `MNF_BASE_ROWS;
  localparam COLUMN_W = 52;
  localparam INDEX_W = 8;
  localparam [INDEX_W-1:0] LAST_INDEX = `MNF_CW_INFO_WORDS - 1;
  localparam [3:0] LAST_PARITY = ROWS - 1;

  // Word attributes, carried from the read request to the accumulator
  localparam ATTR_TAG_LSB = 0;
  localparam ATTR_LAST = TAG_W;
  localparam ATTR_NOCRC = TAG_W + 1;
  localparam ATTR_INDEX_LSB = TAG_W + 2;
  localparam ATTR_ADDR_LSB = ATTR_INDEX_LSB + INDEX_W;
  localparam ATTR_W = ATTR_ADDR_LSB + ADDR_W;
  localparam ATTR_DEPTH = 8;
  localparam ATTR_CNT_W = 4;

  localparam META_DEPTH = 4;
  localparam META_CNT_W = 3;
  localparam META_W = ADDR_W + WORD_W;
  localparam [META_CNT_W-1:0] META_CREDITS = META_DEPTH;

  // Job intake and reader state
  reg                   read_busy_reg;
  reg  [     TAG_W-1:0] read_tag_reg;
  reg                   read_nocrc_reg;
  reg  [  4*ADDR_W-1:0] read_base_reg;
  reg  [           1:0] read_cw_reg;
  reg  [   INDEX_W-1:0] read_index_reg;
  reg  [    ADDR_W-1:0] read_addr_reg;
  reg                   rd_valid_reg;
  reg  [    ADDR_W-1:0] rd_addr_reg;
  reg  [META_CNT_W-1:0] meta_credit_reg;

  // Pipeline registers
  reg                   s0_valid_reg;
  reg  [    WORD_W-1:0] s0_word_reg;
  reg  [    ATTR_W-1:0] s0_attr_reg;
  reg                   s1_valid_reg;
  reg  [    ATTR_W-1:0] s1_attr_reg;
  reg  [  COLUMN_W-1:0] s1_column_reg;
  wire [    WORD_W-1:0] s1_word;

  // Parity writer state
  reg                   writer_busy_reg;
  reg  [           3:0] writer_index_reg;
  reg  [    ADDR_W-1:0] writer_base_reg;
  reg                   writer_last_reg;
  reg  [     TAG_W-1:0] writer_tag_reg;
  reg                   wr_valid_reg;
  reg  [    ADDR_W-1:0] wr_addr_reg;
  reg  [    WORD_W-1:0] wr_data_reg;
  reg                   wr_done_reg;
  reg  [     TAG_W-1:0] wr_tag_reg;
  reg                   ejd_valid_reg;
  reg  [     TAG_W-1:0] ejd_tag_reg;

  wire                  solve_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire                  solve_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      ROWS-1:0] par_ready;
  wire [      CIRC-1:0] par_word;
  wire                  acc_out_valid;
  wire [ ROWS*CIRC-1:0] acc_out_rows;

  // Job intake
  wire                  ej_take = ej_valid && ej_ready;

  assign ej_ready = rst_n && !read_busy_reg;

  // Read issue
  wire solver_free = solve_idle && !writer_busy_reg;
  wire read_meta = read_index_reg[INDEX_W-1];
  wire read_last_word = (read_index_reg == LAST_INDEX);
  wire meta_writeback = read_meta && !read_nocrc_reg;
  wire attr_ready;
  wire                  read_issue_ok = read_busy_reg && attr_ready &&
                                        (!read_last_word || solver_free) &&
                                        (!meta_writeback || (meta_credit_reg != {META_CNT_W{1'b0}}));
  wire read_load = read_issue_ok && (!rd_valid_reg || enc_rd_req_ready);
  wire [ATTR_W-1:0] read_attr = {
    read_addr_reg, read_index_reg, read_nocrc_reg, (read_cw_reg == 2'd3), read_tag_reg
  };
  wire [1:0] next_cw = read_cw_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg  <= 1'b0;
      read_tag_reg   <= {TAG_W{1'b0}};
      read_nocrc_reg <= 1'b0;
      read_base_reg  <= {(4 * ADDR_W) {1'b0}};
      read_cw_reg    <= 2'd0;
      read_index_reg <= {INDEX_W{1'b0}};
      read_addr_reg  <= {ADDR_W{1'b0}};
    end else if (ej_take) begin
      read_busy_reg <= 1'b1;
      read_tag_reg <= ej_data[`MNF_EJ_TAG];
      read_nocrc_reg <= ej_data[`MNF_EJ_NOCRC];
      read_base_reg <= {
        ej_data[`MNF_EJ_CW3], ej_data[`MNF_EJ_CW2], ej_data[`MNF_EJ_CW1], ej_data[`MNF_EJ_CW0]
      };
      read_cw_reg <= 2'd0;
      read_index_reg <= {INDEX_W{1'b0}};
      read_addr_reg <= ej_data[`MNF_EJ_CW0];
    end else if (read_load) begin
      if (read_last_word) begin
        read_index_reg <= {INDEX_W{1'b0}};
        read_cw_reg    <= next_cw;
        read_addr_reg  <= read_base_reg[next_cw*ADDR_W+:ADDR_W];
        if (read_cw_reg == 2'd3) read_busy_reg <= 1'b0;
      end else begin
        read_index_reg <= read_index_reg + 1'b1;
        read_addr_reg  <= read_addr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      rd_addr_reg  <= {ADDR_W{1'b0}};
    end else if (read_load) begin
      rd_valid_reg <= 1'b1;
      rd_addr_reg  <= read_addr_reg;
    end else if (enc_rd_req_ready) begin
      rd_valid_reg <= 1'b0;
    end
  end

  assign enc_rd_req_valid = rst_n && rd_valid_reg;
  assign enc_rd_req_addr  = rd_addr_reg;

  // Attributes of requested words, popped by their responses
  wire [    ATTR_W-1:0] attr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Valid is observed by the bound checker only, and the count is not needed
  wire                  attr_valid;
  wire [ATTR_CNT_W-1:0] attr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(ATTR_W),
      .DEPTH(ATTR_DEPTH),
      .CNT_W(ATTR_CNT_W)
  ) u_attr_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_load),
      .s_ready(attr_ready),
      .s_data (read_attr),
      .m_valid(attr_valid),
      .m_ready(enc_rd_rsp_valid),
      .m_data (attr_data),
      .count  (attr_count)
  );

  // Response capture
  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= enc_rd_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (enc_rd_rsp_valid) begin
      s0_word_reg <= enc_rd_rsp_data;
      s0_attr_reg <= attr_data;
    end
  end

  // Sector CRCs
  wire [INDEX_W-1:0] s0_index = s0_attr_reg[ATTR_INDEX_LSB+:INDEX_W];

  mnf_enc_crc u_crc (
      .clk     (clk),
      .in_valid(s0_valid_reg),
      .in_word (s0_word_reg),
      .in_index(s0_index),
      .in_nocrc(s0_attr_reg[ATTR_NOCRC]),
      .out_word(s1_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
    end
  end

  // The table is read as an AND-OR over its columns, because an indexed
  // select is inferred as a ROM and synthesis refuses one this large
  reg     [COLUMN_W-1:0] s0_column;
  integer                table_column;
  always @* begin
    s0_column = {COLUMN_W{1'b0}};
    for (table_column = 0; table_column < `MNF_INFO_COLS; table_column = table_column + 1) begin
      if (s0_index == table_column[INDEX_W-1:0]) begin
        s0_column = s0_column | LDPC_COL[table_column*COLUMN_W+:COLUMN_W];
      end
    end
  end

  always @(posedge clk) begin
    if (s0_valid_reg) begin
      s1_attr_reg   <= s0_attr_reg;
      s1_column_reg <= s0_column;
    end
  end

  // Metadata write-back queue
  wire [   INDEX_W-1:0] s1_index = s1_attr_reg[ATTR_INDEX_LSB+:INDEX_W];
  wire [    ADDR_W-1:0] s1_addr = s1_attr_reg[ATTR_ADDR_LSB+:ADDR_W];
  wire                  meta_push = s1_valid_reg && s1_index[INDEX_W-1] && !s1_attr_reg[ATTR_NOCRC];
  wire                  meta_valid;
  wire [    META_W-1:0] meta_data;
  wire                  meta_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire                  meta_ready;
  wire [META_CNT_W-1:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(META_W),
      .DEPTH(META_DEPTH),
      .CNT_W(META_CNT_W)
  ) u_meta_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(meta_push),
      .s_ready(meta_ready),
      .s_data ({s1_addr, s1_word}),
      .m_valid(meta_valid),
      .m_ready(meta_pop),
      .m_data (meta_data),
      .count  (meta_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_credit_reg <= META_CREDITS;
    end else begin
      case ({
        read_load && meta_writeback, meta_pop
      })
        2'b10:   meta_credit_reg <= meta_credit_reg - 1'b1;
        2'b01:   meta_credit_reg <= meta_credit_reg + 1'b1;
        default: meta_credit_reg <= meta_credit_reg;
      endcase
    end
  end

  // Row sums
  mnf_enc_acc #(
      .CIRC    (CIRC),
      .COLUMN_W(COLUMN_W)
  ) u_acc (
      .clk      (clk),
      .in_valid (s1_valid_reg),
      .in_word  (s1_word[CIRC-1:0]),
      .in_column(s1_column_reg),
      .in_first (s1_index == {INDEX_W{1'b0}}),
      .in_last  (s1_index == LAST_INDEX),
      .out_valid(acc_out_valid),
      .out_rows (acc_out_rows)
  );

  // Parity solve
  mnf_enc_solve #(
      .CIRC(CIRC)
  ) u_solve (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (acc_out_valid),
      .start_rows(acc_out_rows),
      .idle      (solve_idle),
      .par_index (writer_index_reg),
      .par_word  (par_word),
      .par_ready (par_ready),
      .done      (solve_done)
  );

  // Write arbitration, metadata first
  wire wr_free = !wr_valid_reg || enc_wr_req_ready;
  wire writer_last_word = (writer_index_reg == LAST_PARITY);
  wire writer_job_end = writer_last_word && writer_last_reg;
  wire par_avail = writer_busy_reg && par_ready[writer_index_reg] && !(writer_job_end && ejd_valid_reg);
  wire par_load = wr_free && !meta_valid && par_avail;

  assign meta_pop = wr_free && meta_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      writer_busy_reg  <= 1'b0;
      writer_index_reg <= 4'd0;
      writer_base_reg  <= {ADDR_W{1'b0}};
      writer_last_reg  <= 1'b0;
      writer_tag_reg   <= {TAG_W{1'b0}};
    end else if (acc_out_valid) begin
      writer_busy_reg  <= 1'b1;
      writer_index_reg <= 4'd0;
      writer_base_reg  <= s1_addr + 1'b1;
      writer_last_reg  <= s1_attr_reg[ATTR_LAST];
      writer_tag_reg   <= s1_attr_reg[ATTR_TAG_LSB+:TAG_W];
    end else if (par_load) begin
      writer_index_reg <= writer_index_reg + 1'b1;
      if (writer_last_word) writer_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      wr_addr_reg  <= {ADDR_W{1'b0}};
      wr_data_reg  <= {WORD_W{1'b0}};
      wr_done_reg  <= 1'b0;
      wr_tag_reg   <= {TAG_W{1'b0}};
    end else if (meta_pop) begin
      wr_valid_reg <= 1'b1;
      wr_addr_reg  <= meta_data[WORD_W+:ADDR_W];
      wr_data_reg  <= meta_data[WORD_W-1:0];
      wr_done_reg  <= 1'b0;
    end else if (par_load) begin
      wr_valid_reg <= 1'b1;
      wr_addr_reg  <= writer_base_reg + {{(ADDR_W - 4) {1'b0}}, writer_index_reg};
      wr_data_reg  <= {{(WORD_W - CIRC) {1'b0}}, par_word};
      wr_done_reg  <= writer_job_end;
      wr_tag_reg   <= writer_tag_reg;
    end else if (enc_wr_req_ready) begin
      wr_valid_reg <= 1'b0;
    end
  end

  assign enc_wr_req_valid = rst_n && wr_valid_reg;
  assign enc_wr_req_addr  = wr_addr_reg;
  assign enc_wr_req_wdata = wr_data_reg;

  // Job done
  always @(posedge clk) begin
    if (!rst_n) begin
      ejd_valid_reg <= 1'b0;
      ejd_tag_reg   <= {TAG_W{1'b0}};
    end else if (wr_valid_reg && enc_wr_req_ready && wr_done_reg) begin
      ejd_valid_reg <= 1'b1;
      ejd_tag_reg   <= wr_tag_reg;
    end else if (ejd_ready) begin
      ejd_valid_reg <= 1'b0;
    end
  end

  assign ejd_valid = rst_n && ejd_valid_reg;
  assign ejd_data  = {{(`MNF_JD_W - TAG_W) {1'b0}}, ejd_tag_reg};

endmodule
