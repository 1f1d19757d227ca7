// Channel unit allocator
//
// Each channel hands out its eight codeword units from a free mask, one unit
// a cycle, either to seq or to the stager. When both wait, the contested
// grants alternate between them. Units come back from seq, from the stager
// after a staging error, from DMA out (address matched against the 64 unit
// bases one cycle after the event) and all at once at the end of a channel
// reset.
`include "mnf_defs.vh"

module mnf_buf_alloc (
    input  wire                              clk,
    input  wire                              rst_n,
    // seq requests
    input  wire [              `MNF_NCH-1:0] ualloc_valid,
    output wire [              `MNF_NCH-1:0] ualloc_ready,
    output wire [ `MNF_NCH*`MNF_BADDR_W-1:0] ualloc_addr,
    // Units of staged programs that seq will not send, four at a time
    input  wire [              `MNF_NCH-1:0] udrop_valid,
    input  wire [           `MNF_NCH*56-1:0] udrop_addr,
    input  wire [              `MNF_NCH-1:0] ufree_valid,
    input  wire [ `MNF_NCH*`MNF_BADDR_W-1:0] ufree_addr,
    // Stager requests, one unit at a time
    input  wire [              `MNF_NCH-1:0] stage_req,
    output wire [              `MNF_NCH-1:0] stage_grant,
    output wire [  `MNF_NCH*`MNF_UNIT_W-1:0] stage_unit,
    input  wire                              stage_free_valid,
    input  wire [             `MNF_CH_W-1:0] stage_free_chan,
    input  wire [         `MNF_UNITS_CH-1:0] stage_free_mask,
    // Frees by address from DMA out
    input  wire [                       1:0] addr_free_valid,
    input  wire [        2*`MNF_BADDR_W-1:0] addr_free_addr,
    // Channel reset
    input  wire [              `MNF_NCH-1:0] hold,
    input  wire [              `MNF_NCH-1:0] free_all,
    // Every unit free, for the XOR context release
    output wire [  `MNF_NCH*`MNF_UNITS_CH-1:0] unit_freed
);

  localparam NCH = `MNF_NCH;
  localparam UNITS = `MNF_UNITS_CH;
  localparam UNIT_W = `MNF_UNIT_W;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam CHAN_WORDS = `MNF_REG_CHAN_SIZE;
  localparam UNIT_WORDS = `MNF_CW_WORDS;

  function [UNIT_W-1:0] lowest;
    input [UNITS-1:0] mask;
    integer bit_index;
    begin
      lowest = {UNIT_W{1'b0}};
      for (bit_index = UNITS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (mask[bit_index]) lowest = bit_index[UNIT_W-1:0];
      end
    end
  endfunction

  // Registered frees
  reg [           1:0] afree_valid_reg;
  reg [  2*ADDR_W-1:0] afree_addr_reg;
  reg [       NCH-1:0] ufree_valid_reg;
  reg [NCH*ADDR_W-1:0] ufree_addr_reg;
  reg [       NCH-1:0] udrop_valid_reg;
  reg [    NCH*56-1:0] udrop_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      afree_valid_reg <= 2'd0;
      ufree_valid_reg <= {NCH{1'b0}};
      udrop_valid_reg <= {NCH{1'b0}};
    end else begin
      afree_valid_reg <= addr_free_valid;
      ufree_valid_reg <= ufree_valid;
      udrop_valid_reg <= udrop_valid;
    end
  end

  always @(posedge clk) begin
    afree_addr_reg <= addr_free_addr;
    ufree_addr_reg <= ufree_addr;
    udrop_addr_reg <= udrop_addr;
  end

  genvar c;
  genvar u;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_chan
      reg  [UNITS-1:0] free_reg;
      reg              turn_reg;
      wire [UNITS-1:0] freed;

      // Unit base match
      for (u = 0; u < UNITS; u = u + 1) begin : g_unit
        localparam [ADDR_W-1:0] BASE = c * CHAN_WORDS + u * UNIT_WORDS;
        wire dropped = udrop_valid_reg[c] &&
            ((udrop_addr_reg[c*56+:ADDR_W] == BASE) || (udrop_addr_reg[c*56+14+:ADDR_W] == BASE) ||
             (udrop_addr_reg[c*56+28+:ADDR_W] == BASE) || (udrop_addr_reg[c*56+42+:ADDR_W] == BASE));
        assign freed[u] = dropped || (ufree_valid_reg[c] && (ufree_addr_reg[c*ADDR_W+:ADDR_W] == BASE)) ||
            (afree_valid_reg[0] && (afree_addr_reg[0+:ADDR_W] == BASE)) ||
            (afree_valid_reg[1] && (afree_addr_reg[ADDR_W+:ADDR_W] == BASE)) ||
            (stage_free_valid && (stage_free_chan == c) && stage_free_mask[u]);
      end

      // Take decisions
      wire seq_want = ualloc_valid[c] && !hold[c];
      wire stage_want = stage_req[c] && !hold[c];
      wire any_free = |free_reg;
      wire contested = seq_want && stage_want;
      wire stage_take = stage_want && any_free && (!seq_want || turn_reg);
      wire seq_take = seq_want && any_free && (!stage_want || !turn_reg);

      wire [UNIT_W-1:0] next_unit = lowest(free_reg);
      wire [UNITS-1:0] taken = {{(UNITS - 1) {1'b0}}, seq_take || stage_take} << next_unit;

      always @(posedge clk) begin
        if (!rst_n || free_all[c]) begin
          free_reg <= {UNITS{1'b1}};
          turn_reg <= 1'b0;
        end else begin
          free_reg <= (free_reg & ~taken) | freed;
          if (contested && any_free) turn_reg <= !turn_reg;
        end
      end

      assign unit_freed[c*UNITS+:UNITS] = freed | {UNITS{free_all[c]}};
      assign ualloc_ready[c] = seq_take;
      assign ualloc_addr[c*ADDR_W+:ADDR_W] = c * CHAN_WORDS +
          {4'd0, next_unit, 7'd0} + {7'd0, next_unit, 4'd0};
      assign stage_grant[c] = stage_take;
      assign stage_unit[c*UNIT_W+:UNIT_W] = next_unit;
    end
  endgenerate

endmodule
