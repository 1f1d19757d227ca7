// Completion proof of mnf_q_parts at four tags
`include "mnf_defs.vh"

module mnf_q_parts_fv (
    input wire                           clk,
    input wire                           rst_n,
    input wire [           `MNF_NCH-1:0] prt_seq_valid,
    input wire [`MNF_NCH*`MNF_PRT_W-1:0] prt_seq_data,
    input wire                           prt_buf_valid,
    input wire [         `MNF_PRT_W-1:0] prt_buf_data,
    input wire                           prt_rr_valid,
    input wire [         `MNF_PRT_W-1:0] prt_rr_data,
    input wire                           prt_sched_valid,
    input wire [         `MNF_PRT_W-1:0] prt_sched_data,
    input wire                           init_valid,
    input wire [         `MNF_TAG_W-1:0] init_tag,
    input wire [                    2:0] init_count,
    input wire [                    7:0] init_status,
    input wire [                   15:0] init_cid,
    input wire [                    1:0] init_ring,
    input wire                           init_irq
);

  localparam NCH = `MNF_NCH;
  localparam NTAG = `MNF_NTAG;
  localparam TAG_W = `MNF_TAG_W;
  localparam PRT_W = `MNF_PRT_W;
  localparam NPART = NCH + 3;

  wire [  NCH-1:0] prt_seq_ready;
  wire             prt_buf_ready;
  wire             prt_rr_ready;
  wire             prt_sched_ready;
  wire             init_ready;
  wire             cq_valid;
  wire [TAG_W-1:0] cq_tag;
  wire [     15:0] cq_cid;
  wire [      7:0] cq_status;

  mnf_q_parts dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .prt_seq_valid(prt_seq_valid),
      .prt_seq_ready(prt_seq_ready),
      .prt_seq_data (prt_seq_data),
      .prt_buf_valid(prt_buf_valid),
      .prt_buf_ready(prt_buf_ready),
      .prt_buf_data (prt_buf_data),
      .prt_rr_valid (prt_rr_valid),
      .prt_rr_ready (prt_rr_ready),
      .prt_rr_data  (prt_rr_data),
      .prt_sched_valid(prt_sched_valid),
      .prt_sched_ready(prt_sched_ready),
      .prt_sched_data (prt_sched_data),
      .init_valid   (init_valid),
      .init_ready   (init_ready),
      .init_tag     (init_tag),
      .init_count   (init_count),
      .init_status  (init_status),
      .init_cid     (init_cid),
      .init_ring    (init_ring),
      .init_irq     (init_irq),
      .init_parity  (1'b0),
      .cq_valid     (cq_valid),
      .cq_tag       (cq_tag),
      .cq_cid       (cq_cid),
      .cq_status    (cq_status),
      .cq_inpar     (),
      .cq_ring      (),
      .cq_unc       (),
      .cq_data      (),
      .cq_iter      (),
      .cq_irq       ()
  );

  // Reset in the first cycle, and at any time after
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  wire checking = rst_n && !first_reg;

  // All part sources side by side: seq 0 to 7, buf, rr, sched
  wire [NPART-1:0] part_valid = {prt_sched_valid, prt_rr_valid, prt_buf_valid, prt_seq_valid};
  wire [NPART-1:0] part_ready = {prt_sched_ready, prt_rr_ready, prt_buf_ready, prt_seq_ready};
  wire [NPART*PRT_W-1:0] part_data = {prt_sched_data, prt_rr_data, prt_buf_data, prt_seq_data};

  // Sources hold a part until it is taken
  reg [NPART-1:0] part_wait_reg;
  reg [NPART*PRT_W-1:0] part_data_reg;
  reg init_wait_reg;
  reg [TAG_W+3+8+16-1:0] init_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_wait_reg <= {NPART{1'b0}};
      init_wait_reg <= 1'b0;
    end else begin
      part_wait_reg <= part_valid & ~part_ready;
      init_wait_reg <= init_valid && !init_ready;
    end
    part_data_reg <= part_data;
    init_data_reg <= {init_tag, init_count, init_status, init_cid};
  end

  integer s;
  integer t;

  always @* begin
    if (!first_reg && rst_n) begin
      for (s = 0; s < NPART; s = s + 1) begin
        if (part_wait_reg[s]) begin
          assume (part_valid[s] && part_data[s*PRT_W+:PRT_W] == part_data_reg[s*PRT_W+:PRT_W]);
        end
      end
      if (init_wait_reg) begin
        assume (init_valid && {init_tag, init_count, init_status, init_cid} == init_data_reg);
      end
    end
  end

  // Per-tag record as the sources see it
  reg [NTAG-1:0] live_reg;
  reg [2:0] left_reg[0:NTAG-1];
  reg [7:0] status_reg[0:NTAG-1];
  reg [15:0] cid_reg[0:NTAG-1];

  // Parts offered per tag: only for a live tag, never more than it waits for
  reg [6:0] offered[0:NTAG-1];
  reg [NTAG-1:0] offered_any;

  always @* begin
    for (t = 0; t < NTAG; t = t + 1) begin
      offered[t] = 7'd0;
      offered_any[t] = 1'b0;
    end
    for (s = 0; s < NPART; s = s + 1) begin
      if (part_valid[s]) begin
        offered[part_data[s*PRT_W+:TAG_W]] = offered[part_data[s*PRT_W+:TAG_W]] + part_data[s*PRT_W+22+:3];
        offered_any[part_data[s*PRT_W+:TAG_W]] = 1'b1;
      end
    end
  end

  always @* begin
    if (!first_reg && rst_n) begin
      for (s = 0; s < NPART; s = s + 1) begin
        assume (!part_valid[s] || part_data[s*PRT_W+TAG_W+:9-TAG_W] == 0);

        // Flags, iterations and data are only ORed into the record
        assume (part_data[s*PRT_W+17+:5] == 5'd0 && part_data[s*PRT_W+25+:PRT_W-25] == 0);
      end
      for (t = 0; t < NTAG; t = t + 1) begin
        assume (!offered_any[t] || (live_reg[t] && offered[t] <= left_reg[t]));
      end
      assume (!init_valid || !live_reg[init_tag]);
      assume (init_ring == 2'd0 && !init_irq);
    end
  end

  // Accepted this cycle, at most one by the arbiter
  reg             take;
  reg             take_init;
  reg [TAG_W-1:0] take_tag;
  reg [      2:0] take_count;
  reg [      7:0] take_status;

  always @* begin
    take        = 1'b0;
    take_init   = 1'b0;
    take_tag    = {TAG_W{1'b0}};
    take_count  = 3'd0;
    take_status = 8'd0;
    for (s = 0; s < NPART; s = s + 1) begin
      if (part_valid[s] && part_ready[s]) begin
        take        = 1'b1;
        take_tag    = part_data[s*PRT_W+:TAG_W];
        take_count  = part_data[s*PRT_W+22+:3];
        take_status = part_data[s*PRT_W+9+:8];
      end
    end
    if (init_valid && init_ready) begin
      take        = 1'b1;
      take_init   = 1'b1;
      take_tag    = init_tag;
      take_count  = init_count;
      take_status = init_status;
    end
  end

  wire [7:0] merged_status = take_init ? take_status :
      ((status_reg[take_tag] != `MNF_ST_OK) ? status_reg[take_tag] : take_status);
  wire done_now = take && (take_init ? (take_count == 3'd0) :
      (take_count != 3'd0 && take_count == left_reg[take_tag]));
  wire [15:0] done_cid = take_init ? init_cid : cid_reg[take_tag];

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {NTAG{1'b0}};
    end else if (take) begin
      if (take_init) begin
        live_reg[take_tag] <= (take_count != 3'd0);
        left_reg[take_tag] <= take_count;
        cid_reg[take_tag]  <= init_cid;
      end else begin
        left_reg[take_tag] <= left_reg[take_tag] - take_count;
        if (done_now) live_reg[take_tag] <= 1'b0;
      end
      status_reg[take_tag] <= merged_status;
    end
  end

  // Expected completions, three cycles after the finishing part is taken
  reg [2:0] expect_valid_reg;
  reg [TAG_W+8+16-1:0] expect_reg[0:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_reg <= 3'd0;
    end else begin
      expect_valid_reg <= {expect_valid_reg[1:0], done_now};
    end
    expect_reg[0] <= {take_tag, merged_status, done_cid};
    expect_reg[1] <= expect_reg[0];
    expect_reg[2] <= expect_reg[1];
  end

  // Exactly one completion per command, at zero, with its own record
  always @(posedge clk) begin
    if (checking) begin
      p_once : assert (cq_valid == expect_valid_reg[2]);
      p_record : assert (!cq_valid || {cq_tag, cq_status, cq_cid} == expect_reg[2]);
      p_one_taken : assert (!(init_valid && init_ready) || (part_valid & part_ready) == {NPART{1'b0}});
    end
  end

  // Reachability: a failed command finished by a part that was forwarded
  // from the write before
  always @(posedge clk) begin
    if (checking) begin
      c_forward : cover (cq_valid && cq_status != `MNF_ST_OK && dut.last_valid_reg && dut.forward);
    end
  end

  // Induction helpers. The record of a tag is its RAM word with the parts in
  // S2 and S1 applied on top, and S2's base is the RAM word of its tag.
  localparam REC_STATUS = 3;
  localparam REC_CID = 87;

  function [26:0] apply;
    input [26:0] record;
    input part_init;
    input [2:0] part_count;
    input [7:0] part_status;
    input [15:0] part_cid;
    begin
      if (part_init) begin
        apply = {part_count, part_status, part_cid};
      end else begin
        apply[26:24] = (record[26:24] > part_count) ? record[26:24] - part_count : 3'd0;
        apply[23:16] = (record[23:16] != `MNF_ST_OK) ? record[23:16] : part_status;
        apply[15:0]  = record[15:0];
      end
    end
  endfunction

  function [26:0] stored;
    input [`MNF_TAG_W-1:0] tag;
    reg [106:0] word;
    begin
      word   = dut.u_state.g_flops.mem[tag];
      stored = {word[2:0], word[REC_STATUS+:8], word[REC_CID+:16]};
    end
  endfunction

  wire [TAG_W-1:0] s1_tag = dut.s1_part_reg[TAG_W-1:0];
  wire [TAG_W-1:0] s2_tag = dut.s2_part_reg[TAG_W-1:0];
  wire [26:0] s2_after = apply(
      stored(s2_tag), dut.s2_init_reg, dut.s2_part_reg[22+:3], dut.s2_part_reg[9+:8], dut.s2_cid_reg
  );
  wire [26:0] s1_before = (dut.s2_valid_reg && s2_tag == s1_tag) ? s2_after : stored(s1_tag);
  wire [26:0] s1_after = apply(
      s1_before, dut.s1_init_reg, dut.s1_part_reg[22+:3], dut.s1_part_reg[9+:8], dut.s1_cid_reg
  );
  wire s1_done = dut.s1_init_reg ? (dut.s1_part_reg[22+:3] == 3'd0) :
      (dut.s1_part_reg[22+:3] != 3'd0 && dut.s1_part_reg[22+:3] == s1_before[26:24]);

  // A tag is clean once an init record has been written for it since reset;
  // only clean records can carry a completion
  reg [NTAG-1:0] clean_reg;

  always @(posedge clk) begin
    if (!rst_n) clean_reg <= {NTAG{1'b0}};
    else if (dut.s2_valid_reg && dut.s2_init_reg) clean_reg[s2_tag] <= 1'b1;
  end

  reg took_reg;
  reg [TAG_W+3+8+1-1:0] took_part_reg;

  always @(posedge clk) begin
    if (!rst_n) took_reg <= 1'b0;
    else took_reg <= take;
    took_part_reg <= {take_init, take_tag, take_count, take_status};
  end

  always @(posedge clk) begin
    if (checking) begin
      p_s1 :
      assert (dut.s1_valid_reg == took_reg && (!took_reg ||
          {dut.s1_init_reg, s1_tag, dut.s1_part_reg[22+:3], dut.s1_part_reg[9+:8]} == took_part_reg));
      p_s1_tag : assert (!dut.s1_valid_reg || dut.s1_part_reg[8:TAG_W] == 0);
      p_s2_tag : assert (!dut.s2_valid_reg || dut.s2_part_reg[8:TAG_W] == 0);
      p_last : assert (!dut.last_valid_reg || dut.last_rec_reg == dut.u_state.g_flops.mem[dut.last_tag_reg]);
      p_base : assert (!dut.s2_valid_reg || dut.base == dut.u_state.g_flops.mem[s2_tag]);
      p_expect1 :
      assert (expect_valid_reg[1] == (dut.s2_valid_reg && dut.finished) &&
          (!expect_valid_reg[1] || expect_reg[1] == {s2_tag, s2_after[23:0]}));
      p_expect0 :
      assert (expect_valid_reg[0] == (dut.s1_valid_reg && s1_done) &&
          (!expect_valid_reg[0] || expect_reg[0] == {s1_tag, s1_after[23:0]}));
      // init_parity is tied low here, so no record carries the parity bit
      p_no_parity_s1 : assert (!dut.s1_valid_reg || !dut.s1_parity_reg);
      p_no_parity_s2 : assert (!dut.s2_valid_reg || !dut.s2_parity_reg);
      p_no_parity_last : assert (!dut.last_valid_reg || !clean_reg[dut.last_tag_reg] || !dut.last_rec_reg[106]);
      p_clean_cq : assert (!cq_valid || (clean_reg[cq_tag] && dut.last_valid_reg && dut.last_tag_reg == cq_tag &&
          dut.last_rec_reg == dut.cq_rec_reg));
      p_s2_clean : assert (!dut.s2_valid_reg || dut.s2_init_reg || clean_reg[s2_tag]);
      p_s1_clean :
      assert (!dut.s1_valid_reg || dut.s1_init_reg || clean_reg[s1_tag] ||
          (dut.s2_valid_reg && dut.s2_init_reg && s2_tag == s1_tag));
      p_no_parity_cq : assert (!cq_valid || !dut.cq_rec_reg[106]);
      p_arb : assert (dut.u_arb.last_reg != 0 && (dut.u_arb.last_reg & (dut.u_arb.last_reg - 1'b1)) == 0);
    end
  end

  genvar x;
  generate
    for (x = 0; x < NTAG; x = x + 1) begin : g_tag
      wire [26:0] after_s2 = (dut.s2_valid_reg && s2_tag == x) ? s2_after : stored(x);
      wire [26:0] record = (dut.s1_valid_reg && s1_tag == x) ? s1_after : after_s2;

      always @(posedge clk) begin
        if (checking) begin
          p_no_parity_x : assert (!clean_reg[x] || !dut.u_state.g_flops.mem[x][106]);
          p_live_clean :
          assert (!live_reg[x] || clean_reg[x] ||
              (dut.s1_valid_reg && s1_tag == x && dut.s1_init_reg) ||
              (dut.s2_valid_reg && s2_tag == x && dut.s2_init_reg));
          p_record_live :
          assert (!live_reg[x] || (record == {left_reg[x], status_reg[x], cid_reg[x]} &&
              left_reg[x] != 3'd0));
        end
      end
    end
  endgenerate

endmodule
