// Unit ownership properties of the channel unit allocator, the same ones the
// formal proof establishes

module mnf_buf_alloc_prop_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic [              `MNF_NCH-1:0] ualloc_valid,
    input logic [              `MNF_NCH-1:0] ualloc_ready,
    input logic [ `MNF_NCH*`MNF_BADDR_W-1:0] ualloc_addr,
    input logic [              `MNF_NCH-1:0] ufree_valid,
    input logic [ `MNF_NCH*`MNF_BADDR_W-1:0] ufree_addr,
    input logic [              `MNF_NCH-1:0] udrop_valid,
    input logic [           `MNF_NCH*56-1:0] udrop_addr,
    input logic [              `MNF_NCH-1:0] stage_grant,
    input logic [  `MNF_NCH*`MNF_UNIT_W-1:0] stage_unit,
    input logic                              stage_free_valid,
    input logic [             `MNF_CH_W-1:0] stage_free_chan,
    input logic [         `MNF_UNITS_CH-1:0] stage_free_mask,
    input logic [                       1:0] addr_free_valid,
    input logic [        2*`MNF_BADDR_W-1:0] addr_free_addr,
    input logic [              `MNF_NCH-1:0] hold,
    input logic [              `MNF_NCH-1:0] free_all,
    input logic [`MNF_NCH*`MNF_UNITS_CH-1:0] free_mask
);

  localparam NCH = `MNF_NCH;
  localparam UNITS = `MNF_UNITS_CH;
  localparam AW = `MNF_BADDR_W;
  localparam ALL = NCH * UNITS;

  function automatic logic [AW-1:0] base(int c, int u);
    return AW'(c * `MNF_REG_CHAN_SIZE + u * `MNF_CW_WORDS);
  endfunction

  // Unit masks of every event
  logic [ALL-1:0] seq_grant;
  logic [ALL-1:0] stage_taken;
  logic [ALL-1:0] addr_freed;
  logic [ALL-1:0] stage_freed;
  logic [ALL-1:0] channel_all;
  logic [ALL-1:0] freed_now;
  logic [NCH-1:0] seq_addr_ok;
  logic           distinct;
  logic           stage_distinct;
  int             unit;

  always_comb begin
    unit           = 0;
    seq_grant      = '0;
    stage_taken    = '0;
    addr_freed     = '0;
    stage_freed    = '0;
    channel_all    = '0;
    seq_addr_ok    = '0;
    distinct       = 1'b1;
    stage_distinct = 1'b1;
    for (int c = 0; c < NCH; c++) begin
      for (int u = 0; u < UNITS; u++) begin
        if (ualloc_valid[c] && ualloc_ready[c] && ualloc_addr[c*AW+:AW] == base(c, u)) begin
          seq_grant[c*UNITS+u] = 1'b1;
          seq_addr_ok[c] = 1'b1;
        end
        if (ufree_valid[c] && ufree_addr[c*AW+:AW] == base(c, u)) begin
          if (addr_freed[c*UNITS+u]) distinct = 1'b0;
          addr_freed[c*UNITS+u] = 1'b1;
        end
        for (int k = 0; k < 4; k++) begin
          if (udrop_valid[c] && udrop_addr[c*56+14*k+:AW] == base(c, u)) begin
            if (addr_freed[c*UNITS+u]) distinct = 1'b0;
            addr_freed[c*UNITS+u] = 1'b1;
          end
        end
        for (int i = 0; i < 2; i++) begin
          if (addr_free_valid[i] && addr_free_addr[i*AW+:AW] == base(c, u)) begin
            if (addr_freed[c*UNITS+u]) distinct = 1'b0;
            addr_freed[c*UNITS+u] = 1'b1;
          end
        end
        if (stage_free_valid && int'(stage_free_chan) == c && stage_free_mask[u]) begin
          stage_freed[c*UNITS+u] = 1'b1;
        end
        if (free_all[c]) channel_all[c*UNITS+u] = 1'b1;
      end
      if (stage_grant[c]) begin
        unit = c * UNITS + int'(stage_unit[c*`MNF_UNIT_W+:`MNF_UNIT_W]);
        if (stage_taken[unit]) stage_distinct = 1'b0;
        stage_taken[unit] = 1'b1;
      end
    end
    if ((addr_freed & stage_freed) != '0) distinct = 1'b0;
    freed_now = addr_freed | stage_freed;
  end

  // Ownership as the other units see it, and frees on their way in
  logic [ALL-1:0] owned;
  logic [ALL-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      pending <= '0;
    end else begin
      owned   <= (owned | seq_grant | stage_taken) & ~freed_now & ~channel_all;
      pending <= addr_freed;
    end
  end

  // Owners free only what they hold, once, and a channel reset frees its
  // units while the channel is held and no owner frees one of them
  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (freed_now & ~owned) == '0 && distinct);
  a_free_all_held :
  assert property (@(posedge clk) disable iff (!rst_n) (free_all & ~hold) == '0);
  a_free_all_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (channel_all & addr_freed) == '0);

  // Grants go only to units nobody holds, each to one owner, none while held
  a_stage_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) stage_distinct);
  a_seq_addr :
  assert property (@(posedge clk) disable iff (!rst_n) (ualloc_valid & ualloc_ready & ~seq_addr_ok) == '0);
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((seq_grant | stage_taken) & (owned | pending)) == '0 && (seq_grant & stage_taken) == '0);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ((ualloc_ready | stage_grant) & hold) == '0);

  // Every unit is held, on its way back, or free, and nobody holds a free one
  a_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (free_mask | owned | pending) == '1);
  a_free_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) (free_mask & owned) == '0);

endmodule

// The free masks live in the generate blocks, one per channel
bind mnf_buf_alloc mnf_buf_alloc_prop_chk u_prop_chk (
    .free_mask({
      g_chan[7].free_reg,
      g_chan[6].free_reg,
      g_chan[5].free_reg,
      g_chan[4].free_reg,
      g_chan[3].free_reg,
      g_chan[2].free_reg,
      g_chan[1].free_reg,
      g_chan[0].free_reg
    }),
    .*
);
