// Read-mark compares of mnf_sched_look at four tags. The narrow counts wrap
// as in mnf_sched_pipe, and beside them we keep, for every queued read, the
// exact differences between its marks and the counts, which decide.

module mnf_sched_mark_fv (
    input wire clk,
    input wire rst_n,
    input wire fetch_read,
    input wire fetch_write,
    input wire overflow,
    input wire claim,
    input wire write_go,
    input wire group_more,
    input wire write_done,
    input wire read_go,
    input wire hazard,
    input wire aged,
    input wire [3:0] start_write,
    input wire [3:0] start_overflow
);

  localparam TAGS = 4;
  localparam MARK_W = 4;
  localparam DIFF_W = 6;

  // Reset in the first cycle, and at any time after
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  wire checking = rst_n && !first_reg;

  // Counts as the LUN table row keeps them
  reg [MARK_W-1:0] wfetch_reg;
  reg [MARK_W-1:0] wdisp_reg;
  reg [MARK_W-1:0] wbase_reg;
  reg [MARK_W-1:0] ovf_in_reg;
  reg [MARK_W-1:0] ovf_out_reg;
  reg [2:0] flight_reg;

  // Exact state of the LUN: writes queued, unclaimed overflowed writes at
  // the tail of the queue, and writes dispatched since the write base
  reg [2:0] queued_reg;
  reg [2:0] unclaimed_reg;
  reg [2:0] since_base_reg;
  reg group_reg;
  reg [2:0] members_reg;

  // Queued reads, head first, with their marks and the exact differences
  // mark minus count for the overflow-out count, the writes dispatched and
  // the write base
  reg [2:0] reads_reg;
  reg [MARK_W-1:0] rmark_reg[0:TAGS-1];
  reg [MARK_W-1:0] rseq_reg[0:TAGS-1];
  reg signed [DIFF_W-1:0] claim_diff_reg[0:TAGS-1];
  reg signed [DIFF_W-1:0] head_diff_reg[0:TAGS-1];
  reg signed [DIFF_W-1:0] base_diff_reg[0:TAGS-1];

  wire read_queued = reads_reg != 3'd0;
  wire [MARK_W-1:0] oldest = (flight_reg != 3'd0) ? wbase_reg : wdisp_reg;
  wire signed [DIFF_W-1:0] oldest_diff = (flight_reg != 3'd0) ? base_diff_reg[0] : head_diff_reg[0];

  wire true_claim_wait = claim_diff_reg[0] > 0;
  wire true_earlier = oldest_diff > 0;
  wire true_head_before = head_diff_reg[0] > 0;
  wire true_held = true_claim_wait || (true_earlier && hazard);

  wire claim_wait;
  wire earlier_write;
  wire head_before;

  /* verilator lint_off PINCONNECTEMPTY */
  mnf_sched_look #(
      .ENTRIES(1),
      .ENTRY_W(48),
      .ROW_W  (20),
      .MARK_W (MARK_W)
  ) u_look (
      .hz           (48'd0),
      .row          (20'd0),
      .held         (),
      .room         (),
      .overflow_out (ovf_out_reg),
      .overflow_mark(rmark_reg[0]),
      .oldest_write (oldest),
      .head_write   (wdisp_reg),
      .write_mark   (rseq_reg[0]),
      .claim_wait   (claim_wait),
      .earlier_write(earlier_write),
      .head_before  (head_before)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Scheduling rules of the LUN. Every command holds a tag until it ends.
  // Writes go in fetch order, one group of up to four at a time, each only
  // with a hazard entry. A group starts with no read queued, behind a held
  // read, or as an aged write fetched before the read at the head. Reads
  // go one at a time from the head, when not held and the LUN is idle.
  // Overflowed writes claim in order at the head of the write list.
  wire [3:0] live = queued_reg + flight_reg + reads_reg;
  wire idle = (flight_reg == 3'd0) && !group_reg;
  wire head_entry = unclaimed_reg < queued_reg;
  wire write_start = idle && (!read_queued || true_held || (aged && true_head_before));
  wire write_member = group_reg && (members_reg < 3'd4);
  wire write_take = write_go && (queued_reg != 3'd0) && head_entry && (write_start || write_member);
  wire read_take = read_go && read_queued && !true_held && idle && !write_take;
  wire claim_take = claim && (unclaimed_reg != 3'd0) && (unclaimed_reg == queued_reg) && !write_take;
  wire done_take = write_done && (flight_reg != 3'd0);
  wire fetch_take = (fetch_read ^ fetch_write) && (live < TAGS) && !read_take;
  wire fetch_overflow = fetch_write && ((unclaimed_reg != 3'd0) || overflow);
  wire [2:0] members_next = write_member ? members_reg + 1'b1 : 3'd1;

  // Differences after this cycle's claim and dispatch, before the pop
  reg signed [DIFF_W-1:0] claim_adj[0:TAGS-1];
  reg signed [DIFF_W-1:0] head_adj[0:TAGS-1];
  reg signed [DIFF_W-1:0] base_adj[0:TAGS-1];
  integer k;

  always @* begin
    for (k = 0; k < TAGS; k = k + 1) begin
      claim_adj[k] = claim_diff_reg[k] - (claim_take ? 1 : 0);
      head_adj[k] = head_diff_reg[k] - (write_take ? 1 : 0);
      base_adj[k] = (write_take && flight_reg == 3'd0) ? head_diff_reg[k] : base_diff_reg[k];
    end
  end

  always @(posedge clk) begin
    // An empty LUN may start from any count, so the proof covers every
    // position of the wrap
    if (!rst_n) begin
      wfetch_reg <= start_write;
      wdisp_reg <= start_write;
      wbase_reg <= start_write;
      ovf_in_reg <= start_overflow;
      ovf_out_reg <= start_overflow;
      flight_reg <= 3'd0;
      queued_reg <= 3'd0;
      unclaimed_reg <= 3'd0;
      since_base_reg <= 3'd0;
      group_reg <= 1'b0;
      members_reg <= 3'd0;
      reads_reg <= 3'd0;
    end else begin
      // write fetched
      if (fetch_take && fetch_write) begin
        wfetch_reg <= wfetch_reg + 1'b1;
        if (fetch_overflow) ovf_in_reg <= ovf_in_reg + 1'b1;
      end
      unclaimed_reg <= unclaimed_reg + (fetch_take && fetch_overflow) - claim_take;

      // claim at the head
      if (claim_take) ovf_out_reg <= ovf_out_reg + 1'b1;

      // write dispatched
      if (write_take) begin
        wdisp_reg <= wdisp_reg + 1'b1;
        if (flight_reg == 3'd0) begin
          wbase_reg <= wdisp_reg;
          since_base_reg <= 3'd1;
        end else begin
          since_base_reg <= since_base_reg + 1'b1;
        end
        group_reg <= group_more && (members_next < 3'd4);
        members_reg <= members_next;
      end else if (group_reg && !group_more) begin
        group_reg <= 1'b0;
      end
      queued_reg <= queued_reg + (fetch_take && fetch_write) - write_take;
      flight_reg <= flight_reg + write_take - done_take;

      // reads: the head leaves, or a new one joins at the tail
      for (k = 0; k < TAGS; k = k + 1) begin
        if (read_take && k < TAGS - 1) begin
          rmark_reg[k] <= rmark_reg[k+1];
          rseq_reg[k] <= rseq_reg[k+1];
          claim_diff_reg[k] <= claim_adj[k+1];
          head_diff_reg[k] <= head_adj[k+1];
          base_diff_reg[k] <= base_adj[k+1];
        end else begin
          claim_diff_reg[k] <= claim_adj[k];
          head_diff_reg[k] <= head_adj[k];
          base_diff_reg[k] <= base_adj[k];
        end
      end
      if (fetch_take && fetch_read) begin
        rmark_reg[reads_reg] <= ovf_in_reg;
        rseq_reg[reads_reg] <= wfetch_reg;
        claim_diff_reg[reads_reg] <= $signed({3'b000, unclaimed_reg}) - (claim_take ? 1 : 0);
        head_diff_reg[reads_reg] <= $signed({3'b000, queued_reg}) - (write_take ? 1 : 0);
        base_diff_reg[reads_reg] <= (flight_reg != 3'd0) ?
            $signed({3'b000, queued_reg}) + $signed({3'b000, since_base_reg}) : $signed({3'b000, queued_reg});
      end
      reads_reg <= reads_reg + (fetch_take && fetch_read) - read_take;
    end
  end

  // The compares on the narrow counts give the exact verdicts, and the
  // exact differences stay in the window of the design's argument
  always @(posedge clk) begin
    if (checking && read_queued) begin
      p_claim : assert (claim_wait == true_claim_wait);
      p_earlier : assert (earlier_write == true_earlier);
      p_head : assert (head_before == true_head_before);
      p_window : assert (claim_diff_reg[0] >= -4 && claim_diff_reg[0] <= TAGS - 1 && head_diff_reg[0] >= -4 &&
                         head_diff_reg[0] <= TAGS - 1 && oldest_diff <= TAGS + 2);
    end
  end

  // Reachability: a read two writes behind the counts, three ahead, and
  // compares across the wrap of the narrow counts
  always @(posedge clk) begin
    if (checking) begin
      c_behind : cover (read_queued && head_diff_reg[0] == -2);
      c_ahead : cover (read_queued && oldest_diff == 3 && claim_diff_reg[0] == 2);
      c_wrapped : cover (read_queued && wdisp_reg < rseq_reg[0] && !true_head_before);
    end
  end

endmodule
