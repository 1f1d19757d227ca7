`include "mnf_defs.vh"

// Page buffer crossbar with its client ports and the channel gearboxes
//
// Fifteen request ports share the banked buffer through mnf_buf_xbar. Two of
// them carry the gearboxes of four channels each, two carry DMA in and DMA
// out, and the rest belong to the decoders, the encoder, XOR and recovery.
// No client request is taken while rst_n is low.
module mnf_buf_bank (
    input  wire                             clk,
    input  wire                             rst_n,
    // Channels
    input  wire [             `MNF_NCH-1:0] flush,
    output wire [             `MNF_NCH-1:0] idle,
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
    // DMA in and out
    input  wire                             din_req_valid,
    output wire                             din_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] din_req_addr,
    input  wire [          `MNF_WORD_W-1:0] din_req_wdata,
    input  wire                             dout_req_valid,
    output wire                             dout_req_ready,
    input  wire [         `MNF_BADDR_W-1:0] dout_req_addr,
    output wire                             dout_rsp_valid,
    output wire [          `MNF_WORD_W-1:0] dout_rsp_data,
    // Clients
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
    output wire [          `MNF_WORD_W-1:0] ms_rsp_data
);

  localparam NCH = `MNF_NCH;
  localparam WORD_W = `MNF_WORD_W;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam NPORT = 15;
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

  // DMA in and out
  assign port_valid[P_DMA_IN] = din_req_valid;
  assign port_we[P_DMA_IN] = 1'b1;
  assign port_addr[P_DMA_IN*ADDR_W+:ADDR_W] = din_req_addr;
  assign port_wdata[P_DMA_IN*WORD_W+:WORD_W] = din_req_wdata;
  assign din_req_ready = port_ready[P_DMA_IN];

  assign port_valid[P_DMA_OUT] = dout_req_valid;
  assign port_we[P_DMA_OUT] = 1'b0;
  assign port_addr[P_DMA_OUT*ADDR_W+:ADDR_W] = dout_req_addr;
  assign port_wdata[P_DMA_OUT*WORD_W+:WORD_W] = {WORD_W{1'b0}};
  assign dout_req_ready = port_ready[P_DMA_OUT];
  assign dout_rsp_valid = port_rsp_valid[P_DMA_OUT];
  assign dout_rsp_data = port_rsp_data[P_DMA_OUT*WORD_W+:WORD_W];

  // NAND ports
  wire [NCH-1:0] run_mask = {NCH{rst_n}};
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
      .idle         (idle[3:0]),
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
      .idle         (idle[7:4]),
      .m_req_valid  (port_valid[P_NAND_B]),
      .m_req_ready  (port_ready[P_NAND_B]),
      .m_req_we     (port_we[P_NAND_B]),
      .m_req_addr   (port_addr[P_NAND_B*ADDR_W+:ADDR_W]),
      .m_req_wdata  (port_wdata[P_NAND_B*WORD_W+:WORD_W]),
      .m_rsp_valid  (port_rsp_valid[P_NAND_B]),
      .m_rsp_data   (port_rsp_data[P_NAND_B*WORD_W+:WORD_W])
  );

endmodule
