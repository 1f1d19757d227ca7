`include "mnf_defs.vh"

// Output stage of mnf_rr
//
// Each handled result, raw transfer, rebuild outcome or lost recovery read
// becomes a DMA-out job, a completion part, or both, and waits in a
// four-entry FIFO for buf or q. The codewords of moves never leave here as
// jobs. They are counted per relocation slot instead, and the slot's
// verdicts go to sched on mvd.
module mnf_rr_out (
    input wire clk,
    input wire rst_n,

    // Grants of the result stage
    input wire result_fire,
    input wire raw_take,
    input wire drop_take,
    input wire rbld_take,

    // Raw transfer at the head of the queue
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MNF_CWL_W-1:0] head_cwl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decode result
    input wire                    first_fail,
    input wire                    result_move,
    input wire                    result_pass,
    input wire                    result_recover,
    input wire [  `MNF_TAG_W-1:0] result_tag,
    input wire [`MNF_BADDR_W-1:0] result_addr,
    input wire [             1:0] result_cwidx,
    input wire [             6:0] result_iter7,
    output wire                   move_recover,

    // Recovery step
    input wire                    step_valid,
    input wire                    step_final,
    input wire                    step_hold,
    input wire                    step_move,
    input wire [  `MNF_TAG_W-1:0] step_tag,
    input wire [             1:0] step_cwidx,
    input wire [             6:0] step_iter_max,
    input wire [`MNF_BADDR_W-1:0] step_addr,

    // Rebuild outcome and lost recovery read
    input wire                    rbld_pass,
    input wire [  `MNF_TAG_W-1:0] rbld_tag,
    input wire [             1:0] rbld_cwidx,
    input wire [             6:0] rbld_iter,
    input wire [  `MNF_TAG_W-1:0] drop_tag,
    input wire [             7:0] drop_status,
    input wire [             6:0] drop_iter,
    input wire                    drop_move,
    input wire [             1:0] drop_cwidx,
    input wire [`MNF_BADDR_W-1:0] drop_addr,

    // Relocation slot verdicts and dropped moves
    output wire                  mvd_valid,
    output wire                  mvd_slot,
    output wire                  mvd_fail,
    input  wire                  mvx_valid,
    input  wire                  mvx_slot,
    input  wire [`MNF_TAG_W-1:0] mvx_tag,
    input  wire [           7:0] mvx_status,

    // DMA-out jobs and completion parts
    output wire                  dmo_valid,
    input  wire                  dmo_ready,
    output wire [`MNF_DMO_W-1:0] dmo_data,
    output wire                  prt_valid,
    input  wire                  prt_ready,
    output wire [`MNF_PRT_W-1:0] prt_data,
    output wire                  out_space,
    output wire                  outputs_empty
);

  localparam OUT_DEPTH = 4;
  localparam [2:0] OUT_LAST = OUT_DEPTH - 1;

  // Raw transfers carry their length in words in the reserved top byte of cwl
  localparam CWL_LEN_HI = 63;
  localparam CWL_LEN_LO = 56;

  // Relocation codewords stay in their slot and are only counted. A codeword
  // that fails its first decode is recovered into the slot like a host
  // codeword, and its outcome comes back through the lost-read path of
  // mnf_rr_rcv. sched hears two verdicts for a slot with a failed codeword:
  // a first one with fail set once the four first decodes are in, which
  // ends a copy-back hold so the recovery reads can reach the LUN, and the
  // final one when every recovery has ended. A failed move is completed
  // here, but only after sched has dropped its program, so that q cannot
  // hand its tag out again while sched still lists it.
  localparam [`MNF_BADDR_W-1:0] RELOC_SLOT1 = `MNF_REG_RELOC_BASE + 14'd576;
  wire                  rcv_end = drop_take && drop_move;
  wire                  move_event = result_move || rcv_end;
  wire                  move_slot = rcv_end ? (drop_addr >= RELOC_SLOT1) : (result_addr >= RELOC_SLOT1);
  wire [           1:0] move_cwidx = rcv_end ? drop_cwidx : result_cwidx;
  wire [           6:0] move_event_iter = rcv_end ? drop_iter : result_iter7;
  reg  [           3:0] move_done_reg                                                   [0:1];
  reg  [           3:0] move_rcv_reg                                                    [0:1];
  reg  [           3:0] move_unc_reg                                                    [0:1];
  reg  [           6:0] move_iter_reg                                                   [0:1];
  reg  [           1:0] move_lost_reg;
  reg  [           7:0] move_status_reg                                                 [0:1];
  wire [           3:0] move_bit = 4'd1 << move_cwidx;
  assign move_recover = result_move && !result_pass && result_recover;
  wire                  move_lost = rcv_end && (drop_status != `MNF_ST_OK) && (drop_status != `MNF_ST_UNCORR);
  wire [           3:0] move_done = move_done_reg[move_slot] | (result_move ? move_bit : 4'd0);
  wire [           3:0] move_rcv = (move_rcv_reg[move_slot] | (move_recover ? move_bit : 4'd0)) &
                                    ~(rcv_end ? move_bit : 4'd0);
  wire [           3:0] move_unc = move_unc_reg[move_slot] |
                                    ((result_move && !result_pass && !result_recover) ||
                                     (rcv_end && (drop_status != `MNF_ST_OK)) ? move_bit : 4'd0);
  wire [           6:0] move_iter = (move_event_iter > move_iter_reg[move_slot]) ? move_event_iter :
                                    move_iter_reg[move_slot];
  wire                  move_end = move_event && (move_done == 4'hf) && (move_rcv == 4'd0);
  wire                  move_unc_end = move_end && (move_unc != 4'd0);
  // the four first decodes are in and one of them failed
  wire                  move_first = result_move && (move_done == 4'hf) && (move_unc != 4'd0 || move_rcv != 4'd0);
  reg  [           1:0] held_reg;
  reg  [`MNF_TAG_W-1:0] held_tag_reg                                                    [0:1];
  reg  [           3:0] held_unc_reg                                                    [0:1];
  reg  [           6:0] held_iter_reg                                                   [0:1];
  reg  [           1:0] held_lost_reg;
  reg  [           7:0] held_status_reg                                                 [0:1];
  wire [           1:0] held_hit = held_reg & {held_tag_reg[1] == mvx_tag, held_tag_reg[0] == mvx_tag};
  wire                  held_slot = held_hit[1];

  // Verdicts wait per slot and leave one a cycle, the first before the final
  reg  [           1:0] first_wait_reg;
  reg  [           1:0] final_wait_reg;
  reg  [           1:0] final_fail_reg;
  wire [           1:0] first_send = first_wait_reg[0] ? 2'b01 : first_wait_reg[1] ? 2'b10 : 2'b00;
  wire [           1:0] final_ready = final_wait_reg & ~first_wait_reg;
  wire [           1:0] final_send = (|first_send) ? 2'b00 : final_ready[0] ? 2'b01 : final_ready[1] ? 2'b10 : 2'b00;
  wire                  send_slot = first_send[1] || final_send[1];
  reg                   mvd_valid_reg;
  reg                   mvd_slot_reg;
  reg                   mvd_fail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      move_done_reg[0] <= 4'd0;
      move_done_reg[1] <= 4'd0;
      move_rcv_reg[0]  <= 4'd0;
      move_rcv_reg[1]  <= 4'd0;
      move_unc_reg[0]  <= 4'd0;
      move_unc_reg[1]  <= 4'd0;
      move_iter_reg[0] <= 7'd0;
      move_iter_reg[1] <= 7'd0;
      move_lost_reg    <= 2'b00;
      first_wait_reg   <= 2'b00;
      final_wait_reg   <= 2'b00;
      final_fail_reg   <= 2'b00;
      mvd_valid_reg    <= 1'b0;
      mvd_slot_reg     <= 1'b0;
      mvd_fail_reg     <= 1'b0;
      held_reg         <= 2'b00;
      held_lost_reg    <= 2'b00;
    end else begin
      mvd_valid_reg <= (|first_send) || (|final_send);
      mvd_slot_reg  <= send_slot;
      mvd_fail_reg  <= (|first_send) || final_fail_reg[send_slot];
      first_wait_reg <= (first_wait_reg & ~first_send) | (move_first ? (2'b01 << move_slot) : 2'b00);
      final_wait_reg <= (final_wait_reg & ~final_send) | (move_end ? (2'b01 << move_slot) : 2'b00);
      if (move_end) final_fail_reg[move_slot] <= move_unc_end;
      if (move_event) begin
        move_done_reg[move_slot] <= move_end ? 4'd0 : move_done;
        move_rcv_reg[move_slot]  <= move_end ? 4'd0 : move_rcv;
        move_unc_reg[move_slot]  <= move_end ? 4'd0 : move_unc;
        move_iter_reg[move_slot] <= move_end ? 7'd0 : move_iter;
        move_lost_reg[move_slot] <= !move_end && (move_lost_reg[move_slot] || move_lost);
      end
      // a failed source read may have landed part of the page
      if (mvx_valid && (mvx_status != `MNF_ST_UNCORR)) begin
        move_done_reg[mvx_slot] <= 4'd0;
        move_rcv_reg[mvx_slot]  <= 4'd0;
        move_unc_reg[mvx_slot]  <= 4'd0;
        move_iter_reg[mvx_slot] <= 7'd0;
        move_lost_reg[mvx_slot] <= 1'b0;
      end
      held_reg <= (held_reg & ~(mvx_valid ? held_hit : 2'b00)) |
                  (move_unc_end ? (2'b01 << move_slot) : 2'b00);
      if (move_unc_end) held_lost_reg[move_slot] <= move_lost_reg[move_slot] || move_lost;
    end
  end

  always @(posedge clk) begin
    if (move_lost) move_status_reg[move_slot] <= drop_status;
    if (move_unc_end) begin
      held_tag_reg[move_slot]    <= rcv_end ? drop_tag : result_tag;
      held_unc_reg[move_slot]    <= move_unc;
      held_iter_reg[move_slot]   <= move_iter;
      held_status_reg[move_slot] <= move_lost ? drop_status : move_status_reg[move_slot];
    end
  end

  // Parts of dropped moves, at most one per slot
  reg  [`MNF_PRT_W-1:0] mvx_entry;
  wire                  mvx_fifo_valid;
  wire                  mvx_take;
  wire [`MNF_PRT_W-1:0] mvx_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           1:0] mvx_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    mvx_entry = {`MNF_PRT_W{1'b0}};
    mvx_entry[`MNF_PRT_TAG]    = mvx_tag;
    mvx_entry[`MNF_PRT_STATUS] = mvx_status;
    mvx_entry[`MNF_PRT_COUNT]  = 3'd1;
    // a recovery read that landed nothing gives the move its own status
    if ((|held_hit) && held_lost_reg[held_slot]) begin
      mvx_entry[`MNF_PRT_STATUS] = held_status_reg[held_slot];
      mvx_entry[`MNF_PRT_ITER]   = held_iter_reg[held_slot];
    end else if (|held_hit) begin
      mvx_entry[`MNF_PRT_UNC]  = held_unc_reg[held_slot];
      mvx_entry[`MNF_PRT_ITER] = held_iter_reg[held_slot];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mnf_fifo #(
      .WIDTH(`MNF_PRT_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_mvx_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(mvx_valid),
      .s_ready(),
      .s_data (mvx_entry),
      .m_valid(mvx_fifo_valid),
      .m_ready(mvx_take),
      .m_data (mvx_head),
      .count  (mvx_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign mvd_valid = mvd_valid_reg;
  assign mvd_slot  = mvd_slot_reg;
  assign mvd_fail  = mvd_fail_reg;

  wire unc_now = (first_fail && !result_recover) || (step_valid && step_final && !step_move) ||
                 (drop_take && !drop_move) || (rbld_take && !rbld_pass);
  wire dmo_push = result_fire && !(step_valid && (!result_pass || step_hold || step_move)) && !drop_take &&
                  !(rbld_take && !rbld_pass) && !result_move;
  // 128 words wrap to 0, which the DMA reads as 4,096 bytes
  wire [6:0] raw_words = head_cwl[CWL_LEN_HI-1:CWL_LEN_LO];
  wire [11:0] raw_bytes = {raw_words, 5'd0};

  reg [`MNF_DMO_W-1:0] dmo_entry;
  reg [`MNF_PRT_W-1:0] prt_entry;

  always @(*) begin
    dmo_entry = {`MNF_DMO_W{1'b0}};
    prt_entry = {`MNF_PRT_W{1'b0}};
    if (raw_take) begin
      dmo_entry[`MNF_DMO_TAG]   = head_cwl[`MNF_CWL_TAG];
      dmo_entry[`MNF_DMO_ADDR]  = head_cwl[`MNF_CWL_ADDR];
      dmo_entry[`MNF_DMO_CWIDX] = head_cwl[`MNF_CWL_CWIDX];
      dmo_entry[`MNF_DMO_RAW]   = 1'b1;
      dmo_entry[`MNF_DMO_LEN]   = raw_bytes;
    end else if (rbld_take) begin
      dmo_entry[`MNF_DMO_TAG]   = rbld_tag;
      dmo_entry[`MNF_DMO_ADDR]  = `MNF_REG_RBLD_BASE;
      dmo_entry[`MNF_DMO_CWIDX] = rbld_cwidx;
      dmo_entry[`MNF_DMO_ITER]  = rbld_iter;
    end else if (step_valid) begin
      dmo_entry[`MNF_DMO_TAG]   = step_tag;
      dmo_entry[`MNF_DMO_ADDR]  = step_addr;
      dmo_entry[`MNF_DMO_CWIDX] = step_cwidx;
      dmo_entry[`MNF_DMO_ITER]  = step_iter_max;
    end else begin
      dmo_entry[`MNF_DMO_TAG]   = result_tag;
      dmo_entry[`MNF_DMO_ADDR]  = result_addr;
      dmo_entry[`MNF_DMO_CWIDX] = result_cwidx;
      dmo_entry[`MNF_DMO_DROP]  = !result_pass;
      dmo_entry[`MNF_DMO_UNC]   = !result_pass && !result_recover;
      dmo_entry[`MNF_DMO_ITER]  = result_iter7;
    end
    prt_entry[`MNF_PRT_STATUS] = `MNF_ST_UNCORR;
    prt_entry[`MNF_PRT_COUNT]  = 3'd1;
    if (drop_take) begin
      prt_entry[`MNF_PRT_TAG]    = drop_tag;
      prt_entry[`MNF_PRT_STATUS] = drop_status;
      prt_entry[`MNF_PRT_ITER]   = drop_iter;
    end else if (rbld_take) begin
      prt_entry[`MNF_PRT_TAG]  = rbld_tag;
      prt_entry[`MNF_PRT_UNC]  = 4'd1 << rbld_cwidx;
      prt_entry[`MNF_PRT_ITER] = rbld_iter;
    end else if (step_valid) begin
      prt_entry[`MNF_PRT_TAG]  = step_tag;
      prt_entry[`MNF_PRT_UNC]  = 4'd1 << step_cwidx;
      prt_entry[`MNF_PRT_ITER] = step_iter_max;
    end else begin
      prt_entry[`MNF_PRT_TAG]  = result_tag;
      prt_entry[`MNF_PRT_UNC]  = 4'd1 << result_cwidx;
      prt_entry[`MNF_PRT_ITER] = result_iter7;
    end
  end

  // The bound checker reads dmo_in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  wire dmo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire prt_in_ready;
  wire [2:0] dmo_count;
  wire [2:0] prt_count;

  wire dmo_fifo_valid;
  wire prt_fifo_valid;

  // A grant reaches the FIFOs one cycle later, behind whatever the stage and
  // the dropped-move FIFO push now. Only registers are looked at, so the
  // outputs' ready never reaches the arbiter.
  wire dmo_room = (dmo_count < OUT_LAST) || ((dmo_count == OUT_LAST) && !result_fire);
  wire prt_room = (prt_count < OUT_LAST) || ((prt_count == OUT_LAST) && !result_fire && !mvx_fifo_valid);
  assign out_space = dmo_room && prt_room;
  assign mvx_take = mvx_fifo_valid && prt_in_ready && !(result_fire && unc_now);
  assign dmo_valid = rst_n && dmo_fifo_valid;
  assign prt_valid = rst_n && prt_fifo_valid;

  mnf_fifo #(
      .WIDTH(`MNF_DMO_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(3)
  ) u_dmo_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dmo_push),
      .s_ready(dmo_in_ready),
      .s_data (dmo_entry),
      .m_valid(dmo_fifo_valid),
      .m_ready(dmo_ready),
      .m_data (dmo_data),
      .count  (dmo_count)
  );

  mnf_fifo #(
      .WIDTH(`MNF_PRT_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(3)
  ) u_prt_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid((result_fire && unc_now) || mvx_take),
      .s_ready(prt_in_ready),
      .s_data (mvx_take ? mvx_head : prt_entry),
      .m_valid(prt_fifo_valid),
      .m_ready(prt_ready),
      .m_data (prt_data),
      .count  (prt_count)
  );

  assign outputs_empty = (dmo_count == 3'd0) && (prt_count == 3'd0) && !result_fire;

endmodule
