// Page buffer, unit allocator and AXI data mover
//
// mnf_buf joins the banked buffer and its crossbar with the channel gearboxes,
// the unit allocator, the program stager, DMA out and the AXI4 manager. It
// also runs the buffer's share of a channel soft reset. The channel's
// gearboxes are flushed, its staging jobs and DMA-out codewords are let
// finish, and then every unit of the channel is freed except those of staged
// programs that have not yet reached seq.
`include "mnf_defs.vh"

module mnf_buf (
    input  wire                             clk,
    input  wire                             rst_n,
    // AXI4 manager
    output wire [                      4:0] m_axi_awid,
    output wire [                     63:0] m_axi_awaddr,
    output wire [                      7:0] m_axi_awlen,
    output wire [                      2:0] m_axi_awsize,
    output wire [                      1:0] m_axi_awburst,
    output wire                             m_axi_awlock,
    output wire [                      3:0] m_axi_awcache,
    output wire [                      2:0] m_axi_awprot,
    output wire [                      3:0] m_axi_awqos,
    output wire                             m_axi_awvalid,
    input  wire                             m_axi_awready,
    output wire [          `MNF_WORD_W-1:0] m_axi_wdata,
    output wire [          `MNF_STRB_W-1:0] m_axi_wstrb,
    output wire                             m_axi_wlast,
    output wire                             m_axi_wvalid,
    input  wire                             m_axi_wready,
    input  wire [                      4:0] m_axi_bid,
    input  wire [                      1:0] m_axi_bresp,
    input  wire                             m_axi_bvalid,
    output wire                             m_axi_bready,
    output wire [                      4:0] m_axi_arid,
    output wire [                     63:0] m_axi_araddr,
    output wire [                      7:0] m_axi_arlen,
    output wire [                      2:0] m_axi_arsize,
    output wire [                      1:0] m_axi_arburst,
    output wire                             m_axi_arlock,
    output wire [                      3:0] m_axi_arcache,
    output wire [                      2:0] m_axi_arprot,
    output wire [                      3:0] m_axi_arqos,
    output wire                             m_axi_arvalid,
    input  wire                             m_axi_arready,
    input  wire [                      4:0] m_axi_rid,
    input  wire [          `MNF_WORD_W-1:0] m_axi_rdata,
    input  wire [                      1:0] m_axi_rresp,
    input  wire                             m_axi_rlast,
    input  wire                             m_axi_rvalid,
    output wire                             m_axi_rready,
    // q
    input  wire                             fch_valid,
    output wire                             fch_ready,
    input  wire [                     63:0] fch_addr,
    input  wire [                      7:0] fch_len,
    input  wire                             fch_id,
    output wire                             fdat_valid,
    input  wire                             fdat_ready,
    output wire [          `MNF_WORD_W-1:0] fdat_data,
    output wire                             fdat_last,
    output wire [                      1:0] fdat_resp,
    output wire                             fdat_id,
    input  wire                             cwr_valid,
    output wire                             cwr_ready,
    input  wire [                     63:0] cwr_addr,
    input  wire [                      7:0] cwr_len,
    input  wire                             cwr_id,
    input  wire                             cwd_valid,
    output wire                             cwd_ready,
    input  wire [          `MNF_WORD_W-1:0] cwd_data,
    input  wire                             cwd_last,
    output wire                             cwb_valid,
    output wire [                      1:0] cwb_resp,
    output wire                             cwb_id,
    output wire                             lkp_valid,
    input  wire                             lkp_ready,
    output wire [           `MNF_TAG_W-1:0] lkp_tag,
    input  wire                             lkr_valid,
    input  wire [           `MNF_TAG_W-1:0] lkr_tag,
    input  wire [           `MNF_DSC_W-1:0] lkr_data,
    // sched, rr and q streams
    input  wire                             stg_valid,
    output wire                             stg_ready,
    input  wire [           `MNF_STG_W-1:0] stg_data,
    output wire                             std_valid,
    input  wire                             std_ready,
    output wire [           `MNF_STD_W-1:0] std_data,
    input  wire                             dmo_valid,
    output wire                             dmo_ready,
    input  wire [           `MNF_DMO_W-1:0] dmo_data,
    output wire                             prt_valid,
    input  wire                             prt_ready,
    output wire [           `MNF_PRT_W-1:0] prt_data,
    // Channels
    input  wire [             `MNF_NCH-1:0] ualloc_valid,
    output wire [             `MNF_NCH-1:0] ualloc_ready,
    output wire [`MNF_NCH*`MNF_BADDR_W-1:0] ualloc_addr,
    input  wire [             `MNF_NCH-1:0] udrop_valid,
    input  wire [          `MNF_NCH*56-1:0] udrop_addr,
    input  wire [             `MNF_NCH-1:0] ufree_valid,
    input  wire [`MNF_NCH*`MNF_BADDR_W-1:0] ufree_addr,
    input  wire [             `MNF_NCH-1:0] nwr_valid,
    output wire [             `MNF_NCH-1:0] nwr_ready,
    input  wire [`MNF_NCH*`MNF_BADDR_W-1:0] nwr_addr,
    input  wire [           `MNF_NCH*3-1:0] nwr_beat,
    input  wire [          `MNF_NCH*32-1:0] nwr_data,
    input  wire [             `MNF_NCH-1:0] nwr_last,
    output wire [             `MNF_NCH-1:0] nwr_ack,
    input  wire [             `MNF_NCH-1:0] nrd_req_valid,
    output wire [             `MNF_NCH-1:0] nrd_req_ready,
    input  wire [`MNF_NCH*`MNF_BADDR_W-1:0] nrd_req_addr,
    input  wire [           `MNF_NCH*8-1:0] nrd_req_len,
    output wire [             `MNF_NCH-1:0] nrd_valid,
    input  wire [             `MNF_NCH-1:0] nrd_ready,
    output wire [          `MNF_NCH*32-1:0] nrd_data,
    // Encoder and XOR
    output wire                             ej_valid,
    input  wire                             ej_ready,
    output wire [            `MNF_EJ_W-1:0] ej_data,
    input  wire                             ejd_valid,
    output wire                             ejd_ready,
    input  wire [            `MNF_JD_W-1:0] ejd_data,
    output wire                             xj_valid,
    input  wire                             xj_ready,
    output wire [            `MNF_XJ_W-1:0] xj_data,
    input  wire                             xjd_valid,
    output wire                             xjd_ready,
    input  wire [            `MNF_JD_W-1:0] xjd_data,
    // Buffer client ports
    input  wire                             bf0_rd_req_valid,
    output wire                             bf0_rd_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] bf0_rd_req_addr,
    output wire                             bf0_rd_rsp_valid,
    output wire [          `MNF_WORD_W-1:0] bf0_rd_rsp_data,
    input  wire                             bf0_wr_req_valid,
    output wire                             bf0_wr_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] bf0_wr_req_addr,
    input  wire [          `MNF_WORD_W-1:0] bf0_wr_req_wdata,
    input  wire                             bf1_rd_req_valid,
    output wire                             bf1_rd_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] bf1_rd_req_addr,
    output wire                             bf1_rd_rsp_valid,
    output wire [          `MNF_WORD_W-1:0] bf1_rd_rsp_data,
    input  wire                             bf1_wr_req_valid,
    output wire                             bf1_wr_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] bf1_wr_req_addr,
    input  wire [          `MNF_WORD_W-1:0] bf1_wr_req_wdata,
    input  wire                             enc_rd_req_valid,
    output wire                             enc_rd_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] enc_rd_req_addr,
    output wire                             enc_rd_rsp_valid,
    output wire [          `MNF_WORD_W-1:0] enc_rd_rsp_data,
    input  wire                             enc_wr_req_valid,
    output wire                             enc_wr_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] enc_wr_req_addr,
    input  wire [          `MNF_WORD_W-1:0] enc_wr_req_wdata,
    input  wire                             xor_rd_req_valid,
    output wire                             xor_rd_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] xor_rd_req_addr,
    output wire                             xor_rd_rsp_valid,
    output wire [          `MNF_WORD_W-1:0] xor_rd_rsp_data,
    input  wire                             xor_wr_req_valid,
    output wire                             xor_wr_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] xor_wr_req_addr,
    input  wire [          `MNF_WORD_W-1:0] xor_wr_req_wdata,
    input  wire                             xor_src_req_valid,
    output wire                             xor_src_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] xor_src_req_addr,
    output wire                             xor_src_rsp_valid,
    output wire [          `MNF_WORD_W-1:0] xor_src_rsp_data,
    input  wire [                      7:0] xor_ctx_pending,
    output wire [`MNF_NCH*`MNF_UNITS_CH-1:0] unit_freed,
    input  wire                             rr_req_valid,
    output wire                             rr_req_ready,
    input  wire                             rr_req_we,
    input  wire [         `MNF_BADDR_W-1:0] rr_req_addr,
    input  wire [          `MNF_WORD_W-1:0] rr_req_wdata,
    output wire                             rr_rsp_valid,
    output wire [          `MNF_WORD_W-1:0] rr_rsp_data,
    input  wire                             ms_req_valid,
    output wire                             ms_req_ready,
    input  wire                             ms_req_we,
    input  wire [         `MNF_BADDR_W-1:0] ms_req_addr,
    input  wire [          `MNF_WORD_W-1:0] ms_req_wdata,
    output wire                             ms_rsp_valid,
    output wire [          `MNF_WORD_W-1:0] ms_rsp_data,
    // Recovery slot or soft staging read 0 sent to the host
    output wire                             slot_free_valid,
    output wire [         `MNF_BADDR_W-1:0] slot_free_addr,
    // Channel soft reset
    input  wire [             `MNF_NCH-1:0] ch_reset_req,
    output wire [             `MNF_NCH-1:0] ch_reset_done,
    // LUN operations taken by seq, watched for staged programs
    input  wire [             `MNF_NCH-1:0] lop_valid,
    input  wire [             `MNF_NCH-1:0] lop_ready,
    input  wire [  `MNF_NCH*`MNF_LOP_W-1:0] lop_data
);

  localparam NCH = `MNF_NCH;
  localparam WORD_W = `MNF_WORD_W;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam NPORT = 15;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;
  localparam P_NAND_A = 0;
  localparam P_NAND_B = 1;
  localparam P_BF0_RD = 2;
  localparam P_BF0_WR = 3;
  localparam P_BF1_RD = 4;
  localparam P_BF1_WR = 5;
  localparam P_ENC_RD = 6;
  localparam P_ENC_WR = 7;
  localparam P_XOR_RD = 8;
  localparam P_XOR_WR = 9;
  localparam P_DMA_IN = 10;
  localparam P_DMA_OUT = 11;
  localparam P_RR = 12;
  localparam P_XOR_SRC = 13;
  localparam P_MS = 14;

  // No input handshake completes while rst_n is low. Valids are gated here,
  // and every ready that does not already follow its valid is gated too.
  wire [NCH-1:0] run_mask = {NCH{rst_n}};

  // AXI valid and ready outputs are held low from the first cycle of reset
  wire           axi_arvalid;
  wire           axi_rready;
  wire           axi_awvalid;
  wire           axi_wvalid;
  wire           axi_bready;

  assign m_axi_arvalid = axi_arvalid && rst_n;
  assign m_axi_rready  = axi_rready && rst_n;
  assign m_axi_awvalid = axi_awvalid && rst_n;
  assign m_axi_wvalid  = axi_wvalid && rst_n;
  assign m_axi_bready  = axi_bready && rst_n;

  // Crossbar ports
  wire [       NPORT-1:0] port_valid;
  wire [       NPORT-1:0] port_ready;
  wire [       NPORT-1:0] port_we;
  wire [NPORT*ADDR_W-1:0] port_addr;
  wire [NPORT*WORD_W-1:0] port_wdata;
  // Write-only ports leave their return lanes unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       NPORT-1:0] port_rsp_valid;
  wire [NPORT*WORD_W-1:0] port_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_buf_xbar #(
      .NPORT(NPORT)
  ) u_xbar (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_req_valid(port_valid),
      .s_req_ready(port_ready),
      .s_req_we   (port_we),
      .s_req_addr (port_addr),
      .s_req_wdata(port_wdata),
      .s_rsp_valid(port_rsp_valid),
      .s_rsp_data (port_rsp_data)
  );

  // Client ports
  assign port_valid[P_BF0_RD] = bf0_rd_req_valid && rst_n;
  assign port_we[P_BF0_RD] = 1'b0;
  assign port_addr[P_BF0_RD*ADDR_W+:ADDR_W] = bf0_rd_req_addr;
  assign port_wdata[P_BF0_RD*WORD_W+:WORD_W] = {WORD_W{1'b0}};
  assign bf0_rd_req_ready = port_ready[P_BF0_RD];
  assign bf0_rd_rsp_valid = port_rsp_valid[P_BF0_RD];
  assign bf0_rd_rsp_data = port_rsp_data[P_BF0_RD*WORD_W+:WORD_W];

  assign port_valid[P_BF0_WR] = bf0_wr_req_valid && rst_n;
  assign port_we[P_BF0_WR] = 1'b1;
  assign port_addr[P_BF0_WR*ADDR_W+:ADDR_W] = bf0_wr_req_addr;
  assign port_wdata[P_BF0_WR*WORD_W+:WORD_W] = bf0_wr_req_wdata;
  assign bf0_wr_req_ready = port_ready[P_BF0_WR];

  assign port_valid[P_BF1_RD] = bf1_rd_req_valid && rst_n;
  assign port_we[P_BF1_RD] = 1'b0;
  assign port_addr[P_BF1_RD*ADDR_W+:ADDR_W] = bf1_rd_req_addr;
  assign port_wdata[P_BF1_RD*WORD_W+:WORD_W] = {WORD_W{1'b0}};
  assign bf1_rd_req_ready = port_ready[P_BF1_RD];
  assign bf1_rd_rsp_valid = port_rsp_valid[P_BF1_RD];
  assign bf1_rd_rsp_data = port_rsp_data[P_BF1_RD*WORD_W+:WORD_W];

  assign port_valid[P_BF1_WR] = bf1_wr_req_valid && rst_n;
  assign port_we[P_BF1_WR] = 1'b1;
  assign port_addr[P_BF1_WR*ADDR_W+:ADDR_W] = bf1_wr_req_addr;
  assign port_wdata[P_BF1_WR*WORD_W+:WORD_W] = bf1_wr_req_wdata;
  assign bf1_wr_req_ready = port_ready[P_BF1_WR];

  assign port_valid[P_ENC_RD] = enc_rd_req_valid && rst_n;
  assign port_we[P_ENC_RD] = 1'b0;
  assign port_addr[P_ENC_RD*ADDR_W+:ADDR_W] = enc_rd_req_addr;
  assign port_wdata[P_ENC_RD*WORD_W+:WORD_W] = {WORD_W{1'b0}};
  assign enc_rd_req_ready = port_ready[P_ENC_RD];
  assign enc_rd_rsp_valid = port_rsp_valid[P_ENC_RD];
  assign enc_rd_rsp_data = port_rsp_data[P_ENC_RD*WORD_W+:WORD_W];

  assign port_valid[P_ENC_WR] = enc_wr_req_valid && rst_n;
  assign port_we[P_ENC_WR] = 1'b1;
  assign port_addr[P_ENC_WR*ADDR_W+:ADDR_W] = enc_wr_req_addr;
  assign port_wdata[P_ENC_WR*WORD_W+:WORD_W] = enc_wr_req_wdata;
  assign enc_wr_req_ready = port_ready[P_ENC_WR];

  assign port_valid[P_XOR_RD] = xor_rd_req_valid && rst_n;
  assign port_we[P_XOR_RD] = 1'b0;
  assign port_addr[P_XOR_RD*ADDR_W+:ADDR_W] = xor_rd_req_addr;
  assign port_wdata[P_XOR_RD*WORD_W+:WORD_W] = {WORD_W{1'b0}};
  assign xor_rd_req_ready = port_ready[P_XOR_RD];
  assign xor_rd_rsp_valid = port_rsp_valid[P_XOR_RD];
  assign xor_rd_rsp_data = port_rsp_data[P_XOR_RD*WORD_W+:WORD_W];

  assign port_valid[P_XOR_WR] = xor_wr_req_valid && rst_n;
  assign port_we[P_XOR_WR] = 1'b1;
  assign port_addr[P_XOR_WR*ADDR_W+:ADDR_W] = xor_wr_req_addr;
  assign port_wdata[P_XOR_WR*WORD_W+:WORD_W] = xor_wr_req_wdata;
  assign xor_wr_req_ready = port_ready[P_XOR_WR];

  assign port_valid[P_XOR_SRC] = xor_src_req_valid && rst_n;
  assign port_we[P_XOR_SRC] = 1'b0;
  assign port_addr[P_XOR_SRC*ADDR_W+:ADDR_W] = xor_src_req_addr;
  assign port_wdata[P_XOR_SRC*WORD_W+:WORD_W] = {WORD_W{1'b0}};
  assign xor_src_req_ready = port_ready[P_XOR_SRC];
  assign xor_src_rsp_valid = port_rsp_valid[P_XOR_SRC];
  assign xor_src_rsp_data = port_rsp_data[P_XOR_SRC*WORD_W+:WORD_W];

  assign port_valid[P_RR] = rr_req_valid && rst_n;
  assign port_we[P_RR] = rr_req_we;
  assign port_addr[P_RR*ADDR_W+:ADDR_W] = rr_req_addr;
  assign port_wdata[P_RR*WORD_W+:WORD_W] = rr_req_wdata;
  assign rr_req_ready = port_ready[P_RR];
  assign rr_rsp_valid = port_rsp_valid[P_RR];
  assign rr_rsp_data = port_rsp_data[P_RR*WORD_W+:WORD_W];

  assign port_valid[P_MS] = ms_req_valid && rst_n;
  assign port_we[P_MS] = ms_req_we;
  assign port_addr[P_MS*ADDR_W+:ADDR_W] = ms_req_addr;
  assign port_wdata[P_MS*WORD_W+:WORD_W] = ms_req_wdata;
  assign ms_req_ready = port_ready[P_MS];
  assign ms_rsp_valid = port_rsp_valid[P_MS];
  assign ms_rsp_data = port_rsp_data[P_MS*WORD_W+:WORD_W];

  // Channel reset state
  wire [NCH-1:0] flush;
  wire [NCH-1:0] gearbox_idle;
  wire [NCH-1:0] stage_chan_busy;

  // NAND ports
  wire [NCH-1:0] nand_nwr_ready;
  wire [NCH-1:0] nand_nrd_req_ready;

  assign nwr_ready     = nand_nwr_ready & run_mask;
  assign nrd_req_ready = nand_nrd_req_ready & run_mask;

  mnf_buf_nand u_nand_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush[3:0]),
      .nwr_valid    (nwr_valid[3:0] & run_mask[3:0]),
      .nwr_ready    (nand_nwr_ready[3:0]),
      .nwr_addr     (nwr_addr[0+:4*ADDR_W]),
      .nwr_beat     (nwr_beat[0+:12]),
      .nwr_data     (nwr_data[0+:128]),
      .nwr_last     (nwr_last[3:0]),
      .nwr_ack      (nwr_ack[3:0]),
      .nrd_req_valid(nrd_req_valid[3:0] & run_mask[3:0]),
      .nrd_req_ready(nand_nrd_req_ready[3:0]),
      .nrd_req_addr (nrd_req_addr[0+:4*ADDR_W]),
      .nrd_req_len  (nrd_req_len[0+:32]),
      .nrd_valid    (nrd_valid[3:0]),
      .nrd_ready    (nrd_ready[3:0]),
      .nrd_data     (nrd_data[0+:128]),
      .idle         (gearbox_idle[3:0]),
      .m_req_valid  (port_valid[P_NAND_A]),
      .m_req_ready  (port_ready[P_NAND_A]),
      .m_req_we     (port_we[P_NAND_A]),
      .m_req_addr   (port_addr[P_NAND_A*ADDR_W+:ADDR_W]),
      .m_req_wdata  (port_wdata[P_NAND_A*WORD_W+:WORD_W]),
      .m_rsp_valid  (port_rsp_valid[P_NAND_A]),
      .m_rsp_data   (port_rsp_data[P_NAND_A*WORD_W+:WORD_W])
  );

  mnf_buf_nand u_nand_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush[7:4]),
      .nwr_valid    (nwr_valid[7:4] & run_mask[7:4]),
      .nwr_ready    (nand_nwr_ready[7:4]),
      .nwr_addr     (nwr_addr[4*ADDR_W+:4*ADDR_W]),
      .nwr_beat     (nwr_beat[12+:12]),
      .nwr_data     (nwr_data[128+:128]),
      .nwr_last     (nwr_last[7:4]),
      .nwr_ack      (nwr_ack[7:4]),
      .nrd_req_valid(nrd_req_valid[7:4] & run_mask[7:4]),
      .nrd_req_ready(nand_nrd_req_ready[7:4]),
      .nrd_req_addr (nrd_req_addr[4*ADDR_W+:4*ADDR_W]),
      .nrd_req_len  (nrd_req_len[32+:32]),
      .nrd_valid    (nrd_valid[7:4]),
      .nrd_ready    (nrd_ready[7:4]),
      .nrd_data     (nrd_data[128+:128]),
      .idle         (gearbox_idle[7:4]),
      .m_req_valid  (port_valid[P_NAND_B]),
      .m_req_ready  (port_ready[P_NAND_B]),
      .m_req_we     (port_we[P_NAND_B]),
      .m_req_addr   (port_addr[P_NAND_B*ADDR_W+:ADDR_W]),
      .m_req_wdata  (port_wdata[P_NAND_B*WORD_W+:WORD_W]),
      .m_rsp_valid  (port_rsp_valid[P_NAND_B]),
      .m_rsp_data   (port_rsp_data[P_NAND_B*WORD_W+:WORD_W])
  );

  // Unit allocator
  wire [              NCH-1:0] stage_req;
  wire [              NCH-1:0] stage_grant;
  wire [NCH*4*`MNF_UNIT_W-1:0] stage_unit;
  wire                         stage_free_valid;
  wire [        `MNF_CH_W-1:0] stage_free_chan;
  wire [    `MNF_UNITS_CH-1:0] stage_free_mask;
  wire                         reset_free_valid;
  wire [        `MNF_CH_W-1:0] reset_free_chan;
  wire [    `MNF_UNITS_CH-1:0] reset_free_mask;
  wire                         wbeat_free_valid;
  wire [           ADDR_W-1:0] wbeat_free_addr;
  wire                         drop_free_valid;
  wire [           ADDR_W-1:0] drop_free_addr;

  mnf_buf_alloc u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .ualloc_valid    (ualloc_valid & run_mask),
      .ualloc_ready    (ualloc_ready),
      .ualloc_addr     (ualloc_addr),
      .udrop_valid     (udrop_valid & run_mask),
      .udrop_addr      (udrop_addr),
      .ufree_valid     (ufree_valid & run_mask),
      .ufree_addr      (ufree_addr),
      .stage_req       (stage_req),
      .stage_grant     (stage_grant),
      .stage_unit      (stage_unit),
      .stage_free_valid(stage_free_valid || reset_free_valid),
      .stage_free_chan (stage_free_valid ? stage_free_chan : reset_free_chan),
      .stage_free_mask (stage_free_valid ? stage_free_mask : reset_free_mask),
      .addr_free_valid ({drop_free_valid, wbeat_free_valid}),
      .addr_free_addr  ({drop_free_addr, wbeat_free_addr}),
      .hold            (flush),
      .free_all        ({NCH{1'b0}}),
      .unit_freed      (unit_freed)
  );

  // Descriptor lookup
  wire                  stage_lkp_valid;
  wire                  stage_lkp_ready;
  wire [`MNF_TAG_W-1:0] stage_lkp_tag;
  wire [    SLOT_W-1:0] stage_lkp_slot;
  wire                  stage_lkr_valid;
  wire [    SLOT_W-1:0] stage_lkr_slot;
  wire                  dmo_lkp_valid;
  wire                  dmo_lkp_ready;
  wire [`MNF_TAG_W-1:0] dmo_lkp_tag;
  wire                  dmo_lkr_valid;

  mnf_buf_lkp #(
      .SLOT_W(SLOT_W)
  ) u_lkp (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_valid    (stage_lkp_valid),
      .stage_ready    (stage_lkp_ready),
      .stage_tag      (stage_lkp_tag),
      .stage_slot     (stage_lkp_slot),
      .stage_rsp_valid(stage_lkr_valid),
      .stage_rsp_slot (stage_lkr_slot),
      .dmo_valid      (dmo_lkp_valid),
      .dmo_ready      (dmo_lkp_ready),
      .dmo_tag        (dmo_lkp_tag),
      .dmo_rsp_valid  (dmo_lkr_valid),
      .lkp_valid      (lkp_valid),
      .lkp_ready      (lkp_ready),
      .lkp_tag        (lkp_tag),
      .lkr_valid      (lkr_valid),
      .lkr_tag        (lkr_tag)
  );

  // Stager
  wire stager_stg_ready;
  wire stager_ejd_ready;
  wire stager_xjd_ready;

  assign stg_ready = stager_stg_ready && rst_n;
  assign ejd_ready = stager_ejd_ready && rst_n;
  assign xjd_ready = stager_xjd_ready && rst_n;

  wire                      stage_ar_valid;
  wire                      stage_ar_ready;
  wire [              63:0] stage_ar_addr;
  wire [               7:0] stage_ar_len;
  wire                      stage_ar_meta;
  wire [        SLOT_W-1:0] stage_ar_slot;
  wire [        ADDR_W-1:0] stage_ar_dest;
  wire [SLOTS*4*ADDR_W-1:0] slot_unit_base;
  wire                      stage_beat_valid;
  wire [        SLOT_W-1:0] stage_beat_slot;
  wire                      stage_err_valid;
  wire [        SLOT_W-1:0] stage_err_slot;
  wire                      stage_prt_valid;
  wire                      stage_prt_ready;
  wire [    `MNF_PRT_W-1:0] stage_prt_data;

  mnf_buf_stager #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_stager (
      .clk             (clk),
      .rst_n           (rst_n),
      .ch_reset_req    (flush),
      .chan_busy       (stage_chan_busy),
      .stg_valid       (stg_valid && rst_n),
      .stg_ready       (stager_stg_ready),
      .stg_data        (stg_data),
      .std_valid       (std_valid),
      .std_ready       (std_ready),
      .std_data        (std_data),
      .prt_valid       (stage_prt_valid),
      .prt_ready       (stage_prt_ready),
      .prt_data        (stage_prt_data),
      .ej_valid        (ej_valid),
      .ej_ready        (ej_ready),
      .ej_data         (ej_data),
      .ejd_valid       (ejd_valid && rst_n),
      .ejd_ready       (stager_ejd_ready),
      .ejd_data        (ejd_data),
      .xj_valid        (xj_valid),
      .xj_ready        (xj_ready),
      .xj_data         (xj_data),
      .xjd_valid       (xjd_valid && rst_n),
      .xjd_ready       (stager_xjd_ready),
      .xjd_data        (xjd_data),
      .xor_ctx_pending (xor_ctx_pending),
      .stage_req       (stage_req),
      .stage_grant     (stage_grant),
      .stage_unit      (stage_unit),
      .stage_free_valid(stage_free_valid),
      .stage_free_chan (stage_free_chan),
      .stage_free_mask (stage_free_mask),
      .lkp_valid       (stage_lkp_valid),
      .lkp_ready       (stage_lkp_ready),
      .lkp_tag         (stage_lkp_tag),
      .lkp_slot        (stage_lkp_slot),
      .lkr_valid       (stage_lkr_valid),
      .lkr_slot        (stage_lkr_slot),
      .lkr_data        (lkr_data),
      .ar_valid        (stage_ar_valid),
      .ar_ready        (stage_ar_ready),
      .ar_addr         (stage_ar_addr),
      .ar_len          (stage_ar_len),
      .ar_meta         (stage_ar_meta),
      .ar_slot         (stage_ar_slot),
      .ar_dest         (stage_ar_dest),
      .slot_unit_base  (slot_unit_base),
      .beat_valid      (stage_beat_valid),
      .beat_slot       (stage_beat_slot),
      .err_valid       (stage_err_valid),
      .err_slot        (stage_err_slot)
  );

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
      .din_req_valid   (port_valid[P_DMA_IN]),
      .din_req_ready   (port_ready[P_DMA_IN]),
      .din_req_addr    (port_addr[P_DMA_IN*ADDR_W+:ADDR_W]),
      .din_req_wdata   (port_wdata[P_DMA_IN*WORD_W+:WORD_W]),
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

  assign port_we[P_DMA_IN] = 1'b1;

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
      .lkp_valid      (dmo_lkp_valid),
      .lkp_ready      (dmo_lkp_ready),
      .lkp_tag        (dmo_lkp_tag),
      .lkr_valid      (dmo_lkr_valid),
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
      .dout_req_valid (port_valid[P_DMA_OUT]),
      .dout_req_ready (port_ready[P_DMA_OUT]),
      .dout_req_addr  (port_addr[P_DMA_OUT*ADDR_W+:ADDR_W]),
      .dout_rsp_valid (port_rsp_valid[P_DMA_OUT]),
      .dout_rsp_data  (port_rsp_data[P_DMA_OUT*WORD_W+:WORD_W])
  );

  assign port_we[P_DMA_OUT] = 1'b0;
  assign port_wdata[P_DMA_OUT*WORD_W+:WORD_W] = {WORD_W{1'b0}};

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

  // DMA-out codewords in flight, counted per channel for the reset
  reg              dmo_in_valid_reg;
  reg [ADDR_W-1:0] dmo_in_addr_reg;
  reg              wfree_valid_reg;
  reg [ADDR_W-1:0] wfree_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dmo_in_valid_reg <= 1'b0;
      wfree_valid_reg  <= 1'b0;
    end else begin
      dmo_in_valid_reg <= dmo_valid && dmo_ready && !dmo_data[`MNF_DMO_DROP];
      wfree_valid_reg  <= wbeat_free_valid;
    end
  end

  always @(posedge clk) begin
    dmo_in_addr_reg <= dmo_data[`MNF_DMO_ADDR];
    wfree_addr_reg  <= wbeat_free_addr;
  end

  // Recovery slots, soft read 0 and the rebuild accumulator
  assign slot_free_valid = wfree_valid_reg && (wfree_addr_reg >= `MNF_REG_RCV_BASE) &&
                           (wfree_addr_reg <= `MNF_REG_RBLD_BASE);
  assign slot_free_addr = wfree_addr_reg;

  mnf_buf_reset u_reset (
      .clk              (clk),
      .rst_n            (rst_n),
      .ch_reset_req     (ch_reset_req),
      .ch_reset_done    (ch_reset_done),
      .flush            (flush),
      .gearbox_idle     (gearbox_idle),
      .stage_chan_busy  (stage_chan_busy),
      .dmo_in_valid     (dmo_in_valid_reg),
      .dmo_in_addr      (dmo_in_addr_reg),
      .wfree_valid      (wfree_valid_reg),
      .wfree_addr       (wfree_addr_reg),
      .ualloc_valid     (ualloc_valid & run_mask),
      .ualloc_ready     (ualloc_ready),
      .ualloc_addr      (ualloc_addr),
      .stage_grant      (stage_grant),
      .stage_unit       (stage_unit),
      .unit_freed       (unit_freed),
      .std_valid        (std_valid),
      .std_ready        (std_ready),
      .std_data         (std_data),
      .lop_valid        (lop_valid),
      .lop_ready        (lop_ready),
      .lop_data         (lop_data),
      .stager_free_valid(stage_free_valid),
      .reset_free_valid (reset_free_valid),
      .reset_free_chan  (reset_free_chan),
      .reset_free_mask  (reset_free_mask)
  );

endmodule
