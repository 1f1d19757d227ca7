// One NAND channel: sequencer and bus engine
`include "mnf_defs.vh"
`include "mnf_if_item.vh"

module mnf_chan #(
    parameter CHANNEL = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // sched
    input  wire                    lop_valid,
    output wire                    lop_ready,
    input  wire [  `MNF_LOP_W-1:0] lop_data,
    output wire                    lev_valid,
    input  wire                    lev_ready,
    output wire [  `MNF_LEV_W-1:0] lev_data,
    // rr and q
    output wire                    cwl_valid,
    input  wire                    cwl_ready,
    output wire [  `MNF_CWL_W-1:0] cwl_data,
    output wire                    rcl_valid,
    input  wire                    rcl_ready,
    output wire [  `MNF_CWL_W-1:0] rcl_data,
    output wire                    prt_valid,
    input  wire                    prt_ready,
    output wire [  `MNF_PRT_W-1:0] prt_data,
    // buffer
    output wire                    ualloc_valid,
    input  wire                    ualloc_ready,
    input  wire [`MNF_BADDR_W-1:0] ualloc_addr,
    output wire                    udrop_valid,
    output wire [            55:0] udrop_addr,
    output wire                    ufree_valid,
    output wire [`MNF_BADDR_W-1:0] ufree_addr,
    output wire                    nwr_valid,
    input  wire                    nwr_ready,
    output wire [`MNF_BADDR_W-1:0] nwr_addr,
    output wire [             2:0] nwr_beat,
    output wire [            31:0] nwr_data,
    output wire                    nwr_last,
    input  wire                    nwr_ack,
    output wire                    nrd_req_valid,
    input  wire                    nrd_req_ready,
    output wire [`MNF_BADDR_W-1:0] nrd_req_addr,
    output wire [             7:0] nrd_req_len,
    input  wire                    nrd_valid,
    output wire                    nrd_ready,
    input  wire [            31:0] nrd_data,
    // PHY
    output wire [             7:0] phy_ce_n,
    output wire [             3:0] phy_cle,
    output wire [             3:0] phy_ale,
    output wire [             3:0] phy_we_n,
    output wire [             3:0] phy_re_n,
    output wire                    phy_dq_oe,
    output wire [            31:0] phy_dq_out,
    output wire                    phy_dqs_oe,
    output wire [             3:0] phy_dqs,
    output wire                    phy_ddr,
    output wire [            31:0] phy_dly_tap,
    input  wire [             7:0] phy_rb_n,
    input  wire [            31:0] phy_dq_in,
    input  wire [             3:0] phy_dq_in_valid,
    // configuration
    input  wire [            31:0] cfg_ctrl,
    input  wire [  `MNF_TIM_W-1:0] cfg_tim_sdr,
    input  wire [  `MNF_TIM_W-1:0] cfg_tim_ddr,
    input  wire [ `MNF_LTIM_W-1:0] cfg_ltim,
    input  wire [             7:0] cfg_mode_faddr,
    input  wire [            31:0] cfg_mode_fdata,
    input  wire [ `MNF_SCFG_W-1:0] cfg_sched,
    input  wire [            31:0] cfg_dly_tap,
    // channel reset and status
    input  wire                    ch_reset_req,
    output wire                    ch_reset_done,
    output wire                    ch_ddr,
    output wire [`MNF_NLUN_CH-1:0] lun_failed,
    output wire [            23:0] train_result
);

  wire                   item_valid;
  wire                   item_ready;
  wire [`MNF_ITEM_W-1:0] item_data;
  wire                   done_valid;
  wire [            4:0] done_id;
  wire                   rd_valid;
  wire                   rd_ready;
  wire [           31:0] rd_data;
  wire                   if_ddr;
  wire                   if_idle;
  wire [           31:0] dly_tap;

  // Bus timing copy
  // One q register drives all eight channels, so each channel registers its
  // own copy, as seq does for the LUN timings. It reloads every cycle and
  // needs no reset.
  reg  [  `MNF_TIM_W-1:0] tim_sdr_reg;
  reg  [  `MNF_TIM_W-1:0] tim_ddr_reg;

  always @(posedge clk) begin
    tim_sdr_reg <= cfg_tim_sdr;
    tim_ddr_reg <= cfg_tim_ddr;
  end

  mnf_seq #(
      .CHANNEL(CHANNEL)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .lop_valid     (lop_valid),
      .lop_ready     (lop_ready),
      .lop_data      (lop_data),
      .lev_valid     (lev_valid),
      .lev_ready     (lev_ready),
      .lev_data      (lev_data),
      .cwl_valid     (cwl_valid),
      .cwl_ready     (cwl_ready),
      .cwl_data      (cwl_data),
      .rcl_valid     (rcl_valid),
      .rcl_ready     (rcl_ready),
      .rcl_data      (rcl_data),
      .prt_valid     (prt_valid),
      .prt_ready     (prt_ready),
      .prt_data      (prt_data),
      .ualloc_valid  (ualloc_valid),
      .ualloc_ready  (ualloc_ready),
      .ualloc_addr   (ualloc_addr),
      .udrop_valid   (udrop_valid),
      .udrop_addr    (udrop_addr),
      .nwr_valid     (nwr_valid),
      .nwr_ready     (nwr_ready),
      .nwr_addr      (nwr_addr),
      .nwr_beat      (nwr_beat),
      .nwr_data      (nwr_data),
      .nwr_last      (nwr_last),
      .nwr_ack       (nwr_ack),
      .nrd_req_valid (nrd_req_valid),
      .nrd_req_ready (nrd_req_ready),
      .nrd_req_addr  (nrd_req_addr),
      .nrd_req_len   (nrd_req_len),
      .item_valid    (item_valid),
      .item_ready    (item_ready),
      .item_data     (item_data),
      .done_valid    (done_valid),
      .done_id       (done_id),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_data       (rd_data),
      .if_ddr        (if_ddr),
      .if_idle       (if_idle),
      .phy_rb_n      (phy_rb_n),
      .cfg_ctrl      (cfg_ctrl),
      .cfg_tim_sdr   (tim_sdr_reg),
      .cfg_tim_ddr   (tim_ddr_reg),
      .cfg_ltim      (cfg_ltim),
      .cfg_mode_faddr(cfg_mode_faddr),
      .cfg_mode_fdata(cfg_mode_fdata),
      .cfg_sched     (cfg_sched),
      .cfg_dly_tap   (cfg_dly_tap),
      .dly_tap       (dly_tap),
      .ch_reset_req  (ch_reset_req),
      .ch_reset_done (ch_reset_done),
      .lun_failed    (lun_failed),
      .train_result  (train_result)
  );

  mnf_if u_if (
      .clk            (clk),
      .rst_n          (rst_n),
      .item_valid     (item_valid),
      .item_ready     (item_ready),
      .item_data      (item_data),
      .done_valid     (done_valid),
      .done_id        (done_id),
      .ufree_valid    (ufree_valid),
      .ufree_addr     (ufree_addr),
      .nrd_valid      (nrd_valid),
      .nrd_ready      (nrd_ready),
      .nrd_data       (nrd_data),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_data        (rd_data),
      .cfg_tim_sdr    (tim_sdr_reg),
      .cfg_tim_ddr    (tim_ddr_reg),
      .cfg_dly_tap    (dly_tap),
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
      .phy_dq_in      (phy_dq_in),
      .phy_dq_in_valid(phy_dq_in_valid),
      .ddr            (if_ddr),
      .idle           (if_idle)
  );

  assign ch_ddr = if_ddr;

endmodule
