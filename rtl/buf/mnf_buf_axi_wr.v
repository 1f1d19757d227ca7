// AXI4 write side with AW pick, W ordering and B routing
//
// Completion writes from q (IDs 0 and 1) and DMA-out bursts share the AW
// channel. Every AW that enters the output slice leaves a record of its source
// in an order queue, and the W channel follows that queue, so W data goes out
// in AW order and may run ahead of its AW handshake. A burst counts as
// outstanding from the time it enters the output slice until its B response,
// and no AW is taken while 32 are outstanding. B responses are always
// accepted and go to q or to DMA out by ID. A W beat that ends a DMA-out
// codeword frees its channel unit when AXI accepts it.
`include "mnf_defs.vh"

module mnf_buf_axi_wr (
    input  wire                    clk,
    input  wire                    rst_n,
    // Completion writes
    input  wire                    cwr_valid,
    output wire                    cwr_ready,
    input  wire [            63:0] cwr_addr,
    input  wire [             7:0] cwr_len,
    input  wire                    cwr_id,
    input  wire                    cwd_valid,
    output wire                    cwd_ready,
    input  wire [ `MNF_WORD_W-1:0] cwd_data,
    input  wire                    cwd_last,
    output reg                     cwb_valid,
    output reg  [             1:0] cwb_resp,
    output reg                     cwb_id,
    // DMA-out bursts
    input  wire                    dma_aw_valid,
    output wire                    dma_aw_ready,
    input  wire [            63:0] dma_aw_addr,
    input  wire [             7:0] dma_aw_len,
    input  wire [             4:0] dma_aw_id,
    input  wire                    dma_w_valid,
    output wire                    dma_w_ready,
    input  wire [ `MNF_WORD_W-1:0] dma_w_data,
    input  wire [ `MNF_STRB_W-1:0] dma_w_strb,
    input  wire                    dma_w_last,
    input  wire                    dma_w_free,
    input  wire [`MNF_BADDR_W-1:0] dma_w_unit,
    output reg                     dma_b_valid,
    output reg  [             4:0] dma_b_id,
    output reg  [             1:0] dma_b_resp,
    output reg                     unit_free_valid,
    output reg  [`MNF_BADDR_W-1:0] unit_free_addr,
    // AXI AW, W and B
    output wire [             4:0] m_axi_awid,
    output wire [            63:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire                    m_axi_awlock,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire [             3:0] m_axi_awqos,
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [ `MNF_WORD_W-1:0] m_axi_wdata,
    output wire [ `MNF_STRB_W-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    input  wire [             4:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready
);

  localparam WORD_W = `MNF_WORD_W;
  localparam STRB_W = `MNF_STRB_W;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam AW_W = 5 + 64 + 8;
  localparam W_W = 1 + ADDR_W + 1 + STRB_W + WORD_W;
  localparam ORDER_DEPTH = 16;
  localparam [5:0] WRITES_MAX = 6'd32;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_32B = 3'd5;

  // AW pick
  wire [1:0] pick;
  wire aw_slice_ready;
  wire order_ready;
  reg writes_full_reg;
  wire aw_ok = aw_slice_ready && order_ready && !writes_full_reg;
  wire aw_push = (cwr_valid || dma_aw_valid) && order_ready && !writes_full_reg;
  wire [AW_W-1:0] pick_aw = pick[0] ? {4'd0, cwr_id, cwr_addr, cwr_len} :
      {dma_aw_id, dma_aw_addr, dma_aw_len};

  mnf_rr_arb #(
      .N(2)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({dma_aw_valid, cwr_valid}),
      .advance(aw_ok),
      .grant  (pick)
  );

  assign cwr_ready    = pick[0] && aw_ok;
  assign dma_aw_ready = pick[1] && aw_ok;

  wire [AW_W-1:0] aw_data;

  mnf_skid #(
      .WIDTH(AW_W)
  ) u_aw_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_push),
      .s_ready(aw_slice_ready),
      .s_data (pick_aw),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data (aw_data)
  );

  assign m_axi_awid    = aw_data[AW_W-1-:5];
  assign m_axi_awaddr  = aw_data[8+:64];
  assign m_axi_awlen   = aw_data[7:0];
  assign m_axi_awsize  = SIZE_32B;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;

  // Source of each burst in AW order
  wire       order_valid;
  wire       order_dma;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire       w_slice_ready;
  wire       w_from_q = order_valid && !order_dma;
  wire       w_from_dma = order_valid && order_dma;
  wire       w_push = (w_from_q && cwd_valid) || (w_from_dma && dma_w_valid);
  wire       w_end = w_from_q ? cwd_last : dma_w_last;

  mnf_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH),
      .CNT_W(5)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_push && aw_slice_ready),
      .s_ready(order_ready),
      .s_data (pick[1]),
      .m_valid(order_valid),
      .m_ready(w_push && w_slice_ready && w_end),
      .m_data (order_dma),
      .count  (order_count)
  );

  assign cwd_ready   = w_from_q && w_slice_ready;
  assign dma_w_ready = w_from_dma && w_slice_ready;

  wire [W_W-1:0] w_in = w_from_q ? {1'b0, {ADDR_W{1'b0}}, cwd_last, {STRB_W{1'b1}}, cwd_data} :
      {dma_w_free, dma_w_unit, dma_w_last, dma_w_strb, dma_w_data};
  wire [W_W-1:0] w_data;

  mnf_skid #(
      .WIDTH(W_W)
  ) u_w_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(w_push),
      .s_ready(w_slice_ready),
      .s_data (w_in),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data (w_data)
  );

  assign m_axi_wdata = w_data[WORD_W-1:0];
  assign m_axi_wstrb = w_data[WORD_W+:STRB_W];
  assign m_axi_wlast = w_data[WORD_W+STRB_W];

  wire              w_free = w_data[W_W-1];
  wire [ADDR_W-1:0] w_unit = w_data[WORD_W+STRB_W+1+:ADDR_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_free_valid <= 1'b0;
    end else begin
      unit_free_valid <= m_axi_wvalid && m_axi_wready && w_free;
    end
  end

  always @(posedge clk) begin
    unit_free_addr <= w_unit;
  end

  // Outstanding write bursts
  reg  [5:0] writes_out_reg;
  wire       write_start = aw_push && aw_slice_ready;
  wire       write_end = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_out_reg  <= 6'd0;
      writes_full_reg <= 1'b0;
    end else begin
      if (write_start && !write_end) writes_out_reg <= writes_out_reg + 1'b1;
      if (!write_start && write_end) writes_out_reg <= writes_out_reg - 1'b1;
      writes_full_reg <= !write_end && (writes_out_reg == WRITES_MAX ||
          (write_start && writes_out_reg == WRITES_MAX - 1'b1));
    end
  end

  // B routing
  reg bready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg  <= 1'b0;
      cwb_valid   <= 1'b0;
      dma_b_valid <= 1'b0;
    end else begin
      bready_reg  <= 1'b1;
      cwb_valid   <= m_axi_bvalid && bready_reg && (m_axi_bid[4:1] == 4'd0);
      dma_b_valid <= m_axi_bvalid && bready_reg && (m_axi_bid[4:1] != 4'd0);
    end
  end

  always @(posedge clk) begin
    cwb_resp   <= m_axi_bresp;
    cwb_id     <= m_axi_bid[0];
    dma_b_id   <= m_axi_bid;
    dma_b_resp <= m_axi_bresp;
  end

  assign m_axi_bready = bready_reg;

endmodule
