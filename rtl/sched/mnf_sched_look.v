// Hazard row lookup: read hold and room for a write of one row, and the
// compares of a read's marks against the LUN's write counts
module mnf_sched_look #(
    parameter ENTRIES = 8,
    parameter ENTRY_W = 48,
    parameter ROW_W   = 20,
    parameter MARK_W  = 11
) (
    input  wire [ENTRIES*ENTRY_W-1:0] hz,
    input  wire [          ROW_W-1:0] row,
    output reg                        held,
    output reg                        room,

    input  wire [MARK_W-1:0] overflow_out,
    input  wire [MARK_W-1:0] overflow_mark,
    input  wire [MARK_W-1:0] oldest_write,
    input  wire [MARK_W-1:0] head_write,
    input  wire [MARK_W-1:0] write_mark,
    output wire              claim_wait,
    output wire              earlier_write,
    output wire              head_before
);

  // Entry fields
  localparam HZ_VALID = 0;
  localparam HZ_ALL = 1;
  localparam HZ_BLK_LO = 2;
  localparam HZ_BLK_W = 12;
  localparam HZ_LO_LO = 14;
  localparam HZ_HI_LO = 22;
  localparam HZ_PAGE_W = 8;
  localparam HZ_PCNT_LO = 30;
  localparam HZ_ECNT_LO = 39;
  localparam HZ_CNT_W = 9;

  wire    [ HZ_BLK_W-1:0] block = row[ROW_W-1:HZ_PAGE_W];
  wire    [HZ_PAGE_W-1:0] page = row[HZ_PAGE_W-1:0];

  reg     [  ENTRY_W-1:0] entry;
  reg                     match;
  reg                     in_range;
  integer                 i;

  always @* begin
    held = 1'b0;
    room = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      entry = hz[i*ENTRY_W+:ENTRY_W];
      match = entry[HZ_VALID] && (entry[HZ_BLK_LO+:HZ_BLK_W] == block);
      in_range = (entry[HZ_LO_LO+:HZ_PAGE_W] <= page) && (page <= entry[HZ_HI_LO+:HZ_PAGE_W]);
      if (match && ((entry[HZ_ECNT_LO+:HZ_CNT_W] != {HZ_CNT_W{1'b0}}) ||
                    ((entry[HZ_PCNT_LO+:HZ_CNT_W] != {HZ_CNT_W{1'b0}}) &&
                     (entry[HZ_ALL] || in_range)))) begin
        held = 1'b1;
      end
      if (match || !entry[HZ_VALID]) room = 1'b1;
    end
  end

  // Marks
  //
  // Each compare takes the sign of a difference, counted in writes. A read
  // and the writes fetched before it that are still pending hold distinct
  // tags, and the oldest write counted may be up to three completed group
  // members older than that, so a read is at most 514 writes ahead of a
  // count. Only the later members of a group and one claim of a write
  // fetched after a read go before it, so the read is at most four behind.
  // Two bits more than the tag width keep the sign exact.
  wire [MARK_W-1:0] claim_lead = overflow_out - overflow_mark;
  wire [MARK_W-1:0] write_lead = oldest_write - write_mark;
  wire [MARK_W-1:0] head_lead = head_write - write_mark;

  assign claim_wait = claim_lead[MARK_W-1];
  assign earlier_write = write_lead[MARK_W-1];
  assign head_before = head_lead[MARK_W-1];

endmodule
