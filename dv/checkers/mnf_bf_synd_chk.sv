// Full syndrome of every BF result, from a shadow of the codeword memories
`include "mnf_defs.vh"

module mnf_bf_synd_chk #(
    parameter int MEMS = 5
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     load_we,
    input logic [              2:0] load_mem,
    input logic [              1:0] load_lane,
    input logic [              5:0] load_addr,
    input logic [   `MNF_CIRC-1:0]  load_wdata,
    input logic                     dec_we,
    input logic [              2:0] dec_w_mem,
    input logic [              5:0] dec_waddr,
    input logic [ 4*`MNF_CIRC-1:0]  dec_wdata,
    input logic                     wb_start,
    input logic [              2:0] wb_start_mem,
    input logic                     release_valid,
    input logic [              2:0] release_mem,
    input logic                     wr_req_valid,
    input logic                     wr_req_ready,
    input logic [`MNF_BADDR_W-1:0]  wr_req_addr,
    input logic [ `MNF_WORD_W-1:0]  wr_req_wdata,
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

  typedef logic [`MNF_CIRC-1:0] column_t;
  typedef logic [COLS-1:0][`MNF_CIRC-1:0] decision_t;

  // Shadow of the five memories. The decoder never clears them, and neither
  // do we, because every column is written before a result can use it.
  column_t        shadow          [MEMS][COLS];

  logic     [2:0] wb_mems         [$];
  decision_t      finals          [$];
  logic  [`MNF_DR_W-1:0] results  [$];
  column_t        written         [$];

  logic           syndrome_bad_q;
  logic           synz_bad_q;
  logic           order_bad_q;
  logic           wb_bad_q;
  int             last_weight;
  int             checked;

  initial checked = 0;

  // One result against its final decisions
  task automatic check_one();
    decision_t decision;
    logic [`MNF_DR_W-1:0] result;
    int weight;
    bit wb_same;
    decision = finals.pop_front();
    result = results.pop_front();
    wb_same = 1'b1;
    for (int j = 0; j < INFO_COLS; j++) begin
      column_t word;
      word = written.size() != 0 ? written.pop_front() : 'x;
      if (word !== decision[j]) wb_same = 1'b0;
    end
    for (int j = 0; j < COLS; j++) mnf_dv_synd_word(j, decision[j]);
    weight = mnf_dv_synd_weight();
    last_weight = weight;
    checked++;
    if (result[`MNF_DR_PASS] && weight != 0) syndrome_bad_q <= 1'b1;
    if (result[`MNF_DR_SYNZ] != (weight == 0)) synz_bad_q <= 1'b1;
    if (!wb_same) wb_bad_q <= 1'b1;
  endtask

  always @(posedge clk) begin
    syndrome_bad_q <= 1'b0;
    synz_bad_q <= 1'b0;
    order_bad_q <= 1'b0;
    wb_bad_q <= 1'b0;

    // Memory writes
    if (load_we && int'(load_mem) < MEMS) shadow[load_mem][4*int'(load_addr)+int'(load_lane)] <= load_wdata;
    if (dec_we && int'(dec_w_mem) < MEMS)
      for (int p = 0; p < 4; p++) shadow[dec_w_mem][4*int'(dec_waddr)+p] <= dec_wdata[p*`MNF_CIRC+:`MNF_CIRC];

    if (!rst_n) begin
      wb_mems.delete();
      finals.delete();
      results.delete();
      written.delete();
    end else begin
      if (wb_start) wb_mems.push_back(wb_start_mem);

      // The memory goes back to the pool here, so its contents are final
      if (release_valid) begin
        decision_t decision;
        if (wb_mems.size() == 0 || wb_mems[0] != release_mem) order_bad_q <= 1'b1;
        if (wb_mems.size() != 0) void'(wb_mems.pop_front());
        for (int j = 0; j < COLS; j++) decision[j] = shadow[release_mem][j];
        finals.push_back(decision);
      end

      if (wr_req_valid && wr_req_ready) written.push_back(wr_req_wdata);
      if (dr_valid && dr_ready) results.push_back(dr_data);
      if (finals.size() != 0 && results.size() != 0) check_one();
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_pass_zero_syndrome :
  assert property (!syndrome_bad_q)
  else $error("BF decoder reports PASS, but its final decision has syndrome weight %0d", last_weight);
  a_synz_matches :
  assert property (!synz_bad_q)
  else $error("BF decoder SYNZ disagrees with the syndrome of its final decision (weight %0d)", last_weight);
  a_release_order :
  assert property (!order_bad_q)
  else $error("BF decoder released a memory other than the one its write-back started on");
  a_writeback_final :
  assert property (!wb_bad_q)
  else $error("BF decoder wrote back information words that differ from its final decision");

  final $display("%m: %0d results checked against the full syndrome", checked);

endmodule

bind mnf_bf mnf_bf_synd_chk u_mnf_bf_synd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .load_we      (u_mem.load_we),
    .load_mem     (u_mem.load_mem),
    .load_lane    (u_mem.load_lane),
    .load_addr    (u_mem.load_addr),
    .load_wdata   (u_mem.load_wdata),
    .dec_we       (u_mem.dec_we),
    .dec_w_mem    (u_mem.dec_w_mem),
    .dec_waddr    (u_mem.dec_waddr),
    .dec_wdata    (u_mem.dec_wdata),
    .wb_start     (u_wb.start),
    .wb_start_mem (u_wb.start_mem),
    .release_valid(u_wb.release_valid),
    .release_mem  (u_wb.release_mem),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req_addr  (wr_req_addr),
    .wr_req_wdata (wr_req_wdata),
    .dr_valid     (dr_valid),
    .dr_ready     (dr_ready),
    .dr_data      (dr_data)
);
