// Bound assertions for mnf_ms
`include "mnf_defs.vh"

module mnf_ms_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                dj_valid,
    input logic                                dj_ready,
    input logic [               `MNF_DJ_W-1:0] dj_data,
    input logic                                dr_valid,
    input logic                                dr_ready,
    input logic [               `MNF_DR_W-1:0] dr_data,
    input logic                                req_valid,
    input logic                                req_ready,
    input logic                                req_we,
    input logic [            `MNF_BADDR_W-1:0] req_addr,
    input logic [             `MNF_WORD_W-1:0] req_wdata,
    input logic                                rsp_valid,
    input logic                                loading,
    input logic                                load_we,
    input logic                                dec_we,
    input logic                                dec_re,
    input logic                                dec_ch_re,
    input logic                                wb_re,
    input logic [                         7:0] wb_raddr,
    input logic [                       143:0] final_cols,
    input logic [                         7:0] dec_raddr,
    input logic [                         7:0] dec_waddr,
    input logic [                       143:0] pending,
    input logic                                dec_running,
    input logic                                handoff,
    input logic                                rd_issue,
    input logic                                rd_last,
    input logic                                tail_busy,
    input logic [                         4:0] iter,
    input logic [                         4:0] max_iter,
    input logic                                wb_push,
    input logic                                wb_fifo_ready,
    input logic [`MNF_BASE_ROWS*`MNF_CIRC-1:0] syndrome
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Jobs in flight
  int jobs_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_open <= 0;
    end else begin
      jobs_open <= jobs_open + int'(dj_valid && dj_ready) - int'(dr_valid && dr_ready);
    end
  end

  // Reset
  a_no_accept_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !dj_ready);
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !req_valid && !dr_valid);

  // Handshakes
  a_dj_hold :
  assert property (dj_valid && !dj_ready |=> dj_valid && $stable(dj_data));
  a_dr_hold :
  assert property (dr_valid && !dr_ready |=> dr_valid && $stable(dr_data));
  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_we) && $stable(req_addr)
      && (!req_we || $stable(req_wdata)));

  // Buffer port
  a_rsp_after_grant :
  assert property (req_valid && req_ready && !req_we |-> ##`MNF_BUF_RD_LAT rsp_valid);
  a_reads_while_loading :
  assert property (req_valid && !req_we |-> loading);
  a_writes_after_loading :
  assert property (req_valid && req_we |-> !loading);

  // One job at a time
  a_one_job :
  assert property (jobs_open >= 0 && jobs_open <= 1);
  a_dr_has_job :
  assert property (dr_valid |-> jobs_open == 1);

  // Channel memory has one owner per cycle
  a_ch_owner :
  assert property (!(load_we && (dec_ch_re || wb_re)));
  a_ch_read_owner :
  assert property (!(dec_ch_re && wb_re));

  // The write-back reads a column only once it is final, and it stays so
  a_wb_reads_final :
  assert property (wb_re |-> final_cols[wb_raddr]);
  a_final_not_rewritten :
  assert property (dec_we |-> !final_cols[dec_waddr]);

  // A column is read only once its earlier layer has written it back
  a_no_read_of_pending :
  assert property (dec_re |-> !pending[dec_raddr]);
  a_write_of_pending :
  assert property (dec_we |-> pending[dec_waddr]);
  a_handoff_running :
  assert property (handoff |-> dec_running);
  a_last_entry_slot :
  assert property (rd_issue && rd_last |-> !tail_busy);
  a_iter_bounded :
  assert property (dec_running |-> iter <= max_iter && max_iter <= 5'd20 && iter != 5'd0);

  // Write-back FIFO
  a_wb_fifo_room :
  assert property (wb_push |-> wb_fifo_ready);

  // Results
  a_pass_needs_zero_syndrome :
  assert property (dr_valid && dr_data[`MNF_DR_PASS] |-> dr_data[`MNF_DR_SYNZ]);
  a_pass_needs_crc :
  assert property (dr_valid && dr_data[`MNF_DR_PASS] |-> dr_data[`MNF_DR_CRCOK] == 8'hff);
  a_synz_is_true :
  assert property (dr_valid |-> dr_data[`MNF_DR_SYNZ] == (syndrome == '0));
  a_iter_in_result :
  assert property (dr_valid |-> dr_data[`MNF_DR_ITER] <= 8'd20);

  // Coverage
  c_fail :
  cover property (dr_valid && dr_ready && !dr_data[`MNF_DR_SYNZ]);
  c_miscorrect :
  cover property (dr_valid && dr_ready && dr_data[`MNF_DR_SYNZ] && !dr_data[`MNF_DR_PASS]);
  c_read_stall :
  cover property (dec_running && !rd_issue);

endmodule

bind mnf_ms mnf_ms_chk u_mnf_ms_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dj_valid     (dj_valid),
    .dj_ready     (dj_ready),
    .dj_data      (dj_data),
    .dr_valid     (dr_valid),
    .dr_ready     (dr_ready),
    .dr_data      (dr_data),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_we       (req_we),
    .req_addr     (req_addr),
    .req_wdata    (req_wdata),
    .rsp_valid    (rsp_valid),
    .loading      (loading),
    .load_we      (map_valid_reg),
    .dec_we       (dec_p_we),
    .dec_re       (dec_p_re),
    .dec_ch_re    (dec_ch_re),
    .wb_re        (wb_re),
    .wb_raddr     (wb_addr),
    .final_cols   (dec_final),
    .dec_raddr    (dec_p_raddr),
    .dec_waddr    (dec_p_waddr),
    .pending      (u_dec.pending_reg),
    .dec_running  (u_dec.state_reg == 2'd1),
    .handoff      (u_dec.handoff),
    .rd_issue     (u_dec.rd_issue),
    .rd_last      (u_dec.rd_last),
    .tail_busy    (u_dec.tail_busy),
    .iter         (u_dec.iter_reg),
    .max_iter     (u_dec.max_iter_reg),
    .wb_push      (u_wb.word_valid_reg && u_wb.word_index_reg < 8'd132),
    .wb_fifo_ready(u_wb.fifo_ready),
    .syndrome     (u_wb.syndrome_reg)
);
