// Channel tests: resets, feature reads beside the other LUN, training results

  localparam byte unsigned OP_LUN_SET_FEAT = 8'h13;
  localparam byte unsigned OP_LUN_GET_FEAT = 8'h14;
  // MODE_FEAT_DATA reset value, the P1 to P4 that MODE_SWITCH sends
  localparam bit [31:0] NV_DDR3_FEATURE = 32'h0000_0020;

  // Completion data of a command, found by CID in the completion ring
  function automatic bit [63:0] completion_data(nfc_cmd cmd, output bit found);
    found = 0;
    for (int slot = 0; slot < (1 << fw.cq_log2); slot++) begin
      if ((fw.cq_dword(slot, 0) & 32'hffff) != 32'(cmd.cid & 16'hffff)) continue;
      found = 1;
      return {fw.cq_dword(slot, 2), fw.cq_dword(slot, 1)};
    end
    return 64'd0;
  endfunction

  // A maintenance command that the reference model does not predict
  task automatic post_feature(byte unsigned opcode, int ch, int tgt, int lunsel,
                              bit [7:0] faddr, bit [31:0] fdata, output nfc_cmd cmd);
    cmd = fw.new_cmd(opcode, ch, tgt, lunsel, 0, 4'h0);
    cmd.faddr = faddr;
    cmd.fdata = fdata;
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_OK] = 1;
  endtask

  task automatic expect_feature(nfc_cmd cmd, bit [31:0] expected);
    bit [63:0] data;
    bit found;
    data = completion_data(cmd, found);
    sb.check(found, $sformatf("%s: completion not found in the ring", cmd.describe()));
    sb.check(data == {32'd0, expected},
             $sformatf("%s: feature data %h, expected %h", cmd.describe(), data, expected));
  endtask

  // Work of one channel in each stage, for the channel reset test
  // Stages are read from the streams between the units: LUN operations in
  // the sequencer (die), decode jobs on units of the channel (decoder), DMA
  // jobs without their part (DMA), recovery reads without their end
  // (recovery), staging jobs without their done (staging) and XOR jobs
  // without their done (XOR).
  localparam int STAGES = 6;
  int stage_channel = -1;
  int tag_channel[512];
  bit stage_die[int];
  bit stage_decoder[2][int];
  int stage_dma[int];
  int stage_recovery[int];
  bit stage_staging[int];
  bit stage_xor[int];
  bit stage_units[int];
  int stage_held[STAGES];
  bit stage_snapshot_taken;
  bit unit_trace = $test$plusargs("unit_trace");
  bit xor_trace = $test$plusargs("xor_trace");
  string tag_history[512][$];
  longint unsigned xor_done_cycles[int][$];

  function automatic string stage_name(int stage);
    case (stage)
      0: return "die";
      1: return "decoder";
      2: return "DMA";
      3: return "recovery";
      4: return "staging";
      default: return "XOR accumulation";
    endcase
  endfunction

  function automatic void stage_count(output int held[STAGES]);
    held[0] = stage_die.num();
    held[1] = stage_decoder[0].num() + stage_decoder[1].num();
    held[2] = 0;
    foreach (stage_dma[tag]) held[2] += stage_dma[tag];
    held[3] = 0;
    foreach (stage_recovery[lun]) held[3] += stage_recovery[lun];
    held[4] = stage_staging.num();
    held[5] = stage_xor.num();
  endfunction

  function automatic int stages_held();
    int held[STAGES];
    int count;
    stage_count(held);
    count = 0;
    for (int i = 0; i < STAGES; i++) if (held[i] != 0) count++;
    return count;
  endfunction

  function automatic bit in_region(bit [13:0] address, int ch);
    return int'(address) >= 1152 * ch && int'(address) < 1152 * (ch + 1);
  endfunction

  // Stream events of the channel's tags, printed for commands left at the end
  function automatic void note_tag(int tag, string event_text);
    if (tag_channel[tag] != stage_channel) return;
    tag_history[tag].push_back($sformatf("[%0d] %s", cycle, event_text));
  endfunction

  function automatic void trace_tags();
    int ch;
    ch = stage_channel;
    if (u_dut.tok_valid && u_dut.tok_ready)
      note_tag(int'(u_dut.tok_data[8:0]), $sformatf("token op %02h tgt %0d lun %0d row %05h mask %h",
                                                   u_dut.tok_data[16:9], u_dut.tok_data[24:22],
                                                   u_dut.tok_data[25], u_dut.tok_data[45:26],
                                                   u_dut.tok_data[49:46]));
    if (u_dut.lop_valid[ch] && u_dut.lop_ready[ch])
      note_tag(int'(u_dut.lop_data[160*ch+:9]), "LUN operation to seq");
    if (u_dut.lev_valid[ch] && u_dut.lev_ready[ch])
      note_tag(int'(u_dut.lev_data[32*ch+:9]), $sformatf("LUN event %0d", u_dut.lev_data[32*ch+13+:4]));
    if (u_dut.cwl_valid[ch] && u_dut.cwl_ready[ch])
      note_tag(int'(u_dut.cwl_data[65*ch+:9]), $sformatf("landed codeword %0d at %h purpose %0d",
                                                         u_dut.cwl_data[65*ch+23+:2], u_dut.cwl_data[65*ch+9+:14],
                                                         u_dut.cwl_data[65*ch+52+:2]));
    if (u_dut.prt_seq_valid[ch] && u_dut.prt_seq_ready[ch])
      note_tag(int'(u_dut.prt_seq_data[96*ch+:9]), $sformatf("part from seq status %0d count %0d",
                                                             u_dut.prt_seq_data[96*ch+9+:8],
                                                             u_dut.prt_seq_data[96*ch+22+:3]));
    if (u_dut.prt_buf_valid && u_dut.prt_buf_ready)
      note_tag(int'(u_dut.prt_buf_data[8:0]), $sformatf("part from buf status %0d count %0d",
                                                        u_dut.prt_buf_data[16:9], u_dut.prt_buf_data[24:22]));
    if (u_dut.prt_rr_valid && u_dut.prt_rr_ready)
      note_tag(int'(u_dut.prt_rr_data[8:0]), $sformatf("part from rr status %0d count %0d",
                                                       u_dut.prt_rr_data[16:9], u_dut.prt_rr_data[24:22]));
    if (u_dut.dmo_valid && u_dut.dmo_ready)
      note_tag(int'(u_dut.dmo_data[8:0]), $sformatf("DMA job unit %h%s", u_dut.dmo_data[22:9],
                                                    u_dut.dmo_data[38] ? " dropped" : ""));
    if (u_dut.stg_valid && u_dut.stg_ready) note_tag(int'(u_dut.stg_data[8:0]), "staging job");
    if (u_dut.std_valid && u_dut.std_ready)
      note_tag(int'(u_dut.std_data[8:0]), $sformatf("staging done flags %b", u_dut.std_data[10:9]));
    if (u_dut.rcv_valid && u_dut.rcv_ready)
      note_tag(int'(u_dut.rcv_data[8:0]), $sformatf("recovery read level %0d", u_dut.rcv_data[41:38]));
    if (u_dut.rcv_end_valid && int'(u_dut.rcv_end_lun[6:4]) == ch)
      $display("[%0d] channel reset: recovery read of LUN %0d ended with event %0d", cycle, u_dut.rcv_end_lun,
               u_dut.rcv_end_evt);
  endfunction

  // Events of the tags whose token matches a command that is still pending
  function automatic void dump_pending(int ch);
    foreach (sb.pending[cid]) begin
      nfc_cmd cmd;
      string token;
      cmd = sb.pending[cid];
      if (cmd.ch != ch) continue;
      $display("channel reset: left %s", cmd.describe());
      token = $sformatf("token op %02h tgt %0d lun %0d row %05h mask %h", cmd.opcode, cmd.tgt, cmd.lunsel,
                        cmd.row, cmd.mask);
      for (int tag = 0; tag < 512; tag++) begin
        string first;
        if (tag_channel[tag] != ch || tag_history[tag].size() == 0) continue;
        first = tag_history[tag][0];
        if (first.substr(first.len() - token.len(), first.len() - 1) != token) continue;
        foreach (tag_history[tag][i]) $display("channel reset:   tag %0d %s", tag, tag_history[tag][i]);
      end
    end
  endfunction

  task automatic watch_stages();
    forever begin
      @(posedge clk);
      if (u_dut.tok_valid && u_dut.tok_ready) begin
        tag_channel[u_dut.tok_data[8:0]] = int'(u_dut.tok_data[21:19]);
        tag_history[u_dut.tok_data[8:0]].delete();
      end
      if (stage_channel < 0) continue;

      // Snapshot before this cycle's events, because sched drops what it
      // holds of the channel in the first cycle of the request
      if (!stage_snapshot_taken && u_dut.ch_reset_req[stage_channel]) begin
        stage_count(stage_held);
        stage_snapshot_taken = 1;
      end
      trace_tags();

      if (u_dut.lop_valid[stage_channel] && u_dut.lop_ready[stage_channel]) begin
        stage_die[int'(u_dut.lop_data[160*stage_channel+:9])] = 1;
        stage_units.delete(int'(u_dut.lop_data[160*stage_channel+:9]));
      end
      if (u_dut.lev_valid[stage_channel] && u_dut.lev_ready[stage_channel]) begin
        bit [3:0] event_code;
        event_code = u_dut.lev_data[32*stage_channel+13+:4];
        if (event_code inside {4'd3, 4'd4, 4'd7, 4'd8})
          stage_die.delete(int'(u_dut.lev_data[32*stage_channel+:9]));
      end

      if (u_dut.dj0_valid && u_dut.dj0_ready && in_region(u_dut.dj0_data[13:0], stage_channel))
        stage_decoder[0][int'(u_dut.dj0_data[18:15])] = 1;
      if (u_dut.dr0_valid && u_dut.dr0_ready) stage_decoder[0].delete(int'(u_dut.dr0_data[3:0]));
      if (u_dut.dj1_valid && u_dut.dj1_ready && in_region(u_dut.dj1_data[13:0], stage_channel))
        stage_decoder[1][int'(u_dut.dj1_data[18:15])] = 1;
      if (u_dut.dr1_valid && u_dut.dr1_ready) stage_decoder[1].delete(int'(u_dut.dr1_data[3:0]));

      if (u_dut.dmo_valid && u_dut.dmo_ready && !u_dut.dmo_data[38] &&
          tag_channel[u_dut.dmo_data[8:0]] == stage_channel)
        stage_dma[int'(u_dut.dmo_data[8:0])] = stage_dma.exists(int'(u_dut.dmo_data[8:0])) ?
            stage_dma[int'(u_dut.dmo_data[8:0])] + 1 : 1;
      if (u_dut.prt_buf_valid && u_dut.prt_buf_ready && stage_dma.exists(int'(u_dut.prt_buf_data[8:0]))) begin
        int tag;
        tag = int'(u_dut.prt_buf_data[8:0]);
        if (stage_dma[tag] > 1) stage_dma[tag]--;
        else stage_dma.delete(tag);
      end

      if (u_dut.rcv_valid && u_dut.rcv_ready && int'(u_dut.rcv_data[15:13]) == stage_channel)
        stage_recovery[int'(u_dut.rcv_data[15:9])] = stage_recovery.exists(int'(u_dut.rcv_data[15:9])) ?
            stage_recovery[int'(u_dut.rcv_data[15:9])] + 1 : 1;
      if (u_dut.rcv_end_valid && stage_recovery.exists(int'(u_dut.rcv_end_lun))) begin
        int lun;
        lun = int'(u_dut.rcv_end_lun);
        if (stage_recovery[lun] > 1) stage_recovery[lun]--;
        else stage_recovery.delete(lun);
      end

      if (u_dut.stg_valid && u_dut.stg_ready && int'(u_dut.stg_data[11:9]) == stage_channel) begin
        stage_staging[int'(u_dut.stg_data[8:0])] = 1;
        stage_units[int'(u_dut.stg_data[8:0])] = 1;
      end
      if (u_dut.std_valid && u_dut.std_ready) begin
        stage_staging.delete(int'(u_dut.std_data[8:0]));
        if (u_dut.std_data[9]) stage_units.delete(int'(u_dut.std_data[8:0]));
      end

      if (u_dut.xj_valid && u_dut.xj_ready && u_dut.xj_data[13:12] == 2'd0 &&
          tag_channel[u_dut.xj_data[8:0]] == stage_channel)
        stage_xor[int'(u_dut.xj_data[8:0])] = 1;
      if (u_dut.xjd_valid && u_dut.xjd_ready && stage_xor.exists(int'(u_dut.xjd_data[8:0]))) begin
        stage_xor.delete(int'(u_dut.xjd_data[8:0]));
        if (!u_dut.xjd_data[9]) xor_done_cycles[int'(u_dut.xjd_data[8:0])].push_back(cycle);
      end

      if (xor_trace) begin
        if (u_dut.xj_valid && u_dut.xj_ready)
          $display("[%0d] xj tag %0d ctx %0d mode %0d cw %h %h %h %h", cycle, u_dut.xj_data[8:0],
                   u_dut.xj_data[11:9], u_dut.xj_data[13:12], u_dut.xj_data[27:14], u_dut.xj_data[41:28],
                   u_dut.xj_data[55:42], u_dut.xj_data[69:56]);
        if (u_dut.xjd_valid && u_dut.xjd_ready)
          $display("[%0d] xjd tag %0d err %0d", cycle, u_dut.xjd_data[8:0], u_dut.xjd_data[9]);
        if (u_dut.xmb_valid) $display("[%0d] xmb ctx %0d", cycle, u_dut.xmb_ctx);
      end

      // Unit grants and frees of the channel from the reset on, to find a
      // free that the buffer checker rejects
      if (stage_snapshot_taken && unit_trace) begin
        if (u_dut.ualloc_valid[stage_channel] && u_dut.ualloc_ready[stage_channel])
          $display("[%0d] unit %h granted to seq", cycle, u_dut.ualloc_addr[14*stage_channel+:14]);
        if (u_dut.ufree_valid[stage_channel])
          $display("[%0d] unit %h freed by seq", cycle, u_dut.ufree_addr[14*stage_channel+:14]);
        if (u_dut.u_buf.drop_free_valid && in_region(u_dut.u_buf.drop_free_addr, stage_channel))
          $display("[%0d] unit %h freed by a dropped DMA job", cycle, u_dut.u_buf.drop_free_addr);
        if (u_dut.u_buf.wbeat_free_valid && in_region(u_dut.u_buf.wbeat_free_addr, stage_channel))
          $display("[%0d] unit %h freed by its last DMA beat", cycle, u_dut.u_buf.wbeat_free_addr);
        if (u_dut.u_buf.reset_free_valid && u_dut.u_buf.reset_free_chan == 3'(stage_channel))
          $display("[%0d] held units %02h of the channel freed", cycle, u_dut.u_buf.reset_free_mask);
        if (u_dut.dmo_valid && u_dut.dmo_ready && in_region(u_dut.dmo_data[22:9], stage_channel))
          $display("[%0d] DMA job tag %0d unit %h%s", cycle, u_dut.dmo_data[8:0], u_dut.dmo_data[22:9],
                   u_dut.dmo_data[38] ? " dropped" : "");
      end
    end
  endtask

  function automatic int on_channel_count(int ch);
    int count;
    count = 0;
    foreach (sb.pending[cid]) if (sb.pending[cid].ch == ch) count++;
    return count;
  endfunction

  // An aborted XOR member must report IN_PARITY exactly when its page was
  // accumulated, which the XOR unit signals with an error-free job done
  function automatic bit accumulated(nfc_cmd cmd);
    if (!xor_done_cycles.exists(cmd.got_tag)) return 0;
    foreach (xor_done_cycles[cmd.got_tag][i]) begin
      longint unsigned at;
      at = xor_done_cycles[cmd.got_tag][i];
      if (at >= cmd.submit_cycle && at <= cmd.done_cycle) return 1;
    end
    return 0;
  endfunction

  // A parity page that differs on the die is compared with each member of
  // its context, so that a member left out or added twice is named
  function automatic void explain_parity(nfc_cmd parity, nfc_cmd members[$]);
    byte unsigned page[];
    byte unsigned raw[CW_BYTES];
    byte unsigned plain[CW_BYTES];
    if (parity.got_status != ST_OK || parity.expect_cw[0] == null) return;
    if (!mnf_nand_pkg::peek_page(parity.ch, parity.tgt, parity.lunsel, 20'(parity.row), page)) return;
    for (int k = 0; k < 4; k++) begin
      int differ;
      byte unsigned delta[INFO_BYTES];
      for (int i = 0; i < CW_BYTES; i++) raw[i] = page[CW_BYTES*k+i];
      if (parity.scramble) mnf_dv_scramble(parity.row, k, raw, plain);
      else plain = raw;
      differ = 0;
      for (int i = 0; i < INFO_BYTES; i++) begin
        delta[i] = plain[i] ^ parity.expect_cw[k].bytes[i];
        if (delta[i] != 0) differ++;
      end
      if (differ == 0) continue;
      $display("channel reset: parity of context %0d codeword %0d differs in %0d bytes", parity.xctx, k, differ);
      foreach (members[m]) begin
        int left;
        if (members[m].xctx != parity.xctx) continue;
        left = 0;
        for (int i = 0; i < INFO_BYTES; i++) if (delta[i] != members[m].expect_cw[k].bytes[i]) left++;
        if (left == 0)
          $display("channel reset: the difference is exactly member cid %0d tag %0d", members[m].cid,
                   members[m].got_tag);
      end
    end
  endfunction

  // Reset (FFh) of a target in NV-DDR3 keeps the die and the channel in
  // NV-DDR3, and the target takes traffic at once
  task automatic test_chan_target_reset();
    int ch;
    int tgt;
    bit [31:0] value;
    nfc_cmd cmd;
    ch = $urandom % 8;
    tgt = $urandom % 8;
    bring_up();
    for (int l = 0; l < 2; l++) void'(model.preload(ch, tgt, l, 20'h02100 + l));
    fw.post(make_program(ch, tgt, 0, 20'h02200));
    fw.doorbell(1);
    fw.wait_idle(400_000);

    fw.submit(fw.new_cmd(OP_RESET, ch, tgt, 0, 0, 4'h0));
    fw.wait_idle(200_000);
    fw.read_reg(R_CH0 + 16'(16 * ch), value);
    sb.check(value[1], "channel left NV-DDR3 after a target reset");

    post_feature(OP_GET_FEAT, ch, tgt, 0, 8'h01, 32'd0, cmd);
    fw.doorbell(3);
    fw.wait_idle(200_000);
    expect_feature(cmd, NV_DDR3_FEATURE);

    for (int l = 0; l < 2; l++) fw.post(make_read(ch, tgt, l, 20'h02100 + l, 4'hf));
    fw.post(make_read(ch, tgt, 0, 20'h02200, 4'hf));
    fw.doorbell(0);
    fw.post(make_program(ch, tgt, 1, 20'h02300));
    fw.doorbell(1);
    fw.wait_idle(400_000);
    fw.post(make_read(ch, tgt, 1, 20'h02300, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(400_000);
  endtask

  // Feature reads of LUN 0 while LUN 1 of the same target sits between the
  // bursts of a read with a hole in its mask. Bytes that follow a 00h come
  // from whatever output the die selected last, so LUN 1's bursts must stay
  // off the die until the feature bytes are in.
  task automatic test_chan_feat_reselect();
    int ch;
    int tgt;
    int rounds;
    int between;
    bit [31:0] lun_value;
    bit [31:0] target_value;
    longint unsigned round_start[$];
    nfc_cmd cmd;
    nfc_cmd gets[$];
    ch = $urandom % 8;
    tgt = $urandom % 8;
    rounds = 24;
    lun_value = $urandom;
    target_value = $urandom;
    bring_up();

    post_feature(OP_SET_FEAT, ch, tgt, 0, 8'h82, target_value, cmd);
    post_feature(OP_LUN_SET_FEAT, ch, tgt, 0, 8'h81, lun_value, cmd);
    fw.doorbell(3);
    fw.wait_idle(200_000);
    for (int i = 0; i < rounds; i++) void'(model.preload(ch, tgt, 1, 20'h03400 + i));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int i = 0; i < rounds; i++) begin
      bit lun_level;
      lun_level = (i % 2 == 0);
      round_start.push_back(sb.cycle);
      fw.submit(make_read(ch, tgt, 1, 20'h03400 + i, 4'b1011));
      // Target-level EEh needs LUN 1 out of its array time
      fw.wait_cycles(lun_level ? 2_000 + 160 * i : 3_000 + 160 * i);
      if (lun_level) post_feature(OP_LUN_GET_FEAT, ch, tgt, 0, 8'h81, 32'd0, cmd);
      else post_feature(OP_GET_FEAT, ch, tgt, 0, 8'h82, 32'd0, cmd);
      fw.doorbell(3);
      gets.push_back(cmd);
      fw.wait_idle(200_000);
      expect_feature(cmd, lun_level ? lun_value : target_value);
    end
    round_start.push_back(sb.cycle);
    sb.check_trace();

    // Rounds in which the feature command went out after LUN 1 was ready and
    // before LUN 1's last burst, which is the case under test
    between = 0;
    for (int i = 0; i < rounds; i++) begin
      longint ready;
      longint feature;
      longint last_burst;
      ready = -1;
      feature = -1;
      last_burst = -1;
      foreach (sb.kept_trace[k]) begin
        mnf_nand_pkg::mnf_nand_trace entry;
        entry = sb.kept_trace[k];
        if (entry.channel != ch || entry.target != tgt) continue;
        if (entry.cycle < longint'(round_start[i]) || entry.cycle >= longint'(round_start[i+1])) continue;
        case (entry.kind)
          mnf_nand_pkg::TR_DONE: if (entry.lun == 1 && ready < 0) ready = entry.cycle;
          mnf_nand_pkg::TR_GET_FEAT, mnf_nand_pkg::TR_LUN_GET_FEAT: feature = entry.cycle;
          mnf_nand_pkg::TR_DATA_OUT: if (entry.lun == 1) last_burst = entry.start_cycle;
          default: ;
        endcase
      end
      if (ready >= 0 && feature > ready && last_burst > feature) between++;
    end
    $display("feature reads between the bursts of the other LUN's read: %0d of %0d", between, rounds);
    sb.check(between > 0, "no feature read fell between the other LUN's bursts, so nothing was tested");
  endtask

  // Trained taps are readable in CH_DLY_TAP, a write overrides them, and a
  // second TRAIN brings them back
  task automatic test_chan_train_taps();
    int ch;
    bit [31:0] value;
    bit [31:0] written;
    bit [31:0] expected[8];
    bring_up();
    for (int c = 0; c < 8; c++) begin
      for (int i = 0; i < 8; i++) begin
        int lo;
        int hi;
        mnf_nand_pkg::skew_window(c, i, lo, hi);
        expected[c][4*i+:4] = 4'(lo + (hi - lo) / 2);
      end
      fw.read_reg(R_CH0 + 16'(16 * c + 8), value);
      sb.check(value == expected[c],
               $sformatf("channel %0d CH_DLY_TAP reads %h after training, expected %h", c, value, expected[c]));
    end

    ch = $urandom % 8;
    written = $urandom;
    fw.write_reg(R_CH0 + 16'(16 * ch + 8), written);
    fw.read_reg(R_CH0 + 16'(16 * ch + 8), value);
    sb.check(value == written, $sformatf("CH_DLY_TAP reads %h after a write of %h", value, written));

    fw.submit(fw.new_cmd(OP_TRAIN, ch, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.read_reg(R_CH0 + 16'(16 * ch + 8), value);
    sb.check(value == expected[ch],
             $sformatf("channel %0d CH_DLY_TAP reads %h after the second TRAIN, expected %h", ch, value,
                       expected[ch]));
    void'(model.preload(ch, 3, 1, 20'h01500));
    fw.post(make_read(ch, 3, 1, 20'h01500, 4'hf));
    fw.doorbell(0);
    fw.post(make_program(ch, 5, 0, 20'h01600));
    fw.doorbell(1);
    fw.wait_idle(400_000);
    fw.post(make_read(ch, 5, 0, 20'h01600, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(400_000);
  endtask

  // Global reset in NV-DDR3. The dies are power cycled with the block, as on
  // a board where both share the supply, so both come back in SDR. A doorbell
  // goes in the first cycle after reset, then the channels return to NV-DDR3.
  task automatic test_chan_global_reset_ddr();
    bit [31:0] value;
    bit [31:0] unused;
    bit slverr;
    bring_up();

    for (int i = 0; i < 3; i++) void'(model.preload(7, i, 0, 20'h04000 + i));
    for (int i = 0; i < 16; i++) fw.post(make_program(i % 4, i / 4, 0, 20'h05000 + i));
    for (int i = 0; i < 8; i++) begin
      void'(model.preload(4 + i % 3, i, 1, 20'h06000 + i));
      fw.post(make_read(4 + i % 3, i, 1, 20'h06000 + i, 4'hf));
    end
    ring_all();
    while (sb.completed < 4) fw.wait_cycles(100);
    fw.wait_cycles(int'($urandom % 2000));

    fw.service_on = 0;
    @(negedge clk);
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    mnf_nand_die_pkg::power_cycle_dies();
    repeat (6) @(negedge clk);
    $display("[%0t] global reset with %0d commands in flight, dies power cycled", $time, sb.pending.num());
    sb.drop_pending(model);
    fw.forget_rings();
    for (int i = 0; i < 3; i++) fw.post(make_read(7, i, 0, 20'h04000 + i, 4'hf));

    rst_n = 1'b1;
    fw.apb_transfer(1, sq_reg(0, 'h10), 32'd3, unused, slverr, 4'hf, 1);
    sb.check(!slverr, "doorbell in the first cycle after reset answered PSLVERR");
    fw.read_reg(R_CH0, value);
    sb.check(value[1] == 1'b0, "channel 0 in NV-DDR3 after the global reset");
    sb.completed_at_reset = sb.completed;
    fw.setup();
    fw.service_on = 1;
    fw.wait_idle(3_000_000);

    switch_to_ddr();
    for (int i = 0; i < 8; i++) fw.post(make_program(i % 4, i / 4, 0, 20'h05100 + i));
    fw.doorbell(1);
    fw.wait_idle(3_000_000);
    for (int i = 0; i < 8; i++) fw.post(make_read(i % 4, i / 4, 0, 20'h05100 + i, 4'hf));
    for (int i = 0; i < 3; i++) fw.post(make_read(7, i, 0, 20'h04000 + i, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(3_000_000);
  endtask

  // No context asks for a phase of type 0, so the generator's fallback for an
  // unknown type is reached here by forcing one request of channel 3 for a
  // cycle on an idle channel. The generator must close it after its select,
  // and the channel must then carry traffic as before.
  task automatic test_chan_phase_unknown();
    bring_up();
    void'(model.preload(3, 2, 0, 20'h01700));
    void'(model.preload(3, 0, 0, 20'h01700));
    fw.wait_idle(100_000);
    @(negedge clk);
    force u_dut.g_chan[3].u_chan.u_seq.ph_req = 16'h0001;
    force u_dut.g_chan[3].u_chan.u_seq.ph_params = '0;
    @(negedge clk);
    release u_dut.g_chan[3].u_chan.u_seq.ph_req;
    release u_dut.g_chan[3].u_chan.u_seq.ph_params;
    fw.wait_cycles(200);
    sb.check(u_dut.g_chan[3].u_chan.u_seq.phase_idle,
             "phase generator still busy 200 cycles after a phase of unknown type");

    fw.post(make_read(3, 2, 0, 20'h01700, 4'hf));
    fw.post(make_read(3, 0, 0, 20'h01700, 4'h3));
    fw.doorbell(0);
    fw.post(make_program(3, 0, 1, 20'h01800));
    fw.doorbell(1);
    fw.wait_idle(400_000);
    fw.post(make_read(3, 0, 1, 20'h01800, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(400_000);
  endtask

  // Channel soft reset in mid-traffic, fired once the channel has work in
  // every stage (die, decoder, DMA, recovery, staging, XOR accumulation).
  // Commands of the channel that are in flight may complete normally or as
  // ABORTED, and a read that ends ABORTED may have written some of its
  // codewords, so its lines must be untouched or correct. An aborted XOR
  // member reports IN_PARITY exactly when its page was accumulated. Every
  // other channel keeps its exact prediction.
  task automatic test_channel_reset();
    int reset_ch;
    int aborted;
    int waited;
    int offsets[$];
    int planned[int];
    int refills;
    int last_member;
    bit xor_held;
    bit w_held;
    bit decode_held;
    bit [31:0] value;
    bit [31:0] unused;
    bit slverr;
    nfc_cmd on_channel[$];
    nfc_cmd during[$];
    nfc_cmd programs[$];
    nfc_cmd members[$];
    nfc_cmd reads[$];
    nfc_cmd parities[$];
    bit [31:0] free_mask;
    reset_ch = $urandom % 8;
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    offsets = '{3, -3, 6, -6};
    rec_configure(32'h7, offsets, 8'h89);
    stage_channel = reset_ch;
    fork
      watch_stages();
    join_none

    for (int c = 0; c < 8; c++)
      for (int t = 0; t < 8; t++) void'(model.preload(c, t, 0, 20'h03000 | t));
    for (int t = 0; t < 8; t++)
      for (int c = 0; c < 8; c++) begin
        nfc_cmd cmd;
        cmd = make_program(c, t, 1, 20'h04000 + (t << 8));
        fw.post(cmd);
        programs.push_back(cmd);
        cmd = make_read(c, t, 0, 20'h03000 | t, 4'($urandom % 15 + 1));
        fw.post(cmd);
        reads.push_back(cmd);
      end

    // Recovery and stripe members on the channel under reset. A recovery
    // read holds one codeword, so the pending table never fills and host
    // codewords keep reaching the decoders.
    for (int t = 0; t < 2; t++) begin
      rec_read_page(reset_ch, t, 0, 20'h03100 | t, REC_DRIFT, planned, 4'h1 << t);
      reads.push_back(rec_last);
    end
    for (int i = 0; i < 4; i++) begin
      nfc_cmd cmd;
      cmd = fw.new_cmd(OP_PROGRAM, reset_ch, i % 8, 1, 20'h06000 + ((i % 8) << 8) + i / 8, 4'hf);
      cmd.flags[FLAG_XOR] = 1'b1;
      cmd.xctx = i % 4;
      fw.attach_buffers(cmd);
      fw.fill_program_buffers(cmd);
      fw.post(cmd);
      programs.push_back(cmd);
      members.push_back(cmd);
    end
    ring_all();

    // Keep reads, members and now and then a recovery flowing on the
    // channel, and hold the stages one by one until every stage has work.
    // A member is caught in XOR accumulation first, while it is the only
    // staging job of the channel, and its done is held. It keeps four units
    // and no later member can take the other four. Then W stops once a read
    // codeword of the channel is in DMA, and the decoder results are held
    // once a codeword of the channel is in a decoder and a recovery is open.
    // A hold forces valid and ready of the stream low together, and only in
    // a cycle without valid, because rr and the stager take a result on
    // valid alone and a checker would see a valid withdrawn. The holds are
    // released once the reset request has been seen.
    waited = 0;
    fw.wait_cycles(4_000);
    last_member = 0;
    xor_held = 0;
    w_held = 0;
    decode_held = 0;
    while (stages_held() < STAGES && waited < 800_000) begin
      int held[STAGES];
      stage_count(held);
      if (waited % 20_000 == 0)
        $display("[%0d] channel reset: die %0d decoder %0d DMA %0d recovery %0d staging %0d XOR %0d", cycle,
                 held[0], held[1], held[2], held[3], held[4], held[5]);

      // Holds in stage order
      if (!xor_held && held[5] != 0 && held[4] == 1) begin
        @(negedge clk);
        if (!u_dut.xjd_valid) begin
          force u_dut.xjd_valid = 1'b0;
          force u_dut.xjd_ready = 1'b0;
          xor_held = 1;
          $display("[%0d] channel reset: XOR done held", cycle);
        end
      end
      if (xor_held && !w_held && held[2] != 0) begin
        axi_config::w_ready_pct = 0;
        w_held = 1;
        $display("[%0d] channel reset: W stopped", cycle);
      end
      if (w_held && !decode_held && held[1] != 0 && held[2] != 0 && held[3] != 0) begin
        @(negedge clk);
        if (!u_dut.dr0_valid && !u_dut.dr1_valid) begin
          force u_dut.dr0_valid = 1'b0;
          force u_dut.dr0_ready = 1'b0;
          force u_dut.dr1_valid = 1'b0;
          force u_dut.dr1_ready = 1'b0;
          decode_held = 1;
          $display("[%0d] channel reset: decoder results held", cycle);
        end
      end

      if (waited % 400 == 0 && on_channel_count(reset_ch) < 40) begin
        nfc_cmd cmd;
        int tgt;
        tgt = $urandom % 8;
        cmd = make_read(reset_ch, tgt, 0, 20'h03000 | tgt, 4'hf);
        fw.post(cmd);
        reads.push_back(cmd);
        if (refills % 16 == 0 && stage_recovery.num() == 0) begin
          rec_read_page(reset_ch, tgt, 0, 20'h03200 + 16 * tgt + refills / 16 % 16, REC_DRIFT, planned,
                        4'h1 << (refills / 16 % 4));
          reads.push_back(rec_last);
        end
        fw.doorbell(0);
        if (!xor_held && stage_units.num() == 0 && waited - last_member > 4_000) begin
          last_member = waited;
          cmd = fw.new_cmd(OP_PROGRAM, reset_ch, tgt, 1, 20'h10000 + (tgt << 11) + refills, 4'hf);
          cmd.flags[FLAG_XOR] = 1'b1;
          cmd.xctx = members.size() % 4;
          fw.attach_buffers(cmd);
          fw.fill_program_buffers(cmd);
          fw.post(cmd);
          programs.push_back(cmd);
          members.push_back(cmd);
          fw.doorbell(1);
        end
        refills++;
      end
      @(posedge clk);
      waited++;
    end
    $display("[%0d] %0d stages hold work after %0d refills and %0d members", cycle, stages_held(), refills,
             members.size());

    // Reset with completions held back, so that the only interrupt source is
    // CH_RESET and its first cycle can be found on irq
    fw.service_on = 0;
    fw.write_reg(R_IRQ_ENABLE, 32'h4);
    fw.write_reg(R_IRQ_STATUS, 32'h7);
    foreach (sb.pending[cid]) begin
      nfc_cmd cmd;
      cmd = sb.pending[cid];
      if (cmd.ch != reset_ch) continue;
      cmd.status_set[ST_ABORTED] = 1;
      for (int k = 0; k < 4; k++) cmd.lenient[k] = 1;
      on_channel.push_back(cmd);
    end
    $display("[%0d] soft reset of channel %0d with %0d of its commands in flight", cycle, reset_ch,
             on_channel.size());
    fw.write_reg(R_CH0 + 16'(16 * reset_ch), 32'h1);
    fw.read_reg(R_CH0 + 16'(16 * reset_ch), value);
    sb.check(value[0], "CH_CTRL.RESET reads 0 right after it was set");
    sb.check(stage_snapshot_taken, "the stage monitor did not see the reset request");
    @(negedge clk);
    release u_dut.xjd_valid;
    release u_dut.xjd_ready;
    release u_dut.dr0_valid;
    release u_dut.dr0_ready;
    release u_dut.dr1_valid;
    release u_dut.dr1_ready;
    axi_config::w_ready_pct = 100;
    for (int i = 0; i < STAGES; i++) begin
      $display("channel reset: %0d in %s", stage_held[i], stage_name(i));
      sb.check(stage_held[i] != 0, $sformatf("nothing of channel %0d in %s at the reset", reset_ch,
                                             stage_name(i)));
    end

    // Commands fetched during the reset: the reset channel's wait and then
    // complete normally, the others run at once
    for (int t = 0; t < 4; t++) begin
      nfc_cmd cmd;
      cmd = make_read(reset_ch, t, 0, 20'h03000 | t, 4'hf);
      fw.post(cmd);
      during.push_back(cmd);
      cmd = make_read((reset_ch + 1 + t) % 8, t + 4, 0, 20'h03000 | (t + 4), 4'hf);
      fw.post(cmd);
      during.push_back(cmd);
    end
    fw.doorbell(0);

    waited = 0;
    while (apb.irq !== 1'b1 && waited < 400_000) begin
      @(posedge clk);
      waited++;
    end
    sb.check(apb.irq === 1'b1, "no CH_RESET interrupt within 400,000 cycles");

    // First cycle after the reset bit clears
    fw.apb_transfer(0, R_CH0 + 16'(16 * reset_ch), 0, value, slverr);
    sb.check(!slverr && value[1:0] == 2'b00,
             $sformatf("CH_CTRL right after the reset reads %h (RESET and DDR must be clear)", value));
    fw.read_reg(R_IRQ_STATUS, value);
    sb.check(value[2], "IRQ_STATUS.CH_RESET clear after the reset");
    fw.apb_transfer(1, R_IRQ_STATUS, 32'h4, unused, slverr);
    fw.write_reg(R_IRQ_ENABLE, 32'h7);
    fw.service_on = 1;

    // Back to NV-DDR3 and trained at once. The channel leaves the reset in
    // SDR with its queued reads still waiting, and in SDR they take about
    // 18,000 cycles a codeword, which would outlast the budget.
    fw.submit(fw.new_cmd(OP_MODE_SWITCH, reset_ch, 0, 0, 0, 4'h0));
    fw.submit(fw.new_cmd(OP_TRAIN, reset_ch, 0, 0, 0, 4'h0));
    fw.wait_idle(1_000_000);
    dump_pending(reset_ch);
    fw.read_reg(R_CH0 + 16'(16 * reset_ch), value);
    sb.check(value[1], "reset channel not in NV-DDR3 after the mode switch");
    fw.read_reg(R_CH0 + 16'(16 * reset_ch + 12), value);
    sb.check(value[7:0] == 8'hff, $sformatf("reset channel trained bits %02h", value[7:0]));

    aborted = 0;
    foreach (on_channel[i]) begin
      nfc_cmd cmd;
      cmd = on_channel[i];
      if (cmd.got_status == ST_ABORTED) aborted++;
      if (cmd.opcode == OP_PROGRAM && cmd.got_status != ST_OK) model.forget_page(cmd.lun(), cmd.row);
      if (cmd.opcode == OP_PROGRAM && cmd.got_status == ST_ABORTED)
        sb.check(cmd.got_inpar == (cmd.flags[FLAG_XOR] && accumulated(cmd)),
                 $sformatf("%s: aborted with IN_PARITY %0d, its page was %saccumulated", cmd.describe(),
                           cmd.got_inpar, accumulated(cmd) ? "" : "not "));
    end
    $display("channel reset: %0d of %0d commands aborted", aborted, on_channel.size());
    sb.check(aborted > 0, "the reset aborted no command, so it came too late to test anything");

    // Traffic on the freed tags and units
    foreach (programs[i])
      if (programs[i].got_status == ST_OK)
        fw.post(make_read(programs[i].ch, programs[i].tgt, programs[i].lunsel, programs[i].row,
                          4'hf));
    for (int t = 0; t < 8; t++) begin
      fw.post(make_program(reset_ch, t, 1, 20'h05000 + (t << 8)));
      fw.post(make_read(reset_ch, t, 0, 20'h03000 | t, 4'hf));
    end
    ring_all();
    fw.wait_idle(2_000_000);
    for (int t = 0; t < 8; t++) fw.post(make_read(reset_ch, t, 1, 20'h05000 + (t << 8), 4'hf));
    fw.doorbell(0);
    fw.wait_idle(2_000_000);

    // Parity of the four contexts. A member that the reset aborted before
    // its accumulation is taken back out of the model's context, and a
    // member cancelled that way must not hold its PROG_PARITY back.
    foreach (members[i]) begin
      nfc_cmd cmd;
      string done_at;
      cmd = members[i];
      done_at = "";
      if (xor_done_cycles.exists(cmd.got_tag))
        foreach (xor_done_cycles[cmd.got_tag][j]) done_at = {done_at, $sformatf(" %0d", xor_done_cycles[cmd.got_tag][j])};
      $display("channel reset: member cid %0d tag %0d ctx %0d tgt %0d row %05h status %02h IN_PARITY %0d, submitted %0d, done %0d, XOR done at%s",
               cmd.cid, cmd.got_tag, cmd.xctx, cmd.tgt, cmd.row, cmd.got_status, cmd.got_inpar, cmd.submit_cycle,
               cmd.done_cycle, done_at);
      if (cmd.got_status != ST_OK && !cmd.got_inpar) model.accumulate(cmd.xctx, cmd.expect_cw);
    end
    for (int x = 0; x < 4; x++) begin
      nfc_cmd cmd;
      cmd = fw.new_cmd(OP_PROG_PARITY, (reset_ch + 1) % 8, 7, 0, 20'h07000 + x, 4'hf);
      cmd.ring = 1;
      cmd.xctx = x;
      fw.post(cmd);
      parities.push_back(cmd);
    end
    fw.doorbell(1);
    fw.wait_idle(1_000_000);
    foreach (parities[i]) explain_parity(parities[i], members);
    for (int x = 0; x < 4; x++) model.release_ctx(x);
    fw.read_reg(R_XOR_CTX_FREE, free_mask);
    sb.check(free_mask[7:0] == model.xor_free_mask(),
             $sformatf("XOR_CTX_FREE %02h after the parity pages, expected %02h", free_mask[7:0],
                       model.xor_free_mask()));
    foreach (parities[i]) begin
      nfc_cmd cmd;
      cmd = make_read(parities[i].ch, parities[i].tgt, parities[i].lunsel, parities[i].row, 4'hf);
      cmd.flags[FLAG_NO_CRC] = 1'b1;
      cmd.flags[FLAG_NO_RCV] = 1'b1;
      fw.post(cmd);
    end
    fw.doorbell(0);
    fw.wait_idle(1_000_000);

    // Late writes into the buffers of reads that had already completed
    foreach (reads[i]) begin
      nfc_cmd cmd;
      cmd = reads[i];
      for (int k = 0; k < 4; k++) begin
        if (!cmd.mask[k] || cmd.got_unc[k]) begin
          sb.check(sb.untouched_errors(cmd.sg[k], DATA_BYTES) == 0,
                   $sformatf("%s: codeword %0d buffer written after the completion", cmd.describe(), k));
        end else if (cmd.data_known[k]) begin
          sb.check(sb.data_errors(cmd.sg[k], DATA_BYTES, cmd.expect_cw[k], 0,
                                  cmd.got_status == ST_ABORTED) == 0,
                   $sformatf("%s: codeword %0d buffer changed after the completion", cmd.describe(), k));
        end
      end
    end
  endtask

  // The only member of a stripe is still waiting for units when its channel
  // is reset, so it is cancelled and its context never opens. The stripe's
  // PROG_PARITY must then write a page of zeros and not the old contents of
  // its units, which were filled by programs of the parity channel first.
  // The units of the reset channel are held by reads whose W beats stall.
  task automatic test_chan_reset_empty_parity();
    localparam int CH = 2;
    localparam int PARITY_CH = 6;
    localparam int CTX = 4;
    int waited;
    nfc_cmd cmd;
    nfc_cmd member;
    nfc_cmd parity;
    bit seen_stage;
    bit [31:0] value;
    bring_up();

    // Old data in the parity channel's units
    for (int t = 0; t < 4; t++) fw.post(make_program(PARITY_CH, t, 0, 20'h05400 + t));
    fw.doorbell(1);
    fw.wait_idle(400_000);

    // Every unit of the reset channel held
    for (int t = 0; t < 8; t++) void'(model.preload(CH, t, 0, 20'h03000 | t));
    axi_config::w_ready_pct = 0;
    for (int t = 0; t < 8; t++) begin
      if (t == 5) continue;
      cmd = make_read(CH, t, 0, 20'h03000 | t, 4'hf);
      fw.post(cmd);
      cmd.status_set[ST_ABORTED] = 1;
      for (int k = 0; k < 4; k++) cmd.lenient[k] = 1;
    end
    fw.doorbell(0);
    waited = 0;
    while (!(u_dut.u_buf.u_alloc.g_chan[CH].free_reg == 0 && u_dut.ualloc_valid[CH]) && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    sb.check(u_dut.u_buf.u_alloc.g_chan[CH].free_reg == 0, "the reads never held every unit of the channel");

    // The lone member, caught waiting for units
    member = make_member(CH, 5, 1, CTX);
    fw.post(member);
    member.status_set = 0;
    member.status_set[ST_ABORTED] = 1;
    fw.doorbell(1);
    waited = 0;
    seen_stage = 0;
    while (!seen_stage && waited < 50_000) begin
      @(posedge clk);
      waited++;
      seen_stage = u_dut.stg_valid && u_dut.stg_ready && int'(u_dut.stg_data[11:9]) == CH;
    end
    sb.check(seen_stage, "the member's staging job never reached the buffer");
    fw.wait_cycles(2_000);
    sb.check(u_dut.u_buf.u_alloc.stage_req[CH], "the member's staging is not waiting for units at the reset");

    fw.write_reg(R_CH0 + 16'(16 * CH), 32'h1);
    fw.wait_cycles(2_000);
    axi_config::w_ready_pct = 100;
    waited = 0;
    value = 32'h1;
    while (value[0] && waited < 100) begin
      fw.wait_cycles(1_000);
      fw.read_reg(R_CH0 + 16'(16 * CH), value);
      waited++;
    end
    sb.check(!value[0], "the channel reset did not finish");
    fw.submit(fw.new_cmd(OP_MODE_SWITCH, CH, 0, 0, 0, 4'h0));
    fw.submit(fw.new_cmd(OP_TRAIN, CH, 0, 0, 0, 4'h0));
    fw.wait_idle(1_000_000);
    fw.read_reg(R_CH0 + 16'(16 * CH), value);
    sb.check(value[1], "reset channel not in NV-DDR3 after the mode switch");
    sb.check(member.got_status == ST_ABORTED && !member.got_inpar,
             $sformatf("%s: status %02h IN_PARITY %0d, its staging was waiting for units", member.describe(),
                       member.got_status, member.got_inpar));

    // The model takes the member back out and holds a context of zeros
    model.accumulate(CTX, member.expect_cw);
    model.forget_page(member.lun(), member.row);

    parity = make_parity(PARITY_CH, 2, 0, CTX);
    fw.post(parity);
    fw.doorbell(1);
    fw.wait_idle(400_000);
    sb.check(parity.got_status == ST_OK, $sformatf("%s: status %02h", parity.describe(), parity.got_status));
    model.release_ctx(CTX);
    expect_ctx_free("after the parity page");
    fw.submit(make_parity_check(parity));
    fw.wait_idle(400_000);
  endtask

  // Skew windows of the PHY models, set by the test
  `define MNF_SET_WINDOW(C) C: begin \
    g_channel[C].u_nand.phy.window_lo[dq] = lo; \
    g_channel[C].u_nand.phy.window_hi[dq] = hi; \
  end

  int skew_lo[8][8];
  int skew_hi[8][8];

  task automatic set_skew_window(int ch, int dq, int lo, int hi);
    skew_lo[ch][dq] = lo;
    skew_hi[ch][dq] = hi;
    case (ch)
      `MNF_SET_WINDOW(0)
      `MNF_SET_WINDOW(1)
      `MNF_SET_WINDOW(2)
      `MNF_SET_WINDOW(3)
      `MNF_SET_WINDOW(4)
      `MNF_SET_WINDOW(5)
      `MNF_SET_WINDOW(6)
      default: begin
        g_channel[7].u_nand.phy.window_lo[dq] = lo;
        g_channel[7].u_nand.phy.window_hi[dq] = hi;
      end
    endcase
  endtask

  `undef MNF_SET_WINDOW

  // A window of 3 to 7 taps anywhere in 0 to 15
  task automatic random_skew(int ch);
    for (int dq = 0; dq < 8; dq++) begin
      int length;
      int lo;
      length = 3 + $urandom % 5;
      lo = $urandom % (17 - length);
      set_skew_window(ch, dq, lo, lo + length - 1);
    end
  endtask

  function automatic bit [3:0] window_center(int ch, int dq);
    return 4'(skew_lo[ch][dq] + (skew_hi[ch][dq] - skew_lo[ch][dq]) / 2);
  endfunction

  // CH_DLY_TAP after a TRAIN: the centre of each window, and the written
  // register value (still 0 here) for a bit without one
  task automatic expect_trained_taps(int ch, bit [7:0] found);
    bit [31:0] value;
    bit [31:0] expected;
    for (int dq = 0; dq < 8; dq++) expected[4*dq+:4] = found[dq] ? window_center(ch, dq) : 4'd0;
    fw.read_reg(R_CH0 + 16'(16 * ch + 8), value);
    sb.check(value == expected, $sformatf("channel %0d CH_DLY_TAP %h after training, the windows give %h", ch,
                                          value, expected));
  endtask

  task automatic expect_train_result(int ch, bit [7:0] found, bit [7:0] passed, bit [7:0] failed);
    bit [31:0] value;
    fw.read_reg(R_CH0 + 16'(16 * ch + 12), value);
    sb.check(value == {8'd0, failed, passed, found},
             $sformatf("channel %0d CH_TRAIN %h, expected failed targets %02h, passed %02h, bits %02h", ch, value,
                       failed, passed, found));
  endtask

  // Per-bit skew moved on every channel, one bit of one channel without any
  // window, TRAIN on a random target of each channel; then the failed bit
  // gets a window back and its channel is trained again on request
  task automatic test_chan_train_skew();
    int bad_ch;
    int bad_dq;
    int target[8];
    bit [7:0] passed[8];
    bit [7:0] failed[8];
    nfc_cmd trains[8];
    bring_up();
    bad_ch = $urandom % 8;
    bad_dq = $urandom % 8;
    for (int c = 0; c < 8; c++) begin
      random_skew(c);
      passed[c] = 8'h01;
      failed[c] = 8'h00;
    end
    set_skew_window(bad_ch, bad_dq, 16, -1);

    for (int c = 0; c < 8; c++) begin
      target[c] = $urandom % 8;
      trains[c] = fw.new_cmd(OP_TRAIN, c, target[c], $urandom % 2, 0, 4'h0);
      fw.post(trains[c]);
    end
    fw.doorbell(3);
    fw.wait_idle(600_000);
    for (int c = 0; c < 8; c++) begin
      bit [7:0] found;
      bit [63:0] data;
      bit present;
      found = (c == bad_ch) ? ~(8'h01 << bad_dq) : 8'hff;
      passed[c][target[c]] = (c != bad_ch);
      failed[c][target[c]] = (c == bad_ch);
      expect_trained_taps(c, found);
      expect_train_result(c, found, passed[c], failed[c]);
      data = completion_data(trains[c], present);
      sb.check(present && data[39:32] == found,
               $sformatf("channel %0d TRAIN completion names bits %02h, expected %02h", c, data[39:32], found));
      for (int dq = 0; dq < 8; dq++)
        if (found[dq])
          sb.check(data[4*dq+:4] == window_center(c, dq),
                   $sformatf("channel %0d TRAIN completion tap %0d of bit %0d, window %0d to %0d", c,
                             data[4*dq+:4], dq, skew_lo[c][dq], skew_hi[c][dq]));
    end

    set_skew_window(bad_ch, bad_dq, 5, 9);
    fw.submit(fw.new_cmd(OP_TRAIN, bad_ch, target[bad_ch], 0, 0, 4'h0));
    fw.wait_idle(400_000);
    passed[bad_ch][target[bad_ch]] = 1;
    failed[bad_ch][target[bad_ch]] = 0;
    expect_trained_taps(bad_ch, 8'hff);
    expect_train_result(bad_ch, 8'hff, passed[bad_ch], failed[bad_ch]);

    // Data and status through the new taps
    for (int c = 0; c < 8; c++) begin
      void'(model.preload(c, (c + 3) % 8, 1, 20'h01900 + c));
      fw.post(make_read(c, (c + 3) % 8, 1, 20'h01900 + c, 4'hf));
      fw.post(make_program(c, (c + 5) % 8, 0, 20'h01a00 + c));
    end
    ring_all();
    fw.wait_idle(600_000);
    for (int c = 0; c < 8; c++) fw.post(make_read(c, (c + 5) % 8, 0, 20'h01a00 + c, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(600_000);
  endtask

  // Parameter page as firmware checks it: three copies, each with the ONFI
  // signature and a CRC-16 (polynomial 8005h, seed 4F4Eh) over bytes 0 to 253
  function automatic bit [15:0] param_crc(byte unsigned page[], int first);
    bit [15:0] crc;
    crc = 16'h4f4e;
    for (int i = 0; i < 254; i++) begin
      crc ^= {page[first+i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h8005) : (crc << 1);
    end
    return crc;
  endfunction

  localparam byte unsigned OP_PARAM_PAGE = 8'h15;

  task automatic post_param_page(int ch, int tgt, output nfc_cmd cmd);
    cmd = fw.new_cmd(OP_PARAM_PAGE, ch, tgt, 0, 0, 4'h0);
    fw.attach_buffers(cmd);
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_OK] = 1;
  endtask

  task automatic check_param_page(nfc_cmd cmd, output bit good);
    byte unsigned page[];
    byte unsigned reference[];
    int differ;
    good = (cmd.got_status == ST_OK);
    sb.check(good, $sformatf("%s: parameter page status %02h", cmd.describe(), cmd.got_status));
    page = new[768];
    foreach (page[i]) page[i] = host_memory::read_byte(cmd.sg[0] + i);
    mnf_nand_pkg::param_page(reference);
    for (int copy = 0; copy < 3; copy++) begin
      bit [15:0] crc;
      crc = param_crc(page, 256 * copy);
      if (page[256*copy] != 8'h4f || page[256*copy+1] != 8'h4e || page[256*copy+2] != 8'h46 ||
          page[256*copy+3] != 8'h49 || {page[256*copy+255], page[256*copy+254]} != crc)
        good = 0;
      sb.check({page[256*copy+255], page[256*copy+254]} == crc,
               $sformatf("%s: copy %0d CRC %02h%02h, computed %04h", cmd.describe(), copy, page[256*copy+255],
                         page[256*copy+254], crc));
      differ = 0;
      for (int i = 0; i < 256; i++) if (page[256*copy+i] != reference[i]) differ++;
      if (differ != 0) good = 0;
      sb.check(differ == 0, $sformatf("%s: copy %0d differs from the die's page in %0d bytes", cmd.describe(), copy,
                                      differ));
    end
  endtask

  function automatic bit chan_defaults(string name);
    case (name)
      "chan_target_reset", "chan_train_taps", "chan_phase_unknown": max_cycles = 600_000;
      "chan_train_skew": max_cycles = 1_000_000;
      "chan_feat_reselect": max_cycles = 1_500_000;
      "chan_global_reset_ddr": max_cycles = 2_000_000;
      "channel_reset": max_cycles = 2_000_000;
      "chan_reset_empty_parity": max_cycles = 2_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic chan_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "chan_target_reset": test_chan_target_reset();
      "chan_feat_reselect": test_chan_feat_reselect();
      "chan_train_taps": test_chan_train_taps();
      "chan_global_reset_ddr": test_chan_global_reset_ddr();
      "chan_phase_unknown": test_chan_phase_unknown();
      "channel_reset": test_channel_reset();
      "chan_reset_empty_parity": test_chan_reset_empty_parity();
      "chan_train_skew": test_chan_train_skew();
      default: found = 1'b0;
    endcase
  endtask
