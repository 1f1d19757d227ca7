`include "mnf_defs.vh"

// Rebuild accumulator of mnf_rr
//
// An accumulate pass XORs the 132 corrected information words of one stripe
// member from its recovery slot into the accumulator, or copies them for the
// first member. The accumulator is the rebuild region, or for REGEN_PARITY the
// codeword's share of an XOR context. A check pass reads the accumulator back
// and compares the eight sector CRCs with the ones it carries. Both passes run
// on the rr buffer port and answer with done once their last write is granted.
module mnf_rr_rbld (
    input wire clk,
    input wire rst_n,

    input  wire                    start_acc,
    input  wire                    start_check,
    input  wire                    first,
    input  wire [`MNF_BADDR_W-1:0] src_addr,
    input  wire [`MNF_BADDR_W-1:0] acc_addr,
    output wire                    done,
    output wire                    crc_ok,

    output wire                    rr_req_valid,
    input  wire                    rr_req_ready,
    output wire                    rr_req_we,
    output wire [`MNF_BADDR_W-1:0] rr_req_addr,
    output wire [ `MNF_WORD_W-1:0] rr_req_wdata,
    input  wire                    rr_rsp_valid,
    input  wire [ `MNF_WORD_W-1:0] rr_rsp_data
);

  localparam ADDR_W = `MNF_BADDR_W;
  localparam WORD_W = `MNF_WORD_W;
  localparam WORDS = `MNF_INFO_COLS;
  localparam DATA_WORDS = 128;
  localparam SECTORS = 8;
  localparam IDX_W = 8;
  localparam CREDITS = 6;
  localparam [31:0] CRC_INIT = 32'hffffffff;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_ACC = 2'd1;
  localparam [1:0] S_CHECK = 2'd2;
  localparam [1:0] S_DONE = 2'd3;

  reg [1:0] state_reg;
  reg first_reg;
  reg [ADDR_W-1:0] src_reg;
  reg [ADDR_W-1:0] acc_reg;
  reg [IDX_W-1:0] issue_reg;
  reg issue_acc_reg;
  reg [IDX_W-1:0] written_reg;
  reg [3:0] credit_reg;
  reg done_reg;
  reg check_last_reg;

  // Response order: every word reads its source first and then, unless it is
  // the first member, the accumulator word
  reg rsp_second_reg;
  reg [WORD_W-1:0] rsp_src_reg;
  reg [IDX_W-1:0] rsp_index_reg;

  // Write queue
  reg wq_valid_reg[0:CREDITS-1];
  reg [WORD_W-1:0] wq_data_reg[0:CREDITS-1];
  reg [IDX_W-1:0] wq_index_reg[0:CREDITS-1];
  reg [2:0] wq_head_reg;
  reg [2:0] wq_tail_reg;

  integer i;

  wire acc_mode = (state_reg == S_ACC);
  wire check_mode = (state_reg == S_CHECK);
  wire wq_any = wq_valid_reg[wq_head_reg];
  wire issue_more = (issue_reg < WORDS);
  wire read_want = (acc_mode || check_mode) && issue_more && (credit_reg != 4'd0);
  wire write_want = acc_mode && wq_any;

  // Writes go first, so the queue drains and credits return
  // A read that was not granted is offered again before any write
  reg read_held_reg;
  wire req_write = write_want && !read_held_reg;
  wire req_read = read_want && (!write_want || read_held_reg);
  wire read_acc = !acc_mode || issue_acc_reg;

  assign rr_req_valid = rst_n && (req_write || req_read);
  assign rr_req_we = req_write;
  assign rr_req_addr  = req_write ? acc_reg + {{(ADDR_W - IDX_W) {1'b0}}, wq_index_reg[wq_head_reg]} :
                        read_acc ? acc_reg + {{(ADDR_W - IDX_W) {1'b0}}, issue_reg} :
                        src_reg + {{(ADDR_W - IDX_W) {1'b0}}, issue_reg};
  assign rr_req_wdata = wq_data_reg[wq_head_reg];

  wire read_fire = req_read && rr_req_ready;
  wire write_fire = req_write && rr_req_ready;
  // A word is issued when its last read is granted
  wire word_issued = read_fire && (!acc_mode || first_reg || issue_acc_reg);

  // Accumulate responses
  wire rsp_word_done = rr_rsp_valid && acc_mode && (first_reg || rsp_second_reg);
  wire [WORD_W-1:0] rsp_result = first_reg ? rr_rsp_data : (rsp_src_reg ^ rr_rsp_data);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      first_reg      <= 1'b0;
      issue_reg      <= {IDX_W{1'b0}};
      issue_acc_reg  <= 1'b0;
      written_reg    <= {IDX_W{1'b0}};
      credit_reg     <= CREDITS[3:0];
      rsp_second_reg <= 1'b0;
      rsp_index_reg  <= {IDX_W{1'b0}};
      wq_head_reg    <= 3'd0;
      wq_tail_reg    <= 3'd0;
      done_reg       <= 1'b0;
      read_held_reg  <= 1'b0;
      for (i = 0; i < CREDITS; i = i + 1) wq_valid_reg[i] <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      read_held_reg <= req_read && !rr_req_ready;

      case (state_reg)
        S_IDLE: begin
          if (start_acc || start_check) begin
            state_reg      <= start_acc ? S_ACC : S_CHECK;
            first_reg      <= first;
            src_reg        <= src_addr;
            acc_reg        <= acc_addr;
            issue_reg      <= {IDX_W{1'b0}};
            issue_acc_reg  <= 1'b0;
            written_reg    <= {IDX_W{1'b0}};
            rsp_second_reg <= 1'b0;
            rsp_index_reg  <= {IDX_W{1'b0}};
          end
        end
        S_ACC: begin
          if (written_reg == WORDS) begin
            state_reg <= S_DONE;
          end
        end
        S_CHECK: begin
          if (check_last_reg) state_reg <= S_DONE;
        end
        default: begin
          state_reg <= S_IDLE;
          done_reg  <= 1'b1;
        end
      endcase

      // Read issue
      if (read_fire) begin
        if (acc_mode && !first_reg && !issue_acc_reg) begin
          issue_acc_reg <= 1'b1;
        end else begin
          issue_acc_reg <= 1'b0;
          issue_reg     <= issue_reg + 1'b1;
        end
      end

      // Credits cover the words between their first read and their write
      if (acc_mode) begin
        if (word_issued && !write_fire) credit_reg <= credit_reg - 4'd1;
        else if (write_fire && !word_issued) credit_reg <= credit_reg + 4'd1;
      end else if (check_mode) begin
        credit_reg <= CREDITS[3:0];
      end

      // Pair the responses of a word
      if (rr_rsp_valid && acc_mode) begin
        if (!first_reg && !rsp_second_reg) begin
          rsp_second_reg <= 1'b1;
        end else begin
          rsp_second_reg <= 1'b0;
          rsp_index_reg  <= rsp_index_reg + 1'b1;
        end
      end

      if (rsp_word_done) begin
        wq_valid_reg[wq_tail_reg] <= 1'b1;
        wq_tail_reg <= (wq_tail_reg == CREDITS - 1) ? 3'd0 : wq_tail_reg + 3'd1;
      end
      if (write_fire) begin
        wq_valid_reg[wq_head_reg] <= 1'b0;
        wq_head_reg <= (wq_head_reg == CREDITS - 1) ? 3'd0 : wq_head_reg + 3'd1;
        written_reg <= written_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rr_rsp_valid && acc_mode && !first_reg && !rsp_second_reg) rsp_src_reg <= rr_rsp_data;
    if (rsp_word_done) begin
      wq_data_reg[wq_tail_reg]  <= rsp_result;
      wq_index_reg[wq_tail_reg] <= rsp_index_reg;
    end
  end

  // Check pass: the responses run through the sector CRCs in word order
  reg                   word_valid_reg;
  reg  [    WORD_W-1:0] word_data_reg;
  reg  [     IDX_W-1:0] word_index_reg;
  reg  [          31:0] crc_reg;
  reg  [32*SECTORS-1:0] sector_crc_reg;
  reg  [   SECTORS-1:0] crc_ok_reg;

  wire                  is_meta = (word_index_reg >= DATA_WORDS);
  wire [          31:0] crc_start = (word_index_reg[3:0] == 4'd0) ? CRC_INIT : crc_reg;
  wire [          31:0] crc_data_next;
  wire [           2:0] sector_even = {word_index_reg[1:0], 1'b0};
  wire [           2:0] sector_odd = {word_index_reg[1:0], 1'b1};
  wire [          31:0] slot_even_next;
  wire [          31:0] slot_odd_next;

  mnf_crc32 #(
      .DATA_W(WORD_W)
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
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
      word_index_reg <= {IDX_W{1'b0}};
      crc_ok_reg     <= {SECTORS{1'b0}};
      check_last_reg <= 1'b0;
    end else begin
      check_last_reg <= word_valid_reg && (word_index_reg == WORDS - 1);
      word_valid_reg <= rr_rsp_valid && check_mode;
      if (word_valid_reg) word_index_reg <= word_index_reg + 1'b1;
      else if (state_reg == S_IDLE) word_index_reg <= {IDX_W{1'b0}};
      if (start_check && (state_reg == S_IDLE)) begin
        crc_ok_reg <= {SECTORS{1'b0}};
      end else if (word_valid_reg && is_meta) begin
        crc_ok_reg[sector_even] <= (~slot_even_next == word_data_reg[127:96]);
        crc_ok_reg[sector_odd]  <= (~slot_odd_next == word_data_reg[255:224]);
      end
    end
  end

  always @(posedge clk) begin
    word_data_reg <= rr_rsp_data;
    if (word_valid_reg && !is_meta) begin
      crc_reg <= crc_data_next;
      if (word_index_reg[3:0] == 4'd15) sector_crc_reg[word_index_reg[6:4]*32+:32] <= crc_data_next;
    end
  end

  assign done   = done_reg;
  assign crc_ok = &crc_ok_reg;

endmodule
