// Hazard row update properties, the per-update share of the formal read-hold
// proof

module mnf_sched_hz_prop_chk #(
    parameter ENTRIES = 8,
    parameter ENTRY_W = 48,
    parameter ROW_W   = 20
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [ENTRIES*ENTRY_W-1:0] hz_in,
    input logic [                1:0] op,
    input logic                       erase,
    input logic [          ROW_W-1:0] row,
    input logic [ENTRIES*ENTRY_W-1:0] hz_out,
    input logic                       ok
);

  // Entry fields
  localparam HZ_VALID = 0;
  localparam HZ_ALL = 1;
  localparam HZ_BLK_LO = 2;
  localparam HZ_LO_LO = 14;
  localparam HZ_HI_LO = 22;
  localparam HZ_PCNT_LO = 30;
  localparam HZ_ECNT_LO = 39;
  localparam [1:0] OP_ENTER = 2'd1;
  localparam [1:0] OP_LEAVE = 2'd2;

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic logic unique_blocks(logic [ENTRIES*ENTRY_W-1:0] hz);
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        entry_t a = hz[i*ENTRY_W+:ENTRY_W];
        entry_t b = hz[j*ENTRY_W+:ENTRY_W];
        if (a[HZ_VALID] && b[HZ_VALID] && a[HZ_BLK_LO+:12] == b[HZ_BLK_LO+:12]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A valid entry counts some write, and a free one is all zero
  function automatic logic entries_sane(logic [ENTRIES*ENTRY_W-1:0] hz);
    for (int i = 0; i < ENTRIES; i++) begin
      entry_t e = hz[i*ENTRY_W+:ENTRY_W];
      if (e[HZ_VALID] && e[HZ_PCNT_LO+:9] == '0 && e[HZ_ECNT_LO+:9] == '0) return 1'b0;
      if (e[HZ_VALID] && e[HZ_PCNT_LO+:9] == '0 && e[HZ_ALL]) return 1'b0;
      if (!e[HZ_VALID] && e != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The entry of the row's block, before and after
  logic   matched;
  logic   has_room;
  entry_t entry_before;
  entry_t entry_after;
  logic   after_found;
  entry_t entry_in;
  entry_t entry_out;

  always_comb begin
    matched      = 1'b0;
    has_room     = 1'b0;
    entry_in     = '0;
    entry_out    = '0;
    entry_before = '0;
    entry_after  = '0;
    after_found  = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      entry_in  = hz_in[i*ENTRY_W+:ENTRY_W];
      entry_out = hz_out[i*ENTRY_W+:ENTRY_W];
      if (entry_in[HZ_VALID] && entry_in[HZ_BLK_LO+:12] == row[ROW_W-1:8]) begin
        matched      = 1'b1;
        entry_before = entry_in;
      end
      if (!entry_in[HZ_VALID]) has_room = 1'b1;
      if (entry_out[HZ_VALID] && entry_out[HZ_BLK_LO+:12] == row[ROW_W-1:8]) begin
        after_found = 1'b1;
        entry_after = entry_out;
      end
    end
  end

  wire page_covered = entry_after[HZ_ALL] ||
      (entry_after[HZ_LO_LO+:8] <= row[7:0] && row[7:0] <= entry_after[HZ_HI_LO+:8]);

  // Stage 2 holds random values until the first reset edge, so the
  // properties start with the reset.
  default disable iff (!rst_n);

  // Rows stay well formed
  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n) op != 2'd0 && unique_blocks(hz_in) |-> unique_blocks(hz_out));
  a_sane :
  assert property (@(posedge clk) disable iff (!rst_n) op != 2'd0 && entries_sane(hz_in) |-> entries_sane(hz_out));

  // A write enters exactly when its block has an entry or one is free, and
  // the entry then holds reads of its page, or of its block for an erase
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) op == OP_ENTER |-> ok == (matched || has_room));
  a_enter_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      op == OP_ENTER && ok |-> after_found &&
      (erase ? entry_after[HZ_ECNT_LO+:9] != '0 : (entry_after[HZ_PCNT_LO+:9] != '0 && page_covered)));

  // A completion finds its entry with a count to take
  a_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      op == OP_LEAVE |-> ok && (erase ? entry_before[HZ_ECNT_LO+:9] != '0 : entry_before[HZ_PCNT_LO+:9] != '0));

endmodule

bind mnf_sched_hz mnf_sched_hz_prop_chk #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W),
    .ROW_W  (ROW_W)
) u_prop_chk (
    .clk  (mnf_sched_pipe.clk),
    // the pipeline's stage registers hold random values until the first reset edge
    .rst_n(mnf_sched_pipe.rst_n),
    .*
);
