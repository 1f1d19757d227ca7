// Top-level invariants of mnf_top, on its ports and the documented streams
`include "mnf_defs.vh"

module mnf_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         irq,
    input logic         s_apb_pready,
    input logic [ 63:0] phy_ce_n,
    input logic [ 31:0] phy_cle,
    input logic [ 31:0] phy_ale,
    input logic [ 31:0] phy_we_n,
    input logic [ 31:0] phy_re_n,
    input logic [  7:0] phy_dq_oe,
    input logic [  7:0] phy_dqs_oe,
    input logic [  4:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  4:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic [  4:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rready,
    input logic         tok_valid,
    input logic         tok_ready,
    input logic [127:0] tok_data,
    input logic         dj0_valid,
    input logic         dj0_ready,
    input logic [ 23:0] dj0_data,
    input logic         dj1_valid,
    input logic         dj1_ready,
    input logic [ 23:0] dj1_data,
    input logic         dr0_valid,
    input logic         dr0_ready,
    input logic [ 47:0] dr0_data,
    input logic         dr1_valid,
    input logic         dr1_ready,
    input logic [ 47:0] dr1_data,
    input logic         bf0_rd_req_valid,
    input logic         bf0_rd_req_ready,
    input logic [ 13:0] bf0_rd_req_addr,
    input logic         bf0_rd_rsp_valid,
    input logic [255:0] bf0_rd_rsp_data,
    input logic         bf0_wr_req_valid,
    input logic         bf0_wr_req_ready,
    input logic [ 13:0] bf0_wr_req_addr,
    input logic [255:0] bf0_wr_req_wdata,
    input logic         bf1_rd_req_valid,
    input logic         bf1_rd_req_ready,
    input logic [ 13:0] bf1_rd_req_addr,
    input logic         bf1_rd_rsp_valid,
    input logic [255:0] bf1_rd_rsp_data,
    input logic         bf1_wr_req_valid,
    input logic         bf1_wr_req_ready,
    input logic [ 13:0] bf1_wr_req_addr,
    input logic [255:0] bf1_wr_req_wdata,
    input logic         cwd_valid,
    input logic         cwd_ready,
    input logic [255:0] cwd_data
);

  localparam int DR_PASS = 4;
  localparam int DR_SYNZ = 5;

  // Registered history for the one-expression forms
  logic         in_reset_q;
  logic         aw_wait_q;
  logic [ 76:0] aw_payload_q;
  logic         w_wait_q;
  logic [288:0] w_payload_q;
  logic         ar_wait_q;
  logic [ 76:0] ar_payload_q;
  logic         tok_wait_q;
  logic [127:0] tok_payload_q;

  initial in_reset_q = 1'b0;

  always @(posedge clk) begin
    in_reset_q <= !rst_n;
    aw_wait_q <= rst_n && m_axi_awvalid && !m_axi_awready;
    aw_payload_q <= {m_axi_awid, m_axi_awaddr, m_axi_awlen};
    w_wait_q <= rst_n && m_axi_wvalid && !m_axi_wready;
    w_payload_q <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
    ar_wait_q <= rst_n && m_axi_arvalid && !m_axi_arready;
    ar_payload_q <= {m_axi_arid, m_axi_araddr, m_axi_arlen};
    tok_wait_q <= rst_n && tok_valid && !tok_ready;
    tok_payload_q <= tok_data;
  end

  // One die on each channel bus
  for (genvar c = 0; c < 8; c++) begin : g_channel
    a_one_ce :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(~phy_ce_n[c*8+:8]))
    else $error("channel %0d has more than one CE_n low: %b", c, phy_ce_n[c*8+:8]);

    f_one_ce :
    assert property (@(posedge clk) !rst_n || $onehot0(~phy_ce_n[c*8+:8]));
  end

  // Quiet ports in reset, from the second reset cycle on
  wire pins_idle = &phy_ce_n && &phy_we_n && &phy_re_n && !(|phy_cle) && !(|phy_ale) &&
      !(|phy_dq_oe) && !(|phy_dqs_oe);
  wire axi_idle = !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> pins_idle && axi_idle && !s_apb_pready && !irq)
  else $error("a port is active in reset");

  f_reset_quiet :
  assert property (@(posedge clk) rst_n || !in_reset_q || (pins_idle && axi_idle && !s_apb_pready && !irq));

  // Handshake stability
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen}));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable({m_axi_arid, m_axi_araddr, m_axi_arlen}));
  a_tok_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid && !tok_ready |=> tok_valid && $stable(tok_data));

  f_aw_stable :
  assert property (@(posedge clk) !rst_n || !aw_wait_q ||
      (m_axi_awvalid && {m_axi_awid, m_axi_awaddr, m_axi_awlen} == aw_payload_q));
  f_w_stable :
  assert property (@(posedge clk) !rst_n || !w_wait_q ||
      (m_axi_wvalid && {m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_payload_q));
  f_ar_stable :
  assert property (@(posedge clk) !rst_n || !ar_wait_q ||
      (m_axi_arvalid && {m_axi_arid, m_axi_araddr, m_axi_arlen} == ar_payload_q));
  f_tok_stable :
  assert property (@(posedge clk) !rst_n || !tok_wait_q || (tok_valid && tok_data == tok_payload_q));

  // No decoder passes with a nonzero syndrome
  a_dr0_synz :
  assert property (@(posedge clk) disable iff (!rst_n) dr0_valid && dr0_data[DR_PASS] |-> dr0_data[DR_SYNZ])
  else $error("BF decoder 0 reports PASS without SYNZ");
  a_dr1_synz :
  assert property (@(posedge clk) disable iff (!rst_n) dr1_valid && dr1_data[DR_PASS] |-> dr1_data[DR_SYNZ])
  else $error("BF decoder 1 reports PASS without SYNZ");

  f_dr0_synz :
  assert property (@(posedge clk) !rst_n || !(dr0_valid && dr0_data[DR_PASS] && !dr0_data[DR_SYNZ]));
  f_dr1_synz :
  assert property (@(posedge clk) !rst_n || !(dr1_valid && dr1_data[DR_PASS] && !dr1_data[DR_SYNZ]));

  // Syndrome of every passing result, without the decoder's own flag. Only
  // the information words are written back, so we check through the flip
  // count: the codeword with the written information is its encoding, and a
  // decoder that ended on a zero syndrome flipped at least as many bits as
  // that encoding differs from the received word in.
  import "DPI-C" function void mnf_dv_chk_word(
    input int decoder,
    input int word,
    input int written,
    input bit [255:0] data
  );
  import "DPI-C" function int mnf_dv_chk_distance(input int decoder);

  localparam int CW_WORDS = 144;
  localparam int INFO_WORDS = 132;
  localparam int FLIPS_SATURATED = 4095;

  typedef struct {
    logic [13:0]  addr;
    logic [255:0] data;
  } buf_word_t;

  wire [1:0]   dj_fire = {dj1_valid && dj1_ready, dj0_valid && dj0_ready};
  wire [1:0]   dr_fire = {dr1_valid && dr1_ready, dr0_valid && dr0_ready};
  wire [1:0]   rd_fire = {bf1_rd_req_valid && bf1_rd_req_ready, bf0_rd_req_valid && bf0_rd_req_ready};
  wire [1:0]   rsp_valid = {bf1_rd_rsp_valid, bf0_rd_rsp_valid};
  wire [1:0]   wr_fire = {bf1_wr_req_valid && bf1_wr_req_ready, bf0_wr_req_valid && bf0_wr_req_ready};
  wire [13:0]  job_addr[2];
  wire [47:0]  result[2];
  wire [13:0]  rd_addr[2];
  wire [255:0] rsp_data[2];
  wire [13:0]  wr_addr[2];
  wire [255:0] wr_data[2];

  assign job_addr[0] = dj0_data[`MNF_DJ_ADDR];
  assign job_addr[1] = dj1_data[`MNF_DJ_ADDR];
  assign result[0] = dr0_data;
  assign result[1] = dr1_data;
  assign rd_addr[0] = bf0_rd_req_addr;
  assign rd_addr[1] = bf1_rd_req_addr;
  assign rsp_data[0] = bf0_rd_rsp_data;
  assign rsp_data[1] = bf1_rd_rsp_data;
  assign wr_addr[0] = bf0_wr_req_addr;
  assign wr_addr[1] = bf1_wr_req_addr;
  assign wr_data[0] = bf0_wr_req_wdata;
  assign wr_data[1] = bf1_wr_req_wdata;

  logic [13:0] job_queue[2][$];
  logic [13:0] read_pending[2][$];
  buf_word_t   loaded[2][$];
  buf_word_t   written[2][$];
  logic [1:0]  syndrome_bad_q;
  logic [1:0]  stream_bad_q;
  int          syndrome_checks;
  int          syndrome_skipped;
  int          last_distance[2];
  int          last_flips[2];

  initial begin
    syndrome_checks = 0;
    syndrome_skipped = 0;
  end

  // One result: the received word from the load reads, the written-back
  // information in write order
  task automatic check_result(int decoder);
    logic [13:0] base;
    logic [CW_WORDS-1:0] seen;
    bit pass_or_synz;
    int flips;
    int distance;
    if (job_queue[decoder].size() == 0 || loaded[decoder].size() < CW_WORDS ||
        written[decoder].size() < INFO_WORDS) begin
      stream_bad_q[decoder] <= 1'b1;
      $display("[%0t] mnf_top_chk: decoder %0d result with %0d jobs, %0d loaded and %0d written words queued",
               $time, decoder, job_queue[decoder].size(), loaded[decoder].size(), written[decoder].size());
      job_queue[decoder].delete();
      loaded[decoder].delete();
      written[decoder].delete();
      return;
    end
    base = job_queue[decoder].pop_front();
    seen = '0;
    for (int i = 0; i < CW_WORDS; i++) begin
      buf_word_t word;
      int offset;
      word = loaded[decoder].pop_front();
      offset = int'(word.addr) - int'(base);
      if (offset >= 0 && offset < CW_WORDS) begin
        seen[offset] = 1'b1;
        mnf_dv_chk_word(decoder, offset, 0, word.data);
      end
    end
    for (int i = 0; i < INFO_WORDS; i++) begin
      buf_word_t word;
      word = written[decoder].pop_front();
      if (word.addr != base + 14'(i)) begin
        stream_bad_q[decoder] <= 1'b1;
        $display("[%0t] mnf_top_chk: decoder %0d wrote word %0d of job %0d to %0d", $time, decoder, i, base,
                 word.addr);
      end
      mnf_dv_chk_word(decoder, i, 1, word.data);
    end
    if (!(&seen)) begin
      stream_bad_q[decoder] <= 1'b1;
      $display("[%0t] mnf_top_chk: decoder %0d did not load every word of job %0d", $time, decoder, base);
    end

    pass_or_synz = result[decoder][`MNF_DR_PASS] || result[decoder][`MNF_DR_SYNZ];
    flips = int'(result[decoder][`MNF_DR_FLIPS]);
    if (!pass_or_synz) return;
    if (flips == FLIPS_SATURATED) begin
      syndrome_skipped++;
      return;
    end
    distance = mnf_dv_chk_distance(decoder);
    syndrome_checks++;
    last_distance[decoder] = distance;
    last_flips[decoder] = flips;
    if (distance > flips) syndrome_bad_q[decoder] <= 1'b1;
  endtask

  always @(posedge clk) begin
    syndrome_bad_q <= '0;
    stream_bad_q <= '0;
    if (!rst_n) begin
      for (int d = 0; d < 2; d++) begin
        job_queue[d].delete();
        read_pending[d].delete();
        loaded[d].delete();
        written[d].delete();
      end
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (rsp_valid[d]) begin
          buf_word_t word;
          word.addr = read_pending[d].size() != 0 ? read_pending[d].pop_front() : 14'h3fff;
          word.data = rsp_data[d];
          loaded[d].push_back(word);
        end
        if (rd_fire[d]) read_pending[d].push_back(rd_addr[d]);
        if (wr_fire[d]) begin
          buf_word_t word;
          word.addr = wr_addr[d];
          word.data = wr_data[d];
          written[d].push_back(word);
        end
        if (dj_fire[d]) job_queue[d].push_back(job_addr[d]);
        if (dr_fire[d]) check_result(d);
      end
    end
  end

  for (genvar d = 0; d < 2; d++) begin : g_decoder
    a_dr_syndrome :
    assert property (@(posedge clk) disable iff (!rst_n) !syndrome_bad_q[d])
    else
      $error(
          "BF decoder %0d reports PASS or SYNZ, but its written-back information is %0d bits from the received word, with %0d flips",
          d,
          last_distance[d],
          last_flips[d]
      );
    a_dr_streams :
    assert property (@(posedge clk) disable iff (!rst_n) !stream_bad_q[d])
    else $error("BF decoder %0d buffer traffic does not match its jobs", d);
  end

  // Completion commit. Write IDs 0 and 1 carry the completion bursts, one
  // entry per beat. A command is complete when its burst and every older
  // completion burst have an OKAY response. An error response voids the
  // failed burst and every completion burst issued after it up to the stop,
  // because those entries are written again once STOPPED is cleared.
  localparam int CQ_STOP_CYCLES = 2;

  logic         tok_fire;
  logic         cqe_fire;
  logic [8:0]   tok_tag;
  logic         aw_fire;
  logic         w_fire;
  logic         b_fire;
  logic         entry_without_token_q;
  logic         token_overrun_q;
  logic         cq_early_restart_q;
  logic [8:0]   bad_tag_q;
  int           tag_open[512];
  int           tags_live;
  int           cq_committed;
  int           cq_voided;

  bit           aw_is_cpl[$];
  int           aw_cpl_seq[$];
  logic [255:0] w_beats[$];
  logic [255:0] w_bursts[$][$];
  int           cq_seq[$];
  logic [255:0] cq_entries[$][$];
  bit           cq_answered[$];
  int           cq_b_order[2][$];
  bit           cq_void[int];
  int           cq_seq_next;
  int           cq_stop_left;

  assign tok_fire = tok_valid && tok_ready;
  assign cqe_fire = cwd_valid && cwd_ready;
  assign tok_tag = tok_data[8:0];
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // Invalid descriptors and programs that name a closing XOR context never
  // become tokens, so their entries close nothing. A REGEN_PARITY that rr
  // refuses with INV_CTX was a token, and its tag then has one open.
  // Returns 1 for an entry that closes no open token
  function automatic bit commit_entry(logic [255:0] entry, output logic [8:0] tag);
    logic [7:0] status;
    status = entry[23:16];
    tag = entry[120:112];
    if (status == 8'h07) return 1'b0;
    if (status == 8'h08 && tag_open[tag] == 0) return 1'b0;
    cq_committed++;
    if (tag_open[tag] == 0) return 1'b1;
    tag_open[tag]--;
    tags_live--;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    entry_without_token_q <= 1'b0;
    token_overrun_q <= 1'b0;
    cq_early_restart_q <= 1'b0;
    if (!rst_n) begin
      foreach (tag_open[t]) tag_open[t] = 0;
      tags_live = 0;
      aw_is_cpl.delete();
      aw_cpl_seq.delete();
      w_beats.delete();
      w_bursts.delete();
      cq_seq.delete();
      cq_entries.delete();
      cq_answered.delete();
      cq_b_order[0].delete();
      cq_b_order[1].delete();
      cq_void.delete();
      cq_stop_left = 0;
    end else begin
      // Tokens
      if (tok_fire) begin
        if (tag_open[tok_tag] != 0) begin
          token_overrun_q <= 1'b1;
          bad_tag_q <= tok_tag;
        end
        tag_open[tok_tag]++;
        tags_live++;
      end

      // Address and data of every write, paired in address order
      if (aw_fire) begin
        aw_is_cpl.push_back(m_axi_awid < 5'd2);
        if (m_axi_awid < 5'd2) begin
          if (cq_stop_left != 0) cq_void[cq_seq_next] = 1'b1;
          else if (cq_void.num() != 0) cq_early_restart_q <= 1'b1;
          aw_cpl_seq.push_back(cq_seq_next);
          cq_b_order[m_axi_awid[0]].push_back(cq_seq_next);
          cq_seq_next++;
        end
      end
      if (w_fire) begin
        w_beats.push_back(m_axi_wdata);
        if (m_axi_wlast) begin
          w_bursts.push_back(w_beats);
          w_beats.delete();
        end
      end
      while (aw_is_cpl.size() != 0 && w_bursts.size() != 0) begin
        bit completion;
        completion = aw_is_cpl.pop_front();
        if (completion) begin
          cq_seq.push_back(aw_cpl_seq.pop_front());
          cq_entries.push_back(w_bursts[0]);
          cq_answered.push_back(1'b0);
        end
        void'(w_bursts.pop_front());
      end

      // Responses. An error voids every completion burst issued from the
      // failed one on, and those issued before STOPPED is set.
      if (cq_stop_left != 0) cq_stop_left--;
      if (b_fire && m_axi_bid < 5'd2 && cq_b_order[m_axi_bid[0]].size() != 0) begin
        int seq;
        seq = cq_b_order[m_axi_bid[0]].pop_front();
        foreach (cq_seq[i]) if (cq_seq[i] == seq) cq_answered[i] = 1'b1;
        if (m_axi_bresp != 2'b00) begin
          for (int later = seq; later < cq_seq_next; later++) cq_void[later] = 1'b1;
          cq_stop_left = CQ_STOP_CYCLES + 1;
        end
      end

      // Commit in issue order
      while (cq_seq.size() != 0 && cq_answered[0]) begin
        int seq;
        logic [255:0] entries[$];
        seq = cq_seq.pop_front();
        entries = cq_entries.pop_front();
        void'(cq_answered.pop_front());
        if (cq_void.exists(seq)) begin
          cq_void.delete(seq);
          cq_voided++;
        end else begin
          foreach (entries[i]) begin
            logic [8:0] tag;
            if (commit_entry(entries[i], tag)) begin
              entry_without_token_q <= 1'b1;
              bad_tag_q <= tag;
            end
          end
        end
      end
    end
  end

  a_entry_once :
  assert property (@(posedge clk) disable iff (!rst_n) !entry_without_token_q)
  else $error("completion entry for tag %0d committed without an open token", bad_tag_q);
  a_token_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !token_overrun_q)
  else $error("tag %0d issued again before its completion entry was committed", bad_tag_q);
  a_cq_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !cq_early_restart_q)
  else $error("completion burst started while a burst in flight at a completion write error is unanswered");

  f_entry_once :
  assert property (@(posedge clk) !rst_n || !entry_without_token_q);
  f_token_bound :
  assert property (@(posedge clk) !rst_n || !token_overrun_q);
  f_cq_restart :
  assert property (@(posedge clk) !rst_n || !cq_early_restart_q);

  // Called by the testbench when every posted command has completed
  function automatic int open_tokens();
    return tags_live;
  endfunction

  function automatic int syndromes_checked();
    return syndrome_checks;
  endfunction

  // Coverage of the stream events the tests must reach
  c_token : cover property (@(posedge clk) disable iff (!rst_n) tok_fire);
  c_entry : cover property (@(posedge clk) disable iff (!rst_n) cqe_fire);
  c_decode_fail : cover property (@(posedge clk) disable iff (!rst_n) dr0_valid && !dr0_data[DR_PASS]);
  c_aw_stall : cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);

endmodule

bind mnf_top mnf_top_chk u_mnf_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .irq          (irq),
    .s_apb_pready (s_apb_pready),
    .phy_ce_n     (phy_ce_n),
    .phy_cle      (phy_cle),
    .phy_ale      (phy_ale),
    .phy_we_n     (phy_we_n),
    .phy_re_n     (phy_re_n),
    .phy_dq_oe    (phy_dq_oe),
    .phy_dqs_oe   (phy_dqs_oe),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready (m_axi_rready),
    .tok_valid    (tok_valid),
    .tok_ready    (tok_ready),
    .tok_data     (tok_data),
    .dj0_valid       (dj0_valid),
    .dj0_ready       (dj0_ready),
    .dj0_data        (dj0_data),
    .dj1_valid       (dj1_valid),
    .dj1_ready       (dj1_ready),
    .dj1_data        (dj1_data),
    .dr0_valid       (dr0_valid),
    .dr0_ready       (dr0_ready),
    .dr0_data        (dr0_data),
    .dr1_valid       (dr1_valid),
    .dr1_ready       (dr1_ready),
    .dr1_data        (dr1_data),
    .bf0_rd_req_valid(bf0_rd_req_valid),
    .bf0_rd_req_ready(bf0_rd_req_ready),
    .bf0_rd_req_addr (bf0_rd_req_addr),
    .bf0_rd_rsp_valid(bf0_rd_rsp_valid),
    .bf0_rd_rsp_data (bf0_rd_rsp_data),
    .bf0_wr_req_valid(bf0_wr_req_valid),
    .bf0_wr_req_ready(bf0_wr_req_ready),
    .bf0_wr_req_addr (bf0_wr_req_addr),
    .bf0_wr_req_wdata(bf0_wr_req_wdata),
    .bf1_rd_req_valid(bf1_rd_req_valid),
    .bf1_rd_req_ready(bf1_rd_req_ready),
    .bf1_rd_req_addr (bf1_rd_req_addr),
    .bf1_rd_rsp_valid(bf1_rd_rsp_valid),
    .bf1_rd_rsp_data (bf1_rd_rsp_data),
    .bf1_wr_req_valid(bf1_wr_req_valid),
    .bf1_wr_req_ready(bf1_wr_req_ready),
    .bf1_wr_req_addr (bf1_wr_req_addr),
    .bf1_wr_req_wdata(bf1_wr_req_wdata),
    .cwd_valid    (cwd_valid),
    .cwd_ready    (cwd_ready),
    .cwd_data     (cwd_data)
);
