// Sequencer tests: mode switch under reset and copy-back, included into tb_top

  // Number of Set Features of a channel in the kept die trace from index first on
  function automatic int seq_set_features(int ch, int first);
    int count;
    count = 0;
    for (int i = first; i < sb.kept_trace.size(); i++)
      if (sb.kept_trace[i].kind == mnf_nand_pkg::TR_SET_FEAT && sb.kept_trace[i].channel == ch) count++;
    return count;
  endfunction

  task automatic seq_wait_reset_done(int ch);
    bit [31:0] value;
    int waited;
    value = 32'h1;
    waited = 0;
    while (value[0] && waited < 400_000) begin
      fw.wait_cycles(100);
      waited += 100;
      fw.read_reg(R_CH0 + 16'(16 * ch), value);
    end
    sb.check(!value[0], $sformatf("channel %0d still in reset after 400,000 cycles", ch));
  endtask

  // A channel reset between the first and the last Set Features of a mode
  // switch. The targets must all end in SDR, and the channel must come back
  // to NV-DDR3 and carry traffic without a die timing error.
  task automatic test_chan_reset_mode_switch();
    localparam int CH = 5;
    nfc_cmd mode_cmd;
    nfc_cmd programs[$];
    bit [31:0] value;
    int first;
    int sent;
    int waited;
    bit written;
    bring_up();

    // Back to SDR with a plain reset first, so that the switch starts in SDR
    fw.write_reg(R_CH0 + 16'(16 * CH), 32'h1);
    seq_wait_reset_done(CH);
    fw.read_reg(R_CH0 + 16'(16 * CH), value);
    sb.check(!value[1], "channel in NV-DDR3 after its first reset");

    sb.keep_trace = 1;
    first = sb.kept_trace.size();
    mode_cmd = fw.new_cmd(OP_MODE_SWITCH, CH, 0, 0, 0, 4'h0);
    fw.submit(mode_cmd);
    waited = 0;
    // The trace reaches the scoreboard in batches, so it is pulled every cycle here
    while (seq_set_features(CH, first) == 0 && waited < 200_000) begin
      @(posedge clk);
      sb.check_trace();
      waited++;
    end
    written = 0;
    fork
      begin
        fw.write_reg(R_CH0 + 16'(16 * CH), 32'h1);
        written = 1;
      end
    join_none
    while (u_dut.ch_reset_req[CH] !== 1'b1) @(posedge clk);
    sb.check_trace();
    sent = seq_set_features(CH, first);
    $display("[%0d] channel %0d reset after %0d of 8 Set Features", cycle, CH, sent);
    sb.check(sent >= 1 && sent < 8, $sformatf("reset after %0d Set Features, so the case was missed", sent));
    while (!written) @(posedge clk);
    seq_wait_reset_done(CH);
    fw.wait_idle(400_000);

    fw.read_reg(R_CH0 + 16'(16 * CH), value);
    sb.check(!value[1], "channel in NV-DDR3 after the reset");
    for (int t = 0; t < 8; t++)
      sb.check(!mnf_nand_die_pkg::target_ddr(CH, t), $sformatf("target %0d left in NV-DDR3 by the reset", t));
    sb.check(mode_cmd.got_status == ST_OK,
             $sformatf("mode switch that had started ended with status %02h", mode_cmd.got_status));

    // NV-DDR3 again, then traffic on every target of the channel
    fw.submit(fw.new_cmd(OP_MODE_SWITCH, CH, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.read_reg(R_CH0 + 16'(16 * CH), value);
    sb.check(value[1], "channel not in NV-DDR3 after the second mode switch");
    fw.submit(fw.new_cmd(OP_TRAIN, CH, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.read_reg(R_CH0 + 16'(16 * CH + 12), value);
    sb.check(value[7:0] == 8'hff, $sformatf("trained bits %02h", value[7:0]));
    for (int t = 0; t < 8; t++) begin
      programs.push_back(make_program(CH, t, t % 2, 20'h06100 + t));
      fw.post(programs[$]);
      void'(model.preload(CH, t, 1 - t % 2, 20'h06200 + t));
      fw.post(make_read(CH, t, 1 - t % 2, 20'h06200 + t, 4'hf));
    end
    ring_all();
    fw.wait_idle(1_000_000);
    foreach (programs[i]) fw.post(make_read(CH, programs[i].tgt, programs[i].lunsel, programs[i].row, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(1_000_000);
  endtask

  function automatic bit cache_defaults(string name);
    case (name)
      "chan_reset_mode_switch": begin
        max_cycles = 1_500_000;
        use_ddr = 1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic cache_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "chan_reset_mode_switch": test_chan_reset_mode_switch();
      default: found = 1'b0;
    endcase
  endtask
