// Channel soft reset and channel unit ownership
//
// We follow every channel unit from its grant to its free, and mark the
// units of a staged program from the moment the stager pushes its std into
// its output slice until seq takes its LUN operation.
// On a channel reset the gearboxes are flushed and the channel's staging
// jobs, DMA-out codewords and decoder jobs are let finish. Then every unit
// that is still held is freed, except the units of staged programs that sched
// still holds, because those programs go to seq after the reset.
`include "mnf_defs.vh"

module mnf_buf_reset (
    input wire clk,
    input wire rst_n,

    input  wire [`MNF_NCH-1:0] ch_reset_req,
    output wire [`MNF_NCH-1:0] ch_reset_done,
    output wire [`MNF_NCH-1:0] flush,

    input wire [`MNF_NCH-1:0] gearbox_idle,
    input wire [`MNF_NCH-1:0] stage_chan_busy,

    // DMA-out codewords, registered in mnf_buf
    input wire                    dmo_in_valid,
    input wire [`MNF_BADDR_W-1:0] dmo_in_addr,
    input wire                    wfree_valid,
    input wire [`MNF_BADDR_W-1:0] wfree_addr,

    // Grants and frees of the allocator
    input wire [              `MNF_NCH-1:0] ualloc_valid,
    input wire [              `MNF_NCH-1:0] ualloc_ready,
    input wire [ `MNF_NCH*`MNF_BADDR_W-1:0] ualloc_addr,
    input wire [              `MNF_NCH-1:0] stage_grant,
    input wire [  `MNF_NCH*`MNF_UNIT_W-1:0] stage_unit,
    input wire [`MNF_NCH*`MNF_UNITS_CH-1:0] unit_freed,

    // Staged programs on their way to seq. The mark is taken at the std
    // push, not at the handshake with sched, because a std of the reset
    // channel can wait in the stager's output slice behind a full LUN
    // operation queue after its slot has gone idle.
    input wire                           std_push,
    // Only ERR, STAGED, the opcode and the codeword addresses are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `MNF_STD_W-1:0] std_push_data,
    input wire [           `MNF_NCH-1:0] lop_valid,
    input wire [           `MNF_NCH-1:0] lop_ready,
    input wire [`MNF_NCH*`MNF_LOP_W-1:0] lop_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Free of the held units, on the allocator's mask port when the stager
    // leaves it idle
    input  wire                     stager_free_valid,
    output wire                     reset_free_valid,
    output wire [    `MNF_CH_W-1:0] reset_free_chan,
    output wire [`MNF_UNITS_CH-1:0] reset_free_mask,

    // Units of staged programs that seq has not taken
    output wire [`MNF_NCH*`MNF_UNITS_CH-1:0] staged_units
);

  localparam NCH = `MNF_NCH;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam UNITS = `MNF_UNITS_CH;
  localparam UNIT_W = `MNF_UNIT_W;
  localparam ALL = NCH * UNITS;
  localparam [ADDR_W-1:0] CHAN_WORDS = `MNF_REG_CHAN_SIZE;
  localparam [ADDR_W-1:0] UNIT_WORDS = `MNF_CW_WORDS;
  localparam LIVE_W = 6;
  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_DRAIN = 3'd1;
  localparam [2:0] R_SETTLE = 3'd2;
  localparam [2:0] R_FREE = 3'd3;
  localparam [2:0] R_DONE = 3'd4;

  genvar c;
  genvar u;
  genvar k;
  integer                    i;

  // Registered std and LUN operations
  reg                        std_take_reg;
  reg     [    4*ADDR_W-1:0] std_cw_reg;
  reg     [         NCH-1:0] lop_take_reg;
  reg     [NCH*4*ADDR_W-1:0] lop_cw_reg;

  always @(posedge clk) begin
    if (!rst_n) std_take_reg <= 1'b0;
    else std_take_reg <= std_push && !std_push_data[`MNF_STD_ERR];
    std_cw_reg <= {
      std_push_data[`MNF_STD_CW3], std_push_data[`MNF_STD_CW2], std_push_data[`MNF_STD_CW1],
      std_push_data[`MNF_STD_CW0]
    };
  end

  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_lop
      // only the opcode, STAGED and the codeword addresses are looked at
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`MNF_LOP_W-1:0] word = lop_data[c*`MNF_LOP_W+:`MNF_LOP_W];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (!rst_n) begin
          lop_take_reg[c] <= 1'b0;
        end else begin
          lop_take_reg[c] <= lop_valid[c] && lop_ready[c] && word[`MNF_LOP_STAGED] &&
                             (word[`MNF_LOP_OP] == `MNF_LOPC_PROGRAM);
        end
        lop_cw_reg[c*4*ADDR_W+:4*ADDR_W] <= {
          word[`MNF_LOP_CW3], word[`MNF_LOP_CW2], word[`MNF_LOP_CW1], word[`MNF_LOP_CW0]
        };
      end
    end
  endgenerate

  // Unit ownership
  reg  [ALL-1:0] owned_reg;
  reg  [ALL-1:0] staged_reg;
  wire [ALL-1:0] granted;
  wire [ALL-1:0] staged_set;
  wire [ALL-1:0] staged_clear;

  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_unit_chan
      for (u = 0; u < UNITS; u = u + 1) begin : g_unit
        localparam [ADDR_W-1:0] BASE = c * CHAN_WORDS + u * UNIT_WORDS;
        wire [3:0] std_hit;
        wire [3:0] lop_hit;
        for (k = 0; k < 4; k = k + 1) begin : g_cw
          assign std_hit[k]   = std_cw_reg[k*ADDR_W+:ADDR_W] == BASE;
          assign lop_hit[k]   = lop_cw_reg[(c*4+k)*ADDR_W+:ADDR_W] == BASE;
        end
        assign granted[c*UNITS+u] = (ualloc_valid[c] && ualloc_ready[c] &&
                                     (ualloc_addr[c*ADDR_W+:ADDR_W] == BASE)) ||
                                    (stage_grant[c] && (stage_unit[c*UNIT_W+:UNIT_W] == u));
        assign staged_set[c*UNITS+u] = std_take_reg && (|std_hit);
        assign staged_clear[c*UNITS+u] = lop_take_reg[c] && (|lop_hit);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg  <= {ALL{1'b0}};
      staged_reg <= {ALL{1'b0}};
    end else begin
      owned_reg  <= (owned_reg | granted) & ~unit_freed;
      staged_reg <= (staged_reg | staged_set) & ~staged_clear & ~unit_freed;
    end
  end

  // Reset sequence of each channel
  wire [NCH-1:0] free_want;
  wire [NCH-1:0] free_grant = free_want & ~(free_want - 1'b1) & {NCH{!stager_free_valid}};

  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_reset
      localparam [ADDR_W-1:0] LOW = c * CHAN_WORDS;
      localparam [ADDR_W-1:0] HIGH = (c + 1) * CHAN_WORDS;

      reg  [LIVE_W-1:0] live_reg;
      reg  [       2:0] state_reg;
      reg  [       1:0] settle_reg;
      wire              in_add_range;
      wire              in_sub_range;

      if (c == 0) begin : g_first
        assign in_add_range = dmo_in_addr < HIGH;
        assign in_sub_range = wfree_addr < HIGH;
      end else begin : g_other
        assign in_add_range = (dmo_in_addr >= LOW) && (dmo_in_addr < HIGH);
        assign in_sub_range = (wfree_addr >= LOW) && (wfree_addr < HIGH);
      end

      wire live_add = dmo_in_valid && in_add_range;
      wire live_sub = wfree_valid && in_sub_range;

      always @(posedge clk) begin
        if (!rst_n) begin
          live_reg <= {LIVE_W{1'b0}};
        end else if (live_add && !live_sub) begin
          live_reg <= live_reg + 1'b1;
        end else if (!live_add && live_sub) begin
          live_reg <= live_reg - 1'b1;
        end
      end

      // Frees reach the allocator a cycle late, and ownership follows them a
      // cycle after that, so we let the owned mask settle before freeing it.
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg  <= R_IDLE;
          settle_reg <= 2'd0;
        end else begin
          case (state_reg)
            R_IDLE:  if (ch_reset_req[c]) state_reg <= R_DRAIN;
            R_DRAIN: begin
              settle_reg <= 2'd0;
              if (gearbox_idle[c] && !stage_chan_busy[c] && (live_reg == {LIVE_W{1'b0}})) begin
                state_reg <= R_SETTLE;
              end
            end
            R_SETTLE: begin
              settle_reg <= settle_reg + 2'd1;
              if (settle_reg == 2'd3) state_reg <= R_FREE;
            end
            R_FREE:  if (free_grant[c]) state_reg <= R_DONE;
            R_DONE:  if (!ch_reset_req[c]) state_reg <= R_IDLE;
            default: state_reg <= R_IDLE;
          endcase
        end
      end

      assign free_want[c] = state_reg == R_FREE;
      assign flush[c] = (state_reg == R_DRAIN) || (state_reg == R_SETTLE) || (state_reg == R_FREE);
      assign ch_reset_done[c] = (state_reg == R_DONE) && ch_reset_req[c];
    end
  endgenerate

  // Free port
  reg [`MNF_CH_W-1:0] free_chan;
  reg [    UNITS-1:0] free_mask;

  always @* begin
    free_chan = {`MNF_CH_W{1'b0}};
    for (i = 0; i < NCH; i = i + 1) begin
      if (free_grant[i]) free_chan = i[`MNF_CH_W-1:0];
    end
    free_mask = owned_reg[free_chan*UNITS+:UNITS] & ~staged_reg[free_chan*UNITS+:UNITS];
  end

  assign staged_units = staged_reg;

  assign reset_free_valid = (|free_grant) && (|free_mask);
  assign reset_free_chan  = free_chan;
  assign reset_free_mask  = free_mask;

endmodule
