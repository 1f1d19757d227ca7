`include "mnf_defs.vh"

// Members of an open multi-plane group of one LUN context
//
// Every plane confirmed with 32h, 11h or D1h leaves its tag here, and a read
// plane also its row, codewords, buffer addresses and flags. After the last
// plane's tR the read members come out one at a time in group order, the
// stored ones first and the head last.
module mnf_seq_group (
    input wire clk,
    input wire rst_n,

    // a plane taken off the queue
    input wire        store,
    input wire        store_read,
    input wire [ 8:0] store_tag,
    input wire [19:0] store_row,
    input wire [ 3:0] store_mask,
    input wire [55:0] store_units,
    input wire        store_preset,
    input wire [ 1:0] store_purpose,
    input wire        store_nocrc,
    input wire        store_norcv,

    // group state kept by the context
    input wire [1:0] count,
    input wire       group_read,
    input wire       alloc_on,

    // data output plane by plane
    input  wire        out_start,
    input  wire        out_next,
    input  wire        out_clear,
    output reg  [ 1:0] out_member,
    output wire        out_stored,
    output wire [19:0] out_row,
    output wire [ 8:0] out_tag,
    output wire [ 1:0] out_purpose,
    output wire        out_nocrc,
    output wire        out_norcv,
    output wire [ 3:0] first_mask,
    output wire        first_preset,
    output wire [55:0] first_units,
    output wire [ 3:0] after_mask,
    output wire        after_preset,
    output wire [55:0] after_units,

    // the head operation, which follows the stored members
    input wire [19:0] head_row,
    input wire [ 8:0] head_tag,
    input wire [ 3:0] head_mask,
    input wire [55:0] head_units,
    input wire        head_preset,

    // lookup for the report
    input  wire [1:0] member,
    output wire [8:0] member_tag,
    output wire [3:0] member_mask,

    // the stored members of a program group that goes into the array as a cache group
    output wire [26:0] program_tags
);

  reg [ 35:0] tags_reg;
  reg [ 59:0] rows_reg;
  reg [ 11:0] masks_reg;
  reg [167:0] units_reg;
  reg [  2:0] preset_reg;
  reg [  5:0] purpose_reg;
  reg [  2:0] nocrc_reg;
  reg [  2:0] norcv_reg;

  // Output selection
  assign out_stored = group_read && alloc_on && (out_member != count);
  assign out_row = out_stored ? rows_reg[20*out_member+:20] : head_row;
  assign out_tag = out_stored ? tags_reg[9*out_member+:9] : head_tag;
  assign out_purpose = purpose_reg[2*out_member+:2];
  assign out_nocrc = nocrc_reg[out_member];
  assign out_norcv = norcv_reg[out_member];
  assign first_mask = masks_reg[3:0];
  assign first_preset = preset_reg[0];
  assign first_units = units_reg[55:0];
  wire [1:0] after_member = out_member + 2'd1;
  wire after_stored = (after_member != count);
  assign after_mask   = after_stored ? masks_reg[4*after_member+:4] : head_mask;
  assign after_preset = after_stored ? preset_reg[after_member] : head_preset;
  assign after_units  = after_stored ? units_reg[56*after_member+:56] : head_units;

  assign member_tag   = tags_reg[9*member+:9];
  assign program_tags = tags_reg[26:0];
  assign member_mask  = masks_reg[4*member+:4];

  always @(posedge clk) begin
    if (!rst_n) begin
      tags_reg    <= 36'd0;
      rows_reg    <= 60'd0;
      masks_reg   <= 12'd0;
      units_reg   <= 168'd0;
      preset_reg  <= 3'd0;
      purpose_reg <= 6'd0;
      nocrc_reg   <= 3'd0;
      norcv_reg   <= 3'd0;
      out_member  <= 2'd0;
    end else begin
      // Planes as they leave the queue
      if (store) begin
        tags_reg[9*count+:9] <= store_tag;
        if (store_read) begin
          rows_reg[20*count+:20]  <= store_row;
          masks_reg[4*count+:4]   <= store_mask;
          units_reg[56*count+:56] <= store_units;
          preset_reg[count]       <= store_preset;
          purpose_reg[2*count+:2] <= store_purpose;
          nocrc_reg[count]        <= store_nocrc;
          norcv_reg[count]        <= store_norcv;
        end
      end

      // Output order
      if (out_start) out_member <= 2'd0;
      if (out_next) begin
        masks_reg[4*out_member+:4] <= 4'd0;
        out_member                 <= after_member;
      end
      if (out_clear) out_member <= 2'd0;
    end
  end

endmodule
