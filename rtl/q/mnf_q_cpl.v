`include "mnf_defs.vh"

// Completion queue and completion ring writer
//
// Finished records wait in a 512-entry FIFO, which cannot overflow because
// every entry holds a tag. When a write ID is free, every waiting entry that
// fits goes out as one burst of consecutive ring slots, cut at the ring end,
// the ring's free space and the 4 KiB page. CQ_TAIL moves over a burst when
// its B response is OKAY and every older burst has moved, and only then are
// the burst's tags freed. An error response stops the ring, and once both IDs
// are answered the FIFO and the write slot rewind to CQ_TAIL, so the same
// entries go out again to the same slots once firmware clears STOPPED.
module mnf_q_cpl (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   cq_valid,
    input  wire [ `MNF_TAG_W-1:0] cq_tag,
    input  wire [           15:0] cq_cid,
    input  wire [            7:0] cq_status,
    input  wire                   cq_inpar,
    input  wire [            1:0] cq_ring,
    input  wire [            3:0] cq_unc,
    input  wire [           63:0] cq_data,
    input  wire [            6:0] cq_iter,
    input  wire                   cq_irq,
    input  wire [           58:0] ring_base,
    input  wire [            3:0] ring_size,
    input  wire [           11:0] ring_head,
    input  wire                   ring_enable,
    input  wire                   ring_stopped,
    input  wire                   ring_restart,
    output wire [           11:0] ring_tail,
    output wire                   ring_phase,
    output wire                   ring_err,
    output wire                   commit_valid,
    output wire [            7:0] commit_len,
    output wire                   commit_err,
    output wire                   commit_now,
    output wire                   rel_valid,
    input  wire                   rel_ready,
    output wire [ `MNF_TAG_W-1:0] rel_tag,
    output wire                   cwr_valid,
    input  wire                   cwr_ready,
    output wire [           63:0] cwr_addr,
    output wire [            7:0] cwr_len,
    output wire                   cwr_id,
    output wire                   cwd_valid,
    input  wire                   cwd_ready,
    output wire [`MNF_WORD_W-1:0] cwd_data,
    output wire                   cwd_last,
    input  wire                   cwb_valid,
    input  wire [            1:0] cwb_resp,
    input  wire                   cwb_id
);

  localparam TAG_W = `MNF_TAG_W;
  localparam PTR_W = 12;
  localparam QP_W = TAG_W + 1;
  localparam BASE_W = 59;
  localparam ENTRY_W = 112;
  localparam PAGE_SLOTS = 8'd128;

  localparam S_IDLE = 1'b0;
  localparam S_SEND = 1'b1;

  // Queue pointers
  reg [QP_W-1:0] send_ptr_reg;
  reg [QP_W-1:0] commit_ptr_reg;

  // Ring pointers
  reg [PTR_W-1:0] tail_reg;
  reg tail_phase_reg;
  reg [PTR_W-1:0] write_slot_reg;
  reg write_phase_reg;

  // Burst sizing
  reg calc_valid_reg;
  reg [7:0] len_reg;
  reg [BASE_W-1:0] addr_reg;

  // Sender
  reg state_reg;
  reg aw_pend_reg;
  reg [7:0] beats_left_reg;
  reg cur_id_reg;
  reg cur_phase_reg;
  reg [7:0] cwr_len_reg;
  reg [BASE_W-1:0] cwr_addr_reg;

  // Outstanding bursts
  reg [1:0] busy_reg;
  reg [1:0] done_reg;
  reg [1:0] ok_reg;
  reg [1:0] err_seen_reg;
  reg [1:0] now_seen_reg;
  reg [7:0] burst_len_reg[0:1];
  reg older_reg;
  reg err_mode_reg;
  reg discard_reg;
  reg restart_pend_reg;

  // Entry queue
  wire [QP_W-1:0] entry_wr_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bursts count entries themselves
  wire [QP_W-1:0] entry_head_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire entry_valid;
  wire [ENTRY_W-1:0] entry_data;
  wire beat = cwd_valid && cwd_ready;
  wire rewind;
  wire [ENTRY_W-1:0] entry_in = {
    cq_irq, cq_tag, cq_iter, cq_data, cq_unc, cq_ring, cq_inpar, cq_status, cq_cid
  };

  mnf_q_rfifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (`MNF_NTAG),
      .ADDR_W(TAG_W)
  ) u_entries (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (cq_valid),
      .push_data (entry_in),
      .wr_ptr    (entry_wr_ptr),
      .limit_ptr (entry_wr_ptr),
      .m_valid   (entry_valid),
      .m_ready   (beat),
      .m_data    (entry_data),
      .head_ptr  (entry_head_ptr),
      .rewind    (rewind),
      .rewind_ptr(commit_ptr_reg)
  );

  // Tags of written entries, read out behind the commit pointer
  /* verilator lint_off UNUSEDSIGNAL */
  // Pushes follow the entry queue one for one
  wire [QP_W-1:0] tag_wr_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QP_W-1:0] tag_head_ptr;

  mnf_q_rfifo #(
      .WIDTH (TAG_W),
      .DEPTH (`MNF_NTAG),
      .ADDR_W(TAG_W)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (cq_valid),
      .push_data (cq_tag),
      .wr_ptr    (tag_wr_ptr),
      .limit_ptr (commit_ptr_reg),
      .m_valid   (rel_valid),
      .m_ready   (rel_ready),
      .m_data    (rel_tag),
      .head_ptr  (tag_head_ptr),
      .rewind    (1'b0),
      .rewind_ptr(tag_head_ptr)
  );

  // Ring geometry
  wire [3:0] size_eff = (ring_size < 4'd2) ? 4'd2 : ((ring_size > 4'd12) ? 4'd12 : ring_size);
  wire [PTR_W:0] entries = {{PTR_W{1'b0}}, 1'b1} << size_eff;
  wire [PTR_W-1:0] mask = entries[PTR_W-1:0] - 1'b1;

  // Burst sizing, one cycle behind the pointers
  wire [QP_W-1:0] waiting = entry_wr_ptr - send_ptr_reg;
  wire [PTR_W-1:0] room = (ring_head - write_slot_reg - 1'b1) & mask;
  wire [PTR_W:0] to_end = entries - {1'b0, write_slot_reg};
  wire [6:0] page_slot = ring_base[6:0] + write_slot_reg[6:0];
  wire [7:0] to_page = PAGE_SLOTS - {1'b0, page_slot};
  wire [PTR_W:0] min_a = ({3'd0, waiting} < {1'b0, room}) ? {3'd0, waiting} : {1'b0, room};
  wire [PTR_W:0] min_b = (min_a < to_end) ? min_a : to_end;
  wire [7:0] len_next = (min_b < {5'd0, to_page}) ? min_b[7:0] : to_page;
  wire [BASE_W-1:0] addr_next = ring_base + {{(BASE_W - PTR_W) {1'b0}}, write_slot_reg};

  // Burst start
  // An error response stops issue in its own cycle, so that no burst starts
  // after it and the first burst after the stop begins at CQ_TAIL.
  wire b_err = cwb_valid && (cwb_resp != 2'b00);
  wire id_free = !busy_reg[0] || !busy_reg[1];
  wire new_id = busy_reg[0];
  wire               issue = (state_reg == S_IDLE) && calc_valid_reg && (len_reg != 8'd0) && id_free &&
      ring_enable && !ring_stopped && !err_mode_reg && !b_err && !restart_pend_reg;
  wire [PTR_W:0] write_slot_sum = {1'b0, write_slot_reg} + {5'd0, len_reg};
  wire write_slot_wrap = (write_slot_sum == entries);

  // Commit of the oldest burst
  wire oldest_done = busy_reg[older_reg] && done_reg[older_reg];
  wire commit = oldest_done && ok_reg[older_reg] && !discard_reg;
  wire discard = oldest_done && !commit;
  wire [7:0] oldest_len = burst_len_reg[older_reg];
  wire [PTR_W:0] tail_sum = {1'b0, tail_reg} + {5'd0, oldest_len};
  wire tail_wrap = (tail_sum == entries);

  // Rewind after an error, or restart at slot 0 after ENABLE is set
  wire quiet = (busy_reg == 2'b00) && (state_reg == S_IDLE);
  wire do_rewind = err_mode_reg && quiet;
  wire do_restart = restart_pend_reg && !err_mode_reg && quiet;

  assign rewind = do_rewind || do_restart;

  always @(posedge clk) begin
    if (!rst_n) begin
      calc_valid_reg <= 1'b0;
      len_reg        <= 8'd0;
    end else begin
      calc_valid_reg <= !(issue || rewind);
      len_reg        <= len_next;
    end
  end

  always @(posedge clk) begin
    addr_reg <= addr_next;
  end

  // Sender and ring pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= S_IDLE;
      aw_pend_reg      <= 1'b0;
      beats_left_reg   <= 8'd0;
      cur_id_reg       <= 1'b0;
      cur_phase_reg    <= 1'b0;
      send_ptr_reg     <= {QP_W{1'b0}};
      commit_ptr_reg   <= {QP_W{1'b0}};
      tail_reg         <= {PTR_W{1'b0}};
      tail_phase_reg   <= 1'b0;
      write_slot_reg   <= {PTR_W{1'b0}};
      write_phase_reg  <= 1'b0;
      busy_reg         <= 2'b00;
      done_reg         <= 2'b00;
      ok_reg           <= 2'b00;
      err_seen_reg     <= 2'b00;
      now_seen_reg     <= 2'b00;
      older_reg        <= 1'b0;
      err_mode_reg     <= 1'b0;
      discard_reg      <= 1'b0;
      restart_pend_reg <= 1'b0;
      burst_len_reg[0] <= 8'd0;
      burst_len_reg[1] <= 8'd0;
    end else begin
      // Start a burst
      if (issue) begin
        state_reg             <= S_SEND;
        aw_pend_reg           <= 1'b1;
        beats_left_reg        <= len_reg;
        cur_id_reg            <= new_id;
        cur_phase_reg         <= write_phase_reg;
        busy_reg[new_id]      <= 1'b1;
        done_reg[new_id]      <= 1'b0;
        err_seen_reg[new_id]  <= 1'b0;
        now_seen_reg[new_id]  <= 1'b0;
        burst_len_reg[new_id] <= len_reg;
        if (!busy_reg[!new_id]) older_reg <= new_id;
        send_ptr_reg   <= send_ptr_reg + {1'b0, len_reg};
        write_slot_reg <= write_slot_wrap ? {PTR_W{1'b0}} : write_slot_sum[PTR_W-1:0];
        if (write_slot_wrap) write_phase_reg <= !write_phase_reg;
      end

      // Send address and beats
      if (state_reg == S_SEND) begin
        if (cwr_ready) aw_pend_reg <= 1'b0;
        if (beat) begin
          beats_left_reg <= beats_left_reg - 1'b1;
          if (entry_data[23:16] != `MNF_ST_OK) err_seen_reg[cur_id_reg] <= 1'b1;
          if (entry_data[ENTRY_W-1]) now_seen_reg[cur_id_reg] <= 1'b1;
        end
        if ((!aw_pend_reg || cwr_ready) && (beats_left_reg == 8'd0 || (beats_left_reg == 8'd1 && beat))) begin
          state_reg <= S_IDLE;
        end
      end

      // Write responses
      if (cwb_valid) begin
        done_reg[cwb_id] <= 1'b1;
        ok_reg[cwb_id]   <= (cwb_resp == 2'b00);
      end
      if (b_err) err_mode_reg <= 1'b1;

      // Retire the oldest burst in order
      if (oldest_done) begin
        busy_reg[older_reg] <= 1'b0;
        older_reg           <= !older_reg;
        if (discard) discard_reg <= 1'b1;
      end
      if (commit) begin
        commit_ptr_reg <= commit_ptr_reg + {1'b0, oldest_len};
        tail_reg       <= tail_wrap ? {PTR_W{1'b0}} : tail_sum[PTR_W-1:0];
        if (tail_wrap) tail_phase_reg <= !tail_phase_reg;
      end

      if (do_rewind) begin
        err_mode_reg <= 1'b0;
        discard_reg  <= 1'b0;
        send_ptr_reg <= commit_ptr_reg;
        write_slot_reg    <= tail_reg;
        write_phase_reg   <= tail_phase_reg;
      end

      if (ring_restart) restart_pend_reg <= 1'b1;
      if (do_restart) begin
        restart_pend_reg <= 1'b0;
        send_ptr_reg     <= commit_ptr_reg;
        tail_reg         <= {PTR_W{1'b0}};
        write_slot_reg   <= {PTR_W{1'b0}};
        tail_phase_reg   <= 1'b1;
        write_phase_reg  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      cwr_addr_reg <= addr_reg;
      cwr_len_reg  <= len_reg - 1'b1;
    end
  end

  // Completion entry beat
  reg [`MNF_WORD_W-1:0] entry_beat;

  always @* begin
    entry_beat                  = {`MNF_WORD_W{1'b0}};
    entry_beat[`MNF_CQE_CID]    = entry_data[15:0];
    entry_beat[`MNF_CQE_STATUS] = entry_data[23:16];
    entry_beat[`MNF_CQE_PHASE]  = cur_phase_reg;
    entry_beat[`MNF_CQE_INPAR]  = entry_data[24];
    entry_beat[`MNF_CQE_RING]   = entry_data[26:25];
    entry_beat[`MNF_CQE_UNC]    = entry_data[30:27];
    entry_beat[`MNF_CQE_DATA]   = entry_data[94:31];
    entry_beat[`MNF_CQE_ITER]   = entry_data[101:95];
    entry_beat[`MNF_CQE_TAG]    = entry_data[110:102];
  end

  assign cwr_valid    = (state_reg == S_SEND) && aw_pend_reg;
  assign cwr_addr     = {cwr_addr_reg, 5'd0};
  assign cwr_len      = cwr_len_reg;
  assign cwr_id       = cur_id_reg;
  assign cwd_valid    = (state_reg == S_SEND) && (beats_left_reg != 8'd0) && entry_valid;
  assign cwd_data     = entry_beat;
  assign cwd_last     = (beats_left_reg == 8'd1);

  assign ring_tail    = tail_reg;
  assign ring_phase   = tail_phase_reg;
  assign ring_err     = b_err;
  assign commit_valid = commit;
  assign commit_len   = oldest_len;
  assign commit_err   = err_seen_reg[older_reg];
  assign commit_now   = now_seen_reg[older_reg];

endmodule
