// Unit ownership proof of mnf_buf_alloc
`include "mnf_defs.vh"

module mnf_buf_alloc_fv (
    input wire                             clk,
    input wire                             rst_n,
    input wire [             `MNF_NCH-1:0] ualloc_valid,
    input wire [             `MNF_NCH-1:0] ufree_valid,
    input wire [`MNF_NCH*`MNF_BADDR_W-1:0] ufree_addr,
    input wire [             `MNF_NCH-1:0] udrop_valid,
    input wire [          `MNF_NCH*56-1:0] udrop_addr,
    input wire [             `MNF_NCH-1:0] stage_req,
    input wire                             stage_free_valid,
    input wire [            `MNF_CH_W-1:0] stage_free_chan,
    input wire [        `MNF_UNITS_CH-1:0] stage_free_mask,
    input wire [                      1:0] addr_free_valid,
    input wire [       2*`MNF_BADDR_W-1:0] addr_free_addr,
    input wire [             `MNF_NCH-1:0] hold,
    input wire [             `MNF_NCH-1:0] free_all
);

  localparam NCH = `MNF_NCH;
  localparam UNITS = `MNF_UNITS_CH;
  localparam UNIT_W = `MNF_UNIT_W;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam ALL = NCH * UNITS;

  wire [NCH-1:0] ualloc_ready;
  wire [NCH*ADDR_W-1:0] ualloc_addr;
  wire [NCH-1:0] stage_grant;
  wire [NCH*UNIT_W-1:0] stage_unit;

  mnf_buf_alloc dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ualloc_valid    (ualloc_valid),
      .ualloc_ready    (ualloc_ready),
      .ualloc_addr     (ualloc_addr),
      .udrop_valid     (udrop_valid),
      .udrop_addr      (udrop_addr),
      .ufree_valid     (ufree_valid),
      .ufree_addr      (ufree_addr),
      .stage_req       (stage_req),
      .stage_grant     (stage_grant),
      .stage_unit      (stage_unit),
      .stage_free_valid(stage_free_valid),
      .stage_free_chan (stage_free_chan),
      .stage_free_mask (stage_free_mask),
      .addr_free_valid (addr_free_valid),
      .addr_free_addr  (addr_free_addr),
      .hold            (hold),
      .free_all        (free_all)
  );

  // Reset in the first cycle, and at any time after
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  wire checking = rst_n && !first_reg;

  // Unit masks of every event, unit index c * UNITS + u
  reg [ALL-1:0] seq_grant;
  reg [ALL-1:0] stage_taken;
  reg [ALL-1:0] seq_freed;
  reg [ALL-1:0] seq_dropped;
  reg [ALL-1:0] addr_freed0;
  reg [ALL-1:0] addr_freed1;
  reg [ALL-1:0] stage_freed;
  reg [ALL-1:0] channel_all;
  reg [NCH-1:0] seq_addr_ok;
  integer c;
  integer u;
  integer k;

  always @* begin
    seq_grant      = {ALL{1'b0}};
    stage_taken    = {ALL{1'b0}};
    seq_freed      = {ALL{1'b0}};
    seq_dropped    = {ALL{1'b0}};
    addr_freed0    = {ALL{1'b0}};
    addr_freed1    = {ALL{1'b0}};
    stage_freed    = {ALL{1'b0}};
    channel_all    = {ALL{1'b0}};
    seq_addr_ok    = {NCH{1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      for (u = 0; u < UNITS; u = u + 1) begin
        if (ualloc_valid[c] && ualloc_ready[c] &&
            ualloc_addr[c*ADDR_W+:ADDR_W] == c * `MNF_REG_CHAN_SIZE + u * `MNF_CW_WORDS) begin
          seq_grant[c*UNITS+u] = 1'b1;
          seq_addr_ok[c] = 1'b1;
        end
        if (ufree_valid[c] &&
            ufree_addr[c*ADDR_W+:ADDR_W] == c * `MNF_REG_CHAN_SIZE + u * `MNF_CW_WORDS) begin
          seq_freed[c*UNITS+u] = 1'b1;
        end
        for (k = 0; k < 4; k = k + 1) begin
          if (udrop_valid[c] &&
              udrop_addr[c*56+k*14+:ADDR_W] == c * `MNF_REG_CHAN_SIZE + u * `MNF_CW_WORDS) begin
            seq_dropped[c*UNITS+u] = 1'b1;
          end
        end
        if (addr_free_valid[0] && addr_free_addr[0+:ADDR_W] == c * `MNF_REG_CHAN_SIZE + u * `MNF_CW_WORDS) begin
          addr_freed0[c*UNITS+u] = 1'b1;
        end
        if (addr_free_valid[1] &&
            addr_free_addr[ADDR_W+:ADDR_W] == c * `MNF_REG_CHAN_SIZE + u * `MNF_CW_WORDS) begin
          addr_freed1[c*UNITS+u] = 1'b1;
        end
        if (stage_free_valid && stage_free_chan == c && stage_free_mask[u]) begin
          stage_freed[c*UNITS+u] = 1'b1;
        end
        if (free_all[c]) channel_all[c*UNITS+u] = 1'b1;
      end
      if (stage_grant[c]) stage_taken[c*UNITS+stage_unit[c*UNIT_W+:UNIT_W]] = 1'b1;
    end
  end

  // Ownership as the other units see it, and frees on their way in
  reg  [ALL-1:0] owned_reg;
  reg  [ALL-1:0] pending_reg;
  wire [ALL-1:0] granted = seq_grant | stage_taken;
  wire [ALL-1:0] freed_now = seq_freed | seq_dropped | addr_freed0 | addr_freed1 | stage_freed;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg   <= {ALL{1'b0}};
      pending_reg <= {ALL{1'b0}};
    end else begin
      owned_reg   <= (owned_reg | granted) & ~freed_now & ~channel_all;
      pending_reg <= seq_freed | seq_dropped | addr_freed0 | addr_freed1;
    end
  end

  reg [NCH-1:0] seq_addr_free_hit;

  always @* begin
    for (c = 0; c < NCH; c = c + 1) seq_addr_free_hit[c] = |seq_freed[c*UNITS+:UNITS];
  end

  // Owners free only what they hold, one free per unit at a time. A channel
  // reset frees its units while the channel is held, and no owner frees one
  // of them in that cycle.
  always @* begin
    if (!first_reg && rst_n) begin
      assume ((ufree_valid & ~seq_addr_free_hit) == {NCH{1'b0}});
      assume (!addr_free_valid[0] || (|addr_freed0));
      assume (!addr_free_valid[1] || (|addr_freed1));
      assume (!stage_free_valid || stage_free_chan < NCH);
      assume ((freed_now & ~owned_reg) == {ALL{1'b0}});
      assume ((seq_freed & addr_freed0) == 0 && (seq_freed & addr_freed1) == 0 &&
              (seq_freed & stage_freed) == 0 && (addr_freed0 & addr_freed1) == 0 &&
              (addr_freed0 & stage_freed) == 0 && (addr_freed1 & stage_freed) == 0);
      assume ((seq_dropped & (seq_freed | addr_freed0 | addr_freed1 | stage_freed)) == {ALL{1'b0}});
      assume ((free_all & ~hold) == {NCH{1'b0}});
      assume ((channel_all & (seq_freed | seq_dropped | addr_freed0 | addr_freed1)) == {ALL{1'b0}});
    end
  end

  // Last contested grant of each channel went to the stager. Seq wins the
  // first one after a reset.
  reg [NCH-1:0] stager_won_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stager_won_reg <= {NCH{1'b1}};
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (free_all[c]) stager_won_reg[c] <= 1'b1;
        else if (ualloc_valid[c] && stage_req[c] && (ualloc_ready[c] || stage_grant[c]))
          stager_won_reg[c] <= stage_grant[c];
      end
    end
  end

  // Grants: only units nobody holds, each to one owner, one a cycle, none
  // while held. A unit is never left free while one side wants it, and when
  // both wait the grants alternate, so neither waits more than one grant of
  // its channel for the other.
  always @(posedge clk) begin
    if (checking) begin
      p_seq_addr : assert ((ualloc_valid & ualloc_ready & ~seq_addr_ok) == {NCH{1'b0}});
      p_one_grant : assert ((ualloc_ready & stage_grant) == {NCH{1'b0}});
      p_alternate :
      assert ((ualloc_valid & stage_req & ~stager_won_reg & ualloc_ready) == {NCH{1'b0}} &&
          (ualloc_valid & stage_req & stager_won_reg & stage_grant) == {NCH{1'b0}});
      p_exclusive :
      assert ((granted & (owned_reg | pending_reg)) == {ALL{1'b0}} &&
          (seq_grant & stage_taken) == {ALL{1'b0}});
      p_hold : assert (((ualloc_ready | stage_grant) & hold) == {NCH{1'b0}});
    end
  end

  // Reachability: unit 0 of channel 0 freed by DMA out and granted to seq
  // again while the stager waits
  reg dma_freed_reg;

  always @(posedge clk) begin
    if (!rst_n) dma_freed_reg <= 1'b0;
    else if (addr_freed0[0] || addr_freed1[0]) dma_freed_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (checking) begin
      c_regrant : cover (dma_freed_reg && seq_grant[0] && stage_req[0]);
      c_drop : cover (|seq_dropped);
      c_alternate : cover (stager_won_reg[0] && ualloc_valid[0] && stage_req[0] && ualloc_ready[0]);
    end
  end

  // Every unit is held, on its way back, or free, and a free unit is held by
  // nobody
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_chan
      wire [UNITS-1:0] free_mask = dut.g_chan[ch].free_reg;
      wire [UNITS-1:0] owned = owned_reg[ch*UNITS+:UNITS];
      wire [UNITS-1:0] pending = pending_reg[ch*UNITS+:UNITS];

      always @(posedge clk) begin
        if (checking) begin
          p_kept : assert ((free_mask | owned | pending) == {UNITS{1'b1}});
          p_free_unowned :
          assert ((free_mask & owned) == {UNITS{1'b0}} && (owned & pending) == {UNITS{1'b0}});
          p_pending : assert (dut.g_chan[ch].freed == (pending | stage_freed[ch*UNITS+:UNITS]));
          p_turn : assert (dut.g_chan[ch].turn_reg == !stager_won_reg[ch]);
          p_no_idle :
          assert (hold[ch] || free_mask == {UNITS{1'b0}} ||
              !(ualloc_valid[ch] || stage_req[ch]) || ualloc_ready[ch] || stage_grant[ch]);
        end
      end
    end
  endgenerate

endmodule
