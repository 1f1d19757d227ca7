`include "mnf_defs.vh"

// Stripe parity contexts
//
// Eight contexts in the buffer's XOR region each hold the 528 information
// words of one open stripe page. An ACC job XORs a page's four codewords into
// the named context (or copies them in when it is empty), reading the page on
// the source port and the context on the read port in the same cycle, so every
// mode runs at one word per cycle. A COPY job writes the context out to the
// parity page's units (zeros for a context that no member ever reached), and
// the context is released once the channel has freed those units. Each
// context also counts the members q has fetched for it and that are not yet
// accumulated or cancelled (by the stager, or by sched when a channel reset
// drops a member still queued there). REGEN_PARITY fills a context
// from rr's port, and the context then opens as if its members had been
// accumulated.
module mnf_xor (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  xj_valid,
    output wire                                  xj_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved bits of the job
    input  wire [                 `MNF_XJ_W-1:0] xj_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                  xjd_valid,
    input  wire                                  xjd_ready,
    output wire [                 `MNF_JD_W-1:0] xjd_data,
    output wire                                  xor_rd_req_valid,
    input  wire                                  xor_rd_req_ready,
    output wire [              `MNF_BADDR_W-1:0] xor_rd_req_addr,
    input  wire                                  xor_rd_rsp_valid,
    input  wire [               `MNF_WORD_W-1:0] xor_rd_rsp_data,
    output wire                                  xor_src_req_valid,
    input  wire                                  xor_src_req_ready,
    output wire [              `MNF_BADDR_W-1:0] xor_src_req_addr,
    input  wire                                  xor_src_rsp_valid,
    input  wire [               `MNF_WORD_W-1:0] xor_src_rsp_data,
    output wire                                  xor_wr_req_valid,
    input  wire                                  xor_wr_req_ready,
    output wire [              `MNF_BADDR_W-1:0] xor_wr_req_addr,
    output wire [               `MNF_WORD_W-1:0] xor_wr_req_wdata,
    input  wire                                  xmb_valid,
    input  wire [                           2:0] xmb_ctx,
    input  wire [`MNF_NCH*`MNF_UNITS_CH-1:0] unit_freed,
    output wire [                           7:0] xor_ctx_free,
    output wire [                           7:0] xor_ctx_pending,
    output wire [                           7:0] xor_ctx_release,
    // A context taken by REGEN_PARITY in rr, then filled or given back
    input  wire                                  xrg_take_valid,
    input  wire [                           2:0] xrg_take_ctx,
    input  wire                                  xrg_end_valid,
    input  wire                                  xrg_end_fill,
    input  wire [                           2:0] xrg_end_ctx,
    // From q, a context whose parity page ended before its COPY
    input  wire                                  xdrop_valid,
    input  wire [                           2:0] xdrop_ctx,
    // From sched, a member dropped from its queue by a channel reset
    input  wire                                  xcn_valid,
    input  wire [                           2:0] xcn_ctx
);

  localparam ADDR_W = `MNF_BADDR_W;
  localparam WORD_W = `MNF_WORD_W;
  localparam TAG_W = `MNF_TAG_W;
  localparam CONTEXTS = 8;
  localparam NCH = `MNF_NCH;
  localparam UNITS = `MNF_UNITS_CH;
  localparam INDEX_W = 8;
  localparam [INDEX_W-1:0] LAST_INDEX = `MNF_CW_INFO_WORDS - 1;
  // Fetched members of one context are bounded by the 512 tags
  localparam COUNT_W = 10;

  localparam [1:0] OP_FILL = 2'd0;
  localparam [1:0] OP_ACC = 2'd1;
  localparam [1:0] OP_COPY = 2'd2;
  localparam [1:0] OP_ZERO = 2'd3;

  // Read attributes
  localparam ATTR_TAG_LSB = 0;
  localparam ATTR_LAST = TAG_W;
  localparam ATTR_XOR = TAG_W + 1;
  localparam ATTR_ZERO = TAG_W + 2;
  localparam ATTR_ADDR_LSB = TAG_W + 3;
  localparam ATTR_W = ATTR_ADDR_LSB + ADDR_W;
  localparam ATTR_DEPTH = 8;
  localparam ATTR_CNT_W = 4;

  // Write queue
  localparam WQ_DATA_LSB = 0;
  localparam WQ_ADDR_LSB = WORD_W;
  localparam WQ_LAST = WORD_W + ADDR_W;
  localparam WQ_XOR = WQ_LAST + 1;
  localparam WQ_TAG_LSB = WQ_XOR + 1;
  localparam WQ_W = WQ_TAG_LSB + TAG_W;
  // Twelve entries cover the credit round trip and keep each queue under the
  // 4,096-bit limit for flop arrays
  localparam WQ_DEPTH = 12;
  localparam WQ_CNT_W = 4;
  localparam [WQ_CNT_W-1:0] WQ_CREDITS = WQ_DEPTH;

  // Jobs between accept and xjd handshake
  localparam JOBS = 4;
  localparam JOB_CNT_W = 3;
  localparam [JOB_CNT_W-1:0] JOBS_MAX = JOBS;

  reg [CONTEXTS-1:0] open_reg;
  reg [JOB_CNT_W-1:0] jobs_reg;
  reg [JOB_CNT_W-1:0] active_reg;

  reg issue_busy_reg;
  reg [1:0] issue_op_reg;
  reg [TAG_W-1:0] issue_tag_reg;
  reg [4*ADDR_W-1:0] issue_base_reg;
  reg [1:0] issue_cw_reg;
  reg [INDEX_W-1:0] issue_index_reg;
  reg [ADDR_W-1:0] issue_ctx_addr_reg;
  reg [ADDR_W-1:0] issue_cw_addr_reg;
  reg [WQ_CNT_W-1:0] credit_reg;

  reg rd_valid_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg src_valid_reg;
  reg [ADDR_W-1:0] src_addr_reg;

  reg cap_valid_reg;
  reg [WORD_W-1:0] cap_data_reg;
  reg [ATTR_W-1:0] cap_attr_reg;

  reg wr_valid_reg;
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [WORD_W-1:0] wr_data_reg;
  reg wr_last_reg;
  reg [TAG_W-1:0] wr_tag_reg;

  // Job decode
  wire [1:0] job_mode = xj_data[`MNF_XJ_MODE];
  wire [2:0] job_ctx = xj_data[`MNF_XJ_CTX];
  wire job_open = open_reg[job_ctx];
  wire job_acc = (job_mode == `MNF_XMODE_ACC);
  wire job_copy = (job_mode == `MNF_XMODE_COPY);
  wire job_drop = (job_mode == `MNF_XMODE_DROP);
  wire job_cancel = (job_mode == `MNF_XMODE_CANCEL);
  wire job_stream = job_acc || job_copy;
  wire [       ADDR_W-1:0] job_ctx_base = `MNF_REG_XOR_BASE + {2'b00, job_ctx, 9'd0} + {7'd0, job_ctx, 4'd0};

  // A stream job may start behind the previous one's writes. Any other job
  // waits until every earlier job is done, so xjd stays in order.
  wire job_room = (jobs_reg != JOBS_MAX);
  wire stream_ok = job_room && !issue_busy_reg;
  wire direct_ok = job_room && (active_reg == {JOB_CNT_W{1'b0}});

  assign xj_ready = rst_n && (job_stream ? stream_ok : direct_ok);

  wire xj_take = xj_valid && xj_ready;
  wire stream_take = xj_take && job_stream;
  wire direct_take = xj_take && !job_stream;

  // Member counts
  reg [COUNT_W-1:0] count_reg[0:CONTEXTS-1];
  reg [CONTEXTS-1:0] pending;
  wire member_done = xj_take && (job_acc || job_cancel);

  always @(posedge clk) begin : member_count
    integer x;
    for (x = 0; x < CONTEXTS; x = x + 1) begin
      if (!rst_n) begin
        count_reg[x] <= {COUNT_W{1'b0}};
      end else begin
        count_reg[x] <= count_reg[x] + {{(COUNT_W - 1) {1'b0}}, xmb_valid && (xmb_ctx == x[2:0])} -
                        {{(COUNT_W - 1) {1'b0}}, member_done && (job_ctx == x[2:0])} -
                        {{(COUNT_W - 1) {1'b0}}, xcn_valid && (xcn_ctx == x[2:0])};
      end
    end
  end

  always @(*) begin : pending_view
    integer x;
    for (x = 0; x < CONTEXTS; x = x + 1) begin
      pending[x] = (count_reg[x] != {COUNT_W{1'b0}});
    end
  end

  assign xor_ctx_pending = pending;

  // Release after the parity page's units come free. The COPY's codeword
  // addresses are matched against the unit bases a cycle after the accept,
  // which is long before the channel can free any of them.
  reg arm_valid_reg;
  reg [2:0] arm_ctx_reg;
  reg [4*ADDR_W-1:0] arm_addr_reg;
  reg [CONTEXTS-1:0] wait_reg;
  reg [2:0] wait_chan_reg[0:CONTEXTS-1];
  reg [UNITS-1:0] wait_units_reg[0:CONTEXTS-1];
  reg [NCH*UNITS-1:0] arm_hit;
  reg [2:0] arm_chan;
  reg [UNITS-1:0] arm_units;
  reg [CONTEXTS-1:0] release_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      arm_valid_reg <= 1'b0;
    end else begin
      arm_valid_reg <= xj_take && job_copy;
    end
  end

  always @(posedge clk) begin
    if (xj_take && job_copy) begin
      arm_ctx_reg  <= job_ctx;
      arm_addr_reg <= {xj_data[`MNF_XJ_CW3], xj_data[`MNF_XJ_CW2], xj_data[`MNF_XJ_CW1], xj_data[`MNF_XJ_CW0]};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Unit bases are constants far below 2^14
  function [ADDR_W-1:0] unit_base;
    input integer chan;
    input integer unit;
    reg [31:0] base;
    begin
      base = chan * `MNF_REG_CHAN_SIZE + unit * `MNF_CW_WORDS;
      unit_base = base[ADDR_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : arm_match
    integer c;
    integer u;
    integer k;
    arm_chan  = 3'd0;
    arm_units = {UNITS{1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      for (u = 0; u < UNITS; u = u + 1) begin
        arm_hit[c*UNITS+u] = 1'b0;
        for (k = 0; k < 4; k = k + 1) begin
          if (arm_addr_reg[k*ADDR_W+:ADDR_W] == unit_base(c, u)) begin
            arm_hit[c*UNITS+u] = 1'b1;
          end
        end
      end
      if (|arm_hit[c*UNITS+:UNITS]) arm_chan = c[2:0];
      arm_units = arm_units | arm_hit[c*UNITS+:UNITS];
    end
  end

  // Dropped contexts
  //
  // A drop waits for the context's last member and for every running job,
  // so that no late ACC write lands in a context that rr has meanwhile taken
  // for a regeneration. A context whose COPY has been accepted ignores the
  // drop and waits for its units as usual.
  reg  [CONTEXTS-1:0] drop_reg;
  wire [CONTEXTS-1:0] drop_take = xdrop_valid ?
      (({{(CONTEXTS - 1) {1'b0}}, 1'b1} << xdrop_ctx) & ~wait_reg) : {CONTEXTS{1'b0}};
  wire                jobs_idle = (active_reg == {JOB_CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg <= {CONTEXTS{1'b0}};
    end else begin
      drop_reg <= (drop_reg | drop_take) & ~release_now;
    end
  end

  always @(*) begin : release_view
    integer x;
    for (x = 0; x < CONTEXTS; x = x + 1) begin
      release_now[x] = (wait_reg[x] && (wait_units_reg[x] == {UNITS{1'b0}})) ||
          (drop_reg[x] && !pending[x] && jobs_idle);
    end
  end

  assign xor_ctx_release = release_now;

  always @(posedge clk) begin : release_wait
    integer x;
    for (x = 0; x < CONTEXTS; x = x + 1) begin
      if (!rst_n) begin
        wait_reg[x] <= 1'b0;
        wait_chan_reg[x] <= 3'd0;
        wait_units_reg[x] <= {UNITS{1'b0}};
      end else if (arm_valid_reg && (arm_ctx_reg == x[2:0])) begin
        wait_reg[x] <= 1'b1;
        wait_chan_reg[x] <= arm_chan;
        wait_units_reg[x] <= arm_units;
      end else begin
        if (release_now[x]) wait_reg[x] <= 1'b0;
        wait_units_reg[x] <= wait_units_reg[x] & ~unit_freed[wait_chan_reg[x]*UNITS+:UNITS];
      end
    end
  end

  // Context state
  wire [CONTEXTS-1:0] job_ctx_mask = {{(CONTEXTS - 1) {1'b0}}, 1'b1} << job_ctx;
  wire [CONTEXTS-1:0] acc_mask = (xj_take && job_acc) ? job_ctx_mask : {CONTEXTS{1'b0}};
  wire [CONTEXTS-1:0] drop_mask = (xj_take && job_drop) ? job_ctx_mask : {CONTEXTS{1'b0}};

  // Regeneration in rr
  reg  [CONTEXTS-1:0] regen_reg;
  wire [CONTEXTS-1:0] regen_take = xrg_take_valid ? ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << xrg_take_ctx) :
                                                    {CONTEXTS{1'b0}};
  wire [CONTEXTS-1:0] regen_end = xrg_end_valid ? ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << xrg_end_ctx) :
                                                  {CONTEXTS{1'b0}};
  wire [CONTEXTS-1:0] regen_fill = xrg_end_fill ? regen_end : {CONTEXTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg  <= {CONTEXTS{1'b0}};
      regen_reg <= {CONTEXTS{1'b0}};
    end else begin
      open_reg  <= (open_reg & ~drop_mask & ~release_now) | acc_mask | regen_fill;
      regen_reg <= (regen_reg | regen_take) & ~regen_end;
    end
  end

  // A context with fetched members is not free even before its first ACC
  assign xor_ctx_free = ~(open_reg | pending | regen_reg);

  // Read issue, one word per cycle
  wire attr_ready;
  wire issue_src = (issue_op_reg == OP_ACC);
  wire rd_free = !rd_valid_reg || xor_rd_req_ready;
  wire src_free = !src_valid_reg || xor_src_req_ready;
  wire issue_ok = issue_busy_reg && attr_ready && (credit_reg != {WQ_CNT_W{1'b0}});
  wire issue_load = issue_ok && rd_free && (!issue_src || src_free);
  wire issue_last_word = (issue_index_reg == LAST_INDEX);
  wire issue_job_end = issue_last_word && (issue_cw_reg == 2'd3);
  wire read_context = (issue_op_reg != OP_FILL);
  wire [ADDR_W-1:0] read_addr = read_context ? issue_ctx_addr_reg : issue_cw_addr_reg;
  wire issue_copy = (issue_op_reg == OP_COPY) || (issue_op_reg == OP_ZERO);
  wire issue_zero = (issue_op_reg == OP_ZERO);
  wire [ADDR_W-1:0] write_addr = issue_copy ? issue_cw_addr_reg : issue_ctx_addr_reg;
  wire [ATTR_W-1:0] read_attr = {write_addr, issue_zero, issue_src, issue_job_end, issue_tag_reg};
  wire [1:0] next_cw = issue_cw_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_busy_reg     <= 1'b0;
      issue_op_reg       <= OP_FILL;
      issue_tag_reg      <= {TAG_W{1'b0}};
      issue_base_reg     <= {(4 * ADDR_W) {1'b0}};
      issue_cw_reg       <= 2'd0;
      issue_index_reg    <= {INDEX_W{1'b0}};
      issue_ctx_addr_reg <= {ADDR_W{1'b0}};
      issue_cw_addr_reg  <= {ADDR_W{1'b0}};
    end else if (stream_take) begin
      issue_busy_reg <= 1'b1;
      issue_op_reg <= job_copy ? (job_open ? OP_COPY : OP_ZERO) : job_open ? OP_ACC : OP_FILL;
      issue_tag_reg <= xj_data[`MNF_XJ_TAG];
      issue_base_reg <= {
        xj_data[`MNF_XJ_CW3], xj_data[`MNF_XJ_CW2], xj_data[`MNF_XJ_CW1], xj_data[`MNF_XJ_CW0]
      };
      issue_cw_reg <= 2'd0;
      issue_index_reg <= {INDEX_W{1'b0}};
      issue_ctx_addr_reg <= job_ctx_base;
      issue_cw_addr_reg <= xj_data[`MNF_XJ_CW0];
    end else if (issue_load) begin
      issue_ctx_addr_reg <= issue_ctx_addr_reg + 1'b1;
      if (issue_last_word) begin
        issue_index_reg   <= {INDEX_W{1'b0}};
        issue_cw_reg      <= next_cw;
        issue_cw_addr_reg <= issue_base_reg[next_cw*ADDR_W+:ADDR_W];
        if (issue_cw_reg == 2'd3) issue_busy_reg <= 1'b0;
      end else begin
        issue_index_reg   <= issue_index_reg + 1'b1;
        issue_cw_addr_reg <= issue_cw_addr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg  <= 1'b0;
      rd_addr_reg   <= {ADDR_W{1'b0}};
      src_valid_reg <= 1'b0;
      src_addr_reg  <= {ADDR_W{1'b0}};
    end else begin
      if (issue_load) begin
        rd_valid_reg <= 1'b1;
        rd_addr_reg  <= read_addr;
      end else if (xor_rd_req_ready) begin
        rd_valid_reg <= 1'b0;
      end
      if (issue_load && issue_src) begin
        src_valid_reg <= 1'b1;
        src_addr_reg  <= issue_cw_addr_reg;
      end else if (xor_src_req_ready) begin
        src_valid_reg <= 1'b0;
      end
    end
  end

  assign xor_rd_req_valid  = rst_n && rd_valid_reg;
  assign xor_rd_req_addr   = rd_addr_reg;
  assign xor_src_req_valid = rst_n && src_valid_reg;
  assign xor_src_req_addr  = src_addr_reg;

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
      .s_valid(issue_load),
      .s_ready(attr_ready),
      .s_data (read_attr),
      .m_valid(attr_valid),
      .m_ready(xor_rd_rsp_valid),
      .m_data (attr_data),
      .count  (attr_count)
  );

  // Response capture
  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= xor_rd_rsp_valid;
    end
  end

  // An empty context still holds the words of its last stripe, so a COPY of
  // it writes zeros, the parity of no page at all.
  always @(posedge clk) begin
    if (xor_rd_rsp_valid) begin
      cap_data_reg <= attr_data[ATTR_ZERO] ? {WORD_W{1'b0}} : xor_rd_rsp_data;
      cap_attr_reg <= attr_data;
    end
  end

  wire wq_push = cap_valid_reg;
  wire [WQ_W-1:0] wq_in = {
    cap_attr_reg[ATTR_TAG_LSB+:TAG_W],
    cap_attr_reg[ATTR_XOR],
    cap_attr_reg[ATTR_LAST],
    cap_attr_reg[ATTR_ADDR_LSB+:ADDR_W],
    cap_data_reg
  };

  // Page words from the source port wait here for their context words
  wire                srcq_valid;
  wire [  WORD_W-1:0] srcq_data;
  wire                srcq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire                srcq_ready;
  wire [WQ_CNT_W-1:0] srcq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WQ_DEPTH),
      .CNT_W(WQ_CNT_W)
  ) u_src_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(xor_src_rsp_valid),
      .s_ready(srcq_ready),
      .s_data (xor_src_rsp_data),
      .m_valid(srcq_valid),
      .m_ready(srcq_pop),
      .m_data (srcq_data),
      .count  (srcq_count)
  );

  // Write queue and combine
  wire                wq_valid;
  wire [    WQ_W-1:0] wq_out;
  wire                wq_xor = wq_out[WQ_XOR];
  wire                wr_free = !wr_valid_reg || xor_wr_req_ready;
  wire                wq_pop = wr_free && wq_valid && (!wq_xor || srcq_valid);
  wire [  WORD_W-1:0] combined = wq_out[WQ_DATA_LSB+:WORD_W] ^ (wq_xor ? srcq_data : {WORD_W{1'b0}});
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker only
  wire                wq_ready;
  wire [WQ_CNT_W-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign srcq_pop = wq_pop && wq_xor;

  mnf_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH),
      .CNT_W(WQ_CNT_W)
  ) u_write_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wq_push),
      .s_ready(wq_ready),
      .s_data (wq_in),
      .m_valid(wq_valid),
      .m_ready(wq_pop),
      .m_data (wq_out),
      .count  (wq_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= WQ_CREDITS;
    end else begin
      case ({
        issue_load, wq_pop
      })
        2'b10:   credit_reg <= credit_reg - 1'b1;
        2'b01:   credit_reg <= credit_reg + 1'b1;
        default: credit_reg <= credit_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      wr_addr_reg  <= {ADDR_W{1'b0}};
      wr_data_reg  <= {WORD_W{1'b0}};
      wr_last_reg  <= 1'b0;
      wr_tag_reg   <= {TAG_W{1'b0}};
    end else if (wq_pop) begin
      wr_valid_reg <= 1'b1;
      wr_addr_reg  <= wq_out[WQ_ADDR_LSB+:ADDR_W];
      wr_data_reg  <= combined;
      wr_last_reg  <= wq_out[WQ_LAST];
      wr_tag_reg   <= wq_out[WQ_TAG_LSB+:TAG_W];
    end else if (xor_wr_req_ready) begin
      wr_valid_reg <= 1'b0;
    end
  end

  assign xor_wr_req_valid = rst_n && wr_valid_reg;
  assign xor_wr_req_addr  = wr_addr_reg;
  assign xor_wr_req_wdata = wr_data_reg;

  // Job done, DROP and CANCEL at once
  //
  // A CANCEL answers with ERR set, so the answer of a member tells whether
  // its page went into the context.
  wire job_end_grant = wr_valid_reg && xor_wr_req_ready && wr_last_reg;
  wire xjd_push = job_end_grant || direct_take;
  wire [`MNF_JD_W-1:0] xjd_in = {
    {(`MNF_JD_W - TAG_W - 1) {1'b0}},
    !job_end_grant && job_cancel,
    job_end_grant ? wr_tag_reg : xj_data[`MNF_XJ_TAG]
  };
  wire xjd_pop = xjd_valid && xjd_ready;
  wire xjd_fifo_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Ready is observed by the bound checker only, and the count is not needed
  wire xjd_fifo_ready;
  wire [JOB_CNT_W-1:0] xjd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(`MNF_JD_W),
      .DEPTH(JOBS),
      .CNT_W(JOB_CNT_W)
  ) u_done_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(xjd_push),
      .s_ready(xjd_fifo_ready),
      .s_data (xjd_in),
      .m_valid(xjd_fifo_valid),
      .m_ready(xjd_pop),
      .m_data (xjd_data),
      .count  (xjd_count)
  );

  assign xjd_valid = rst_n && xjd_fifo_valid;

  // Job counts
  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_reg   <= {JOB_CNT_W{1'b0}};
      active_reg <= {JOB_CNT_W{1'b0}};
    end else begin
      case ({
        xj_take, xjd_pop
      })
        2'b10:   jobs_reg <= jobs_reg + 1'b1;
        2'b01:   jobs_reg <= jobs_reg - 1'b1;
        default: jobs_reg <= jobs_reg;
      endcase
      case ({
        stream_take, job_end_grant
      })
        2'b10:   active_reg <= active_reg + 1'b1;
        2'b01:   active_reg <= active_reg - 1'b1;
        default: active_reg <= active_reg;
      endcase
    end
  end

endmodule
