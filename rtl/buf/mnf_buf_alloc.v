// Channel unit allocator
//
// Each channel hands out its eight codeword units from a free mask, one at a
// time to seq and four at once to the stager. When both wait, the freed units
// alternate between them, the stager's share being held back in a reserve
// count until it reaches four. Units come back from seq, from the stager after
// a staging error, from DMA out (address matched against the 64 unit bases
// one cycle after the event) and all at once at the end of a channel reset.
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
    // Stager requests, four units at a time
    input  wire [              `MNF_NCH-1:0] stage_req,
    output wire [              `MNF_NCH-1:0] stage_grant,
    output wire [`MNF_NCH*4*`MNF_UNIT_W-1:0] stage_unit,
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
  localparam STAGE_UNITS = 4;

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

  function [3:0] popcount;
    input [UNITS-1:0] mask;
    integer bit_index;
    begin
      popcount = 4'd0;
      for (bit_index = 0; bit_index < UNITS; bit_index = bit_index + 1) begin
        popcount = popcount + {3'd0, mask[bit_index]};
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
      reg  [      2:0] reserve_reg;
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
      wire [3:0] free_count = popcount(free_reg);
      wire seq_want = ualloc_valid[c] && !hold[c];
      wire stage_want = stage_req[c] && !hold[c];
      wire spare = free_count > {1'b0, reserve_reg};
      wire               stage_take = stage_want && (free_count >= STAGE_UNITS) &&
          (!seq_want || (reserve_reg == STAGE_UNITS) || (free_count > STAGE_UNITS));
      wire               reserve_add = stage_want && seq_want && !stage_take && turn_reg &&
          spare && (reserve_reg < STAGE_UNITS);
      wire               seq_take = seq_want && !stage_take && spare &&
          !(stage_want && turn_reg && (reserve_reg < STAGE_UNITS));

      wire [UNIT_W-1:0] seq_unit = lowest(free_reg);
      wire [UNITS-1:0] mask1 = free_reg & (free_reg - 1'b1);
      wire [UNITS-1:0] mask2 = mask1 & (mask1 - 1'b1);
      wire [UNITS-1:0] mask3 = mask2 & (mask2 - 1'b1);
      wire [UNITS-1:0] mask4 = mask3 & (mask3 - 1'b1);
      wire [UNITS-1:0] seq_taken = {{(UNITS - 1) {1'b0}}, seq_take} << seq_unit;
      wire [UNITS-1:0] stage_taken = stage_take ? (free_reg & ~mask4) : {UNITS{1'b0}};

      always @(posedge clk) begin
        if (!rst_n || free_all[c]) begin
          free_reg    <= {UNITS{1'b1}};
          reserve_reg <= 3'd0;
          turn_reg    <= 1'b0;
        end else begin
          free_reg <= (free_reg & ~seq_taken & ~stage_taken) | freed;
          if (stage_take || !stage_want) begin
            reserve_reg <= 3'd0;
          end else if (reserve_add) begin
            reserve_reg <= reserve_reg + 3'd1;
          end
          if (stage_take || reserve_add) begin
            turn_reg <= 1'b0;
          end else if (seq_take && stage_want) begin
            turn_reg <= 1'b1;
          end
        end
      end

      assign unit_freed[c*UNITS+:UNITS] = freed | {UNITS{free_all[c]}};
      assign ualloc_ready[c] = seq_take;
      assign ualloc_addr[c*ADDR_W+:ADDR_W] = c * CHAN_WORDS +
          {4'd0, seq_unit, 7'd0} + {7'd0, seq_unit, 4'd0};
      assign stage_grant[c] = stage_take;
      assign stage_unit[c*4*UNIT_W+:4*UNIT_W] = {
        lowest(mask3), lowest(mask2), lowest(mask1), seq_unit
      };
    end
  endgenerate

endmodule
