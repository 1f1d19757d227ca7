`include "mnf_defs.vh"

// Relocation slots of the moves
//
// Moves wait in fetch order for one of the two relocation slots, so crossed
// moves can never hold each other's slot. A move with a slot sends its source
// read as a recovery-class read of the source LUN, and its destination
// program, listed since fetch, goes once the read has ended and rr has decoded
// the slot. A failed move is dropped instead and completed by rr, because its
// tag must not be reused while it is still listed. A move within one LUN and
// plane whose program heads the LUN's write list uses copy-back, and its LUN
// takes nothing else from the source read to the program. rr sends a first
// verdict with fail set when a source codeword goes into recovery, which ends
// the hold and turns the copy-back into an ordinary program, and the final
// verdict once recovery is over. A move fetched before a reset of its source
// or destination channel is doomed: its source read ends ABORTED unless it
// has already left, and the program is dropped with ABORTED once the read
// has ended. Each move gives back its count on the source LUN once its
// source data is decided, in fetch order per source LUN, so that later writes
// of that LUN wait for the recovery reads of the source page too.
module mnf_sched_move #(
    parameter DEPTH  = 32,
    parameter CNT_W  = 6,
    parameter MARK_W = `MNF_TAG_W + 2
) (
    input wire clk,
    input wire rst_n,

    // moves in fetch order
    input  wire                  push_valid,
    output wire                  push_ready,
    input  wire [`MNF_TAG_W-1:0] push_tag,
    input  wire [`MNF_LUN_W-1:0] push_src_lun,
    input  wire [`MNF_ROW_W-1:0] push_src_row,
    input  wire [`MNF_LUN_W-1:0] push_dst_lun,
    input  wire [`MNF_ROW_W-1:0] push_dst_row,
    input  wire [    MARK_W-1:0] push_overflow_mark,
    input  wire [    MARK_W-1:0] push_write_mark,

    // source reads
    output reg  [ `MNF_NLUN-1:0] lun_read,
    input  wire [`MNF_LUN_W-1:0] read_lun,
    output reg  [`MNF_RCV_W-1:0] read_word,
    output reg  [    MARK_W-1:0] read_overflow_mark,
    output reg  [    MARK_W-1:0] read_write_mark,
    input  wire                  read_take,

    // a recovery read from rr that belongs to a move in a slot
    input  wire [`MNF_TAG_W-1:0] lookup_tag,
    output wire                  lookup_hit,

    // a move's source data decided, per slot, with the source LUN
    output wire [           1:0] release_valid,
    output wire [`MNF_LUN_W-1:0] release_lun0,
    output wire [`MNF_LUN_W-1:0] release_lun1,

    // decode verdict of a slot from rr
    input wire verdict_valid,
    input wire verdict_slot,
    input wire verdict_fail,

    // final LUN events
    input wire                  final_valid,
    input wire [`MNF_TAG_W-1:0] final_tag,
    input wire [`MNF_LUN_W-1:0] final_lun,
    input wire [`MNF_EVT_W-1:0] final_evt,

    // destination programs
    output reg  [ `MNF_NLUN-1:0] lun_go,
    output reg  [ `MNF_NLUN-1:0] lun_drop,
    input  wire                  write_take,
    input  wire [`MNF_LUN_W-1:0] write_lun,
    input  wire [`MNF_TAG_W-1:0] stage_tag,
    output wire                  stage_slot,

    // a dropped move's tag and status, in the cycle of its write_take
    output wire                  drop_valid,
    output wire                  drop_slot,
    output wire [`MNF_TAG_W-1:0] drop_tag,
    output wire [           7:0] drop_status,

    // copy-back
    input  wire [    `MNF_NLUN-1:0] lun_wmove,
    output reg  [    `MNF_NLUN-1:0] lun_hold,
    input  wire [   `MNF_TAG_W-1:0] lop_tag,
    input  wire [`MNF_LOP_OP_W-1:0] lop_op,
    input  wire [              1:0] lop_purpose,
    output wire                     lop_copyback,

    input wire [`MNF_NCH-1:0] ch_reset_req,
    input wire [`MNF_NCH-1:0] ch_reset_start,

    // a loaded source read dropped from the recovery table at a reset
    input wire                  read_abort,
    input wire [`MNF_TAG_W-1:0] read_abort_tag,

    // a doomed source read not yet ended, per source channel
    output reg [`MNF_NCH-1:0] ch_move_left
);

  localparam TAG_W = `MNF_TAG_W;
  localparam LUN_W = `MNF_LUN_W;
  localparam ROW_W = `MNF_ROW_W;
  localparam NLUN = `MNF_NLUN;
  localparam CH_W = `MNF_CH_W;
  localparam SEQ_W = CNT_W;
  localparam MOVE_W = TAG_W + LUN_W + ROW_W + LUN_W + ROW_W;
  localparam WAIT_W = SEQ_W + 2 * MARK_W + MOVE_W;
  localparam [`MNF_BADDR_W-1:0] SLOT_SIZE = 14'd576;

  integer              i;
  integer              e;

  // Moves waiting for a slot
  reg     [ SEQ_W-1:0] push_seq_reg;
  wire                 wait_valid;
  wire                 wait_pop;
  wire    [WAIT_W-1:0] wait_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ CNT_W-1:0] wait_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(WAIT_W),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) u_wait (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid),
      .s_ready(push_ready),
      .s_data ({
        push_seq_reg,
        push_overflow_mark,
        push_write_mark,
        push_tag,
        push_src_lun,
        push_src_row,
        push_dst_lun,
        push_dst_row
      }),
      .m_valid(wait_valid),
      .m_ready(wait_pop),
      .m_data (wait_head),
      .count  (wait_count)
  );

  // One entry per slot
  reg  [      1:0] valid_reg;
  reg  [      1:0] read_wait_reg;
  reg  [      1:0] read_run_reg;
  reg  [      1:0] read_done_reg;
  reg  [      1:0] read_ok_reg;
  reg  [      1:0] verdict_reg;
  reg  [      1:0] verdict_ok_reg;
  reg  [      1:0] staged_reg;
  reg  [      1:0] copyback_reg;
  reg  [      1:0] recover_reg;
  reg  [      1:0] doom_src_reg;
  reg  [      1:0] doom_dst_reg;
  reg  [      1:0] released_reg;
  reg  [      1:0] settle_reg                              [0:1];
  // entry 1 was granted before entry 0
  reg              second_first_reg;
  reg  [TAG_W-1:0] tag_reg                                 [0:1];
  reg  [LUN_W-1:0] src_reg                                 [0:1];
  reg  [ROW_W-1:0] row_reg                                 [0:1];
  reg  [      7:0] status_reg                              [0:1];
  reg  [LUN_W-1:0] dst_reg                                 [0:1];
  reg  [ROW_W-1:0] dst_row_reg                             [0:1];
  reg  [MARK_W-1:0] overflow_mark_reg                      [0:1];
  reg  [MARK_W-1:0] write_mark_reg                         [0:1];

  wire             grant_any = wait_valid && !(&valid_reg);
  wire             grant_slot = valid_reg[0];
  assign wait_pop = grant_any;

  // Entry 0 is older when both are valid unless entry 1 came first
  wire [1:0] older = second_first_reg ? 2'b10 : 2'b01;

  // Source channel in reset
  wire [1:0] src_reset = {ch_reset_req[src_reg[1][LUN_W-1-:CH_W]], ch_reset_req[src_reg[0][LUN_W-1-:CH_W]]};

  // Resets while moves wait
  //
  // Each waiting move carries its push number, and a reset start of a
  // channel keeps the push number it cuts at. A move pushed before the cut
  // of its source or destination channel is doomed at its grant. A one-bit
  // epoch would come back to its fetch value after two resets.
  wire [ SEQ_W-1:0] wait_seq = wait_head[WAIT_W-1-:SEQ_W];
  wire              push_take = push_valid && push_ready;
  reg  [ SEQ_W-1:0] pop_seq_reg;
  reg  [ SEQ_W-1:0] cut_reg          [0:`MNF_NCH-1];
  reg  [`MNF_NCH-1:0] cut_valid_reg;

  always @(posedge clk) begin : reset_cut
    integer c;
    if (!rst_n) begin
      push_seq_reg  <= {SEQ_W{1'b0}};
      pop_seq_reg   <= {SEQ_W{1'b0}};
      cut_valid_reg <= {`MNF_NCH{1'b0}};
    end else begin
      push_seq_reg <= push_seq_reg + {{(SEQ_W - 1) {1'b0}}, push_take};
      pop_seq_reg  <= pop_seq_reg + {{(SEQ_W - 1) {1'b0}}, wait_pop};
      for (c = 0; c < `MNF_NCH; c = c + 1) begin
        if (ch_reset_start[c]) begin
          cut_valid_reg[c] <= 1'b1;
          cut_reg[c] <= push_seq_reg + {{(SEQ_W - 1) {1'b0}}, push_take};
        end else if (pop_seq_reg == cut_reg[c]) begin
          cut_valid_reg[c] <= 1'b0;
        end
      end
    end
  end

  wire [CH_W-1:0] wait_src_ch = wait_head[ROW_W+LUN_W+ROW_W+LUN_W-1-:CH_W];
  wire [CH_W-1:0] wait_dst_ch = wait_head[ROW_W+LUN_W-1-:CH_W];
  wire [SEQ_W-1:0] src_lead = wait_seq - cut_reg[wait_src_ch];
  wire [SEQ_W-1:0] dst_lead = wait_seq - cut_reg[wait_dst_ch];
  wire grant_doom_src = ch_reset_start[wait_src_ch] || (cut_valid_reg[wait_src_ch] && src_lead[SEQ_W-1]);
  wire grant_doom_dst = ch_reset_start[wait_dst_ch] || (cut_valid_reg[wait_dst_ch] && dst_lead[SEQ_W-1]);
  reg [1:0] start_src;
  reg [1:0] start_dst;
  reg [1:0] doom_src;
  reg [1:0] doom_dst;
  reg [1:0] read_cut;

  always @* begin
    ch_move_left = {`MNF_NCH{1'b0}};
    for (e = 0; e < 2; e = e + 1) begin
      start_src[e] = valid_reg[e] && !staged_reg[e] && ch_reset_start[src_reg[e][LUN_W-1-:CH_W]];
      start_dst[e] = valid_reg[e] && !staged_reg[e] && ch_reset_start[dst_reg[e][LUN_W-1-:CH_W]];
      doom_src[e] = doom_src_reg[e] || start_src[e];
      doom_dst[e] = doom_dst_reg[e] || start_dst[e];
      read_cut[e] = valid_reg[e] && read_wait_reg[e] && (doom_src[e] || doom_dst[e]);
      if (read_cut[e]) ch_move_left[src_reg[e][LUN_W-1-:CH_W]] = 1'b1;
    end
  end

  // Release of the source count
  //
  // A move is decided when its source read has ended and the final verdict
  // is in, or when the read ended without data. The count goes back only
  // after the older move of the other slot with the same source LUN has
  // given back its own, because a write compares its mark against a count
  // that must follow fetch order.
  reg [1:0] decided;
  reg [1:0] blocked;
  reg [1:0] release_now;

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      decided[e] = valid_reg[e] && read_done_reg[e] && verdict_reg[e];
      blocked[e] = valid_reg[1-e] && !released_reg[1-e] && (src_reg[1-e] == src_reg[e]) && older[1-e];
      release_now[e] = decided[e] && !released_reg[e] && !blocked[e];
    end
  end

  assign release_valid = release_now;
  assign release_lun0  = src_reg[0];
  assign release_lun1  = src_reg[1];

  // Source reads
  reg  [1:0] read_hit;
  reg  [1:0] read_pick;

  // Kept apart from the lookups by read_lun and write_lun, which depend on
  // the pick that these per-LUN flags feed.
  always @* begin
    lun_read = {NLUN{1'b0}};
    for (e = 0; e < 2; e = e + 1) begin
      if (valid_reg[e] && read_wait_reg[e] && (settle_reg[e] == 2'd0) && !src_reset[e] && !doom_src[e] &&
          !doom_dst[e])
        lun_read[src_reg[e]] = 1'b1;
    end
  end

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      read_hit[e] = valid_reg[e] && read_wait_reg[e] && (settle_reg[e] == 2'd0) && !src_reset[e] &&
                    !doom_src[e] && !doom_dst[e] && (src_reg[e] == read_lun);
    end
    read_pick = (&read_hit) ? older : read_hit;
    read_word = {`MNF_RCV_W{1'b0}};
    read_overflow_mark = {MARK_W{1'b0}};
    read_write_mark = {MARK_W{1'b0}};
    for (e = 0; e < 2; e = e + 1) begin
      if (read_pick[e]) begin
        read_overflow_mark = overflow_mark_reg[e];
        read_write_mark = write_mark_reg[e];
        read_word[`MNF_RCV_TAG]  = tag_reg[e];
        read_word[`MNF_RCV_LUN]  = src_reg[e];
        read_word[`MNF_RCV_ROW]  = row_reg[e];
        read_word[`MNF_RCV_ADDR] = `MNF_REG_RELOC_BASE + (e[0] ? SLOT_SIZE : {`MNF_BADDR_W{1'b0}});
      end
    end
  end

  // Destination programs. The oldest unstaged move of a LUN is the one at
  // the head of its write list whenever the head is a move.
  reg [1:0] pending;
  reg [1:0] ready;
  reg [1:0] good;
  reg [1:0] write_hit;
  reg [1:0] write_pick;

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      pending[e] = valid_reg[e] && !staged_reg[e];
      ready[e]   = read_done_reg[e] && verdict_reg[e] && released_reg[e];
      good[e]    = read_ok_reg[e] && verdict_ok_reg[e];
    end
    lun_go   = {NLUN{1'b0}};
    lun_drop = {NLUN{1'b0}};
    for (e = 0; e < 2; e = e + 1) begin
      // an older pending move of the same LUN goes first
      if (pending[e] && !(pending[1-e] && (dst_reg[1-e] == dst_reg[e]) && older[1-e])) begin
        if (ready[e] && good[e] && !doom_dst_reg[e]) lun_go[dst_reg[e]] = 1'b1;
        if (ready[e] && (!good[e] || doom_dst_reg[e])) lun_drop[dst_reg[e]] = 1'b1;
      end
    end
  end

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      write_hit[e] = valid_reg[e] && !staged_reg[e] && (dst_reg[e] == write_lun);
    end
    write_pick = (&write_hit) ? older : write_hit;
  end

  assign stage_slot = valid_reg[1] && (tag_reg[1] == stage_tag);
  assign lookup_hit = (valid_reg[0] && (tag_reg[0] == lookup_tag)) || (valid_reg[1] && (tag_reg[1] == lookup_tag));

  // Copy-back
  // The program must already head the write list, or holding the LUN would
  // keep the writes ahead of it from going. An older move of the same
  // source LUN that is still undecided rules it out too, because the program
  // waits for that move and the hold would keep out its recovery reads.
  reg [1:0] write_head;
  reg [1:0] copyback_fit;
  reg [1:0] lop_hit;

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin
      write_head[e] = pending[e] && lun_wmove[dst_reg[e]] &&
                      !(pending[1-e] && (dst_reg[1-e] == dst_reg[e]) && older[1-e]);
      copyback_fit[e] = write_head[e] && !blocked[e] && (src_reg[e] == dst_reg[e]) &&
                        (row_reg[e][`MNF_PLANE_R] == dst_row_reg[e][`MNF_PLANE_R]);
    end
    lun_hold = {NLUN{1'b0}};
    for (e = 0; e < 2; e = e + 1) begin
      if (valid_reg[e] && copyback_reg[e] && !staged_reg[e]) lun_hold[src_reg[e]] = 1'b1;
    end
    for (e = 0; e < 2; e = e + 1) begin
      lop_hit[e] = valid_reg[e] && copyback_reg[e] && (tag_reg[e] == lop_tag);
    end
  end

  assign lop_copyback = (|lop_hit) &&
                        ((lop_op == `MNF_LOPC_PROGRAM) ||
                         ((lop_op == `MNF_LOPC_READ) && (lop_purpose == `MNF_PURP_MOVE)));

  // A failed read is reported with its own status, a bad decode as UNCORR
  wire drop_entry = write_pick[1];
  assign drop_valid = write_take && |(write_pick & (~good | doom_dst_reg));
  assign drop_slot = drop_entry;
  assign drop_tag = tag_reg[drop_entry];
  assign drop_status = doom_dst_reg[drop_entry] ? `MNF_ST_ABORTED :
                       read_ok_reg[drop_entry] ? `MNF_ST_UNCORR : status_reg[drop_entry];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg        <= 2'b00;
      read_wait_reg    <= 2'b00;
      read_run_reg     <= 2'b00;
      read_done_reg    <= 2'b00;
      read_ok_reg      <= 2'b00;
      verdict_reg      <= 2'b00;
      verdict_ok_reg   <= 2'b00;
      staged_reg       <= 2'b00;
      copyback_reg     <= 2'b00;
      recover_reg      <= 2'b00;
      doom_src_reg     <= 2'b00;
      doom_dst_reg     <= 2'b00;
      released_reg     <= 2'b00;
      settle_reg[0]    <= 2'd0;
      settle_reg[1]    <= 2'd0;
      second_first_reg <= 1'b0;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (settle_reg[i] != 2'd0) settle_reg[i] <= settle_reg[i] - 2'd1;

        if (read_take && read_pick[i]) begin
          read_wait_reg[i] <= 1'b0;
          read_run_reg[i]  <= 1'b1;
          copyback_reg[i]  <= copyback_fit[i];
        end

        // The reset's FFh ends the die's copy-back state, so the program
        // must go as 80h-10h with the whole slot.
        if (src_reset[i]) copyback_reg[i] <= 1'b0;

        if (start_src[i]) doom_src_reg[i] <= 1'b1;
        if (release_now[i]) released_reg[i] <= 1'b1;
        if (start_dst[i]) doom_dst_reg[i] <= 1'b1;

        // A doomed read that never left, or one dropped from the recovery
        // table, ends as if seq had aborted it
        if (read_cut[i] || (read_abort && valid_reg[i] && read_run_reg[i] && (read_abort_tag == tag_reg[i]))) begin
          read_wait_reg[i] <= 1'b0;
          read_run_reg[i]  <= 1'b0;
          read_done_reg[i] <= 1'b1;
          read_ok_reg[i]   <= 1'b0;
          verdict_reg[i]   <= 1'b1;
          status_reg[i]    <= `MNF_ST_ABORTED;
        end

        if (final_valid && valid_reg[i] && (final_tag == tag_reg[i])) begin
          if (read_run_reg[i] && (final_lun == src_reg[i])) begin
            read_run_reg[i]  <= 1'b0;
            read_done_reg[i] <= 1'b1;
            read_ok_reg[i]   <= (final_evt == `MNF_EVT_DONE);
            // a failed read may land nothing, so no verdict is awaited
            if (final_evt != `MNF_EVT_DONE) verdict_reg[i] <= 1'b1;
            case (final_evt)
              `MNF_EVT_TIMEOUT: status_reg[i] <= `MNF_ST_TIMEOUT;
              `MNF_EVT_ABORTED: status_reg[i] <= `MNF_ST_ABORTED;
              default: status_reg[i] <= `MNF_ST_LUN_FAILED;
            endcase
          end else if (staged_reg[i] && (final_lun == dst_reg[i])) begin
            valid_reg[i] <= 1'b0;
          end
        end

        if (verdict_valid && (verdict_slot == i[0])) begin
          if (verdict_fail && !recover_reg[i]) begin
            recover_reg[i]  <= 1'b1;
            copyback_reg[i] <= 1'b0;
          end else begin
            verdict_reg[i]    <= 1'b1;
            verdict_ok_reg[i] <= !verdict_fail;
          end
        end

        if (write_take && write_pick[i]) begin
          if (good[i] && !doom_dst_reg[i]) staged_reg[i] <= 1'b1;
          else valid_reg[i] <= 1'b0;
        end
      end

      if (grant_any) begin
        valid_reg[grant_slot]      <= 1'b1;
        read_wait_reg[grant_slot]  <= 1'b1;
        read_run_reg[grant_slot]   <= 1'b0;
        read_done_reg[grant_slot]  <= 1'b0;
        read_ok_reg[grant_slot]    <= 1'b0;
        verdict_reg[grant_slot]    <= 1'b0;
        verdict_ok_reg[grant_slot] <= 1'b0;
        staged_reg[grant_slot]     <= 1'b0;
        copyback_reg[grant_slot]   <= 1'b0;
        recover_reg[grant_slot]    <= 1'b0;
        doom_src_reg[grant_slot]   <= grant_doom_src;
        doom_dst_reg[grant_slot]   <= grant_doom_dst;
        released_reg[grant_slot]   <= 1'b0;
        // The token's program reaches the write list three cycles after the
        // token, and copy-back is decided at the source read, so a new entry
        // waits that long first.
        settle_reg[grant_slot]     <= 2'd3;
        second_first_reg           <= !grant_slot && valid_reg[1];
      end
    end
  end

  always @(posedge clk) begin
    if (grant_any) begin
      {overflow_mark_reg[grant_slot], write_mark_reg[grant_slot], tag_reg[grant_slot], src_reg[grant_slot],
       row_reg[grant_slot], dst_reg[grant_slot], dst_row_reg[grant_slot]} <= wait_head[2*MARK_W+MOVE_W-1:0];
    end
  end

endmodule
