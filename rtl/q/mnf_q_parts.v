`include "mnf_defs.vh"

// Completion part accumulator
//
// Parts from the eight channels, buf and rr, and the initial record of each
// new tag, are taken round-robin, one per cycle, into a read-modify-write
// pipeline over the per-tag state RAM. The part that brings a tag's count to
// zero sends the finished record to the completion writer. Back-to-back parts
// of one tag are forwarded because the RAM read misses the write of the
// cycle before.
module mnf_q_parts (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [           `MNF_NCH-1:0] prt_seq_valid,
    output wire [           `MNF_NCH-1:0] prt_seq_ready,
    input  wire [`MNF_NCH*`MNF_PRT_W-1:0] prt_seq_data,
    input  wire                           prt_buf_valid,
    output wire                           prt_buf_ready,
    input  wire [         `MNF_PRT_W-1:0] prt_buf_data,
    input  wire                           prt_rr_valid,
    output wire                           prt_rr_ready,
    input  wire [         `MNF_PRT_W-1:0] prt_rr_data,
    input  wire                           prt_sched_valid,
    output wire                           prt_sched_ready,
    input  wire [         `MNF_PRT_W-1:0] prt_sched_data,
    input  wire                           init_valid,
    output wire                           init_ready,
    input  wire [         `MNF_TAG_W-1:0] init_tag,
    input  wire [                    2:0] init_count,
    input  wire [                    7:0] init_status,
    input  wire [                   15:0] init_cid,
    input  wire [                    1:0] init_ring,
    input  wire                           init_irq,
    input  wire                           init_parity,
    output wire                           cq_valid,
    output wire [         `MNF_TAG_W-1:0] cq_tag,
    output wire [                   15:0] cq_cid,
    output wire [                    7:0] cq_status,
    output wire                           cq_inpar,
    output wire [                    1:0] cq_ring,
    output wire [                    3:0] cq_unc,
    output wire [                   63:0] cq_data,
    output wire [                    6:0] cq_iter,
    output wire                           cq_irq,
    output wire                           cq_parity
);

  localparam NSRC = `MNF_NCH + 4;
  localparam SRC_BUF = `MNF_NCH;
  localparam SRC_RR = `MNF_NCH + 1;
  localparam SRC_INIT = `MNF_NCH + 2;
  localparam SRC_SCHED = `MNF_NCH + 3;
  localparam TAG_W = `MNF_TAG_W;

  // Per-tag record
  localparam REC_COUNT = 0;
  localparam REC_STATUS = 3;
  localparam REC_UNC = 11;
  localparam REC_INPAR = 15;
  localparam REC_DATA = 16;
  localparam REC_ITER = 80;
  localparam REC_CID = 87;
  localparam REC_RING = 103;
  localparam REC_IRQ = 105;
  localparam REC_PARITY = 106;
  localparam REC_W = 107;

  // Source selection
  reg active_reg;
  wire [NSRC-1:0] req = active_reg ? {prt_sched_valid, init_valid, prt_rr_valid, prt_buf_valid, prt_seq_valid} :
                                     {NSRC{1'b0}};
  wire [NSRC-1:0] grant;

  mnf_rr_arb #(
      .N(NSRC)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(1'b1),
      .grant  (grant)
  );

  assign prt_seq_ready = grant[`MNF_NCH-1:0];
  assign prt_buf_ready = grant[SRC_BUF];
  assign prt_rr_ready  = grant[SRC_RR];
  assign init_ready    = grant[SRC_INIT];
  assign prt_sched_ready = grant[SRC_SCHED];

  reg     [`MNF_PRT_W-1:0] part_sel;
  integer                  s;

  always @* begin
    part_sel = {`MNF_PRT_W{1'b0}};
    for (s = 0; s < `MNF_NCH; s = s + 1) begin
      if (grant[s]) part_sel = part_sel | prt_seq_data[s*`MNF_PRT_W+:`MNF_PRT_W];
    end
    if (grant[SRC_BUF]) part_sel = part_sel | prt_buf_data;
    if (grant[SRC_RR]) part_sel = part_sel | prt_rr_data;
    if (grant[SRC_SCHED]) part_sel = part_sel | prt_sched_data;
    if (grant[SRC_INIT]) begin
      part_sel[`MNF_PRT_TAG]    = part_sel[`MNF_PRT_TAG] | init_tag;
      part_sel[`MNF_PRT_STATUS] = part_sel[`MNF_PRT_STATUS] | init_status;
      part_sel[`MNF_PRT_COUNT]  = part_sel[`MNF_PRT_COUNT] | init_count;
    end
  end

  // Stage 1: state read
  reg                   s1_valid_reg;
  reg                   s1_init_reg;
  reg  [`MNF_PRT_W-1:0] s1_part_reg;
  reg  [          15:0] s1_cid_reg;
  reg  [           1:0] s1_ring_reg;
  reg                   s1_irq_reg;
  reg                   s1_parity_reg;

  // Stage 2: merge and write
  reg                   s2_valid_reg;
  reg                   s2_init_reg;
  reg  [`MNF_PRT_W-1:0] s2_part_reg;
  reg  [          15:0] s2_cid_reg;
  reg  [           1:0] s2_ring_reg;
  reg                   s2_irq_reg;
  reg                   s2_parity_reg;

  // Last write, for forwarding
  reg                   last_valid_reg;
  reg  [     TAG_W-1:0] last_tag_reg;
  reg  [     REC_W-1:0] last_rec_reg;

  // Completion out
  reg                   cq_valid_reg;
  reg  [     TAG_W-1:0] cq_tag_reg;
  reg  [     REC_W-1:0] cq_rec_reg;

  wire [     REC_W-1:0] ram_rdata;
  wire [     TAG_W-1:0] s2_tag = s2_part_reg[`MNF_PRT_TAG];

  // Merge
  wire                  forward = last_valid_reg && (last_tag_reg == s2_tag);
  wire [     REC_W-1:0] base = forward ? last_rec_reg : ram_rdata;
  wire [           2:0] base_count = base[REC_COUNT+:3];
  wire [           7:0] base_status = base[REC_STATUS+:8];
  wire [           6:0] base_iter = base[REC_ITER+:7];
  wire [           2:0] part_count = s2_part_reg[`MNF_PRT_COUNT];
  wire [           7:0] part_status = s2_part_reg[`MNF_PRT_STATUS];
  wire [           6:0] part_iter = s2_part_reg[`MNF_PRT_ITER];
  wire [           2:0] left = (base_count > part_count) ? base_count - part_count : 3'd0;
  reg  [     REC_W-1:0] merged;
  reg                   finished;

  always @* begin
    merged = base;
    if (s2_init_reg) begin
      merged                = {REC_W{1'b0}};
      merged[REC_COUNT+:3]  = part_count;
      merged[REC_STATUS+:8] = part_status;
      merged[REC_CID+:16]   = s2_cid_reg;
      merged[REC_RING+:2]   = s2_ring_reg;
      merged[REC_IRQ]       = s2_irq_reg;
      merged[REC_PARITY]    = s2_parity_reg;
      finished              = (part_count == 3'd0);
    end else begin
      merged[REC_COUNT+:3]  = left;
      merged[REC_STATUS+:8] = (base_status != `MNF_ST_OK) ? base_status : part_status;
      merged[REC_UNC+:4]    = base[REC_UNC+:4] | s2_part_reg[`MNF_PRT_UNC];
      merged[REC_INPAR]     = base[REC_INPAR] | s2_part_reg[`MNF_PRT_INPAR];
      merged[REC_DATA+:64]  = base[REC_DATA+:64] | s2_part_reg[`MNF_PRT_DATA];
      merged[REC_ITER+:7]   = (part_iter > base_iter) ? part_iter : base_iter;
      finished              = (part_count != 3'd0) && (base_count != 3'd0) && (left == 3'd0);
    end
  end

  // The read address goes to the RAM in the arbitration cycle and is
  // registered at each macro column, so that no one flop drives the read
  // pins of all eight macros. The read itself happens in stage 1.
  mnf_ram_1r1w #(
      .DEPTH     (`MNF_NTAG),
      .WIDTH     (REC_W),
      .ADDR_W    (TAG_W),
      .EARLY_READ(1)
  ) u_state (
      .clk  (clk),
      .re   (|req),
      .raddr(part_sel[`MNF_PRT_TAG]),
      .rdata(ram_rdata),
      .we   (s2_valid_reg),
      .waddr(s2_tag),
      .wdata(merged)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      s1_valid_reg   <= 1'b0;
      s2_valid_reg   <= 1'b0;
      last_valid_reg <= 1'b0;
      cq_valid_reg   <= 1'b0;
    end else begin
      active_reg     <= 1'b1;
      s1_valid_reg   <= |req;
      s2_valid_reg   <= s1_valid_reg;
      last_valid_reg <= s2_valid_reg;
      cq_valid_reg   <= s2_valid_reg && finished;
    end
  end

  always @(posedge clk) begin
    s1_init_reg <= grant[SRC_INIT];
    s1_part_reg <= part_sel;
    s1_cid_reg <= init_cid;
    s1_ring_reg <= init_ring;
    s1_irq_reg <= init_irq;
    s1_parity_reg <= init_parity;
    s2_init_reg <= s1_init_reg;
    s2_part_reg <= s1_part_reg;
    s2_cid_reg <= s1_cid_reg;
    s2_ring_reg <= s1_ring_reg;
    s2_irq_reg <= s1_irq_reg;
    s2_parity_reg <= s1_parity_reg;
    last_tag_reg <= s2_tag;
    last_rec_reg <= merged;
    cq_tag_reg <= s2_tag;
    cq_rec_reg <= merged;
  end

  assign cq_valid = cq_valid_reg;
  assign cq_tag = cq_tag_reg;
  assign cq_cid = cq_rec_reg[REC_CID+:16];
  // A parity page reports its failed program as PARITY_FAIL, so firmware
  // knows to regenerate the stripe's parity
  assign cq_status = (cq_rec_reg[REC_PARITY] && (cq_rec_reg[REC_STATUS+:8] == `MNF_ST_PROG_FAIL)) ?
      `MNF_ST_PARITY_FAIL : cq_rec_reg[REC_STATUS+:8];
  assign cq_inpar = cq_rec_reg[REC_INPAR];
  assign cq_ring = cq_rec_reg[REC_RING+:2];
  assign cq_unc = cq_rec_reg[REC_UNC+:4];
  assign cq_data = cq_rec_reg[REC_DATA+:64];
  assign cq_iter = cq_rec_reg[REC_ITER+:7];
  assign cq_irq = cq_rec_reg[REC_IRQ];
  assign cq_parity = cq_rec_reg[REC_PARITY];

endmodule
