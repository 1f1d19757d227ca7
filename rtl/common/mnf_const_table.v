// Constant table lookup as decoded logic
//
// Entry i is TABLE[i*WIDTH +: WIDTH]. Every output bit is an OR over the
// decoded index, so synthesis builds gates and never a ROM, which the flow
// refuses above 4,096 bits. An index past the last entry reads zero.
module mnf_const_table #(
    parameter ENTRIES = 144,
    parameter WIDTH = 8,
    parameter INDEX_W = 8,
    parameter [ENTRIES*WIDTH-1:0] TABLE = {ENTRIES * WIDTH{1'b0}}
) (
    input  wire [INDEX_W-1:0] index,
    output wire [  WIDTH-1:0] entry
);

  wire [ENTRIES-1:0] hit;

  genvar slot;
  genvar position;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_hit
      localparam [INDEX_W-1:0] VALUE = slot;
      assign hit[slot] = (index == VALUE);
    end

    for (position = 0; position < WIDTH; position = position + 1) begin : g_bit
      wire [ENTRIES-1:0] column;
      for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_slot
        assign column[slot] = TABLE[slot*WIDTH+position];
      end
      assign entry[position] = |(hit & column);
    end
  endgenerate

endmodule
