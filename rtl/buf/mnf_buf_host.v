`include "mnf_defs.vh"

// AXI4 manager of the page buffer
//
// The read side carries q's fetches and the host reads of the program stager,
// whose data it writes into the buffer. DMA out reads finished codewords from
// the buffer and hands them to the write side, which also carries q's
// completion writes. The part reports of the stager and DMA out merge here.
module mnf_buf_host #(
    parameter SLOTS  = 16,
    parameter SLOT_W = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // AXI4 manager
    output wire [                     4:0] m_axi_awid,
    output wire [                    63:0] m_axi_awaddr,
    output wire [                     7:0] m_axi_awlen,
    output wire [                     2:0] m_axi_awsize,
    output wire [                     1:0] m_axi_awburst,
    output wire                            m_axi_awlock,
    output wire [                     3:0] m_axi_awcache,
    output wire [                     2:0] m_axi_awprot,
    output wire [                     3:0] m_axi_awqos,
    output wire                            m_axi_awvalid,
    input  wire                            m_axi_awready,
    output wire [         `MNF_WORD_W-1:0] m_axi_wdata,
    output wire [         `MNF_STRB_W-1:0] m_axi_wstrb,
    output wire                            m_axi_wlast,
    output wire                            m_axi_wvalid,
    input  wire                            m_axi_wready,
    input  wire [                     4:0] m_axi_bid,
    input  wire [                     1:0] m_axi_bresp,
    input  wire                            m_axi_bvalid,
    output wire                            m_axi_bready,
    output wire [                     4:0] m_axi_arid,
    output wire [                    63:0] m_axi_araddr,
    output wire [                     7:0] m_axi_arlen,
    output wire [                     2:0] m_axi_arsize,
    output wire [                     1:0] m_axi_arburst,
    output wire                            m_axi_arlock,
    output wire [                     3:0] m_axi_arcache,
    output wire [                     2:0] m_axi_arprot,
    output wire [                     3:0] m_axi_arqos,
    output wire                            m_axi_arvalid,
    input  wire                            m_axi_arready,
    input  wire [                     4:0] m_axi_rid,
    input  wire [         `MNF_WORD_W-1:0] m_axi_rdata,
    input  wire [                     1:0] m_axi_rresp,
    input  wire                            m_axi_rlast,
    input  wire                            m_axi_rvalid,
    output wire                            m_axi_rready,
    // q
    input  wire                            fch_valid,
    output wire                            fch_ready,
    input  wire [                    63:0] fch_addr,
    input  wire [                     7:0] fch_len,
    input  wire                            fch_id,
    output wire                            fdat_valid,
    input  wire                            fdat_ready,
    output wire [         `MNF_WORD_W-1:0] fdat_data,
    output wire                            fdat_last,
    output wire [                     1:0] fdat_resp,
    output wire                            fdat_id,
    input  wire                            cwr_valid,
    output wire                            cwr_ready,
    input  wire [                    63:0] cwr_addr,
    input  wire [                     7:0] cwr_len,
    input  wire                            cwr_id,
    input  wire                            cwd_valid,
    output wire                            cwd_ready,
    input  wire [         `MNF_WORD_W-1:0] cwd_data,
    input  wire                            cwd_last,
    output wire                            cwb_valid,
    output wire [                     1:0] cwb_resp,
    output wire                            cwb_id,
    // DMA-out jobs and parts
    input  wire                            dmo_valid,
    output wire                            dmo_ready,
    input  wire [          `MNF_DMO_W-1:0] dmo_data,
    output wire                            prt_valid,
    input  wire                            prt_ready,
    output wire [          `MNF_PRT_W-1:0] prt_data,
    // Stager
    input  wire                            stage_ar_valid,
    output wire                            stage_ar_ready,
    input  wire [                    63:0] stage_ar_addr,
    input  wire [                     7:0] stage_ar_len,
    input  wire                            stage_ar_meta,
    input  wire [              SLOT_W-1:0] stage_ar_slot,
    input  wire [        `MNF_BADDR_W-1:0] stage_ar_dest,
    input  wire [SLOTS*4*`MNF_BADDR_W-1:0] slot_unit_base,
    output wire                            stage_beat_valid,
    output wire [              SLOT_W-1:0] stage_beat_slot,
    output wire                            stage_err_valid,
    output wire [              SLOT_W-1:0] stage_err_slot,
    input  wire                            stage_prt_valid,
    output wire                            stage_prt_ready,
    input  wire [          `MNF_PRT_W-1:0] stage_prt_data,
    // Descriptor lookup of DMA out
    output wire                            lkp_valid,
    input  wire                            lkp_ready,
    output wire [          `MNF_TAG_W-1:0] lkp_tag,
    input  wire                            lkr_valid,
    input  wire [          `MNF_DSC_W-1:0] lkr_data,
    // Units freed
    output wire                            drop_free_valid,
    output wire [        `MNF_BADDR_W-1:0] drop_free_addr,
    output wire                            wbeat_free_valid,
    output wire [        `MNF_BADDR_W-1:0] wbeat_free_addr,
    // Buffer ports
    output wire                            din_req_valid,
    input  wire                            din_req_ready,
    output wire [        `MNF_BADDR_W-1:0] din_req_addr,
    output wire [         `MNF_WORD_W-1:0] din_req_wdata,
    output wire                            dout_req_valid,
    input  wire                            dout_req_ready,
    output wire [        `MNF_BADDR_W-1:0] dout_req_addr,
    input  wire                            dout_rsp_valid,
    input  wire [         `MNF_WORD_W-1:0] dout_rsp_data
);

  localparam WORD_W = `MNF_WORD_W;
  localparam ADDR_W = `MNF_BADDR_W;

  // AXI valid and ready outputs are held low from the first cycle of reset
  wire axi_arvalid;
  wire axi_rready;
  wire axi_awvalid;
  wire axi_wvalid;
  wire axi_bready;

  assign m_axi_arvalid = axi_arvalid && rst_n;
  assign m_axi_rready  = axi_rready && rst_n;
  assign m_axi_awvalid = axi_awvalid && rst_n;
  assign m_axi_wvalid  = axi_wvalid && rst_n;
  assign m_axi_bready  = axi_bready && rst_n;

  // AXI read side
  mnf_buf_axi_rd #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_axi_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .fch_valid       (fch_valid && rst_n),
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
      .stage_ar_valid  (stage_ar_valid),
      .stage_ar_ready  (stage_ar_ready),
      .stage_ar_addr   (stage_ar_addr),
      .stage_ar_len    (stage_ar_len),
      .stage_ar_meta   (stage_ar_meta),
      .stage_ar_slot   (stage_ar_slot),
      .stage_ar_dest   (stage_ar_dest),
      .slot_unit_base  (slot_unit_base),
      .stage_beat_valid(stage_beat_valid),
      .stage_beat_slot (stage_beat_slot),
      .stage_err_valid (stage_err_valid),
      .stage_err_slot  (stage_err_slot),
      .din_req_valid   (din_req_valid),
      .din_req_ready   (din_req_ready),
      .din_req_addr    (din_req_addr),
      .din_req_wdata   (din_req_wdata),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (axi_rready)
  );

  // DMA out
  wire dmo_job_ready;

  assign dmo_ready = dmo_job_ready && rst_n;

  wire                   dma_aw_valid;
  wire                   dma_aw_ready;
  wire [           63:0] dma_aw_addr;
  wire [            7:0] dma_aw_len;
  wire [            4:0] dma_aw_id;
  wire                   dma_w_valid;
  wire                   dma_w_ready;
  wire [     WORD_W-1:0] dma_w_data;
  wire [`MNF_STRB_W-1:0] dma_w_strb;
  wire                   dma_w_last;
  wire                   dma_w_free;
  wire [     ADDR_W-1:0] dma_w_unit;
  wire                   dma_b_valid;
  wire [            4:0] dma_b_id;
  wire [            1:0] dma_b_resp;
  wire                   dmo_prt_valid;
  wire                   dmo_prt_ready;
  wire [ `MNF_PRT_W-1:0] dmo_prt_data;

  mnf_buf_dmo u_dmo (
      .clk            (clk),
      .rst_n          (rst_n),
      .dmo_valid      (dmo_valid && rst_n),
      .dmo_ready      (dmo_job_ready),
      .dmo_data       (dmo_data),
      .lkp_valid      (lkp_valid),
      .lkp_ready      (lkp_ready),
      .lkp_tag        (lkp_tag),
      .lkr_valid      (lkr_valid),
      .lkr_data       (lkr_data),
      .drop_free_valid(drop_free_valid),
      .drop_free_addr (drop_free_addr),
      .aw_valid       (dma_aw_valid),
      .aw_ready       (dma_aw_ready),
      .aw_addr        (dma_aw_addr),
      .aw_len         (dma_aw_len),
      .aw_id          (dma_aw_id),
      .w_valid        (dma_w_valid),
      .w_ready        (dma_w_ready),
      .w_data         (dma_w_data),
      .w_strb         (dma_w_strb),
      .w_last         (dma_w_last),
      .w_free         (dma_w_free),
      .w_unit         (dma_w_unit),
      .b_valid        (dma_b_valid),
      .b_id           (dma_b_id),
      .b_resp         (dma_b_resp),
      .prt_valid      (dmo_prt_valid),
      .prt_ready      (dmo_prt_ready),
      .prt_data       (dmo_prt_data),
      .dout_req_valid (dout_req_valid),
      .dout_req_ready (dout_req_ready),
      .dout_req_addr  (dout_req_addr),
      .dout_rsp_valid (dout_rsp_valid),
      .dout_rsp_data  (dout_rsp_data)
  );

  // AXI write side
  mnf_buf_axi_wr u_axi_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cwr_valid      (cwr_valid && rst_n),
      .cwr_ready      (cwr_ready),
      .cwr_addr       (cwr_addr),
      .cwr_len        (cwr_len),
      .cwr_id         (cwr_id),
      .cwd_valid      (cwd_valid && rst_n),
      .cwd_ready      (cwd_ready),
      .cwd_data       (cwd_data),
      .cwd_last       (cwd_last),
      .cwb_valid      (cwb_valid),
      .cwb_resp       (cwb_resp),
      .cwb_id         (cwb_id),
      .dma_aw_valid   (dma_aw_valid),
      .dma_aw_ready   (dma_aw_ready),
      .dma_aw_addr    (dma_aw_addr),
      .dma_aw_len     (dma_aw_len),
      .dma_aw_id      (dma_aw_id),
      .dma_w_valid    (dma_w_valid),
      .dma_w_ready    (dma_w_ready),
      .dma_w_data     (dma_w_data),
      .dma_w_strb     (dma_w_strb),
      .dma_w_last     (dma_w_last),
      .dma_w_free     (dma_w_free),
      .dma_w_unit     (dma_w_unit),
      .dma_b_valid    (dma_b_valid),
      .dma_b_id       (dma_b_id),
      .dma_b_resp     (dma_b_resp),
      .unit_free_valid(wbeat_free_valid),
      .unit_free_addr (wbeat_free_addr),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_awvalid  (axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (axi_bready)
  );

  // Parts from the stager and DMA out
  wire [1:0] part_grant;
  wire       part_slice_ready;

  mnf_rr_arb #(
      .N(2)
  ) u_part_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({dmo_prt_valid, stage_prt_valid}),
      .advance(part_slice_ready),
      .grant  (part_grant)
  );

  assign stage_prt_ready = part_grant[0] && part_slice_ready;
  assign dmo_prt_ready   = part_grant[1] && part_slice_ready;

  mnf_skid #(
      .WIDTH(`MNF_PRT_W)
  ) u_part_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage_prt_valid || dmo_prt_valid),
      .s_ready(part_slice_ready),
      .s_data (part_grant[1] ? dmo_prt_data : stage_prt_data),
      .m_valid(prt_valid),
      .m_ready(prt_ready),
      .m_data (prt_data)
  );

endmodule
