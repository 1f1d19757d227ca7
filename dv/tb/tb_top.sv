// Top-level testbench of mnf_top
`timescale 1ns / 1ps

module tb_top;
  import mnf_tb_pkg::*;

  // Clock and reset. Initial values are set in initial blocks because
  // declaration initializers were seen to lose against random initial state.
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    forever #1.25 clk = !clk;
  end

  mnf_apb_if apb (.clk(clk));
  assign apb.rst_n = rst_n;

  // AXI
  logic [  4:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  4:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  4:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;
  logic         arvalid;
  logic         arready;
  logic [  4:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  // PHY, channel c at [c*W +: W]
  logic [ 63:0] phy_ce_n;
  logic [ 31:0] phy_cle;
  logic [ 31:0] phy_ale;
  logic [ 31:0] phy_we_n;
  logic [ 31:0] phy_re_n;
  logic [  7:0] phy_dq_oe;
  logic [255:0] phy_dq_out;
  logic [  7:0] phy_dqs_oe;
  logic [ 31:0] phy_dqs;
  logic [  7:0] phy_ddr;
  logic [255:0] phy_dly_tap;
  logic [ 63:0] phy_rb_n;
  logic [255:0] phy_dq_in;
  logic [ 31:0] phy_dq_in_valid;

  mnf_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (apb.psel),
      .s_apb_penable  (apb.penable),
      .s_apb_pwrite   (apb.pwrite),
      .s_apb_paddr    (apb.paddr),
      .s_apb_pwdata   (apb.pwdata),
      .s_apb_pstrb    (apb.pstrb),
      .s_apb_pprot    (apb.pprot),
      .s_apb_prdata   (apb.prdata),
      .s_apb_pready   (apb.pready),
      .s_apb_pslverr  (apb.pslverr),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awlock   (awlock),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awqos    (awqos),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arlock   (arlock),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arqos    (arqos),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .irq            (apb.irq),
      .phy_ce_n       (phy_ce_n),
      .phy_cle        (phy_cle),
      .phy_ale        (phy_ale),
      .phy_we_n       (phy_we_n),
      .phy_re_n       (phy_re_n),
      .phy_dq_oe      (phy_dq_oe),
      .phy_dq_out     (phy_dq_out),
      .phy_dqs_oe     (phy_dqs_oe),
      .phy_dqs        (phy_dqs),
      .phy_ddr        (phy_ddr),
      .phy_dly_tap    (phy_dly_tap),
      .phy_rb_n       (phy_rb_n),
      .phy_dq_in      (phy_dq_in),
      .phy_dq_in_valid(phy_dq_in_valid)
  );

  mnf_axi_mem u_axi (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  for (genvar c = 0; c < 8; c++) begin : g_channel
    mnf_nand_chan_model #(
        .CHANNEL(c)
    ) u_nand (
        .clk            (clk),
        .rst_n          (rst_n),
        .phy_ce_n       (phy_ce_n[c*8+:8]),
        .phy_cle        (phy_cle[c*4+:4]),
        .phy_ale        (phy_ale[c*4+:4]),
        .phy_we_n       (phy_we_n[c*4+:4]),
        .phy_re_n       (phy_re_n[c*4+:4]),
        .phy_dq_oe      (phy_dq_oe[c]),
        .phy_dq_out     (phy_dq_out[c*32+:32]),
        .phy_dqs_oe     (phy_dqs_oe[c]),
        .phy_dqs        (phy_dqs[c*4+:4]),
        .phy_ddr        (phy_ddr[c]),
        .phy_dly_tap    (phy_dly_tap[c*32+:32]),
        .phy_rb_n       (phy_rb_n[c*8+:8]),
        .phy_dq_in      (phy_dq_in[c*32+:32]),
        .phy_dq_in_valid(phy_dq_in_valid[c*4+:4])
    );
  end

  // Fixed AXI fields
  a_axi_constants :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!awvalid || (awlock == 1'b0 && awcache == 4'b0011 && awprot == 3'b000 && awqos == 4'd0)) &&
      (!arvalid || (arlock == 1'b0 && arcache == 4'b0011 && arprot == 3'b000 && arqos == 4'd0)))
  else $error("AXI lock, cache, prot or qos differs from the constants");

  // No APB completion in any reset cycle, the first one included
  a_apb_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb.pready)
  else $error("PREADY high in reset");

  // Test state
  scoreboard sb;
  ref_model model;
  firmware fw;
  string test_name;
  int seed;
  longint unsigned cycle;
  longint unsigned max_cycles;
  int scale;
  bit use_ddr;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (sb != null) sb.cycle = cycle;
    if (cycle == max_cycles) begin
      $display("TEST %s FAIL: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // Decoder occupancy: cycles with a job accepted and its result not yet taken
  longint unsigned bf_busy[2];
  longint unsigned bf_jobs[2];
  int bf_open[2];

  initial begin
    for (int d = 0; d < 2; d++) begin
      bf_busy[d] = 0;
      bf_jobs[d] = 0;
      bf_open[d] = 0;
    end
  end

  always @(posedge clk) begin
    bit [1:0] job_fire;
    bit [1:0] result_fire;
    job_fire = {u_dut.dj1_valid && u_dut.dj1_ready, u_dut.dj0_valid && u_dut.dj0_ready};
    result_fire = {u_dut.dr1_valid && u_dut.dr1_ready, u_dut.dr0_valid && u_dut.dr0_ready};
    for (int d = 0; d < 2; d++) begin
      if (!rst_n) begin
        bf_open[d] = 0;
      end else begin
        if (bf_open[d] != 0) bf_busy[d]++;
        if (job_fire[d]) begin
          bf_open[d]++;
          bf_jobs[d]++;
        end
        if (result_fire[d] && bf_open[d] != 0) bf_open[d]--;
      end
    end
  end

  function automatic void report_bf_cycles();
    for (int d = 0; d < 2; d++)
      $display("BF%0d %0d codewords, %.1f busy cycles per codeword", d, bf_jobs[d],
               bf_jobs[d] == 0 ? 0.0 : real'(bf_busy[d]) / real'(bf_jobs[d]));
  endfunction

  // Reset with idle APB inputs
  task automatic drive_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  `include "mnf_tb_perf.svh"
  `include "tb_tests.sv"

  initial begin
    cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "read_preload";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_defaults();
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("scale=%d", scale));
    void'($value$plusargs("ddr=%d", use_ddr));
    void'($urandom(seed));
    $display("TEST %s seed %0d", test_name, seed);

    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;

    if (mnf_dv_init() != 0) $fatal(1, "C reference could not build the encoder");
    sb = new();
    model = new();
    fw = new(apb, sb, model);
    configure_dies();

    drive_reset(8);
    run_test();
    finish_test();
  end

endmodule
