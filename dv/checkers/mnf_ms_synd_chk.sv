// Full syndrome of every min-sum result, from the decisions its write-back reads
`include "mnf_defs.vh"

module mnf_ms_synd_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dj_valid,
    input logic                     dj_ready,
    input logic [   `MNF_DJ_W-1:0]  dj_data,
    input logic                     wb_start,
    input logic                     wb_mem_re,
    input logic [              7:0] wb_mem_addr,
    input logic [   `MNF_CIRC-1:0]  wb_p_sign,
    input logic [   `MNF_CIRC-1:0]  wb_hd_rdata,
    input logic                     req_valid,
    input logic                     req_ready,
    input logic                     req_we,
    input logic [`MNF_BADDR_W-1:0]  req_addr,
    input logic [ `MNF_WORD_W-1:0]  req_wdata,
    input logic                     dr_valid,
    input logic                     dr_ready,
    input logic [   `MNF_DR_W-1:0]  dr_data
);

  import "DPI-C" function void mnf_dv_synd_word(
    input int column,
    input bit [255:0] data
  );
  import "DPI-C" function int mnf_dv_synd_weight();

  localparam int COLS = `MNF_BASE_COLS;
  localparam int INFO_COLS = 132;

  logic [`MNF_CIRC-1:0]    decision     [COLS];
  logic [`MNF_CIRC-1:0]    channel      [COLS];
  logic [`MNF_CIRC-1:0]    written      [INFO_COLS];
  logic [COLS-1:0]         read_seen;
  logic [INFO_COLS-1:0]    write_seen;
  logic [`MNF_BADDR_W-1:0] base;
  logic                    mem_re_q;
  logic [7:0]              mem_addr_q;

  logic                    syndrome_bad_q;
  logic                    synz_bad_q;
  logic                    stream_bad_q;
  logic                    wb_bad_q;
  int                      last_weight;
  int                      checked;

  initial checked = 0;

  // One result. The write-back reads the decision memory, or the channel
  // memory when no iteration ran.
  task automatic check_one();
    int weight;
    bit no_iteration;
    no_iteration = dr_data[`MNF_DR_ITER] == 8'd0;
    if (!(&read_seen) || !(&write_seen)) stream_bad_q <= 1'b1;
    for (int j = 0; j < COLS; j++) begin
      logic [`MNF_CIRC-1:0] bits;
      bits = no_iteration ? channel[j] : decision[j];
      if (j < INFO_COLS && written[j] !== bits) wb_bad_q <= 1'b1;
      mnf_dv_synd_word(j, bits);
    end
    weight = mnf_dv_synd_weight();
    last_weight = weight;
    checked++;
    if (dr_data[`MNF_DR_PASS] && weight != 0) syndrome_bad_q <= 1'b1;
    if (dr_data[`MNF_DR_SYNZ] != (weight == 0)) synz_bad_q <= 1'b1;
  endtask

  always @(posedge clk) begin
    syndrome_bad_q <= 1'b0;
    synz_bad_q <= 1'b0;
    stream_bad_q <= 1'b0;
    wb_bad_q <= 1'b0;
    mem_re_q <= rst_n && wb_mem_re;
    mem_addr_q <= wb_mem_addr;

    if (!rst_n) begin
      read_seen <= '0;
      write_seen <= '0;
    end else begin
      if (dj_valid && dj_ready) base <= dj_data[`MNF_DJ_ADDR];

      // Decision memory data follows the read by one cycle
      if (wb_start) begin
        read_seen <= '0;
        write_seen <= '0;
      end else begin
        if (mem_re_q && int'(mem_addr_q) < COLS) begin
          decision[mem_addr_q] <= wb_p_sign;
          channel[mem_addr_q] <= wb_hd_rdata;
          read_seen[mem_addr_q] <= 1'b1;
        end
        if (req_valid && req_ready && req_we) begin
          int offset;
          offset = int'(req_addr) - int'(base);
          if (offset >= 0 && offset < INFO_COLS) begin
            written[offset] <= req_wdata;
            write_seen[offset] <= 1'b1;
          end else begin
            stream_bad_q <= 1'b1;
          end
        end
      end
      if (dr_valid && dr_ready) check_one();
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_pass_zero_syndrome :
  assert property (!syndrome_bad_q)
  else $error("min-sum decoder reports PASS, but its final decision has syndrome weight %0d", last_weight);
  a_synz_matches :
  assert property (!synz_bad_q)
  else $error("min-sum SYNZ disagrees with the syndrome of its final decision (weight %0d)", last_weight);
  a_writeback_stream :
  assert property (!stream_bad_q)
  else $error("min-sum write-back did not read all 144 columns and write words 0 to 131 of its job");
  a_writeback_final :
  assert property (!wb_bad_q)
  else $error("min-sum decoder wrote back information words that differ from its final decision");

  final $display("%m: %0d results checked against the full syndrome", checked);

endmodule

bind mnf_ms mnf_ms_synd_chk u_mnf_ms_synd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dj_valid    (dj_valid),
    .dj_ready    (dj_ready),
    .dj_data     (dj_data),
    .wb_start    (u_wb.start),
    .wb_mem_re   (u_wb.mem_re),
    .wb_mem_addr (u_wb.mem_addr),
    .wb_p_sign   (u_wb.p_sign),
    .wb_hd_rdata (u_wb.hd_rdata),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_we      (req_we),
    .req_addr    (req_addr),
    .req_wdata   (req_wdata),
    .dr_valid    (dr_valid),
    .dr_ready    (dr_ready),
    .dr_data     (dr_data)
);
