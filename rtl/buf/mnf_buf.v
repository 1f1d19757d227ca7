// Page buffer, unit allocator and AXI data mover
//
// mnf_buf joins the banked buffer and its crossbar with the channel gearboxes,
// the unit allocator, the program stager, DMA out and the AXI4 manager. It
// also runs the buffer's share of a channel soft reset. The channel's
// gearboxes are flushed, its staging jobs that hold all four units and its
// DMA-out codewords are let finish, the jobs still waiting for units are
// aborted, and then every unit of the channel is freed except those of staged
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
  localparam SLOTS = 16;
  localparam SLOT_W = 4;

  // No input handshake completes while rst_n is low. Valids are gated at the
  // submodule inputs, and every ready that does not already follow its valid
  // is gated too.
  wire [NCH-1:0] run_mask = {NCH{rst_n}};

  // Channel reset state
  wire [NCH-1:0] flush;
  wire [NCH-1:0] gearbox_idle;
  wire [NCH-1:0] stage_chan_busy;

  // Buffer, crossbar and gearboxes
  wire              din_req_valid;
  wire              din_req_ready;
  wire [ADDR_W-1:0] din_req_addr;
  wire [WORD_W-1:0] din_req_wdata;
  wire              dout_req_valid;
  wire              dout_req_ready;
  wire [ADDR_W-1:0] dout_req_addr;
  wire              dout_rsp_valid;
  wire [WORD_W-1:0] dout_rsp_data;

  mnf_buf_bank u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .idle             (gearbox_idle),
      .nwr_valid        (nwr_valid),
      .nwr_ready        (nwr_ready),
      .nwr_addr         (nwr_addr),
      .nwr_beat         (nwr_beat),
      .nwr_data         (nwr_data),
      .nwr_last         (nwr_last),
      .nwr_ack          (nwr_ack),
      .nrd_req_valid    (nrd_req_valid),
      .nrd_req_ready    (nrd_req_ready),
      .nrd_req_addr     (nrd_req_addr),
      .nrd_req_len      (nrd_req_len),
      .nrd_valid        (nrd_valid),
      .nrd_ready        (nrd_ready),
      .nrd_data         (nrd_data),
      .din_req_valid    (din_req_valid),
      .din_req_ready    (din_req_ready),
      .din_req_addr     (din_req_addr),
      .din_req_wdata    (din_req_wdata),
      .dout_req_valid   (dout_req_valid),
      .dout_req_ready   (dout_req_ready),
      .dout_req_addr    (dout_req_addr),
      .dout_rsp_valid   (dout_rsp_valid),
      .dout_rsp_data    (dout_rsp_data),
      .bf0_rd_req_valid (bf0_rd_req_valid),
      .bf0_rd_req_ready (bf0_rd_req_ready),
      .bf0_rd_req_addr  (bf0_rd_req_addr),
      .bf0_rd_rsp_valid (bf0_rd_rsp_valid),
      .bf0_rd_rsp_data  (bf0_rd_rsp_data),
      .bf0_wr_req_valid (bf0_wr_req_valid),
      .bf0_wr_req_ready (bf0_wr_req_ready),
      .bf0_wr_req_addr  (bf0_wr_req_addr),
      .bf0_wr_req_wdata (bf0_wr_req_wdata),
      .bf1_rd_req_valid (bf1_rd_req_valid),
      .bf1_rd_req_ready (bf1_rd_req_ready),
      .bf1_rd_req_addr  (bf1_rd_req_addr),
      .bf1_rd_rsp_valid (bf1_rd_rsp_valid),
      .bf1_rd_rsp_data  (bf1_rd_rsp_data),
      .bf1_wr_req_valid (bf1_wr_req_valid),
      .bf1_wr_req_ready (bf1_wr_req_ready),
      .bf1_wr_req_addr  (bf1_wr_req_addr),
      .bf1_wr_req_wdata (bf1_wr_req_wdata),
      .enc_rd_req_valid (enc_rd_req_valid),
      .enc_rd_req_ready (enc_rd_req_ready),
      .enc_rd_req_addr  (enc_rd_req_addr),
      .enc_rd_rsp_valid (enc_rd_rsp_valid),
      .enc_rd_rsp_data  (enc_rd_rsp_data),
      .enc_wr_req_valid (enc_wr_req_valid),
      .enc_wr_req_ready (enc_wr_req_ready),
      .enc_wr_req_addr  (enc_wr_req_addr),
      .enc_wr_req_wdata (enc_wr_req_wdata),
      .xor_rd_req_valid (xor_rd_req_valid),
      .xor_rd_req_ready (xor_rd_req_ready),
      .xor_rd_req_addr  (xor_rd_req_addr),
      .xor_rd_rsp_valid (xor_rd_rsp_valid),
      .xor_rd_rsp_data  (xor_rd_rsp_data),
      .xor_wr_req_valid (xor_wr_req_valid),
      .xor_wr_req_ready (xor_wr_req_ready),
      .xor_wr_req_addr  (xor_wr_req_addr),
      .xor_wr_req_wdata (xor_wr_req_wdata),
      .xor_src_req_valid(xor_src_req_valid),
      .xor_src_req_ready(xor_src_req_ready),
      .xor_src_req_addr (xor_src_req_addr),
      .xor_src_rsp_valid(xor_src_rsp_valid),
      .xor_src_rsp_data (xor_src_rsp_data),
      .rr_req_valid     (rr_req_valid),
      .rr_req_ready     (rr_req_ready),
      .rr_req_we        (rr_req_we),
      .rr_req_addr      (rr_req_addr),
      .rr_req_wdata     (rr_req_wdata),
      .rr_rsp_valid     (rr_rsp_valid),
      .rr_rsp_data      (rr_rsp_data),
      .ms_req_valid     (ms_req_valid),
      .ms_req_ready     (ms_req_ready),
      .ms_req_we        (ms_req_we),
      .ms_req_addr      (ms_req_addr),
      .ms_req_wdata     (ms_req_wdata),
      .ms_rsp_valid     (ms_rsp_valid),
      .ms_rsp_data      (ms_rsp_data)
  );

  // Unit allocator
  wire [              NCH-1:0] stage_req;
  wire [              NCH-1:0] stage_grant;
  wire [  NCH*`MNF_UNIT_W-1:0] stage_unit;
  wire                         std_push;
  wire [       `MNF_STD_W-1:0] std_push_data;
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
  wire [NCH*`MNF_UNITS_CH-1:0] staged_units;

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
      .std_push        (std_push),
      .std_push_data   (std_push_data),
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
      .staged_units    (staged_units),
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

  // AXI4 manager
  mnf_buf_host #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_host (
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
      .dmo_valid       (dmo_valid),
      .dmo_ready       (dmo_ready),
      .dmo_data        (dmo_data),
      .prt_valid       (prt_valid),
      .prt_ready       (prt_ready),
      .prt_data        (prt_data),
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
      .stage_prt_valid (stage_prt_valid),
      .stage_prt_ready (stage_prt_ready),
      .stage_prt_data  (stage_prt_data),
      .lkp_valid       (dmo_lkp_valid),
      .lkp_ready       (dmo_lkp_ready),
      .lkp_tag         (dmo_lkp_tag),
      .lkr_valid       (dmo_lkr_valid),
      .lkr_data        (lkr_data),
      .drop_free_valid (drop_free_valid),
      .drop_free_addr  (drop_free_addr),
      .wbeat_free_valid(wbeat_free_valid),
      .wbeat_free_addr (wbeat_free_addr),
      .din_req_valid   (din_req_valid),
      .din_req_ready   (din_req_ready),
      .din_req_addr    (din_req_addr),
      .din_req_wdata   (din_req_wdata),
      .dout_req_valid  (dout_req_valid),
      .dout_req_ready  (dout_req_ready),
      .dout_req_addr   (dout_req_addr),
      .dout_rsp_valid  (dout_rsp_valid),
      .dout_rsp_data   (dout_rsp_data)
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
      .std_push         (std_push),
      .std_push_data    (std_push_data),
      .lop_valid        (lop_valid),
      .lop_ready        (lop_ready),
      .lop_data         (lop_data),
      .stager_free_valid(stage_free_valid),
      .reset_free_valid (reset_free_valid),
      .reset_free_chan  (reset_free_chan),
      .reset_free_mask  (reset_free_mask),
      .staged_units     (staged_units)
  );

endmodule
