// Tag list and completion-part properties of mnf_q, the same ones the
// formal proofs establish at four tags

module mnf_q_tags_prop_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc_valid,
    input logic                  alloc_ready,
    input logic [`MNF_TAG_W-1:0] alloc_tag,
    input logic                  free_valid,
    input logic [`MNF_TAG_W-1:0] free_tag,
    input logic [  `MNF_TAG_W:0] tags_free
);

  localparam NTAG = `MNF_NTAG;

  logic [NTAG-1:0] live;
  logic [     1:0] recent;
  int              live_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live   <= '0;
      recent <= 2'b00;
    end else begin
      if (alloc_valid && alloc_ready) live[alloc_tag] <= 1'b1;
      if (free_valid) live[free_tag] <= 1'b0;
      recent <= {recent[0], free_valid};
    end
  end

  always_comb live_count = $countones(live);

  // Only a live tag is freed
  a_free_live :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> live[free_tag]);

  // No tag twice, every tag not live is counted, and a freed tag is on offer
  // from the third cycle after its free
  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !live[alloc_tag]);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tags_free) == NTAG - live_count);
  a_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid || live_count + int'(recent[0]) + int'(recent[1]) == NTAG);
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> live_count != NTAG);

endmodule

module mnf_q_parts_prop_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic [           `MNF_NCH-1:0] prt_seq_valid,
    input logic [           `MNF_NCH-1:0] prt_seq_ready,
    input logic [`MNF_NCH*`MNF_PRT_W-1:0] prt_seq_data,
    input logic                           prt_buf_valid,
    input logic                           prt_buf_ready,
    input logic [         `MNF_PRT_W-1:0] prt_buf_data,
    input logic                           prt_rr_valid,
    input logic                           prt_rr_ready,
    input logic [         `MNF_PRT_W-1:0] prt_rr_data,
    input logic                           prt_sched_valid,
    input logic                           prt_sched_ready,
    input logic [         `MNF_PRT_W-1:0] prt_sched_data,
    input logic                           init_valid,
    input logic                           init_ready,
    input logic [         `MNF_TAG_W-1:0] init_tag,
    input logic [                    2:0] init_count,
    input logic [                    7:0] init_status,
    input logic [                   15:0] init_cid,
    input logic                           init_parity,
    input logic                           cq_valid,
    input logic [         `MNF_TAG_W-1:0] cq_tag,
    input logic [                   15:0] cq_cid,
    input logic [                    7:0] cq_status
);

  localparam NTAG = `MNF_NTAG;
  localparam NPART = `MNF_NCH + 3;
  localparam PRT_W = `MNF_PRT_W;
  localparam TAG_W = `MNF_TAG_W;

  typedef logic [TAG_W+8+16-1:0] done_t;

  // Part sources side by side: seq 0 to 7, buf, rr, sched
  logic [NPART-1:0] part_valid;
  logic [NPART-1:0] part_ready;
  logic [NPART*PRT_W-1:0] part_data;

  assign part_valid = {prt_sched_valid, prt_rr_valid, prt_buf_valid, prt_seq_valid};
  assign part_ready = {prt_sched_ready, prt_rr_ready, prt_buf_ready, prt_seq_ready};
  assign part_data  = {prt_sched_data, prt_rr_data, prt_buf_data, prt_seq_data};

  function automatic logic [TAG_W-1:0] tag_of(int s);
    logic [PRT_W-1:0] part = part_data[s*PRT_W+:PRT_W];
    return part[`MNF_PRT_TAG];
  endfunction

  function automatic logic [2:0] count_of(int s);
    logic [PRT_W-1:0] part = part_data[s*PRT_W+:PRT_W];
    return part[`MNF_PRT_COUNT];
  endfunction

  function automatic logic [7:0] status_of(int s);
    logic [PRT_W-1:0] part = part_data[s*PRT_W+:PRT_W];
    return part[`MNF_PRT_STATUS];
  endfunction

  // Per-tag record as the sources see it
  logic [ NTAG-1:0] live;
  logic [      2:0] left          [NTAG];
  logic [      7:0] status        [NTAG];
  logic [     15:0] cid           [NTAG];
  logic [ NTAG-1:0] parity;
  logic             take_parity;
  logic [      7:0] done_status;

  // Taken this cycle
  logic             take;
  logic             take_init;
  logic [TAG_W-1:0] take_tag;
  logic [      2:0] take_count;
  logic [      7:0] take_status;
  logic [      7:0] merged_status;
  logic             done_now;
  logic             offer_ok;
  logic             taken_one;

  int               sum;

  always_comb begin
    sum         = 0;
    take        = 1'b0;
    take_init   = 1'b0;
    take_tag    = '0;
    take_count  = '0;
    take_status = '0;
    taken_one   = 1'b1;
    for (int s = 0; s < NPART; s++) begin
      if (part_valid[s] && part_ready[s]) begin
        if (take) taken_one = 1'b0;
        take        = 1'b1;
        take_tag    = tag_of(s);
        take_count  = count_of(s);
        take_status = status_of(s);
      end
    end
    if (init_valid && init_ready) begin
      if (take) taken_one = 1'b0;
      take        = 1'b1;
      take_init   = 1'b1;
      take_tag    = init_tag;
      take_count  = init_count;
      take_status = init_status;
    end
    merged_status = take_init ? take_status :
        ((status[take_tag] != `MNF_ST_OK) ? status[take_tag] : take_status);
    done_now = take && (take_init ? (take_count == 3'd0) :
        (take_count != 3'd0 && take_count == left[take_tag]));
    take_parity = take_init ? init_parity : parity[take_tag];
    done_status = (take_parity && merged_status == `MNF_ST_PROG_FAIL) ? `MNF_ST_PARITY_FAIL : merged_status;

    // Parts offered only for live tags and never more than a tag waits for
    offer_ok = 1'b1;
    for (int s = 0; s < NPART; s++) begin
      if (part_valid[s]) begin
        sum = 0;
        for (int r = 0; r < NPART; r++) begin
          if (part_valid[r] && tag_of(r) == tag_of(s)) sum += int'(count_of(r));
        end
        if (!live[tag_of(s)] || sum > int'(left[tag_of(s)])) offer_ok = 1'b0;
      end
    end
  end

  // Expected completions, three cycles after the finishing part is taken
  logic  [2:0] expect_valid;
  done_t       expect_done  [3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live         <= '0;
      expect_valid <= 3'd0;
    end else begin
      if (take) begin
        if (take_init) begin
          live[take_tag] <= (take_count != 3'd0);
          left[take_tag] <= take_count;
          cid[take_tag]  <= init_cid;
          parity[take_tag] <= init_parity;
        end else begin
          left[take_tag] <= left[take_tag] - take_count;
          if (done_now) live[take_tag] <= 1'b0;
        end
        status[take_tag] <= merged_status;
      end
      expect_valid <= {expect_valid[1:0], done_now};
    end
    expect_done[0] <= {take_tag, done_status, take_init ? init_cid : cid[take_tag]};
    expect_done[1] <= expect_done[0];
    expect_done[2] <= expect_done[1];
  end

  // Sources: parts only for live tags, an initial record only for a tag not
  // in use, and every input held until it is taken
  a_part_live :
  assert property (@(posedge clk) disable iff (!rst_n) offer_ok);
  a_init_free :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> !live[init_tag]);
  a_part_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (part_valid & ~part_ready) != '0 |=> (($past(
      part_valid & ~part_ready
  ) & ~part_valid) == '0));
  a_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid && !init_ready |=> init_valid && init_tag == $past(
      init_tag
  ) && init_count == $past(
      init_count
  ));

  // Exactly one completion per command, when its count reaches zero, with
  // its own record
  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) taken_one);
  a_once :
  assert property (@(posedge clk) disable iff (!rst_n) cq_valid == expect_valid[2]);
  a_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_valid |-> {cq_tag, cq_status, cq_cid} == expect_done[2]);

endmodule

bind mnf_q_tags mnf_q_tags_prop_chk u_prop_chk (.*);
bind mnf_q_parts mnf_q_parts_prop_chk u_prop_chk (.*);
