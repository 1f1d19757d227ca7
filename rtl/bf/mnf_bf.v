`include "mnf_defs.vh"

// Bit-flipping LDPC decoder
//
// Works on three codewords at once: the load engine fills one memory from the
// buffer, the decode engine iterates on a second codeword, and the write-back
// engine returns a third to the buffer and answers on dr. Five codeword
// memories are handed between the engines from a free pool, and a decode
// takes two of them for its alternating decision copies.
module mnf_bf #(
    parameter CIRC = `MNF_CIRC
) (
    input wire clk,
    input wire rst_n,

    // Decode job and result
    input  wire                 dj_valid,
    output wire                 dj_ready,
    // Reserved job bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MNF_DJ_W-1:0] dj_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 dr_valid,
    input  wire                 dr_ready,
    output wire [`MNF_DR_W-1:0] dr_data,

    // Buffer read port
    output wire                    rd_req_valid,
    input  wire                    rd_req_ready,
    output wire [`MNF_BADDR_W-1:0] rd_req_addr,
    input  wire                    rd_rsp_valid,
    input  wire [ `MNF_WORD_W-1:0] rd_rsp_data,

    // Buffer write port
    output wire                    wr_req_valid,
    input  wire                    wr_req_ready,
    output wire [`MNF_BADDR_W-1:0] wr_req_addr,
    output wire [ `MNF_WORD_W-1:0] wr_req_wdata,

    input wire [7:0] cfg_max_iter
);

  localparam MEMS = 5;
  localparam MEM_W = 3;
  localparam JOB_W = `MNF_BADDR_W + 1 + 4;

  // Free pool
  reg  [MEMS-1:0] free_reg;

  wire [MEMS-1:0] first_free = free_reg & ~(free_reg - 1'b1);
  wire [MEMS-1:0] rest_free = free_reg & ~first_free;
  wire [MEMS-1:0] second_free = rest_free & ~(rest_free - 1'b1);
  wire            one_free = |free_reg;
  wire            two_free = |rest_free;

  function [MEM_W-1:0] encode;
    input [MEMS-1:0] onehot;
    integer index;
    begin
      encode = {MEM_W{1'b0}};
      for (index = 0; index < MEMS; index = index + 1) if (onehot[index]) encode = index[MEM_W-1:0];
    end
  endfunction

  function [MEMS-1:0] decode;
    input [MEM_W-1:0] index;
    begin
      decode = {{(MEMS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // Engine handshakes
  wire load_idle;
  wire load_loaded;
  wire [`MNF_BASE_ROWS*CIRC-1:0] load_syndrome;
  wire load_zero;
  wire dec_idle;
  wire dec_done;
  wire [MEM_W-1:0] dec_final_mem;
  wire [7:0] dec_iter;
  wire [11:0] dec_flips;
  wire dec_synz;
  wire wb_idle;
  wire wb_release;
  wire [MEM_W-1:0] wb_release_mem;

  reg [JOB_W-1:0] load_job_reg;
  reg [MEM_W-1:0] load_mem_reg;
  reg [JOB_W-1:0] dec_job_reg;
  reg [MEM_W-1:0] dec_y_reg;
  reg [MEM_W-1:0] dec_xa_reg;
  reg [MEM_W-1:0] dec_xb_reg;
  reg pend_valid_reg;
  reg [JOB_W-1:0] pend_job_reg;
  reg [MEM_W-1:0] pend_mem_reg;
  reg [7:0] pend_iter_reg;
  reg [11:0] pend_flips_reg;
  reg pend_synz_reg;

  wire dj_fire = dj_valid && dj_ready;
  wire dec_start = load_loaded && dec_idle && two_free;
  wire dec_ack = dec_done && !pend_valid_reg;
  wire wb_start = pend_valid_reg && wb_idle;

  wire [JOB_W-1:0] dj_job = {dj_data[`MNF_DJ_ADDR], dj_data[`MNF_DJ_CRC], dj_data[`MNF_DJ_ID]};

  assign dj_ready = rst_n && load_idle && one_free;

  // Pool update
  wire [MEMS-1:0] alloc_mask = (dj_fire ? first_free : {MEMS{1'b0}}) | (dec_start ? (first_free | second_free) : {MEMS{1'b0}});
  wire [MEMS-1:0] dec_used = decode(dec_y_reg) | decode(dec_xa_reg) | decode(dec_xb_reg);
  wire [MEMS-1:0] release_mask = (dec_ack ? (dec_used & ~decode(
      dec_final_mem
  )) : {MEMS{1'b0}}) | (wb_release ? decode(
      wb_release_mem
  ) : {MEMS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {MEMS{1'b1}};
    end else begin
      free_reg <= (free_reg & ~alloc_mask) | release_mask;
    end
  end

  // Job records
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
    end else begin
      if (dec_ack) pend_valid_reg <= 1'b1;
      else if (wb_start) pend_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dj_fire) begin
      load_job_reg <= dj_job;
      load_mem_reg <= encode(first_free);
    end
    if (dec_start) begin
      dec_job_reg <= load_job_reg;
      dec_y_reg   <= load_mem_reg;
      dec_xa_reg  <= encode(first_free);
      dec_xb_reg  <= encode(second_free);
    end
    if (dec_ack) begin
      pend_job_reg   <= dec_job_reg;
      pend_mem_reg   <= dec_final_mem;
      pend_iter_reg  <= dec_iter;
      pend_flips_reg <= dec_flips;
      pend_synz_reg  <= dec_synz;
    end
  end

  // Memory pool
  wire load_we;
  wire [MEM_W-1:0] load_mem;
  wire [1:0] load_lane;
  wire [5:0] load_addr;
  wire [CIRC-1:0] load_wdata;
  wire dec_re;
  wire dec_x_re;
  wire [MEM_W-1:0] dec_y_sel;
  wire [MEM_W-1:0] dec_x_sel;
  wire [5:0] dec_raddr;
  wire [4*CIRC-1:0] dec_y_rdata;
  wire [4*CIRC-1:0] dec_x_rdata;
  wire dec_we;
  wire [MEM_W-1:0] dec_w_sel;
  wire [5:0] dec_waddr;
  wire [4*CIRC-1:0] dec_wdata;
  wire wb_re;
  wire [MEM_W-1:0] wb_sel;
  wire [1:0] wb_lane;
  wire [5:0] wb_addr;
  wire [CIRC-1:0] wb_rdata;

  mnf_bf_mem #(
      .CIRC (CIRC),
      .MEMS (MEMS),
      .MEM_W(MEM_W)
  ) u_mem (
      .clk        (clk),
      .load_we    (load_we),
      .load_mem   (load_mem),
      .load_lane  (load_lane),
      .load_addr  (load_addr),
      .load_wdata (load_wdata),
      .dec_re     (dec_re),
      .dec_x_re   (dec_x_re),
      .dec_y_mem  (dec_y_sel),
      .dec_x_mem  (dec_x_sel),
      .dec_raddr  (dec_raddr),
      .dec_y_rdata(dec_y_rdata),
      .dec_x_rdata(dec_x_rdata),
      .dec_we     (dec_we),
      .dec_w_mem  (dec_w_sel),
      .dec_waddr  (dec_waddr),
      .dec_wdata  (dec_wdata),
      .wb_re      (wb_re),
      .wb_mem     (wb_sel),
      .wb_lane    (wb_lane),
      .wb_addr    (wb_addr),
      .wb_rdata   (wb_rdata)
  );

  // Engines
  // Outputs are held low in reset, before the first clock edge has cleared
  // the engines
  wire rd_valid_int;
  wire wr_valid_int;
  wire dr_valid_int;

  assign rd_req_valid = rst_n && rd_valid_int;
  assign wr_req_valid = rst_n && wr_valid_int;
  assign dr_valid = rst_n && dr_valid_int;

  mnf_bf_load #(
      .CIRC (CIRC),
      .MEM_W(MEM_W)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (dj_fire),
      .start_addr   (dj_data[`MNF_DJ_ADDR]),
      .start_mem    (encode(first_free)),
      .idle         (load_idle),
      .loaded       (load_loaded),
      .syndrome     (load_syndrome),
      .syndrome_zero(load_zero),
      .take         (dec_start),
      .rd_req_valid (rd_valid_int),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_data  (rd_rsp_data),
      .mem_we       (load_we),
      .mem_sel      (load_mem),
      .mem_lane     (load_lane),
      .mem_addr     (load_addr),
      .mem_wdata    (load_wdata)
  );

  mnf_bf_dec #(
      .CIRC (CIRC),
      .MEM_W(MEM_W)
  ) u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (dec_start),
      .start_syndrome(load_syndrome),
      .start_zero    (load_zero),
      .start_max_iter(cfg_max_iter),
      .start_y_mem   (load_mem_reg),
      .start_xa_mem  (encode(first_free)),
      .start_xb_mem  (encode(second_free)),
      .idle          (dec_idle),
      .done          (dec_done),
      .done_ack      (dec_ack),
      .done_final_mem(dec_final_mem),
      .done_iter     (dec_iter),
      .done_flips    (dec_flips),
      .done_synz     (dec_synz),
      .mem_re        (dec_re),
      .mem_x_re      (dec_x_re),
      .mem_y_sel     (dec_y_sel),
      .mem_x_sel     (dec_x_sel),
      .mem_raddr     (dec_raddr),
      .mem_y_rdata   (dec_y_rdata),
      .mem_x_rdata   (dec_x_rdata),
      .mem_we        (dec_we),
      .mem_w_sel     (dec_w_sel),
      .mem_waddr     (dec_waddr),
      .mem_wdata     (dec_wdata)
  );

  mnf_bf_wb #(
      .MEM_W(MEM_W)
  ) u_wb (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (wb_start),
      .start_mem    (pend_mem_reg),
      .start_addr   (pend_job_reg[JOB_W-1-:`MNF_BADDR_W]),
      .start_crc    (pend_job_reg[4]),
      .start_id     (pend_job_reg[3:0]),
      .start_iter   (pend_iter_reg),
      .start_flips  (pend_flips_reg),
      .start_synz   (pend_synz_reg),
      .idle         (wb_idle),
      .release_valid(wb_release),
      .release_mem  (wb_release_mem),
      .mem_re       (wb_re),
      .mem_sel      (wb_sel),
      .mem_lane     (wb_lane),
      .mem_addr     (wb_addr),
      .mem_rdata    ({{(`MNF_WORD_W - CIRC) {1'b0}}, wb_rdata}),
      .wr_req_valid (wr_valid_int),
      .wr_req_ready (wr_req_ready),
      .wr_req_addr  (wr_req_addr),
      .wr_req_wdata (wr_req_wdata),
      .dr_valid     (dr_valid_int),
      .dr_ready     (dr_ready),
      .dr_data      (dr_data)
  );

endmodule
