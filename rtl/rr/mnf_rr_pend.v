`include "mnf_defs.vh"

// Pending table of mnf_rr_rcv, with its spill FIFO and the REGEN_PARITY
// waiting for a context
module mnf_rr_pend (
    input wire clk,
    input wire rst_n,

    // First-pass failure, from the result stage
    input  wire                    fail_valid,
    output wire [             4:0] pend_count,
    input  wire [  `MNF_TAG_W-1:0] fail_tag,
    input  wire [  `MNF_LUN_W-1:0] fail_lun,
    input  wire [  `MNF_ROW_W-1:0] fail_row,
    input  wire [             1:0] fail_cwidx,
    input  wire [             6:0] fail_iter,
    input  wire                    fail_move,
    input  wire [`MNF_BADDR_W-1:0] fail_addr,
    input  wire                    fail_nocrc,

    // REGEN_PARITY commands
    input  wire                  rgn_valid,
    output wire                  rgn_ready,
    input  wire [`MNF_TAG_W-1:0] rgn_tag,
    input  wire [`MNF_LUN_W-1:0] rgn_lun,
    input  wire [`MNF_ROW_W-1:0] rgn_row,

    // Contexts and the LUNs they work on
    input wire [              3:0] context_free,
    input wire [              3:0] context_helper,
    input wire [4*`MNF_LUN_W-1:0] context_lun,

    // Entry or regeneration that takes the lowest free context
    output wire                    allocate,
    output wire                    rg_allocate,
    output wire [  `MNF_TAG_W-1:0] pick_tag,
    output wire [  `MNF_LUN_W-1:0] pick_lun,
    output wire [  `MNF_ROW_W-1:0] pick_row,
    output wire [             1:0] pick_cwidx,
    output wire [             6:0] pick_iter,
    output wire                    pick_move,
    output wire [`MNF_BADDR_W-1:0] pick_addr,
    output wire                    pick_nocrc,
    output wire [  `MNF_TAG_W-1:0] rg_tag,
    output wire [  `MNF_LUN_W-1:0] rg_lun,
    output wire [  `MNF_ROW_W-1:0] rg_row
);

  localparam CONTEXTS = 4;
  localparam PENDING = 16;
  localparam PEND_W = 4;
  localparam SPILL_DEPTH = 2048;
  localparam SPILL_W = 11;
  localparam TAG_W = `MNF_TAG_W;
  localparam LUN_W = `MNF_LUN_W;
  localparam ROW_W = `MNF_ROW_W;
  localparam ADDR_W = `MNF_BADDR_W;

  genvar g;
  integer i;

  // Pending table
  reg  [  PENDING-1:0] pend_valid_reg;
  reg  [    TAG_W-1:0] pend_tag_reg     [0:PENDING-1];
  reg  [    LUN_W-1:0] pend_lun_reg     [0:PENDING-1];
  reg  [    ROW_W-1:0] pend_row_reg     [0:PENDING-1];
  reg  [          1:0] pend_cwidx_reg   [0:PENDING-1];
  reg  [          6:0] pend_iter_reg    [0:PENDING-1];
  reg  [  PENDING-1:0] pend_move_reg;
  reg  [   ADDR_W-1:0] pend_addr_reg    [0:PENDING-1];
  reg  [  PENDING-1:0] pend_nocrc_reg;

  // REGEN_PARITY waiting for a context
  reg                  rg_valid_reg;
  reg  [    TAG_W-1:0] rg_tag_reg;
  reg  [    LUN_W-1:0] rg_lun_reg;
  reg  [    ROW_W-1:0] rg_row_reg;

  // Pending entry to a free context, one a cycle. An entry whose LUN already
  // has a context waits, and entries behind it may go first.
  wire [PENDING-1:0] pend_free = ~pend_valid_reg;
  wire [PENDING-1:0] pend_put = pend_free & ~(pend_free - 1'b1);
  wire [PENDING-1:0] pend_ready;
  wire [PENDING-1:0] pend_pick = pend_ready & ~(pend_ready - 1'b1);
  wire [CONTEXTS-1:0] rg_busy_lun;
  // A regeneration goes ahead of pending codewords
  assign rg_allocate = rg_valid_reg && !(|rg_busy_lun) && (|context_free);
  assign allocate = |pend_pick && |context_free && !rg_allocate;
  reg [PEND_W-1:0] pick_entry;

  // Helpers of a rebuild only read a member die, so they block no LUN here
  generate
    for (g = 0; g < PENDING; g = g + 1) begin : g_pend_ready
      wire [CONTEXTS-1:0] busy_lun;
      genvar c;
      for (c = 0; c < CONTEXTS; c = c + 1) begin : g_busy
        assign busy_lun[c] = !context_free[c] && !context_helper[c] &&
                             (context_lun[c*LUN_W+:LUN_W] == pend_lun_reg[g]);
      end
      assign pend_ready[g] = pend_valid_reg[g] && !(|busy_lun);
    end
  endgenerate

  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_rg_busy
      assign rg_busy_lun[g] = !context_free[g] && !context_helper[g] && (context_lun[g*LUN_W+:LUN_W] == rg_lun_reg);
    end
  endgenerate

  assign rgn_ready = rst_n && !rg_valid_reg;
  wire rgn_take = rgn_valid && rgn_ready;

  always @* begin
    pick_entry = {PEND_W{1'b0}};
    for (i = 0; i < PENDING; i = i + 1) if (pend_pick[i]) pick_entry = i[PEND_W-1:0];
  end

  assign pick_tag   = pend_tag_reg[pick_entry];
  assign pick_lun   = pend_lun_reg[pick_entry];
  assign pick_row   = pend_row_reg[pick_entry];
  assign pick_cwidx = pend_cwidx_reg[pick_entry];
  assign pick_iter  = pend_iter_reg[pick_entry];
  assign pick_move  = pend_move_reg[pick_entry];
  assign pick_addr  = pend_addr_reg[pick_entry];
  assign pick_nocrc = pend_nocrc_reg[pick_entry];
  assign rg_tag     = rg_tag_reg;
  assign rg_lun     = rg_lun_reg;
  assign rg_row     = rg_row_reg;

  // Table occupancy, for the testbench's hang dump
  reg [4:0] pend_ones;
  always @* begin
    pend_ones = 5'd0;
    for (i = 0; i < PENDING; i = i + 1) pend_ones = pend_ones + {4'd0, pend_valid_reg[i]};
  end

  assign pend_count = pend_ones;

  // Spill FIFO. We size it for every codeword of the 512 tags, so a failure
  // never waits and host codewords never wait for recovery. Entries reach
  // the table in failure order, one every three cycles at most.
  localparam RECORD_W = 1 + ADDR_W + 1 + 7 + 2 + ROW_W + LUN_W + TAG_W;

  reg  [  SPILL_W:0] spill_write_reg;
  reg  [  SPILL_W:0] spill_read_reg;
  reg                spill_fetch_reg;
  reg                spill_head_valid_reg;
  reg                spill_store_reg;
  reg  [RECORD_W-1:0] spill_store_data_reg;
  reg  [RECORD_W-1:0] spill_head_reg;
  wire [RECORD_W-1:0] spill_rdata;
  wire [RECORD_W-1:0] fail_record = {
    fail_nocrc, fail_addr, fail_move, fail_iter, fail_cwidx, fail_row, fail_lun, fail_tag
  };

  wire spill_stored = spill_write_reg != spill_read_reg;
  wire spill_empty = !spill_stored && !spill_fetch_reg && !spill_head_valid_reg && !spill_store_reg;
  wire pend_full = &pend_valid_reg;
  wire fail_direct = fail_valid && spill_empty && !pend_full;
  wire spill_push = fail_valid && !fail_direct;
  wire spill_fetch = spill_stored && !spill_fetch_reg && !spill_head_valid_reg;
  wire spill_drain = spill_head_valid_reg && !pend_full;
  wire pend_enter = fail_direct || spill_drain;
  wire [RECORD_W-1:0] enter_record = spill_drain ? spill_head_reg : fail_record;

  mnf_ram_1r1w #(
      .DEPTH (SPILL_DEPTH),
      .WIDTH (RECORD_W),
      .ADDR_W(SPILL_W)
  ) u_spill (
      .clk  (clk),
      .re   (spill_fetch),
      .raddr(spill_read_reg[SPILL_W-1:0]),
      .rdata(spill_rdata),
      .we   (spill_store_reg),
      .waddr(spill_write_reg[SPILL_W-1:0]),
      .wdata(spill_store_data_reg)
  );

  // A spilled record is written to the macros one cycle after the failure.
  // Its data pins are a large load, and the failure comes straight from the
  // context read of the result stage. The write pointer moves with the
  // write, and the spill counts as busy meanwhile, so order is kept.
  always @(posedge clk) begin
    spill_store_data_reg <= fail_record;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      spill_write_reg      <= {(SPILL_W + 1) {1'b0}};
      spill_read_reg       <= {(SPILL_W + 1) {1'b0}};
      spill_fetch_reg      <= 1'b0;
      spill_head_valid_reg <= 1'b0;
      spill_store_reg      <= 1'b0;
    end else begin
      spill_store_reg <= spill_push;
      if (spill_store_reg) spill_write_reg <= spill_write_reg + 1'b1;
      if (spill_fetch) spill_read_reg <= spill_read_reg + 1'b1;
      spill_fetch_reg <= spill_fetch;
      if (spill_fetch_reg) spill_head_valid_reg <= 1'b1;
      else if (spill_drain) spill_head_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (spill_fetch_reg) spill_head_reg <= spill_rdata;
  end

  // Pending table update
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {PENDING{1'b0}};
      rg_valid_reg   <= 1'b0;
    end else begin
      pend_valid_reg <= (pend_valid_reg | (pend_enter ? pend_put : {PENDING{1'b0}})) &
                        ~(allocate ? pend_pick : {PENDING{1'b0}});
      if (rgn_take) rg_valid_reg <= 1'b1;
      if (rg_allocate) rg_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PENDING; i = i + 1) begin
      if (pend_enter && pend_put[i]) begin
        {pend_nocrc_reg[i], pend_addr_reg[i], pend_move_reg[i], pend_iter_reg[i], pend_cwidx_reg[i],
         pend_row_reg[i], pend_lun_reg[i], pend_tag_reg[i]} <= enter_record;
      end
    end
    if (rgn_take) begin
      rg_tag_reg <= rgn_tag;
      rg_lun_reg <= rgn_lun;
      rg_row_reg <= rgn_row;
    end
  end

endmodule
