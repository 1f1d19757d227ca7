// Cover points of the top-level test plan
`include "mnf_defs.vh"

module mnf_top_cov (
    input logic         clk,
    input logic         rst_n,
    input logic         irq,
    input logic         s_apb_pready,
    input logic         s_apb_pslverr,
    input logic [ 63:0] phy_ce_n,
    input logic [ 31:0] phy_cle,
    input logic [  7:0] phy_dq_oe,
    input logic [255:0] phy_dq_out,
    input logic [  7:0] phy_ddr,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_wlast,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         tok_valid,
    input logic         tok_ready,
    input logic         dj0_valid,
    input logic         dj0_ready,
    input logic         dj1_valid,
    input logic         dj1_ready,
    input logic         dr0_valid,
    input logic         dr0_ready,
    input logic [ 47:0] dr0_data,
    input logic         dr1_valid,
    input logic         dr1_ready,
    input logic [ 47:0] dr1_data
);

  localparam int NCH = 8;
  localparam int BEATS = 4;

  // ONFI opcodes at their reset values
  localparam logic [7:0] OP_RESET = 8'hFF;
  localparam logic [7:0] OP_SET_FEATURES = 8'hEF;
  localparam logic [7:0] OP_LUN_SET_FEATURES = 8'hD5;
  localparam logic [7:0] OP_STATUS_ENHANCED = 8'h78;
  localparam logic [7:0] OP_PLANE_PROGRAM = 8'h11;
  localparam logic [7:0] OP_ERASE = 8'hD0;
  localparam logic [7:0] OP_SUSPEND = 8'h61;
  localparam logic [7:0] OP_RESUME = 8'hD2;

  function automatic logic command_on_bus(input logic [7:0] opcode);
    logic seen;
    seen = 1'b0;
    for (int ch = 0; ch < NCH; ch++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if (phy_dq_oe[ch] && phy_cle[ch*BEATS+beat] && (phy_dq_out[ch*32+beat*8+:8] == opcode)) begin
          seen = 1'b1;
        end
      end
    end
    return seen;
  endfunction

  // Channels with a target selected
  logic [NCH-1:0] selected;
  always_comb begin
    for (int ch = 0; ch < NCH; ch++) selected[ch] = ~&phy_ce_n[ch*8+:8];
  end

  // Burst and decoder state
  logic w_in_burst_q;
  logic r_in_burst_q;
  logic busy0_q;
  logic busy1_q;
  logic rst_n_q;
  logic traffic_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    traffic_q <= |selected;
    if (!rst_n) begin
      w_in_burst_q <= 1'b0;
      r_in_burst_q <= 1'b0;
      busy0_q <= 1'b0;
      busy1_q <= 1'b0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) w_in_burst_q <= !m_axi_wlast;
      if (m_axi_rvalid && m_axi_rready) r_in_burst_q <= !m_axi_rlast;
      if (dj0_valid && dj0_ready) busy0_q <= 1'b1;
      else if (dr0_valid && dr0_ready) busy0_q <= 1'b0;
      if (dj1_valid && dj1_ready) busy1_q <= 1'b1;
      else if (dr1_valid && dr1_ready) busy1_q <= 1'b0;
    end
  end

  // Bus modes and commands
  c_ddr_all : cover property (@(posedge clk) disable iff (!rst_n) &phy_ddr);
  c_eight_selected : cover property (@(posedge clk) disable iff (!rst_n) &selected);
  c_cmd_reset : cover property (@(posedge clk) disable iff (!rst_n) command_on_bus(OP_RESET));
  c_cmd_set_features : cover property (@(posedge clk) disable iff (!rst_n) command_on_bus(OP_SET_FEATURES));
  c_cmd_lun_set_features : cover property (@(posedge clk) disable iff (!rst_n) command_on_bus(OP_LUN_SET_FEATURES));
  c_cmd_status_enhanced : cover property (@(posedge clk) disable iff (!rst_n) command_on_bus(OP_STATUS_ENHANCED));
  c_cmd_plane_program : cover property (@(posedge clk) disable iff (!rst_n) command_on_bus(OP_PLANE_PROGRAM));
  c_cmd_erase : cover property (@(posedge clk) disable iff (!rst_n) command_on_bus(OP_ERASE));
  c_cmd_suspend : cover property (@(posedge clk) disable iff (!rst_n) command_on_bus(OP_SUSPEND));
  c_cmd_resume : cover property (@(posedge clk) disable iff (!rst_n) command_on_bus(OP_RESUME));

  // AXI stalls and errors
  c_w_stall_mid_burst : cover property (@(posedge clk) disable iff (!rst_n) w_in_burst_q && m_axi_wvalid && !m_axi_wready);
  c_r_gap_mid_burst : cover property (@(posedge clk) disable iff (!rst_n) r_in_burst_q && !m_axi_rvalid);
  c_b_error : cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);
  c_r_error : cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);

  // Registers, tokens and interrupts
  c_apb_error : cover property (@(posedge clk) disable iff (!rst_n) s_apb_pready && s_apb_pslverr);
  c_irq : cover property (@(posedge clk) disable iff (!rst_n) irq);
  c_token_stall : cover property (@(posedge clk) disable iff (!rst_n) tok_valid && !tok_ready);

  // Decoders
  c_decoders_busy : cover property (@(posedge clk) disable iff (!rst_n) busy0_q && busy1_q);
  c_decode_fail_1 : cover property (@(posedge clk) disable iff (!rst_n) dr1_valid && dr1_ready && !dr1_data[`MNF_DR_PASS]);
  c_decode_synz_crc_fail : cover property (@(posedge clk) disable iff (!rst_n)
      (dr0_valid && dr0_ready && dr0_data[`MNF_DR_SYNZ] && !dr0_data[`MNF_DR_PASS]) ||
      (dr1_valid && dr1_ready && dr1_data[`MNF_DR_SYNZ] && !dr1_data[`MNF_DR_PASS]));

  // A global reset that lands on a selected target
  c_reset_in_traffic : cover property (@(posedge clk) !rst_n && rst_n_q && traffic_q);

endmodule

bind mnf_top mnf_top_cov u_mnf_top_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .irq          (irq),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .phy_ce_n     (phy_ce_n),
    .phy_cle      (phy_cle),
    .phy_dq_oe    (phy_dq_oe),
    .phy_dq_out   (phy_dq_out),
    .phy_ddr      (phy_ddr),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .tok_valid    (tok_valid),
    .tok_ready    (tok_ready),
    .dj0_valid    (dj0_valid),
    .dj0_ready    (dj0_ready),
    .dj1_valid    (dj1_valid),
    .dj1_ready    (dj1_ready),
    .dr0_valid    (dr0_valid),
    .dr0_ready    (dr0_ready),
    .dr0_data     (dr0_data),
    .dr1_valid    (dr1_valid),
    .dr1_ready    (dr1_ready),
    .dr1_data     (dr1_data)
);
