// maoming-nfc top level
`include "mnf_defs.vh"

module mnf_top (
    input wire clk,
    input wire rst_n,

    // APB4 completer
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // AXI4 manager
    output wire [  4:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire [  3:0] m_axi_awqos,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  4:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  4:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire [  3:0] m_axi_arqos,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  4:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    output wire irq,

    // PHY channels, channel c at [c*W +: W]
    output wire [ 63:0] phy_ce_n,
    output wire [ 31:0] phy_cle,
    output wire [ 31:0] phy_ale,
    output wire [ 31:0] phy_we_n,
    output wire [ 31:0] phy_re_n,
    output wire [  7:0] phy_dq_oe,
    output wire [255:0] phy_dq_out,
    output wire [  7:0] phy_dqs_oe,
    output wire [ 31:0] phy_dqs,
    output wire [  7:0] phy_ddr,
    output wire [255:0] phy_dly_tap,
    input  wire [ 63:0] phy_rb_n,
    input  wire [255:0] phy_dq_in,
    input  wire [ 31:0] phy_dq_in_valid
);

  localparam NCH = `MNF_NCH;
  localparam BADDR_W = `MNF_BADDR_W;
  localparam WORD_W = `MNF_WORD_W;

  // Configuration
  wire [              31:0] cfg_ctrl;
  wire [    `MNF_TIM_W-1:0] cfg_tim_sdr;
  wire [    `MNF_TIM_W-1:0] cfg_tim_ddr;
  wire [   `MNF_LTIM_W-1:0] cfg_ltim;
  wire [               7:0] cfg_mode_faddr;
  wire [              31:0] cfg_mode_fdata;
  wire [   `MNF_SCFG_W-1:0] cfg_sched;
  wire [  `MNF_RRCFG_W-1:0] cfg_rr;
  wire [               7:0] cfg_bf_max_iter;
  wire [               4:0] cfg_ms_max_iter;
  wire [               3:0] cfg_ms_norm;
  wire [        NCH*32-1:0] cfg_dly_tap;

  // Channel reset and status
  wire [           NCH-1:0] ch_reset_req;
  wire [           NCH-1:0] ch_reset_done_seq;
  wire [           NCH-1:0] ch_reset_done_sched;
  wire [           NCH-1:0] ch_reset_done_buf;
  wire [           NCH-1:0] ch_reset_done_rr;
  wire [           NCH-1:0] buf_reset_req;
  wire [           NCH-1:0] ch_ddr;
  wire [        NCH*16-1:0] ch_lun_failed;
  wire [        NCH*24-1:0] ch_train_result;
  wire [               7:0] xor_ctx_free;

  // Command token
  wire                      tok_valid;
  wire                      tok_ready;
  wire [    `MNF_TOK_W-1:0] tok_data;

  // LUN operations and events
  wire [           NCH-1:0] lop_valid;
  wire [           NCH-1:0] lop_ready;
  wire [NCH*`MNF_LOP_W-1:0] lop_data;
  wire [           NCH-1:0] lev_valid;
  wire [           NCH-1:0] lev_ready;
  wire [NCH*`MNF_LEV_W-1:0] lev_data;

  // Staging
  wire                      stg_valid;
  wire                      stg_ready;
  wire [    `MNF_STG_W-1:0] stg_data;
  wire                      std_valid;
  wire                      std_ready;
  wire [    `MNF_STD_W-1:0] std_data;

  // Codeword landed
  wire [           NCH-1:0] cwl_valid;
  wire [           NCH-1:0] cwl_ready;
  wire [NCH*`MNF_CWL_W-1:0] cwl_data;
  wire [           NCH-1:0] rcl_valid;
  wire [           NCH-1:0] rcl_ready;
  wire [NCH*`MNF_CWL_W-1:0] rcl_data;

  // Decode jobs and results
  wire                      dj0_valid;
  wire                      dj0_ready;
  wire [     `MNF_DJ_W-1:0] dj0_data;
  wire                      dr0_valid;
  wire                      dr0_ready;
  wire [     `MNF_DR_W-1:0] dr0_data;
  wire                      dj1_valid;
  wire                      dj1_ready;
  wire [     `MNF_DJ_W-1:0] dj1_data;
  wire                      dr1_valid;
  wire                      dr1_ready;
  wire [     `MNF_DR_W-1:0] dr1_data;

  // DMA out
  wire                      dmo_valid;
  wire                      dmo_ready;
  wire [    `MNF_DMO_W-1:0] dmo_data;

  // Encode and XOR jobs
  wire                      ej_valid;
  wire                      ej_ready;
  wire [     `MNF_EJ_W-1:0] ej_data;
  wire                      ejd_valid;
  wire                      ejd_ready;
  wire [     `MNF_JD_W-1:0] ejd_data;
  wire                      xj_valid;
  wire                      xj_ready;
  wire [     `MNF_XJ_W-1:0] xj_data;
  wire                      xjd_valid;
  wire                      xjd_ready;
  wire [     `MNF_JD_W-1:0] xjd_data;

  // Completion parts
  wire [           NCH-1:0] prt_seq_valid;
  wire [           NCH-1:0] prt_seq_ready;
  wire [NCH*`MNF_PRT_W-1:0] prt_seq_data;
  wire                      prt_buf_valid;
  wire                      prt_buf_ready;
  wire [    `MNF_PRT_W-1:0] prt_buf_data;
  wire                      prt_rr_valid;
  wire                      prt_rr_ready;
  wire [    `MNF_PRT_W-1:0] prt_rr_data;
  wire                      prt_sched_valid;
  wire                      prt_sched_ready;
  wire [    `MNF_PRT_W-1:0] prt_sched_data;

  // Descriptor fetch, completion write and lookup
  wire                      fch_valid;
  wire                      fch_ready;
  wire [              63:0] fch_addr;
  wire [               7:0] fch_len;
  wire                      fch_id;
  wire                      fdat_valid;
  wire                      fdat_ready;
  wire [        WORD_W-1:0] fdat_data;
  wire                      fdat_last;
  wire [               1:0] fdat_resp;
  wire                      fdat_id;
  wire                      cwr_valid;
  wire                      cwr_ready;
  wire [              63:0] cwr_addr;
  wire [               7:0] cwr_len;
  wire                      cwr_id;
  wire                      cwd_valid;
  wire                      cwd_ready;
  wire [        WORD_W-1:0] cwd_data;
  wire                      cwd_last;
  wire                      cwb_valid;
  wire [               1:0] cwb_resp;
  wire                      cwb_id;
  wire                      lkp_valid;
  wire                      lkp_ready;
  wire [    `MNF_TAG_W-1:0] lkp_tag;
  wire                      lkr_valid;
  wire [    `MNF_TAG_W-1:0] lkr_tag;
  wire [    `MNF_DSC_W-1:0] lkr_data;
  wire                      rlk_valid;
  wire                      rlk_ready;
  wire [    `MNF_TAG_W-1:0] rlk_tag;
  wire                      rlr_valid;
  wire [    `MNF_DSC_W-1:0] rlr_data;

  // Channel to buffer
  wire [           NCH-1:0] ualloc_valid;
  wire [           NCH-1:0] ualloc_ready;
  wire [   NCH*BADDR_W-1:0] ualloc_addr;
  wire [           NCH-1:0] udrop_valid;
  wire [        NCH*56-1:0] udrop_addr;
  wire [           NCH-1:0] ufree_valid;
  wire [   NCH*BADDR_W-1:0] ufree_addr;
  wire [           NCH-1:0] nwr_valid;
  wire [           NCH-1:0] nwr_ready;
  wire [   NCH*BADDR_W-1:0] nwr_addr;
  wire [         NCH*3-1:0] nwr_beat;
  wire [        NCH*32-1:0] nwr_data;
  wire [           NCH-1:0] nwr_last;
  wire [           NCH-1:0] nwr_ack;
  wire [           NCH-1:0] nrd_req_valid;
  wire [           NCH-1:0] nrd_req_ready;
  wire [   NCH*BADDR_W-1:0] nrd_req_addr;
  wire [         NCH*8-1:0] nrd_req_len;
  wire [           NCH-1:0] nrd_valid;
  wire [           NCH-1:0] nrd_ready;
  wire [        NCH*32-1:0] nrd_data;

  // Buffer client ports
  wire                      bf0_rd_req_valid;
  wire                      bf0_rd_req_ready;
  wire [       BADDR_W-1:0] bf0_rd_req_addr;
  wire                      bf0_rd_rsp_valid;
  wire [        WORD_W-1:0] bf0_rd_rsp_data;
  wire                      bf0_wr_req_valid;
  wire                      bf0_wr_req_ready;
  wire [       BADDR_W-1:0] bf0_wr_req_addr;
  wire [        WORD_W-1:0] bf0_wr_req_wdata;
  wire                      bf1_rd_req_valid;
  wire                      bf1_rd_req_ready;
  wire [       BADDR_W-1:0] bf1_rd_req_addr;
  wire                      bf1_rd_rsp_valid;
  wire [        WORD_W-1:0] bf1_rd_rsp_data;
  wire                      bf1_wr_req_valid;
  wire                      bf1_wr_req_ready;
  wire [       BADDR_W-1:0] bf1_wr_req_addr;
  wire [        WORD_W-1:0] bf1_wr_req_wdata;
  wire                      enc_rd_req_valid;
  wire                      enc_rd_req_ready;
  wire [       BADDR_W-1:0] enc_rd_req_addr;
  wire                      enc_rd_rsp_valid;
  wire [        WORD_W-1:0] enc_rd_rsp_data;
  wire                      enc_wr_req_valid;
  wire                      enc_wr_req_ready;
  wire [       BADDR_W-1:0] enc_wr_req_addr;
  wire [        WORD_W-1:0] enc_wr_req_wdata;
  wire                      xor_rd_req_valid;
  wire                      xor_rd_req_ready;
  wire [       BADDR_W-1:0] xor_rd_req_addr;
  wire                      xor_rd_rsp_valid;
  wire [        WORD_W-1:0] xor_rd_rsp_data;
  wire                      xor_wr_req_valid;
  wire                      xor_wr_req_ready;
  wire [       BADDR_W-1:0] xor_wr_req_addr;
  wire [        WORD_W-1:0] xor_wr_req_wdata;
  wire                      xor_src_req_valid;
  wire                      xor_src_req_ready;
  wire [       BADDR_W-1:0] xor_src_req_addr;
  wire                      xor_src_rsp_valid;
  wire [        WORD_W-1:0] xor_src_rsp_data;
  wire [               7:0] xor_ctx_pending;
  wire [               7:0] xor_ctx_release;
  wire                      xmb_valid;
  wire [               2:0] xmb_ctx;
  wire                      xdrop_valid;
  wire [               2:0] xdrop_ctx;
  wire                      xcn_valid;
  wire [               2:0] xcn_ctx;
  wire [`MNF_NCH*`MNF_UNITS_CH-1:0] unit_freed;
  wire                      rr_req_valid;
  wire                      rr_req_ready;
  wire                      rr_req_we;
  wire [       BADDR_W-1:0] rr_req_addr;
  wire [        WORD_W-1:0] rr_req_wdata;
  wire                      rr_rsp_valid;
  wire [        WORD_W-1:0] rr_rsp_data;

  // Recovery
  wire                      rcv_valid;
  wire                      rcv_ready;
  wire [    `MNF_RCV_W-1:0] rcv_data;
  wire                      msj_valid;
  wire                      msj_ready;
  wire [     `MNF_DJ_W-1:0] msj_data;
  wire                      msr_valid;
  wire                      msr_ready;
  wire [     `MNF_DR_W-1:0] msr_data;
  wire                      ms_req_valid;
  wire                      ms_req_ready;
  wire                      ms_req_we;
  wire [       BADDR_W-1:0] ms_req_addr;
  wire [        WORD_W-1:0] ms_req_wdata;
  wire                      ms_rsp_valid;
  wire [        WORD_W-1:0] ms_rsp_data;
  wire                      slot_free_valid;
  wire [       BADDR_W-1:0] slot_free_addr;
  wire                      rcv_end_valid;
  wire [    `MNF_LUN_W-1:0] rcv_end_lun;
  wire [    `MNF_EVT_W-1:0] rcv_end_evt;

  // Command queues and registers
  mnf_q u_q (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .tok_valid          (tok_valid),
      .tok_ready          (tok_ready),
      .tok_data           (tok_data),
      .prt_seq_valid      (prt_seq_valid),
      .prt_seq_ready      (prt_seq_ready),
      .prt_seq_data       (prt_seq_data),
      .prt_buf_valid      (prt_buf_valid),
      .prt_buf_ready      (prt_buf_ready),
      .prt_buf_data       (prt_buf_data),
      .prt_rr_valid       (prt_rr_valid),
      .prt_rr_ready       (prt_rr_ready),
      .prt_rr_data        (prt_rr_data),
      .prt_sched_valid    (prt_sched_valid),
      .prt_sched_ready    (prt_sched_ready),
      .prt_sched_data     (prt_sched_data),
      .fch_valid          (fch_valid),
      .fch_ready          (fch_ready),
      .fch_addr           (fch_addr),
      .fch_len            (fch_len),
      .fch_id             (fch_id),
      .fdat_valid         (fdat_valid),
      .fdat_ready         (fdat_ready),
      .fdat_data          (fdat_data),
      .fdat_last          (fdat_last),
      .fdat_resp          (fdat_resp),
      .fdat_id            (fdat_id),
      .cwr_valid          (cwr_valid),
      .cwr_ready          (cwr_ready),
      .cwr_addr           (cwr_addr),
      .cwr_len            (cwr_len),
      .cwr_id             (cwr_id),
      .cwd_valid          (cwd_valid),
      .cwd_ready          (cwd_ready),
      .cwd_data           (cwd_data),
      .cwd_last           (cwd_last),
      .cwb_valid          (cwb_valid),
      .cwb_resp           (cwb_resp),
      .cwb_id             (cwb_id),
      .lkp_valid          (lkp_valid),
      .lkp_ready          (lkp_ready),
      .lkp_tag            (lkp_tag),
      .lkr_valid          (lkr_valid),
      .lkr_tag            (lkr_tag),
      .lkr_data           (lkr_data),
      .rlk_valid          (rlk_valid),
      .rlk_ready          (rlk_ready),
      .rlk_tag            (rlk_tag),
      .rlr_valid          (rlr_valid),
      .rlr_data           (rlr_data),
      .cfg_ctrl           (cfg_ctrl),
      .cfg_tim_sdr        (cfg_tim_sdr),
      .cfg_tim_ddr        (cfg_tim_ddr),
      .cfg_ltim           (cfg_ltim),
      .cfg_mode_faddr     (cfg_mode_faddr),
      .cfg_mode_fdata     (cfg_mode_fdata),
      .cfg_sched          (cfg_sched),
      .cfg_rr             (cfg_rr),
      .cfg_bf_max_iter    (cfg_bf_max_iter),
      .cfg_ms_max_iter    (cfg_ms_max_iter),
      .cfg_ms_norm        (cfg_ms_norm),
      .cfg_dly_tap        (cfg_dly_tap),
      .ch_reset_req       (ch_reset_req),
      .ch_reset_done_seq  (ch_reset_done_seq),
      .ch_reset_done_sched(ch_reset_done_sched),
      .ch_reset_done_buf  (ch_reset_done_buf),
      .ch_reset_done_rr   (ch_reset_done_rr),
      .ch_ddr             (ch_ddr),
      .ch_lun_failed      (ch_lun_failed),
      .ch_train_result    (ch_train_result),
      .ch_dly_tap         (phy_dly_tap),
      .xor_ctx_free       (xor_ctx_free),
      .xor_ctx_release    (xor_ctx_release),
      .xmb_valid          (xmb_valid),
      .xmb_ctx            (xmb_ctx),
      .xdrop_valid        (xdrop_valid),
      .xdrop_ctx          (xdrop_ctx)
  );

  // Scheduler
  wire mvd_valid;
  wire mvd_slot;
  wire mvd_fail;
  wire mvx_valid;
  wire mvx_slot;
  wire [`MNF_TAG_W-1:0] mvx_tag;
  wire [7:0] mvx_status;
  wire rgn_valid;
  wire rgn_ready;
  wire [`MNF_TAG_W-1:0] rgn_tag;
  wire [`MNF_LUN_W-1:0] rgn_lun;
  wire [`MNF_ROW_W-1:0] rgn_row;
  wire xrg_take_valid;
  wire [2:0] xrg_take_ctx;
  wire xrg_end_valid;
  wire xrg_end_fill;
  wire [2:0] xrg_end_ctx;

  mnf_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .tok_valid    (tok_valid),
      .tok_ready    (tok_ready),
      .tok_data     (tok_data),
      .lop_valid    (lop_valid),
      .lop_ready    (lop_ready),
      .lop_data     (lop_data),
      .lev_valid    (lev_valid),
      .lev_ready    (lev_ready),
      .lev_data     (lev_data),
      .stg_valid    (stg_valid),
      .stg_ready    (stg_ready),
      .stg_data     (stg_data),
      .std_valid    (std_valid),
      .std_ready    (std_ready),
      .std_data     (std_data),
      .rcv_valid    (rcv_valid),
      .rcv_ready    (rcv_ready),
      .rcv_data     (rcv_data),
      .rcv_end_valid(rcv_end_valid),
      .rcv_end_lun  (rcv_end_lun),
      .rcv_end_evt  (rcv_end_evt),
      .mvd_valid    (mvd_valid),
      .mvd_slot     (mvd_slot),
      .mvd_fail     (mvd_fail),
      .mvx_valid    (mvx_valid),
      .mvx_slot     (mvx_slot),
      .mvx_tag      (mvx_tag),
      .mvx_status   (mvx_status),
      .rgn_valid    (rgn_valid),
      .rgn_ready    (rgn_ready),
      .rgn_tag      (rgn_tag),
      .rgn_lun      (rgn_lun),
      .rgn_row      (rgn_row),
      .cfg_ctrl     (cfg_ctrl),
      .cfg_sched    (cfg_sched),
      .ch_reset_req (ch_reset_req),
      .ch_reset_done(ch_reset_done_sched),
      .prt_valid    (prt_sched_valid),
      .prt_ready    (prt_sched_ready),
      .prt_data     (prt_sched_data),
      .xcn_valid    (xcn_valid),
      .xcn_ctx      (xcn_ctx)
  );

  // Channels
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_chan
      mnf_chan #(
          .CHANNEL(ch)
      ) u_chan (
          .clk            (clk),
          .rst_n          (rst_n),
          .lop_valid      (lop_valid[ch]),
          .lop_ready      (lop_ready[ch]),
          .lop_data       (lop_data[ch*`MNF_LOP_W+:`MNF_LOP_W]),
          .lev_valid      (lev_valid[ch]),
          .lev_ready      (lev_ready[ch]),
          .lev_data       (lev_data[ch*`MNF_LEV_W+:`MNF_LEV_W]),
          .cwl_valid      (cwl_valid[ch]),
          .cwl_ready      (cwl_ready[ch]),
          .cwl_data       (cwl_data[ch*`MNF_CWL_W+:`MNF_CWL_W]),
          .rcl_valid      (rcl_valid[ch]),
          .rcl_ready      (rcl_ready[ch]),
          .rcl_data       (rcl_data[ch*`MNF_CWL_W+:`MNF_CWL_W]),
          .prt_valid      (prt_seq_valid[ch]),
          .prt_ready      (prt_seq_ready[ch]),
          .prt_data       (prt_seq_data[ch*`MNF_PRT_W+:`MNF_PRT_W]),
          .ualloc_valid   (ualloc_valid[ch]),
          .ualloc_ready   (ualloc_ready[ch]),
          .ualloc_addr    (ualloc_addr[ch*BADDR_W+:BADDR_W]),
          .udrop_valid    (udrop_valid[ch]),
          .udrop_addr     (udrop_addr[ch*56+:56]),
          .ufree_valid    (ufree_valid[ch]),
          .ufree_addr     (ufree_addr[ch*BADDR_W+:BADDR_W]),
          .nwr_valid      (nwr_valid[ch]),
          .nwr_ready      (nwr_ready[ch]),
          .nwr_addr       (nwr_addr[ch*BADDR_W+:BADDR_W]),
          .nwr_beat       (nwr_beat[ch*3+:3]),
          .nwr_data       (nwr_data[ch*32+:32]),
          .nwr_last       (nwr_last[ch]),
          .nwr_ack        (nwr_ack[ch]),
          .nrd_req_valid  (nrd_req_valid[ch]),
          .nrd_req_ready  (nrd_req_ready[ch]),
          .nrd_req_addr   (nrd_req_addr[ch*BADDR_W+:BADDR_W]),
          .nrd_req_len    (nrd_req_len[ch*8+:8]),
          .nrd_valid      (nrd_valid[ch]),
          .nrd_ready      (nrd_ready[ch]),
          .nrd_data       (nrd_data[ch*32+:32]),
          .phy_ce_n       (phy_ce_n[ch*8+:8]),
          .phy_cle        (phy_cle[ch*4+:4]),
          .phy_ale        (phy_ale[ch*4+:4]),
          .phy_we_n       (phy_we_n[ch*4+:4]),
          .phy_re_n       (phy_re_n[ch*4+:4]),
          .phy_dq_oe      (phy_dq_oe[ch]),
          .phy_dq_out     (phy_dq_out[ch*32+:32]),
          .phy_dqs_oe     (phy_dqs_oe[ch]),
          .phy_dqs        (phy_dqs[ch*4+:4]),
          .phy_ddr        (phy_ddr[ch]),
          .phy_dly_tap    (phy_dly_tap[ch*32+:32]),
          .phy_rb_n       (phy_rb_n[ch*8+:8]),
          .phy_dq_in      (phy_dq_in[ch*32+:32]),
          .phy_dq_in_valid(phy_dq_in_valid[ch*4+:4]),
          .cfg_ctrl       (cfg_ctrl),
          .cfg_tim_sdr    (cfg_tim_sdr),
          .cfg_tim_ddr    (cfg_tim_ddr),
          .cfg_ltim       (cfg_ltim),
          .cfg_mode_faddr (cfg_mode_faddr),
          .cfg_mode_fdata (cfg_mode_fdata),
          .cfg_sched      (cfg_sched),
          .cfg_dly_tap    (cfg_dly_tap[ch*32+:32]),
          .ch_reset_req   (ch_reset_req[ch]),
          .ch_reset_done  (ch_reset_done_seq[ch]),
          .ch_ddr         (ch_ddr[ch]),
          .lun_failed     (ch_lun_failed[ch*16+:16]),
          .train_result   (ch_train_result[ch*24+:24])
      );
    end
  endgenerate

  // Page buffer and AXI manager
  // The buffer starts its share of a channel reset only once seq and rr
  // have finished theirs. A flush any earlier drops the data of the NAND
  // phase that seq lets finish, and units freed while rr still holds
  // codewords in them would be freed a second time by their DMA-out jobs.
  assign buf_reset_req = ch_reset_req & ch_reset_done_seq & ch_reset_done_rr;

  mnf_buf u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .fch_valid       (fch_valid),
      .fch_ready       (fch_ready),
      .fch_addr        (fch_addr),
      .fch_len         (fch_len),
      .fch_id          (fch_id),
      .fdat_valid      (fdat_valid),
      .fdat_ready      (fdat_ready),
      .fdat_data       (fdat_data),
      .fdat_last       (fdat_last),
      .fdat_resp       (fdat_resp),
      .fdat_id         (fdat_id),
      .cwr_valid       (cwr_valid),
      .cwr_ready       (cwr_ready),
      .cwr_addr        (cwr_addr),
      .cwr_len         (cwr_len),
      .cwr_id          (cwr_id),
      .cwd_valid       (cwd_valid),
      .cwd_ready       (cwd_ready),
      .cwd_data        (cwd_data),
      .cwd_last        (cwd_last),
      .cwb_valid       (cwb_valid),
      .cwb_resp        (cwb_resp),
      .cwb_id          (cwb_id),
      .lkp_valid       (lkp_valid),
      .lkp_ready       (lkp_ready),
      .lkp_tag         (lkp_tag),
      .lkr_valid       (lkr_valid),
      .lkr_tag         (lkr_tag),
      .lkr_data        (lkr_data),
      .stg_valid       (stg_valid),
      .stg_ready       (stg_ready),
      .stg_data        (stg_data),
      .std_valid       (std_valid),
      .std_ready       (std_ready),
      .std_data        (std_data),
      .dmo_valid       (dmo_valid),
      .dmo_ready       (dmo_ready),
      .dmo_data        (dmo_data),
      .prt_valid       (prt_buf_valid),
      .prt_ready       (prt_buf_ready),
      .prt_data        (prt_buf_data),
      .ualloc_valid    (ualloc_valid),
      .ualloc_ready    (ualloc_ready),
      .ualloc_addr     (ualloc_addr),
      .udrop_valid     (udrop_valid),
      .udrop_addr      (udrop_addr),
      .ufree_valid     (ufree_valid),
      .ufree_addr      (ufree_addr),
      .nwr_valid       (nwr_valid),
      .nwr_ready       (nwr_ready),
      .nwr_addr        (nwr_addr),
      .nwr_beat        (nwr_beat),
      .nwr_data        (nwr_data),
      .nwr_last        (nwr_last),
      .nwr_ack         (nwr_ack),
      .nrd_req_valid   (nrd_req_valid),
      .nrd_req_ready   (nrd_req_ready),
      .nrd_req_addr    (nrd_req_addr),
      .nrd_req_len     (nrd_req_len),
      .nrd_valid       (nrd_valid),
      .nrd_ready       (nrd_ready),
      .nrd_data        (nrd_data),
      .ej_valid        (ej_valid),
      .ej_ready        (ej_ready),
      .ej_data         (ej_data),
      .ejd_valid       (ejd_valid),
      .ejd_ready       (ejd_ready),
      .ejd_data        (ejd_data),
      .xj_valid        (xj_valid),
      .xj_ready        (xj_ready),
      .xj_data         (xj_data),
      .xjd_valid       (xjd_valid),
      .xjd_ready       (xjd_ready),
      .xjd_data        (xjd_data),
      .bf0_rd_req_valid(bf0_rd_req_valid),
      .bf0_rd_req_ready(bf0_rd_req_ready),
      .bf0_rd_req_addr (bf0_rd_req_addr),
      .bf0_rd_rsp_valid(bf0_rd_rsp_valid),
      .bf0_rd_rsp_data (bf0_rd_rsp_data),
      .bf0_wr_req_valid(bf0_wr_req_valid),
      .bf0_wr_req_ready(bf0_wr_req_ready),
      .bf0_wr_req_addr (bf0_wr_req_addr),
      .bf0_wr_req_wdata(bf0_wr_req_wdata),
      .bf1_rd_req_valid(bf1_rd_req_valid),
      .bf1_rd_req_ready(bf1_rd_req_ready),
      .bf1_rd_req_addr (bf1_rd_req_addr),
      .bf1_rd_rsp_valid(bf1_rd_rsp_valid),
      .bf1_rd_rsp_data (bf1_rd_rsp_data),
      .bf1_wr_req_valid(bf1_wr_req_valid),
      .bf1_wr_req_ready(bf1_wr_req_ready),
      .bf1_wr_req_addr (bf1_wr_req_addr),
      .bf1_wr_req_wdata(bf1_wr_req_wdata),
      .enc_rd_req_valid(enc_rd_req_valid),
      .enc_rd_req_ready(enc_rd_req_ready),
      .enc_rd_req_addr (enc_rd_req_addr),
      .enc_rd_rsp_valid(enc_rd_rsp_valid),
      .enc_rd_rsp_data (enc_rd_rsp_data),
      .enc_wr_req_valid(enc_wr_req_valid),
      .enc_wr_req_ready(enc_wr_req_ready),
      .enc_wr_req_addr (enc_wr_req_addr),
      .enc_wr_req_wdata(enc_wr_req_wdata),
      .xor_rd_req_valid(xor_rd_req_valid),
      .xor_rd_req_ready(xor_rd_req_ready),
      .xor_rd_req_addr (xor_rd_req_addr),
      .xor_rd_rsp_valid(xor_rd_rsp_valid),
      .xor_rd_rsp_data (xor_rd_rsp_data),
      .xor_wr_req_valid(xor_wr_req_valid),
      .xor_wr_req_ready(xor_wr_req_ready),
      .xor_wr_req_addr (xor_wr_req_addr),
      .xor_wr_req_wdata(xor_wr_req_wdata),
      .xor_src_req_valid(xor_src_req_valid),
      .xor_src_req_ready(xor_src_req_ready),
      .xor_src_req_addr(xor_src_req_addr),
      .xor_src_rsp_valid(xor_src_rsp_valid),
      .xor_src_rsp_data(xor_src_rsp_data),
      .xor_ctx_pending (xor_ctx_pending),
      .unit_freed      (unit_freed),
      .rr_req_valid    (rr_req_valid),
      .rr_req_ready    (rr_req_ready),
      .rr_req_we       (rr_req_we),
      .rr_req_addr     (rr_req_addr),
      .rr_req_wdata    (rr_req_wdata),
      .rr_rsp_valid    (rr_rsp_valid),
      .rr_rsp_data     (rr_rsp_data),
      .ms_req_valid    (ms_req_valid),
      .ms_req_ready    (ms_req_ready),
      .ms_req_we       (ms_req_we),
      .ms_req_addr     (ms_req_addr),
      .ms_req_wdata    (ms_req_wdata),
      .ms_rsp_valid    (ms_rsp_valid),
      .ms_rsp_data     (ms_rsp_data),
      .slot_free_valid (slot_free_valid),
      .slot_free_addr  (slot_free_addr),
      .ch_reset_req    (buf_reset_req),
      .ch_reset_done   (ch_reset_done_buf),
      .lop_valid       (lop_valid),
      .lop_ready       (lop_ready),
      .lop_data        (lop_data)
  );

  // Encoder
  mnf_enc u_enc (
      .clk             (clk),
      .rst_n           (rst_n),
      .ej_valid        (ej_valid),
      .ej_ready        (ej_ready),
      .ej_data         (ej_data),
      .ejd_valid       (ejd_valid),
      .ejd_ready       (ejd_ready),
      .ejd_data        (ejd_data),
      .enc_rd_req_valid(enc_rd_req_valid),
      .enc_rd_req_ready(enc_rd_req_ready),
      .enc_rd_req_addr (enc_rd_req_addr),
      .enc_rd_rsp_valid(enc_rd_rsp_valid),
      .enc_rd_rsp_data (enc_rd_rsp_data),
      .enc_wr_req_valid(enc_wr_req_valid),
      .enc_wr_req_ready(enc_wr_req_ready),
      .enc_wr_req_addr (enc_wr_req_addr),
      .enc_wr_req_wdata(enc_wr_req_wdata)
  );

  // Stripe parity
  mnf_xor u_xor (
      .clk             (clk),
      .rst_n           (rst_n),
      .xj_valid        (xj_valid),
      .xj_ready        (xj_ready),
      .xj_data         (xj_data),
      .xjd_valid       (xjd_valid),
      .xjd_ready       (xjd_ready),
      .xjd_data        (xjd_data),
      .xor_rd_req_valid(xor_rd_req_valid),
      .xor_rd_req_ready(xor_rd_req_ready),
      .xor_rd_req_addr (xor_rd_req_addr),
      .xor_rd_rsp_valid(xor_rd_rsp_valid),
      .xor_rd_rsp_data (xor_rd_rsp_data),
      .xor_wr_req_valid(xor_wr_req_valid),
      .xor_wr_req_ready(xor_wr_req_ready),
      .xor_wr_req_addr (xor_wr_req_addr),
      .xor_wr_req_wdata(xor_wr_req_wdata),
      .xor_src_req_valid(xor_src_req_valid),
      .xor_src_req_ready(xor_src_req_ready),
      .xor_src_req_addr(xor_src_req_addr),
      .xor_src_rsp_valid(xor_src_rsp_valid),
      .xor_src_rsp_data(xor_src_rsp_data),
      .xmb_valid       (xmb_valid),
      .xmb_ctx         (xmb_ctx),
      .unit_freed      (unit_freed),
      .xor_ctx_free    (xor_ctx_free),
      .xor_ctx_pending (xor_ctx_pending),
      .xor_ctx_release (xor_ctx_release),
      .xrg_take_valid  (xrg_take_valid),
      .xrg_take_ctx    (xrg_take_ctx),
      .xrg_end_valid   (xrg_end_valid),
      .xrg_end_fill    (xrg_end_fill),
      .xrg_end_ctx     (xrg_end_ctx),
      .xdrop_valid     (xdrop_valid),
      .xdrop_ctx       (xdrop_ctx),
      .xcn_valid       (xcn_valid),
      .xcn_ctx         (xcn_ctx)
  );

  // Bit-flipping decoders
  mnf_bf u_bf0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .dj_valid    (dj0_valid),
      .dj_ready    (dj0_ready),
      .dj_data     (dj0_data),
      .dr_valid    (dr0_valid),
      .dr_ready    (dr0_ready),
      .dr_data     (dr0_data),
      .rd_req_valid(bf0_rd_req_valid),
      .rd_req_ready(bf0_rd_req_ready),
      .rd_req_addr (bf0_rd_req_addr),
      .rd_rsp_valid(bf0_rd_rsp_valid),
      .rd_rsp_data (bf0_rd_rsp_data),
      .wr_req_valid(bf0_wr_req_valid),
      .wr_req_ready(bf0_wr_req_ready),
      .wr_req_addr (bf0_wr_req_addr),
      .wr_req_wdata(bf0_wr_req_wdata),
      .cfg_max_iter(cfg_bf_max_iter)
  );

  mnf_bf u_bf1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .dj_valid    (dj1_valid),
      .dj_ready    (dj1_ready),
      .dj_data     (dj1_data),
      .dr_valid    (dr1_valid),
      .dr_ready    (dr1_ready),
      .dr_data     (dr1_data),
      .rd_req_valid(bf1_rd_req_valid),
      .rd_req_ready(bf1_rd_req_ready),
      .rd_req_addr (bf1_rd_req_addr),
      .rd_rsp_valid(bf1_rd_rsp_valid),
      .rd_rsp_data (bf1_rd_rsp_data),
      .wr_req_valid(bf1_wr_req_valid),
      .wr_req_ready(bf1_wr_req_ready),
      .wr_req_addr (bf1_wr_req_addr),
      .wr_req_wdata(bf1_wr_req_wdata),
      .cfg_max_iter(cfg_bf_max_iter)
  );

  // Read recovery and codeword jobs
  mnf_rr u_rr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cwl_valid      (cwl_valid),
      .cwl_ready      (cwl_ready),
      .cwl_data       (cwl_data),
      .rcl_valid      (rcl_valid),
      .rcl_ready      (rcl_ready),
      .rcl_data       (rcl_data),
      .dj0_valid      (dj0_valid),
      .dj0_ready      (dj0_ready),
      .dj0_data       (dj0_data),
      .dr0_valid      (dr0_valid),
      .dr0_ready      (dr0_ready),
      .dr0_data       (dr0_data),
      .dj1_valid      (dj1_valid),
      .dj1_ready      (dj1_ready),
      .dj1_data       (dj1_data),
      .dr1_valid      (dr1_valid),
      .dr1_ready      (dr1_ready),
      .dr1_data       (dr1_data),
      .msj_valid      (msj_valid),
      .msj_ready      (msj_ready),
      .msj_data       (msj_data),
      .msr_valid      (msr_valid),
      .msr_ready      (msr_ready),
      .msr_data       (msr_data),
      .rcv_valid      (rcv_valid),
      .rcv_ready      (rcv_ready),
      .rcv_data       (rcv_data),
      .slot_free_valid(slot_free_valid),
      .slot_free_addr (slot_free_addr),
      .rcv_end_valid  (rcv_end_valid),
      .rcv_end_lun    (rcv_end_lun),
      .rcv_end_evt    (rcv_end_evt),
      .dmo_valid      (dmo_valid),
      .dmo_ready      (dmo_ready),
      .dmo_data       (dmo_data),
      .prt_valid      (prt_rr_valid),
      .prt_ready      (prt_rr_ready),
      .prt_data       (prt_rr_data),
      .mvd_valid      (mvd_valid),
      .mvd_slot       (mvd_slot),
      .mvd_fail       (mvd_fail),
      .mvx_valid      (mvx_valid),
      .mvx_slot       (mvx_slot),
      .mvx_tag        (mvx_tag),
      .mvx_status     (mvx_status),
      .rgn_valid      (rgn_valid),
      .rgn_ready      (rgn_ready),
      .rgn_tag        (rgn_tag),
      .rgn_lun        (rgn_lun),
      .rgn_row        (rgn_row),
      .xor_ctx_free   (xor_ctx_free),
      .xrg_take_valid (xrg_take_valid),
      .xrg_take_ctx   (xrg_take_ctx),
      .xrg_end_valid  (xrg_end_valid),
      .xrg_end_fill   (xrg_end_fill),
      .xrg_end_ctx    (xrg_end_ctx),
      .rr_req_valid   (rr_req_valid),
      .rr_req_ready   (rr_req_ready),
      .rr_req_we      (rr_req_we),
      .rr_req_addr    (rr_req_addr),
      .rr_req_wdata   (rr_req_wdata),
      .rr_rsp_valid   (rr_rsp_valid),
      .rr_rsp_data    (rr_rsp_data),
      .rlk_valid      (rlk_valid),
      .rlk_ready      (rlk_ready),
      .rlk_tag        (rlk_tag),
      .rlr_valid      (rlr_valid),
      .rlr_data       (rlr_data),
      .cfg_ctrl       (cfg_ctrl),
      .cfg_rr         (cfg_rr),
      .ch_reset_req   (ch_reset_req),
      .ch_reset_done  (ch_reset_done_rr)
  );

  // Min-sum decoder
  mnf_ms u_ms (
      .clk         (clk),
      .rst_n       (rst_n),
      .dj_valid    (msj_valid),
      .dj_ready    (msj_ready),
      .dj_data     (msj_data),
      .dr_valid    (msr_valid),
      .dr_ready    (msr_ready),
      .dr_data     (msr_data),
      .req_valid   (ms_req_valid),
      .req_ready   (ms_req_ready),
      .req_we      (ms_req_we),
      .req_addr    (ms_req_addr),
      .req_wdata   (ms_req_wdata),
      .rsp_valid   (ms_rsp_valid),
      .rsp_data    (ms_rsp_data),
      .cfg_max_iter(cfg_ms_max_iter),
      .cfg_norm    (cfg_ms_norm),
      .cfg_llr     (cfg_rr[`MNF_RRCFG_LLR])
  );

endmodule
