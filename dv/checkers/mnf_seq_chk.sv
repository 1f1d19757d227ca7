// Assertions of the channel unit (mnf_seq and mnf_if inside mnf_chan)
module mnf_seq_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lop_valid,
    input logic         lop_ready,
    input logic [159:0] lop_data,
    input logic         lev_valid,
    input logic         lev_ready,
    input logic [ 31:0] lev_data,
    input logic         cwl_valid,
    input logic         cwl_ready,
    input logic [ 64:0] cwl_data,
    input logic         prt_valid,
    input logic         prt_ready,
    input logic [ 95:0] prt_data,
    input logic         ualloc_valid,
    input logic         ualloc_ready,
    input logic         nwr_valid,
    input logic         nwr_ready,
    input logic [ 13:0] nwr_addr,
    input logic [  2:0] nwr_beat,
    input logic [ 31:0] nwr_data,
    input logic         nwr_last,
    input logic         nrd_req_valid,
    input logic         nrd_req_ready,
    input logic [ 13:0] nrd_req_addr,
    input logic [  7:0] nrd_req_len,
    input logic [  7:0] phy_ce_n,
    input logic [  3:0] phy_we_n,
    input logic [  3:0] phy_re_n,
    input logic [  3:0] phy_cle,
    input logic [  3:0] phy_ale,
    input logic         phy_dq_oe,
    input logic         phy_dqs_oe,
    input logic         ch_reset_req,
    input logic         ch_reset_done,
    // internal
    input logic         item_valid,
    input logic         item_ready,
    input logic [ 63:0] item_data,
    input logic         cap_emit,
    input logic         cap_room,
    input logic [  8:0] flight,
    input logic [  2:0] cap_taken,
    input logic         land_valid,
    input logic         land_ready,
    input logic [ 15:0] phase_grant,
    input logic [ 15:0] phase_req,
    input logic [ 15:0] phase_lock,
    input logic [2687:0] phase_params,
    input logic [ 15:0] head_pop,
    input logic [ 15:0] next_pop,
    input logic         rd_valid,
    input logic         rd_ready,
    input logic [ 15:0] train_sweep,
    input logic [ 15:0] train_go
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Stream handshakes hold until taken
  a_lop_hold :
  assert property (lop_valid && !lop_ready |=> lop_valid && $stable(lop_data));
  a_lev_hold :
  assert property (lev_valid && !lev_ready |=> lev_valid && $stable(lev_data));
  a_cwl_hold :
  assert property (cwl_valid && !cwl_ready |=> cwl_valid && $stable(cwl_data));
  a_prt_hold :
  assert property (prt_valid && !prt_ready |=> prt_valid && $stable(prt_data));
  a_ualloc_hold :
  assert property (ualloc_valid && !ualloc_ready |=> ualloc_valid);
  a_nwr_hold :
  assert property (nwr_valid && !nwr_ready |=> nwr_valid && $stable(
      nwr_addr
  ) && $stable(
      nwr_beat
  ) && $stable(
      nwr_data
  ) && $stable(
      nwr_last
  ));
  a_nrd_req_hold :
  assert property (nrd_req_valid && !nrd_req_ready |=> nrd_req_valid && $stable(
      nrd_req_addr
  ) && $stable(
      nrd_req_len
  ));
  a_item_hold :
  assert property (item_valid && !item_ready |=> item_valid && $stable(item_data));
  a_land_hold :
  assert property (land_valid && !land_ready |=> land_valid);

  // Field ranges
  a_prt_count :
  assert property (prt_valid |-> prt_data[24:22] <= 3'd4);
  a_nrd_len :
  assert property (nrd_req_valid |-> nrd_req_len == 8'd144);
  a_nwr_last_beat :
  assert property (nwr_valid && nwr_last |-> nwr_beat == 3'd7);
  a_cwl_len :
  assert property (cwl_valid && !cwl_data[54] |-> cwl_data[63:56] == 8'd0);

  // One target on the bus, strobes only while selected
  a_one_ce :
  assert property ($onehot0(~phy_ce_n));
  a_we_selected :
  assert property (phy_we_n != 4'hf |-> phy_ce_n != 8'hff);
  a_re_selected :
  assert property (phy_re_n != 4'hf |-> phy_ce_n != 8'hff);
  a_ce_quiet :
  assert property ($past(rst_n) && phy_ce_n != $past(
      phy_ce_n
  ) |-> phy_we_n == 4'hf && phy_re_n == 4'hf && $past(
      phy_we_n
  ) == 4'hf && $past(
      phy_re_n
  ) == 4'hf);
  a_cle_ale :
  assert property ((phy_cle & phy_ale) == 4'h0);
  a_no_drive_clash :
  assert property (phy_re_n != 4'hf |-> !phy_dq_oe && !phy_dqs_oe);

  // Capture queue never overflows and the byte count never goes negative
  a_cap_room :
  assert property (cap_emit |-> cap_room);
  a_flight :
  assert property (flight <= 9'd128);
  a_taken :
  assert property ({6'd0, cap_taken} <= flight + 9'd4);

  // One phase granted at a time, only to a requester whose sibling holds no lock
  a_grant :
  assert property ($onehot0(phase_grant));
  a_grant_req :
  assert property ((phase_grant & ~phase_req) == 16'h0);

  generate
    for (genvar pair = 0; pair < 16; pair += 2) begin : g_pair
      a_lock_pair :
      assert property (!(phase_lock[pair] && phase_lock[pair+1]));
      a_grant_lock :
      assert property (!(phase_grant[pair] && phase_lock[pair+1]) &&
                       !(phase_grant[pair+1] && phase_lock[pair]));
    end
  endgenerate

  // One training sweep at a time, and it owns the bus
  a_one_sweep :
  assert property ($onehot0(train_sweep));
  a_sweep_grant :
  assert property (train_sweep != 16'h0 |-> (phase_grant & ~train_sweep) == 16'h0);
  a_go_quiet :
  assert property (train_go != 16'h0 |-> $onehot(train_go) && train_sweep == 16'h0);

  // CACHE only on plain READs and on the last plane of a PROGRAM, and a
  // CLOSE event is final
  a_cache_ops :
  assert property (lop_valid && lop_data[42] |->
                   (lop_data[12:9] == 4'd0 && lop_data[48:45] == 4'd0) ||
                   (lop_data[12:9] == 4'd1 && lop_data[41]));
  a_close_final :
  assert property (lev_valid && lev_data[25] |-> lev_data[16:13] inside {4'd3, 4'd4, 4'd7});
  c_cache_read :
  cover property (lop_valid && lop_ready && lop_data[42] && lop_data[12:9] == 4'd0);
  c_cache_program :
  cover property (lop_valid && lop_ready && lop_data[42] && lop_data[12:9] == 4'd1);
  c_read_member :
  cover property (lop_valid && lop_ready && lop_data[12:9] == 4'd0 && !lop_data[41]);

  // Per-LUN event balance
  //
  // Every accepted operation other than SUSPEND and RESUME owes exactly one
  // final event, and every SUSPEND or RESUME one answer. The LUN of a LUN
  // operation is {TGT, LUNSEL}, the LUN field of the event.
  logic [7:0] final_owed[16];
  logic [7:0] answer_owed[16];
  wire lop_take = lop_valid && lop_ready;
  wire [3:0] lop_lun = {lop_data[15:13], lop_data[16]};
  wire lop_overlay = (lop_data[12:9] == 4'd10) || (lop_data[12:9] == 4'd11);
  wire lev_take = lev_valid && lev_ready;
  wire [3:0] lev_lun = lev_data[12:9];
  wire lev_final = lev_data[16:13] inside {4'd3, 4'd4, 4'd7, 4'd8};
  wire lev_answer = lev_data[16:13] inside {4'd5, 4'd6};

  always_ff @(posedge clk) begin
    for (int lun = 0; lun < 16; lun++) begin
      if (!rst_n) begin
        final_owed[lun]  <= 8'd0;
        answer_owed[lun] <= 8'd0;
      end else begin
        final_owed[lun] <= final_owed[lun] +
            8'((lop_take && !lop_overlay && (lop_lun == 4'(lun))) ? 1 : 0) -
            8'((lev_take && lev_final && (lev_lun == 4'(lun))) ? 1 : 0);
        answer_owed[lun] <= answer_owed[lun] +
            8'((lop_take && lop_overlay && (lop_lun == 4'(lun))) ? 1 : 0) -
            8'((lev_take && lev_answer && (lev_lun == 4'(lun))) ? 1 : 0);
      end
    end
  end

  a_final_owed :
  assert property (lev_take && lev_final |-> final_owed[lev_lun] != 8'd0);
  a_answer_owed :
  assert property (lev_take && lev_answer |-> answer_owed[lev_lun] != 8'd0);

  // A multi-plane group that ends in 15h, and a group that starts behind one
  logic [15:0] member_open;
  logic [15:0] cache_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_open <= 16'h0;
      cache_open  <= 16'h0;
    end else if (lop_valid && lop_ready && lop_data[12:9] == 4'd1) begin
      member_open[lop_lun] <= !lop_data[41];
      if (lop_data[41]) cache_open[lop_lun] <= lop_data[42];
    end
  end
  c_cache_group :
  cover property (lop_valid && lop_ready && lop_data[12:9] == 4'd1 && lop_data[42] && member_open[lop_lun]);
  c_group_behind_cache :
  cover property (lop_valid && lop_ready && lop_data[12:9] == 4'd1 && !lop_data[41] && !member_open[lop_lun] &&
                  cache_open[lop_lun] && final_owed[lop_lun] != 8'd0);
  // Read offset left on a LUN
  //
  // An offset read moves the LUN's read level with D5h and puts FDEF back
  // with a second D5h before its final event. When the final event comes
  // first (ABORTED or TIMEOUT), the LUN may get nothing but its target's
  // Reset and 70h polls, the mode Set Features and the restore itself until
  // that restore has gone out. FADDR and FDEF are taken from the offset
  // reads sched hands over, not from the sequencer.
  logic [ 7:0] offset_faddr[16];
  logic [31:0] offset_fdef[16];
  logic [15:0] offset_open;
  logic [15:0] offset_ended;
  wire lop_offset = lop_data[12:9] == 4'd0 && lop_data[48:45] != 4'd0;

  generate
    for (genvar lun = 0; lun < 16; lun++) begin : g_offset
      wire [167:0] params = phase_params[168*lun+:168];
      wire granted = phase_grant[lun];
      wire lun_feature = params[3:0] == 4'd10 && params[14:7] == 8'hd5 &&
                         params[104:97] == offset_faddr[lun];
      wire offset_set = granted && lun_feature && params[136:105] != offset_fdef[lun];
      wire restore = lun_feature && params[136:105] == offset_fdef[lun];
      wire reset_step = (params[3:0] == 4'd5 && params[14:7] == 8'hff) || params[3:0] == 4'd3 ||
                        params[3:0] == 4'd4 || params[3:0] == 4'd13 ||
                        (params[3:0] == 4'd10 && params[14:7] == 8'hef);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          offset_faddr[lun] <= 8'h0;
          offset_fdef[lun]  <= 32'h0;
          offset_open[lun]  <= 1'b0;
          offset_ended[lun] <= 1'b0;
        end else begin
          if (lop_take && lop_offset && lop_lun == 4'(lun)) begin
            offset_faddr[lun] <= lop_data[112:105];
            offset_fdef[lun]  <= lop_data[94:63];
          end
          if (offset_set) begin
            offset_open[lun]  <= 1'b1;
            offset_ended[lun] <= 1'b0;
          end else if (granted && restore) begin
            offset_open[lun]  <= 1'b0;
            offset_ended[lun] <= 1'b0;
          end else if (lev_valid && lev_final && lev_lun == 4'(lun) && offset_open[lun]) begin
            offset_ended[lun] <= 1'b1;
          end
        end
      end

      a_offset_restore_first :
      assert property (granted && offset_open[lun] && offset_ended[lun] |-> restore || reset_step);
      c_offset_restore_late :
      cover property (granted && offset_open[lun] && offset_ended[lun] && restore);
    end
  endgenerate

  // A LUN queue gives up one entry at a time
  a_one_pop :
  assert property ((head_pop & next_pop) == 16'h0);

  // Idle bus from the second cycle of reset. $past has no history at the first
  // clock, so we count reset cycles from a known start instead.
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_cycles = 0;
  always_ff @(posedge clk) reset_cycles <= rst_n ? 0 : 1;
  /* verilator lint_on PROCASSINIT */

  a_reset_idle :
  assert property (@(posedge clk) disable iff (1'b0) (reset_cycles != 0) && !rst_n |->
      phy_ce_n == 8'hff && phy_we_n == 4'hf && phy_re_n == 4'hf && !phy_dq_oe && !phy_dqs_oe);

  // No operation accepted during a channel reset
  a_reset_no_lop :
  assert property (ch_reset_req |-> !(lop_valid && lop_ready));
  a_reset_done :
  assert property (ch_reset_done |-> ch_reset_req);

  c_ddr_read :
  cover property (rd_valid && rd_ready);
  c_reset_done :
  cover property (ch_reset_done);
  c_sweep :
  cover property (train_sweep != 16'h0);

endmodule

bind mnf_chan mnf_seq_chk u_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lop_valid    (lop_valid),
    .lop_ready    (lop_ready),
    .lop_data     (lop_data),
    .lev_valid    (lev_valid),
    .lev_ready    (lev_ready),
    .lev_data     (lev_data),
    .cwl_valid    (cwl_valid),
    .cwl_ready    (cwl_ready),
    .cwl_data     (cwl_data),
    .prt_valid    (prt_valid),
    .prt_ready    (prt_ready),
    .prt_data     (prt_data),
    .ualloc_valid (ualloc_valid),
    .ualloc_ready (ualloc_ready),
    .nwr_valid    (nwr_valid),
    .nwr_ready    (nwr_ready),
    .nwr_addr     (nwr_addr),
    .nwr_beat     (nwr_beat),
    .nwr_data     (nwr_data),
    .nwr_last     (nwr_last),
    .nrd_req_valid(nrd_req_valid),
    .nrd_req_ready(nrd_req_ready),
    .nrd_req_addr (nrd_req_addr),
    .nrd_req_len  (nrd_req_len),
    .phy_ce_n     (phy_ce_n),
    .phy_we_n     (phy_we_n),
    .phy_re_n     (phy_re_n),
    .phy_cle      (phy_cle),
    .phy_ale      (phy_ale),
    .phy_dq_oe    (phy_dq_oe),
    .phy_dqs_oe   (phy_dqs_oe),
    .ch_reset_req (ch_reset_req),
    .ch_reset_done(ch_reset_done),
    .item_valid   (u_if.item_valid),
    .item_ready   (u_if.item_ready),
    .item_data    (u_if.item_data),
    .cap_emit     (u_if.u_cap.emit),
    .cap_room     (u_if.u_cap.out_ready),
    .flight       (u_if.flight_reg),
    .cap_taken    (u_if.cap_taken),
    .land_valid   (u_seq.land_valid),
    .land_ready   (u_seq.land_ready),
    .phase_grant  (u_seq.ph_grant),
    .phase_req    (u_seq.ph_req),
    .phase_lock   (u_seq.ph_lock),
    .phase_params (u_seq.ph_params),
    .head_pop     (u_seq.op_pop),
    .next_pop     (u_seq.next_pop),
    .rd_valid     (u_if.rd_valid),
    .rd_ready     (u_if.rd_ready),
    .train_sweep  (u_seq.train_sweep),
    .train_go     (u_seq.train_go)
);
