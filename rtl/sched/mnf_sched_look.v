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

// Lookup on the row as this event's own update will leave it
//
// The inputs are the row before the update and the update itself (op,
// erase, op_row, as given to mnf_sched_hz, and a claim as overflow_step).
// Each entry is looked up both unchanged and as the update would leave it,
// and the targeted entry picks the second, so the hazard row update is not
// in series with the compares. The answers equal those of mnf_sched_look on
// the updated row.
/* verilator lint_off DECLFILENAME */
module mnf_sched_look_ahead #(
    parameter ENTRIES = 8,
    parameter ENTRY_W = 48,
    parameter ROW_W   = 20,
    parameter MARK_W  = 11
) (
    input  wire [ENTRIES*ENTRY_W-1:0] hz,
    input  wire [                1:0] op,
    input  wire                       erase,
    input  wire [          ROW_W-1:0] op_row,
    input  wire [          ROW_W-1:0] row,
    output reg                        held,
    output reg                        room,

    input  wire [MARK_W-1:0] overflow_out,
    input  wire              overflow_step,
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
  localparam [1:0] HZ_OP_ENTER = 2'd1;
  localparam [1:0] HZ_OP_LEAVE = 2'd2;
  localparam [HZ_CNT_W-1:0] CNT_ONE = 1;
  localparam [HZ_CNT_W-1:0] CNT_FULL = {HZ_CNT_W{1'b1}};
  localparam [HZ_PAGE_W-1:0] PAGE_LAST = {HZ_PAGE_W{1'b1}};

  wire    [ HZ_BLK_W-1:0] block = row[ROW_W-1:HZ_PAGE_W];
  wire    [HZ_PAGE_W-1:0] page = row[HZ_PAGE_W-1:0];
  wire    [ HZ_BLK_W-1:0] op_block = op_row[ROW_W-1:HZ_PAGE_W];
  wire    [HZ_PAGE_W-1:0] op_page = op_row[HZ_PAGE_W-1:0];
  wire                    same_block = (op_block == block);
  wire                    enter = (op == HZ_OP_ENTER);
  wire                    leave = (op == HZ_OP_LEAVE);

  reg     [  ENTRY_W-1:0] scan;
  reg     [  ENTRY_W-1:0] entry;
  reg     [ENTRIES-1:0]   valid;
  reg     [ENTRIES-1:0]   op_match;
  reg     [ENTRIES-1:0]   first_free;
  reg     [ENTRIES-1:0]   target;
  reg     [ENTRIES-1:0]   held_old;
  reg     [ENTRIES-1:0]   room_old;
  reg     [ENTRIES-1:0]   held_new;
  reg     [ENTRIES-1:0]   room_new;
  reg                     match;
  reg                     new_entry;
  reg                     lo_below;
  reg                     lo_under;
  reg                     hi_above;
  reg                     erases;
  reg                     programs;
  reg                     in_range;
  integer                 i;

  // Entry the update lands on, as in mnf_sched_hz
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      scan = hz[i*ENTRY_W+:ENTRY_W];
      valid[i] = scan[HZ_VALID];
      op_match[i] = scan[HZ_VALID] && (scan[HZ_BLK_LO+:HZ_BLK_W] == op_block);
    end
    first_free = ~valid & ~(~valid - 1'b1);
    if (enter) target = (|op_match) ? op_match : first_free;
    else if (leave) target = op_match;
    else target = {ENTRIES{1'b0}};
  end

  // Each entry as it is and as the update leaves it
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      entry = hz[i*ENTRY_W+:ENTRY_W];
      new_entry = !entry[HZ_VALID];
      lo_below = (entry[HZ_LO_LO+:HZ_PAGE_W] <= page);
      lo_under = (entry[HZ_LO_LO+:HZ_PAGE_W] < page);
      hi_above = (page <= entry[HZ_HI_LO+:HZ_PAGE_W]);

      match = entry[HZ_VALID] && (entry[HZ_BLK_LO+:HZ_BLK_W] == block);
      held_old[i] = match && ((entry[HZ_ECNT_LO+:HZ_CNT_W] != {HZ_CNT_W{1'b0}}) ||
                              ((entry[HZ_PCNT_LO+:HZ_CNT_W] != {HZ_CNT_W{1'b0}}) &&
                               (entry[HZ_ALL] || (lo_below && hi_above))));
      room_old[i] = match || !entry[HZ_VALID];

      // A targeted entry always holds op_block afterwards, unless a leave
      // empties it.
      erases = 1'b0;
      programs = 1'b0;
      in_range = 1'b0;
      if (enter && erase) begin
        erases = new_entry || (entry[HZ_ECNT_LO+:HZ_CNT_W] != CNT_FULL);
        programs = !new_entry && (entry[HZ_PCNT_LO+:HZ_CNT_W] != {HZ_CNT_W{1'b0}});
        in_range = !new_entry && (entry[HZ_ALL] || (lo_below && hi_above));
      end else if (enter) begin
        erases = !new_entry && (entry[HZ_ECNT_LO+:HZ_CNT_W] != {HZ_CNT_W{1'b0}});
        programs = new_entry || (entry[HZ_PCNT_LO+:HZ_CNT_W] != CNT_FULL);
        if (new_entry) in_range = (page == op_page);
        else if (entry[HZ_PCNT_LO+:HZ_CNT_W] == {HZ_CNT_W{1'b0}})
          in_range = entry[HZ_ALL] || (page == op_page);
        else
          in_range = entry[HZ_ALL] ||
                     ((lo_below || (op_page <= page)) && (hi_above || (page <= op_page)));
      end else if (erase) begin
        erases = (entry[HZ_ECNT_LO+:HZ_CNT_W] != CNT_ONE);
        programs = (entry[HZ_PCNT_LO+:HZ_CNT_W] != {HZ_CNT_W{1'b0}});
        in_range = entry[HZ_ALL] || (lo_below && hi_above);
      end else begin
        erases = (entry[HZ_ECNT_LO+:HZ_CNT_W] != {HZ_CNT_W{1'b0}});
        programs = (entry[HZ_PCNT_LO+:HZ_CNT_W] != CNT_ONE);
        if ((op_page == entry[HZ_LO_LO+:HZ_PAGE_W]) && (op_page != PAGE_LAST))
          in_range = entry[HZ_ALL] || (lo_under && hi_above);
        else in_range = entry[HZ_ALL] || (lo_below && hi_above);
      end
      held_new[i] = same_block && (erases || (programs && in_range));
      room_new[i] = same_block || (leave && !erases && !programs);
    end
  end

  always @* begin
    held = |((target & held_new) | (~target & held_old));
    room = |((target & room_new) | (~target & room_old));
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
  //
  // A claim in this event moves the overflow count on by one. Both leads
  // are formed from the count before it, so the claim only picks one.
  wire [MARK_W-1:0] claim_lead = overflow_out - overflow_mark;
  wire [MARK_W-1:0] claim_lead_step = overflow_out - overflow_mark + 1'b1;
  wire [MARK_W-1:0] write_lead = oldest_write - write_mark;
  wire [MARK_W-1:0] head_lead = head_write - write_mark;

  assign claim_wait = overflow_step ? claim_lead_step[MARK_W-1] : claim_lead[MARK_W-1];
  assign earlier_write = write_lead[MARK_W-1];
  assign head_before = head_lead[MARK_W-1];

endmodule
/* verilator lint_on DECLFILENAME */
