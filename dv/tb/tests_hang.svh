// Channel unit holders and hang cases, included into tb_top

  // Unit history, kept from grant to free
  string hang_unit_note[64];
  bit hang_unit_held[64];
  longint hang_unit_since[64];
  longint hang_wait_start[8];
  bit hang_dumped[8];
  int hang_dump_after = 50_000;

  function automatic int hang_unit(bit [13:0] address);
    if (int'(address) >= 9216) return -1;
    if (int'(address) % 144 != 0) return -1;
    return int'(address) / 144;
  endfunction

  function automatic void hang_note(bit [13:0] address, string what);
    int unit;
    unit = hang_unit(address);
    if (unit < 0) return;
    hang_unit_note[unit] = {hang_unit_note[unit], $sformatf(" | %0d %s", cycle, what)};
  endfunction

  `define HANG_LUN(C, L) {C, L}: return int'(u_dut.g_chan[C].u_chan.u_seq.g_lun[L].u_ctx.state_reg);
  `define HANG_CHAN(C) \
    `HANG_LUN(C, 0) `HANG_LUN(C, 1) `HANG_LUN(C, 2) `HANG_LUN(C, 3) \
    `HANG_LUN(C, 4) `HANG_LUN(C, 5) `HANG_LUN(C, 6) `HANG_LUN(C, 7) \
    `HANG_LUN(C, 8) `HANG_LUN(C, 9) `HANG_LUN(C, 10) `HANG_LUN(C, 11) \
    `HANG_LUN(C, 12) `HANG_LUN(C, 13) `HANG_LUN(C, 14) `HANG_LUN(C, 15)

  function automatic int hang_lun_state(int ch, int lun);
    case ({ch, lun})
      `HANG_CHAN(0) `HANG_CHAN(1) `HANG_CHAN(2) `HANG_CHAN(3)
      `HANG_CHAN(4) `HANG_CHAN(5) `HANG_CHAN(6) `HANG_CHAN(7)
      default: return -1;
    endcase
  endfunction

  function automatic string hang_lun_states(int ch);
    string text;
    text = "";
    for (int l = 0; l < 16; l++) text = {text, $sformatf(" %0d", hang_lun_state(ch, l))};
    return text;
  endfunction

  function automatic bit [7:0] hang_free_mask(int ch);
    case (ch)
      0: return u_dut.u_buf.u_alloc.g_chan[0].free_reg;
      1: return u_dut.u_buf.u_alloc.g_chan[1].free_reg;
      2: return u_dut.u_buf.u_alloc.g_chan[2].free_reg;
      3: return u_dut.u_buf.u_alloc.g_chan[3].free_reg;
      4: return u_dut.u_buf.u_alloc.g_chan[4].free_reg;
      5: return u_dut.u_buf.u_alloc.g_chan[5].free_reg;
      6: return u_dut.u_buf.u_alloc.g_chan[6].free_reg;
      default: return u_dut.u_buf.u_alloc.g_chan[7].free_reg;
    endcase
  endfunction

  function automatic void hang_dump(int ch, string why);
    $display("[%0d] units of channel %0d, %s", cycle, ch, why);
    $display("  allocator free %08b, seq LUN states %s", hang_free_mask(ch), hang_lun_states(ch));
    for (int u = 0; u < 8; u++) begin
      int unit;
      unit = 8 * ch + u;
      if (hang_unit_held[unit])
        $display("  unit %0d held %0d cycles:%s", u, cycle - hang_unit_since[unit], hang_unit_note[unit]);
      else $display("  unit %0d free", u);
    end
    $display("  rr: pending %0d, host decodes in flight %0d, decode IDs busy %04h, queue %0d, recovery queue %0d, slots %0d%0d",
             u_dut.u_rr.pend_count, u_dut.u_rr.host_flight_reg, u_dut.u_rr.ctx_busy_reg, u_dut.u_rr.queue_count,
             u_dut.u_rr.rq_count, u_dut.u_rr.slot0_valid_reg, u_dut.u_rr.slot1_valid_reg);
    for (int c = 0; c < 8; c++)
      $display("  channel %0d: free %08b, LUN states %s, cwl valid %0d ready %0d tag %0d lun %0d purpose %0d", c,
               hang_free_mask(c), hang_lun_states(c), u_dut.cwl_valid[c], u_dut.cwl_ready[c],
               u_dut.cwl_data[65*c+:9], u_dut.cwl_data[65*c+45+:7], u_dut.cwl_data[65*c+52+:2]);
    for (int c = 0; c < 8; c++)
      if (u_dut.rcl_valid[c])
        $display("  channel %0d: rcl ready %0d tag %0d lun %0d addr %0d", c, u_dut.rcl_ready[c],
                 u_dut.rcl_data[65*c+:9], u_dut.rcl_data[65*c+45+:7], u_dut.rcl_data[65*c+9+:14]);
    for (int c = 0; c < 4; c++)
      $display("  rr context %0d state %0d tag %0d LUN %0d", c, u_dut.u_rr.u_rcv.u_ctx.state_reg[c],
               u_dut.u_rr.u_rcv.u_ctx.tag_reg[c], u_dut.u_rr.u_rcv.u_ctx.lun_reg[c]);
    for (int e = 0; e < 16; e++)
      if (u_dut.u_rr.u_rcv.u_pend.pend_valid_reg[e])
        $display("  rr pending %0d tag %0d LUN %0d cw %0d", e, u_dut.u_rr.u_rcv.u_pend.pend_tag_reg[e],
                 u_dut.u_rr.u_rcv.u_pend.pend_lun_reg[e], u_dut.u_rr.u_rcv.u_pend.pend_cwidx_reg[e]);
    for (int s = 0; s < 16; s++)
      if (u_dut.u_buf.u_stager.state_reg[s] != 0)
        $display("  stager slot %0d state %0d tag %0d channel %0d", s, u_dut.u_buf.u_stager.state_reg[s],
                 u_dut.u_buf.u_stager.tag_reg[s], u_dut.u_buf.u_stager.chan_reg[s]);
  endfunction

  task automatic hang_watch();
    void'($value$plusargs("hang_dump_after=%d", hang_dump_after));
    for (int c = 0; c < 8; c++) hang_wait_start[c] = -1;
    forever begin
      @(posedge clk);
      for (int c = 0; c < 8; c++) begin
        if (u_dut.ualloc_valid[c] && u_dut.ualloc_ready[c]) begin
          int unit;
          unit = hang_unit(u_dut.ualloc_addr[14*c+:14]);
          hang_unit_held[unit] = 1;
          hang_unit_since[unit] = cycle;
          hang_unit_note[unit] = $sformatf(" | %0d seq grant", cycle);
        end
        if (u_dut.u_buf.stage_grant[c]) begin
          for (int k = 0; k < 4; k++) begin
            int unit;
            unit = 8 * c + int'(u_dut.u_buf.stage_unit[(4 * c + k) * 3+:3]);
            hang_unit_held[unit] = 1;
            hang_unit_since[unit] = cycle;
            hang_unit_note[unit] = $sformatf(" | %0d stager grant cw %0d", cycle, k);
          end
        end
        if (u_dut.cwl_valid[c] && u_dut.cwl_ready[c])
          hang_note(u_dut.cwl_data[65*c+9+:14], $sformatf("landed tag %0d cw %0d lun %0d purpose %0d",
                                                          u_dut.cwl_data[65*c+:9], u_dut.cwl_data[65*c+23+:2],
                                                          u_dut.cwl_data[65*c+45+:7], u_dut.cwl_data[65*c+52+:2]));
        if (u_dut.rcl_valid[c] && u_dut.rcl_ready[c])
          hang_note(u_dut.rcl_data[65*c+9+:14], $sformatf("recovery landed tag %0d cw %0d lun %0d",
                                                          u_dut.rcl_data[65*c+:9], u_dut.rcl_data[65*c+23+:2],
                                                          u_dut.rcl_data[65*c+45+:7]));
        if (u_dut.lop_valid[c] && u_dut.lop_ready[c] && u_dut.lop_data[160*c+145] &&
            u_dut.lop_data[160*c+9+:4] == 4'd1)
          for (int k = 0; k < 4; k++)
            hang_note(u_dut.lop_data[160*c+49+14*k+:14],
                      $sformatf("seq took program tag %0d tgt %0d lun %0d row %05h", u_dut.lop_data[160*c+:9],
                                u_dut.lop_data[160*c+13+:3], u_dut.lop_data[160*c+16],
                                u_dut.lop_data[160*c+17+:20]));
        if (u_dut.ufree_valid[c]) hang_note(u_dut.ufree_addr[14*c+:14], "freed by seq");
        if (u_dut.ualloc_valid[c] && !u_dut.ualloc_ready[c] || u_dut.u_buf.stage_req[c] && !u_dut.u_buf.stage_grant[c]) begin
          if (hang_wait_start[c] < 0) hang_wait_start[c] = cycle;
          else if (!hang_dumped[c] && cycle - hang_wait_start[c] > hang_dump_after) begin
            hang_dump(c, $sformatf("seq %0d stager %0d waiting since %0d", u_dut.ualloc_valid[c],
                                   u_dut.u_buf.stage_req[c], hang_wait_start[c]));
            hang_dumped[c] = 1;
          end
        end else begin
          hang_wait_start[c] = -1;
        end
      end
      if (u_dut.dj0_valid && u_dut.dj0_ready) hang_note(u_dut.dj0_data[13:0], "BF0 job");
      if (u_dut.dj1_valid && u_dut.dj1_ready) hang_note(u_dut.dj1_data[13:0], "BF1 job");
      if (u_dut.dmo_valid && u_dut.dmo_ready)
        hang_note(u_dut.dmo_data[22:9], $sformatf("DMA job tag %0d%s", u_dut.dmo_data[8:0],
                                                  u_dut.dmo_data[38] ? " drop" : ""));
      if (u_dut.std_valid && u_dut.std_ready)
        for (int k = 0; k < 4; k++)
          hang_note(u_dut.std_data[10+14*k+:14], $sformatf("std tag %0d%s", u_dut.std_data[8:0],
                                                          u_dut.std_data[9] ? " err" : ""));
      if (u_dut.ej_valid && u_dut.ej_ready) hang_note(u_dut.ej_data[`MNF_EJ_CW0], "encode job");
      if (u_dut.u_buf.wbeat_free_valid) hang_note(u_dut.u_buf.wbeat_free_addr, "last W beat");
      for (int unit = 0; unit < 64; unit++)
        if (u_dut.u_buf.unit_freed[unit]) begin
          if (!hang_unit_held[unit]) $display("[%0d] unit %0d freed while not held:%s", cycle, unit,
                                              hang_unit_note[unit]);
          hang_unit_held[unit] = 0;
        end
    end
  endtask

  // Staged programs on a failed LUN
  //
  // A program timeout marks channel 3 target 2 LUN 0 failed. Two staged
  // programs to it complete LUN_FAILED without sending data, which takes all
  // eight units of the channel unless they are given back. Programs and reads
  // on the other LUNs of the channel then need units, and after a channel
  // reset the same traffic runs again, so a unit freed twice would be caught
  // by the buffer checker.
  localparam int HANG_CH = 3;

  task automatic hang_channel_traffic(int round);
    nfc_cmd cmd;
    for (int t = 3; t < 7; t++) begin
      cmd = make_program(HANG_CH, t, 1, 20'h01000 + 20'(round << 8) + 20'(t));
      fw.post(cmd);
    end
    fw.doorbell(1);
    for (int t = 3; t < 8; t++) begin
      cmd = make_read(HANG_CH, t, 0, 20'h02000 | 20'(t), 4'hf);
      fw.post(cmd);
    end
    fw.doorbell(0);
    fw.wait_idle(400_000);
  endtask

  task automatic hang_reset_channel(int ch);
    bit [31:0] value;
    int waited;
    fw.write_reg(R_CH0 + 16'(16 * ch), 32'h1);
    value = 32'h1;
    waited = 0;
    while (value[0] && waited < 200) begin
      fw.wait_cycles(1_000);
      fw.read_reg(R_CH0 + 16'(16 * ch), value);
      waited++;
    end
    sb.check(!value[0], $sformatf("the reset of channel %0d did not finish", ch));

    // Back to NV-DDR3
    fw.submit(fw.new_cmd(OP_MODE_SWITCH, ch, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.read_reg(R_CH0 + 16'(16 * ch), value);
    sb.check(value[1], $sformatf("channel %0d not in NV-DDR3 after the reset", ch));
    fw.submit(fw.new_cmd(OP_TRAIN, ch, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
  endtask

  function automatic void hang_expect_units_free(int ch, string when);
    sb.check(hang_free_mask(ch) == 8'hff, $sformatf("channel %0d units %08b free %s", ch, hang_free_mask(ch),
                                                  when));
  endfunction

  task automatic test_hang_failed_staged();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    nfc_cmd cmd;
    nfc_cmd failed[$];
    int saved_prog;
    fork
      hang_watch();
    join_none
    fw.ltim[7] = 40_000;
    bring_up();
    cfg = mnf_nand_pkg::nand_cfg();
    for (int t = 3; t < 8; t++) void'(model.preload(HANG_CH, t, 0, 20'h02000 | t));

    saved_prog = cfg.t_prog;
    cfg.t_prog = 10_000_000;
    cmd = make_program(HANG_CH, 2, 0, 20'h00e50);
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_TIMEOUT] = 1;
    fw.doorbell(1);
    fw.wait_idle(200_000);
    cfg.t_prog = saved_prog;

    for (int i = 0; i < 2; i++) begin
      cmd = make_program(HANG_CH, 2, 0, 20'h00e51 + 20'(i));
      fw.post(cmd);
      cmd.status_set = 0;
      cmd.status_set[DATA_ST_LUN_FAILED] = 1;
      failed.push_back(cmd);
    end
    fw.doorbell(1);
    fw.wait_idle(200_000);
    foreach (failed[i])
      sb.check(failed[i].got_status == DATA_ST_LUN_FAILED,
               $sformatf("%s: status %02h on a failed LUN", failed[i].describe(), failed[i].got_status));
    fw.wait_cycles(200);
    hang_expect_units_free(HANG_CH, "after two programs on a failed LUN");

    hang_channel_traffic(0);
    fw.wait_cycles(200);
    hang_expect_units_free(HANG_CH, "after traffic behind the failed programs");

    // Channel reset right behind two more failed programs, then traffic
    for (int i = 0; i < 2; i++) begin
      cmd = make_program(HANG_CH, 2, 0, 20'h00e60 + 20'(i));
      fw.post(cmd);
      cmd.status_set = 0;
      cmd.status_set[DATA_ST_LUN_FAILED] = 1;
      cmd.status_set[ST_ABORTED] = 1;
      cmd.status_set[ST_OK] = 1;
      failed.push_back(cmd);
    end
    fw.doorbell(1);
    fw.wait_cycles(3_000);
    hang_reset_channel(HANG_CH);
    fw.wait_idle(200_000);
    foreach (failed[i]) if (failed[i].got_status != ST_OK) model.forget_page(failed[i].lun(), failed[i].row);
    hang_channel_traffic(1);
    fw.wait_cycles(200);
    hang_expect_units_free(HANG_CH, "after the channel reset and more traffic");
  endtask

  // Recovery behind a channel's own units
  //
  // Five reads of never-written pages on channel 2 give 20 failing codewords,
  // enough to fill the four recovery contexts and the pending table. Reads of
  // good pages queued right behind them on the same LUNs, and on the other
  // LUNs of the channel, then land codewords into every unit of the channel
  // and wait for more. A recovery read needs its LUN, which waits for units
  // that only a decode can free.
  task automatic test_hang_recovery_units();
    int ch;
    nfc_cmd cmd;
    ch = 2;
    fork
      hang_watch();
    join_none
    bring_up();
    for (int t = 0; t < 8; t++)
      for (int l = 0; l < 2; l++) void'(model.preload(ch, t, l, 20'h02000 | 20'(t)));
    for (int t = 0; t < 5; t++) begin
      fw.post(make_read(ch, t, 0, ((20'h040 + 20'(t)) << 8) | 20'd200, 4'hf));
      fw.post(make_read(ch, t, 0, 20'h02000 | 20'(t), 4'hf));
    end
    for (int t = 0; t < 8; t++) fw.post(make_read(ch, t, 1, 20'h02000 | 20'(t), 4'hf));
    fw.doorbell(0);
    fw.wait_idle(600_000);
    fw.wait_cycles(200);
    hang_expect_units_free(ch, "after the reads");
  endtask

  function automatic bit hang_defaults(string name);
    case (name)
      "hang_failed_staged", "hang_recovery_units": begin
        max_cycles = 2_000_000;
        use_ddr = 1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic hang_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "hang_failed_staged": test_hang_failed_staged();
      "hang_recovery_units": test_hang_recovery_units();
      default: found = 1'b0;
    endcase
  endtask
