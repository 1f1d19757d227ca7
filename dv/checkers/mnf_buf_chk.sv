// Bound assertions for mnf_buf and its submodules
// The checkers of the submodules share this file with the unit's own.
/* verilator lint_off DECLFILENAME */

`include "mnf_defs.vh"

// AXI rules, handshake stability and reset at the unit ports
module mnf_buf_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            4:0] m_axi_awid,
    input logic [           63:0] m_axi_awaddr,
    input logic [            7:0] m_axi_awlen,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [`MNF_WORD_W-1:0] m_axi_wdata,
    input logic [`MNF_STRB_W-1:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic [            4:0] m_axi_arid,
    input logic [           63:0] m_axi_araddr,
    input logic [            7:0] m_axi_arlen,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic [            4:0] m_axi_rid,
    input logic                   m_axi_rlast,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready,
    input logic                   std_valid,
    input logic                   std_ready,
    input logic [ `MNF_STD_W-1:0] std_data,
    input logic                   prt_valid,
    input logic                   prt_ready,
    input logic [ `MNF_PRT_W-1:0] prt_data,
    input logic                   ej_valid,
    input logic                   ej_ready,
    input logic [  `MNF_EJ_W-1:0] ej_data,
    input logic                   xj_valid,
    input logic                   xj_ready,
    input logic [  `MNF_XJ_W-1:0] xj_data,
    input logic                   lkp_valid,
    input logic                   lkp_ready,
    input logic [ `MNF_TAG_W-1:0] lkp_tag,
    input logic                   fdat_valid,
    input logic                   fdat_ready,
    input logic [`MNF_WORD_W-1:0] fdat_data,
    input logic [   `MNF_NCH-1:0] nrd_valid,
    input logic [   `MNF_NCH-1:0] nrd_ready,
    input logic [`MNF_NCH*32-1:0] nrd_data,
    input logic                   stg_ready,
    input logic                   dmo_ready,
    input logic                   fch_ready,
    input logic                   cwr_ready,
    input logic                   cwd_ready,
    input logic                   ejd_ready,
    input logic                   xjd_ready,
    input logic [   `MNF_NCH-1:0] ualloc_ready,
    input logic [   `MNF_NCH-1:0] nwr_ready,
    input logic [   `MNF_NCH-1:0] nrd_req_ready,
    input logic                   bf0_rd_req_ready,
    input logic                   bf0_wr_req_ready,
    input logic                   bf1_rd_req_ready,
    input logic                   bf1_wr_req_ready,
    input logic                   enc_rd_req_ready,
    input logic                   enc_wr_req_ready,
    input logic                   xor_rd_req_ready,
    input logic                   xor_wr_req_ready,
    input logic                   rr_req_ready
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AXI outputs quiet while rst_n is low
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready &&
      !m_axi_rready);

  // No input handshake while rst_n is low
  a_reset_closed :
  assert property (disable iff (1'b0) !rst_n |->
      !stg_ready && !dmo_ready && !fch_ready && !cwr_ready && !cwd_ready && !ejd_ready &&
      !xjd_ready && (ualloc_ready == '0) && (nwr_ready == '0) && (nrd_req_ready == '0) &&
      !bf0_rd_req_ready && !bf0_wr_req_ready && !bf1_rd_req_ready && !bf1_wr_req_ready &&
      !enc_rd_req_ready && !enc_wr_req_ready && !xor_rd_req_ready && !xor_wr_req_ready &&
      !rr_req_ready);

  // Valid holds and payload is stable until ready
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_std_hold :
  assert property (std_valid && !std_ready |=> std_valid && $stable(std_data));
  a_prt_hold :
  assert property (prt_valid && !prt_ready |=> prt_valid && $stable(prt_data));
  a_ej_hold :
  assert property (ej_valid && !ej_ready |=> ej_valid && $stable(ej_data));
  a_xj_hold :
  assert property (xj_valid && !xj_ready |=> xj_valid && $stable(xj_data));
  a_lkp_hold :
  assert property (lkp_valid && !lkp_ready |=> lkp_valid && $stable(lkp_tag));
  a_fdat_hold :
  assert property (fdat_valid && !fdat_ready |=> fdat_valid && $stable(fdat_data));

  for (genvar c = 0; c < `MNF_NCH; c++) begin : g_nrd
    a_nrd_hold :
    assert property (nrd_valid[c] && !nrd_ready[c] |=> nrd_valid[c] && $stable(nrd_data[c*32+:32]));
  end

  // Bursts of at most 128 beats that stay inside one 4 KiB page
  a_ar_page :
  assert property (m_axi_arvalid |->
      ({1'b0, m_axi_araddr[11:5]} + {1'b0, m_axi_arlen} < 9'd128) && (m_axi_araddr[4:0] == 0));
  a_aw_page :
  assert property (m_axi_awvalid |->
      ({1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen} < 9'd128) && (m_axi_awaddr[4:0] == 0));

  // One read burst per ID, and R beats only for outstanding IDs
  logic [31:0] read_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) read_open[m_axi_rid] <= 1'b0;
      if (m_axi_arvalid && m_axi_arready) read_open[m_axi_arid] <= 1'b1;
    end
  end

  a_ar_id_free :
  assert property (m_axi_arvalid && m_axi_arready |-> !read_open[m_axi_arid]);
  a_r_id_open :
  assert property (m_axi_rvalid && m_axi_rready |-> read_open[m_axi_rid]);

  // At most 32 bursts outstanding per channel
  logic [6:0] writes_out;
  logic [6:0] reads_out;
  logic       aw_take;
  logic       b_take;
  logic       ar_take;
  logic       r_end;

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign b_take  = m_axi_bvalid && m_axi_bready;
  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_out <= '0;
      reads_out  <= '0;
    end else begin
      writes_out <= writes_out + 7'(aw_take) - 7'(b_take);
      reads_out  <= reads_out + 7'(ar_take) - 7'(r_end);
    end
  end

  a_writes_bound :
  assert property (aw_take |-> writes_out < 7'd32 || b_take)
  else $error("AW accepted with %0d writes outstanding", writes_out);
  a_reads_bound :
  assert property (ar_take |-> reads_out < 7'd32 || r_end)
  else $error("AR accepted with %0d reads outstanding", reads_out);
  c_writes_full :
  cover property (writes_out == 7'd32);

endmodule

// Crossbar: one grant per group and per port, fixed read latency
module mnf_buf_xbar_chk #(
    parameter NPORT = 13
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   NPORT-1:0] s_req_valid,
    input logic [   NPORT-1:0] s_req_ready,
    input logic [   NPORT-1:0] s_req_we,
    input logic [   NPORT-1:0] s_rsp_valid,
    input logic [16*NPORT-1:0] grant
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_ready_needs_valid :
  assert property ((s_req_ready & ~s_req_valid) == '0);

  for (genvar g = 0; g < 16; g++) begin : g_group
    a_group_onehot :
    assert property ($onehot0(grant[g*NPORT+:NPORT]));
  end

  // Cycles since reset, so that the return check never reaches back past it
  int cycles_out_of_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < `MNF_BUF_RD_LAT) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    a_read_returns :
    assert property (s_req_ready[p] && !s_req_we[p] |-> ##`MNF_BUF_RD_LAT s_rsp_valid[p]);
    a_return_asked :
    assert property (s_rsp_valid[p] && cycles_out_of_reset == `MNF_BUF_RD_LAT |->
                     $past(s_req_ready[p] && !s_req_we[p], `MNF_BUF_RD_LAT));
  end

endmodule

// Allocator against a shadow of unit ownership built from its ports
module mnf_buf_alloc_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic [              `MNF_NCH-1:0] ualloc_valid,
    input logic [              `MNF_NCH-1:0] ualloc_ready,
    input logic [ `MNF_NCH*`MNF_BADDR_W-1:0] ualloc_addr,
    input logic [              `MNF_NCH-1:0] udrop_valid,
    input logic [           `MNF_NCH*56-1:0] udrop_addr,
    input logic [              `MNF_NCH-1:0] ufree_valid,
    input logic [ `MNF_NCH*`MNF_BADDR_W-1:0] ufree_addr,
    input logic [              `MNF_NCH-1:0] stage_grant,
    input logic [  `MNF_NCH*`MNF_UNIT_W-1:0] stage_unit,
    input logic                              stage_free_valid,
    input logic [             `MNF_CH_W-1:0] stage_free_chan,
    input logic [         `MNF_UNITS_CH-1:0] stage_free_mask,
    input logic [                       1:0] addr_free_valid,
    input logic [        2*`MNF_BADDR_W-1:0] addr_free_addr,
    input logic [              `MNF_NCH-1:0] free_all
);

  localparam NCH = `MNF_NCH;
  localparam UNITS = `MNF_UNITS_CH;
  localparam AW = `MNF_BADDR_W;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int unit_of(logic [AW-1:0] addr);
    for (int c = 0; c < NCH; c++) begin
      for (int u = 0; u < UNITS; u++) begin
        if (addr == AW'(c * `MNF_REG_CHAN_SIZE + u * `MNF_CW_WORDS)) return c * UNITS + u;
      end
    end
    return -1;
  endfunction

  // Shadow: 1 while a unit is handed out
  logic [NCH*UNITS-1:0] taken;
  logic [NCH*UNITS-1:0] grant_now;
  logic [NCH*UNITS-1:0] free_now;
  logic                 free_of_free;
  logic                 grant_of_taken;

  // Index of the unit an event names, -1 outside the channel units
  /* verilator lint_off UNUSEDSIGNAL */
  int                   unit;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    unit           = 0;
    grant_now      = '0;
    free_now       = '0;
    free_of_free   = 1'b0;
    grant_of_taken = 1'b0;
    for (int c = 0; c < NCH; c++) begin
      if (ualloc_valid[c] && ualloc_ready[c]) begin
        unit = unit_of(ualloc_addr[c*AW+:AW]);
        if (unit < 0 || unit / UNITS != c) grant_of_taken = 1'b1;
        else begin
          if (taken[unit] || grant_now[unit]) grant_of_taken = 1'b1;
          grant_now[unit] = 1'b1;
        end
      end
      if (stage_grant[c]) begin
        unit = c * UNITS + int'(stage_unit[c*`MNF_UNIT_W+:`MNF_UNIT_W]);
        if (taken[unit] || grant_now[unit]) grant_of_taken = 1'b1;
        grant_now[unit] = 1'b1;
      end
      if (ufree_valid[c]) begin
        unit = unit_of(ufree_addr[c*AW+:AW]);
        if (unit >= 0) begin
          if (!taken[unit]) free_of_free = 1'b1;
          free_now[unit] = 1'b1;
        end
      end
      if (udrop_valid[c]) begin
        for (int k = 0; k < 4; k++) begin
          unit = unit_of(udrop_addr[c*56+14*k+:AW]);
          if (unit >= 0) begin
            if (!taken[unit] || free_now[unit]) free_of_free = 1'b1;
            free_now[unit] = 1'b1;
          end
        end
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (addr_free_valid[i]) begin
        unit = unit_of(addr_free_addr[i*AW+:AW]);
        if (unit >= 0) begin
          if (!taken[unit] || free_now[unit]) free_of_free = 1'b1;
          free_now[unit] = 1'b1;
        end
      end
    end
    if (stage_free_valid) begin
      for (int u = 0; u < UNITS; u++) begin
        if (stage_free_mask[u]) begin
          if (!taken[stage_free_chan*UNITS+u] || free_now[stage_free_chan*UNITS+u]) begin
            free_of_free = 1'b1;
          end
          free_now[stage_free_chan*UNITS+u] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      for (int c = 0; c < NCH; c++) begin
        for (int u = 0; u < UNITS; u++) begin
          if (free_all[c] || free_now[c*UNITS+u]) taken[c*UNITS+u] <= 1'b0;
          else if (grant_now[c*UNITS+u]) taken[c*UNITS+u] <= 1'b1;
        end
      end
    end
  end

  a_no_double_grant :
  assert property (!grant_of_taken);
  a_no_double_free :
  assert property (!free_of_free);

  for (genvar c = 0; c < NCH; c++) begin : g_chan
    a_seq_or_stage :
    assert property (!(stage_grant[c] && ualloc_ready[c]));
  end

endmodule

// AXI read side: queues never refuse and R beats meet a live tracker
module mnf_buf_axi_rd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        din_push,
    input logic        din_in_ready,
    input logic        fdat_push,
    input logic        fdat_in_ready,
    input logic        r_valid_reg,
    input logic [ 4:0] r_id_reg,
    input logic [31:0] id_busy_reg
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_din_room :
  assert property (din_push |-> din_in_ready);
  a_fdat_room :
  assert property (fdat_push |-> fdat_in_ready);
  a_r_tracked :
  assert property (r_valid_reg |-> id_busy_reg[r_id_reg]);

endmodule

// DMA out: W FIFO never refuses and B responses meet a live tracker
module mnf_buf_dmo_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        dout_rsp_valid,
    input logic        w_in_ready,
    input logic        b_valid,
    input logic [ 4:0] b_id,
    input logic [31:0] id_busy_reg,
    input logic [31:0] id_issued_reg
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_w_room :
  assert property (dout_rsp_valid |-> w_in_ready);
  a_b_tracked :
  assert property (b_valid |-> id_busy_reg[b_id] && (b_id > 5'd1));
  a_b_after_issue :
  assert property (b_valid && id_issued_reg[b_id] |-> id_busy_reg[b_id]);

endmodule

// Gearbox: read-ahead FIFO never overflows
module mnf_buf_gearbox_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic m_rsp_valid,
    input logic rd_fifo_ready,
    input logic nrd_req_valid,
    input logic nrd_req_ready,
    input logic [7:0] nrd_req_len
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_rd_room :
  assert property (m_rsp_valid && !flush |-> rd_fifo_ready);
  a_req_len :
  assert property (nrd_req_valid && nrd_req_ready |-> (nrd_req_len != 0) &&
      (nrd_req_len <= `MNF_CW_WORDS));

endmodule

// Lookups: every result answers the oldest open request
module mnf_buf_lkp_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lkp_valid,
    input logic                  lkp_ready,
    input logic [`MNF_TAG_W-1:0] lkp_tag,
    input logic                  lkr_valid,
    input logic [`MNF_TAG_W-1:0] lkr_tag
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [`MNF_TAG_W-1:0] open_tags  [$];
  logic                  head_known;
  logic [`MNF_TAG_W-1:0] head_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_tags.delete();
    end else begin
      if (lkr_valid && open_tags.size() > 0) void'(open_tags.pop_front());
      if (lkp_valid && lkp_ready) open_tags.push_back(lkp_tag);
    end
  end

  always_comb begin
    head_known = open_tags.size() > 0;
    head_tag   = head_known ? open_tags[0] : '0;
  end

  a_lkr_in_order :
  assert property (lkr_valid |-> head_known && (lkr_tag == head_tag));

endmodule

// Stager unit picks: one part set per channel, and a later plane of a group
// is not passed by a new job. Later planes are worked out here from the
// lookups, the std pushes and the staged units, apart from the stager's own
// flag, and a plane counts as later once it has been for two cycles, because
// the stager's flag is registered.
module mnf_buf_stager_chk #(
    parameter SLOTS  = 16,
    parameter SLOT_W = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              lkp_valid,
    input logic                              lkp_ready,
    input logic [            `MNF_TAG_W-1:0] lkp_tag,
    input logic [                SLOT_W-1:0] lkp_slot,
    input logic                              lkr_valid,
    input logic [                SLOT_W-1:0] lkr_slot,
    input logic [            `MNF_DSC_W-1:0] lkr_data,
    input logic                              std_push,
    input logic [            `MNF_STD_W-1:0] std_push_data,
    input logic [`MNF_NCH*`MNF_UNITS_CH-1:0] staged_units,
    input logic [                 SLOTS-1:0] alloc_hit,
    input logic [                 SLOTS-1:0] partial,
    input logic [                       3:0] state_reg    [0:SLOTS-1],
    input logic [                       2:0] count_reg    [0:SLOTS-1],
    input logic [                       2:0] chan_reg     [0:SLOTS-1]
);

  localparam NCH = `MNF_NCH;
  localparam UNITS = `MNF_UNITS_CH;
  localparam AW = `MNF_BADDR_W;
  localparam TAGS = 1 << `MNF_TAG_W;
  localparam [3:0] ALLOC = 4'd1;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [`MNF_TAG_W-1:0] slot_tag        [SLOTS];
  logic [           3:0] tag_lun         [TAGS];
  logic [           3:0] unit_lun        [NCH*UNITS];
  int                    waited          [SLOTS];
  logic [     SLOTS-1:0] later_now;
  logic [     SLOTS-1:0] later_prev;
  logic [AW-1:0]         push_cw         [4];
  bit                    part_sets_ok;
  bit                    passed;
  bit                    priority_start;
  int                    priority_starts;

  always_comb begin
    push_cw[0] = std_push_data[`MNF_STD_CW0];
    push_cw[1] = std_push_data[`MNF_STD_CW1];
    push_cw[2] = std_push_data[`MNF_STD_CW2];
    push_cw[3] = std_push_data[`MNF_STD_CW3];
  end

  // LUN of each slot's job, and of each staged unit
  always_ff @(posedge clk) begin
    if (lkp_valid && lkp_ready) slot_tag[lkp_slot] <= lkp_tag;
    if (lkr_valid) tag_lun[slot_tag[lkr_slot]] <= {lkr_data[`MNF_DSC_TGT], lkr_data[`MNF_DSC_LUNSEL]};
    if (std_push && !std_push_data[`MNF_STD_ERR]) begin
      for (int k = 0; k < 4; k++) begin
        if (push_cw[k] < AW'(NCH * `MNF_REG_CHAN_SIZE) && (push_cw[k] % AW'(`MNF_CW_WORDS)) == 0)
          unit_lun[int'(push_cw[k]) / `MNF_CW_WORDS] <= tag_lun[std_push_data[`MNF_STD_TAG]];
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n || state_reg[s] != ALLOC || count_reg[s] != 3'd0) waited[s] <= 0;
      else waited[s] <= waited[s] + 1;
    end
    later_prev <= rst_n ? later_now : '0;
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      later_now[s] = 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        if (staged_units[chan_reg[s]*UNITS+u] && unit_lun[chan_reg[s]*UNITS+u] == tag_lun[slot_tag[s]])
          later_now[s] = 1'b1;
      end
    end
  end

  always_comb begin
    int parts[NCH];
    part_sets_ok = 1'b1;
    passed = 1'b0;
    priority_start = 1'b0;
    for (int c = 0; c < NCH; c++) parts[c] = 0;
    for (int s = 0; s < SLOTS; s++) if (partial[s]) parts[chan_reg[s]]++;
    for (int c = 0; c < NCH; c++) if (parts[c] > 1) part_sets_ok = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!alloc_hit[s] || count_reg[s] != 3'd0) continue;
      for (int t = 0; t < SLOTS; t++) begin
        if (t == s || chan_reg[t] != chan_reg[s] || waited[t] < 2) continue;
        if (later_now[t] && later_prev[t] && !later_now[s] && !later_prev[s]) passed = 1'b1;
        if (!later_now[t] && !later_prev[t] && later_now[s]) priority_start = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) priority_starts <= 0;
    else if (priority_start) priority_starts <= priority_starts + 1;
  end

  a_one_part_set :
  assert property (part_sets_ok);
  a_later_first :
  assert property (!passed);

  final $display("mnf_buf_stager_chk: %0d later-plane starts ahead of a waiting new job", priority_starts);

endmodule

bind mnf_buf mnf_buf_chk u_buf_chk (.*);
bind mnf_buf_lkp mnf_buf_lkp_chk u_lkp_chk (.*);
bind mnf_buf_xbar mnf_buf_xbar_chk #(.NPORT(NPORT)) u_xbar_chk (.*);
bind mnf_buf_alloc mnf_buf_alloc_chk u_alloc_chk (.*);
bind mnf_buf_axi_rd mnf_buf_axi_rd_chk u_axi_rd_chk (.*);
bind mnf_buf_dmo mnf_buf_dmo_chk u_dmo_chk (.*);
bind mnf_buf_gearbox mnf_buf_gearbox_chk u_gearbox_chk (.*);
bind mnf_buf_stager mnf_buf_stager_chk #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_stager_chk (.*);
