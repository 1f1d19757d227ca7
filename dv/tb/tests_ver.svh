// Lost soft reads, deadlines, use case 3 reductions, channel resets and parity reads, included into tb_top

  localparam bit [31:0] VER_RR_SOFT_ONLY = 32'h2;
  localparam int VER_SOFT_ROW = (41 << 8) | 9;

  // A dead codeword of another channel after a lost soft read. It needs the
  // soft staging region, which the lost read must have given back.
  task automatic ver_soft_after(int ch, int tgt, int lunsel);
    nfc_cmd cmd;
    int iter;
    int step;
    int soft_before;
    void'(model.preload(ch, tgt, lunsel, VER_SOFT_ROW));
    mnf_nand_pkg::set_page_rber_scale(ch, tgt, lunsel, 20'(VER_SOFT_ROW), 16.0);
    cmd = make_read(ch, tgt, lunsel, VER_SOFT_ROW, 4'b0100);
    step = rec_model::get().classify(cmd, model.scramble, model.bf_max_iter, 2, iter);
    sb.check(step != rec_model::STEP_FIRST, "the second dead codeword passes its first decode in the model");
    soft_before = rec_feature_count(rec_model::get().soft_offset[2]);
    fw.post(cmd);
    fw.doorbell(0);
    fw.wait_idle(300_000);
    sb.check(!sb.pending.exists(cmd.cid), "the read after the lost soft read did not complete");
    sb.check(rec_feature_count(rec_model::get().soft_offset[2]) == soft_before + 1,
             "the read after the lost soft read did not get its third soft read");
  endtask

  // The first soft read of recovery finds a die that stays busy past LTIM_TIMEOUT
  task automatic test_ver_rcv_soft_timeout();
    localparam int CH = 1;
    localparam int TGT = 4;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    susp_entry_t found;
    nfc_cmd cmd;
    bit [31:0] value;
    fw.ltim[7] = 40_000;
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(VER_RR_SOFT_ONLY, '{}, 8'h89);
    cfg = mnf_nand_pkg::nand_cfg();

    holes_dead_read(CH, TGT, 1, cmd);
    rec_model::get().lost_status[cmd.lun()] = ST_TIMEOUT;
    fw.post(cmd);
    fw.doorbell(0);

    // The host read has sampled its tR, so only the soft reads are slow
    susp_wait_for(mnf_nand_pkg::TR_READ, CH, TGT, 1, 0, 50_000, found);
    cfg.t_r = 100_000;
    fw.wait_idle(300_000);
    sb.check(rec_feature_count(rec_model::get().soft_offset[0]) == 1,
             "the first soft read offset was not set on the die exactly once");
    sb.check(rec_feature_count(rec_model::get().soft_offset[1]) == 0,
             "a second soft read went out after the first one timed out");
    fw.read_reg(R_CH0 + 16'(16 * CH + 4), value);
    sb.check(value[2*TGT+1], $sformatf("CH_STATUS of channel %0d reads %04h after the soft read timed out", CH,
                                       value[15:0]));

    cfg.t_r = 2000;
    fw.submit(fw.new_cmd(OP_RESET, CH, TGT, 0, 0, 4'h0));
    fw.wait_idle(300_000);
    fw.read_reg(R_CH0 + 16'(16 * CH + 4), value);
    sb.check(value[15:0] == 16'h0, $sformatf("CH_STATUS of channel %0d reads %04h after the reset", CH, value[15:0]));
    ver_soft_after(CH + 1, TGT, 0);
  endtask

  // A channel reset lands while the first soft read of recovery is on the die
  task automatic test_ver_rcv_soft_aborted();
    localparam int CH = 6;
    localparam int TGT = 0;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    susp_entry_t feature;
    susp_entry_t found;
    nfc_cmd cmd;
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(VER_RR_SOFT_ONLY, '{}, 8'h89);
    cfg = mnf_nand_pkg::nand_cfg();

    holes_dead_read(CH, TGT, 0, cmd);
    rec_model::get().lost_status[cmd.lun()] = ST_ABORTED;
    fw.post(cmd);
    fw.doorbell(0);
    susp_wait_for(mnf_nand_pkg::TR_READ, CH, TGT, 0, 0, 50_000, found);
    cfg.t_r = 100_000;

    // Offset of soft read 0 set, then its read confirmed
    susp_wait_for(mnf_nand_pkg::TR_LUN_SET_FEAT, CH, TGT, 0, found.cycle + 1, 50_000, feature);
    if (feature == null) return;
    sb.check(feature.feature_data == rec_model::get().soft_offset[0],
             $sformatf("the first offset after the host read is %08h, not soft read 0", feature.feature_data));
    susp_wait_for(mnf_nand_pkg::TR_READ, CH, TGT, 0, feature.cycle, 50_000, found);
    fw.write_reg(R_CH0 + 16'(16 * CH), 32'h1);
    holes_wait_channel_reset(CH);
    fw.wait_idle(200_000);
    cfg.t_r = 2000;
    sb.check(rec_feature_count(rec_model::get().soft_offset[1]) == 0,
             "a second soft read went out after the first one was aborted");

    holes_retrain(CH);
    ver_soft_after(CH - 1, TGT + 3, 1);
  endtask

  // An erase that times out marks the LUN failed while its codeword waits for
  // the first soft read, which then ends with FAIL
  task automatic test_ver_rcv_soft_fail();
    localparam int CH = 7;
    localparam int TGT = 2;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    susp_entry_t found;
    nfc_cmd cmd;
    nfc_cmd erase;
    bit [31:0] value;
    fw.ltim[7] = 40_000;
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(VER_RR_SOFT_ONLY, '{}, 8'h89);
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_bers = 10_000_000;

    holes_dead_read(CH, TGT, 0, cmd);
    rec_model::get().lost_status[cmd.lun()] = HOLES_ST_LUN_FAILED;
    fw.post(cmd);
    fw.doorbell(0);

    // The erase is fetched while the read is in seq, so it runs before the
    // soft read asks for the LUN
    susp_wait_for(mnf_nand_pkg::TR_READ, CH, TGT, 0, 0, 50_000, found);
    erase = fw.new_cmd(OP_ERASE, CH, TGT, 0, 'h07800, 4'h0);
    fw.post(erase);
    erase.status_set = 0;
    erase.status_set[ST_TIMEOUT] = 1;
    fw.doorbell(1);
    fw.wait_idle(300_000);
    sb.check(rec_feature_count(rec_model::get().soft_offset[0]) == 0,
             "a soft read reached the die of a LUN marked failed");
    sb.check(sb.traced_erases == 1, $sformatf("die saw %0d erases, expected the one that timed out",
                                              sb.traced_erases));

    cfg.t_bers = 12_000;
    fw.submit(fw.new_cmd(OP_RESET, CH, TGT, 0, 0, 4'h0));
    fw.wait_idle(300_000);
    fw.read_reg(R_CH0 + 16'(16 * CH + 4), value);
    sb.check(value[15:0] == 16'h0, $sformatf("CH_STATUS of channel %0d reads %04h after the reset", CH, value[15:0]));
    ver_soft_after(CH - 3, TGT, 1);
  endtask

  // Two erases start while every other LUN has a write started within
  // SUSP_MIN_TIME, so 130 writes have started inside one window. A read of
  // each victim LUN is posted as soon as its erase is confirmed, and both
  // erases must be suspended SUSP_MIN_TIME after their confirms.
  localparam int VER_MIN_TIME = 60_000;
  localparam longint VER_T_BERS = 160_000;

  task automatic test_ver_deadline_two();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int victim_ch[2];
    int victim_tgt[2];
    int victim_lun[2];
    int victim_row[2];
    nfc_cmd programs[2];
    nfc_cmd erases[2];
    nfc_cmd reads[2];
    susp_entry_t starts[2];
    longint posted;
    victim_ch = '{2, 5};
    victim_tgt = '{3, 6};
    victim_lun = '{0, 1};
    victim_row = '{'h20021, 'h20142};
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_bers = VER_T_BERS;
    fw.ltim[2] = 32'(VER_T_BERS);
    fw.ctrl_value = 32'h7;
    bring_up();
    susp_configure(VER_MIN_TIME, 2, 1, 4_000_000);
    for (int v = 0; v < 2; v++) void'(model.preload(victim_ch[v], victim_tgt[v], victim_lun[v], victim_row[v]));
    sb.check_trace();
    sb.keep_trace = 1;

    // Every other LUN erases, and each victim programs one page
    for (int lun = 0; lun < 128; lun++) begin
      int ch;
      int tgt;
      int lunsel;
      bit victim;
      ch = lun / 16;
      tgt = (lun / 2) % 8;
      lunsel = lun % 2;
      victim = 0;
      for (int v = 0; v < 2; v++) if (ch == victim_ch[v] && tgt == victim_tgt[v] && lunsel == victim_lun[v]) victim = 1;
      if (!victim) fw.post(fw.new_cmd(OP_ERASE, ch, tgt, lunsel, 20'h34000, 4'h0));
    end
    for (int v = 0; v < 2; v++) begin
      programs[v] = make_program(victim_ch[v], victim_tgt[v], victim_lun[v], 20'h35000);
      fw.post(programs[v]);
    end
    fw.doorbell(1);
    for (int v = 0; v < 2; v++) sched_wait_done(programs[v], 60_000);

    // Both victims erase, and each gets a read once its erase is on the die
    posted = longint'(cycle);
    for (int v = 0; v < 2; v++) begin
      erases[v] = fw.new_cmd(OP_ERASE, victim_ch[v], victim_tgt[v], victim_lun[v], 20'h35100, 4'h0);
      fw.post(erases[v]);
    end
    fw.doorbell(1);
    for (int v = 0; v < 2; v++) begin
      susp_wait_for(mnf_nand_pkg::TR_ERASE, victim_ch[v], victim_tgt[v], victim_lun[v], posted, 40_000, starts[v]);
      if (starts[v] == null) return;
      reads[v] = make_read(victim_ch[v], victim_tgt[v], victim_lun[v], victim_row[v], 4'h8);
      fw.post(reads[v]);
      fw.doorbell(0);
    end
    for (int v = 0; v < 2; v++) begin
      $display("ver_deadline_two: erase %0d confirmed at %0d with %0d confirms on all dies in the %0d cycles before",
               v, starts[v].cycle, sched_confirms(starts[v].cycle), VER_MIN_TIME);
      sb.check(sched_confirms(starts[v].cycle) >= 128,
               $sformatf("erase %0d started with fewer than 128 confirms in the window before it", v));
    end
    for (int v = 0; v < 2; v++) sched_wait_done(erases[v], 400_000);
    sb.check_trace();

    for (int v = 0; v < 2; v++) begin
      susp_windows windows;
      windows = susp_scan(victim_ch[v], victim_tgt[v], victim_lun[v], starts[v], 8'hd0);
      sb.check(windows.suspends.size() >= 1, $sformatf("erase %0d was never suspended", v));
      if (windows.suspends.size() >= 1) begin
        longint delay;
        delay = windows.suspends[0] - windows.confirm;
        sb.check(delay >= VER_MIN_TIME && delay <= VER_MIN_TIME + 2_000,
                 $sformatf("erase %0d suspended %0d cycles after its confirm, SUSP_MIN_TIME is %0d", v, delay,
                           VER_MIN_TIME));
      end
      sb.check(reads[v].done_cycle != 0 && reads[v].done_cycle < erases[v].done_cycle,
               $sformatf("the read of victim %0d did not complete before its erase", v));
    end
  endtask

  // Both LUNs of one target get four-plane program groups at once while
  // reads of both keep arriving, as in use case 3 at 1:64:256. Each LUN's
  // group must wait for the other LUN to be quiet, and neither may wait for
  // ever.
  localparam longint VER_PAIR_T_PROG = 30_000;
  localparam int VER_PAIR_AGING = 100_000;

  task automatic test_ver_pair_groups();
    localparam int CH = 3;
    localparam int TGT = 5;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int rows[2][$];
    nfc_cmd groups[$];
    longint bound;
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = 4_000;
    cfg.t_prog = VER_PAIR_T_PROG;
    fw.ltim[0] = 32'(cfg.t_r);
    fw.ltim[1] = 32'(VER_PAIR_T_PROG);
    fw.ctrl_value = 32'h7;
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    susp_configure(4000, 4, 4, VER_PAIR_AGING);
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < 4; i++) begin
        int row;
        row = ((12'h200 + i) << 8) + int'($urandom_range(0, 255));
        void'(model.preload(CH, TGT, l, row));
        rows[l].push_back(row);
      end
    end
    sb.check_trace();
    sb.keep_trace = 1;

    for (int round = 0; round < 3; round++) begin
      for (int l = 0; l < 2; l++) begin
        for (int plane = 0; plane < 4; plane++) begin
          groups.push_back(make_program(CH, TGT, l, ((12'h100 + plane) << 8) + round));
          fw.post(groups[$]);
        end
      end
      fw.doorbell(1);
      for (int n = 0; n < 40; n++) begin
        int l;
        fw.wait_cycles(1_000 + int'($urandom_range(0, 1_000)));
        l = n % 2;
        fw.post(make_read(CH, TGT, l, rows[l][$urandom_range(0, 3)], 4'(1 << $urandom_range(0, 3))));
        fw.doorbell(0);
      end
    end

    // A program may wait AGING_LIMIT, then for the reads fetched before it,
    // the other LUN's group and its own group's suspended time
    bound = VER_PAIR_AGING + 16 * VER_PAIR_T_PROG;
    foreach (groups[i]) sched_wait_done(groups[i], int'(bound));
    foreach (groups[i])
      if (groups[i].done_cycle != 0)
        sb.check(groups[i].done_cycle - groups[i].submit_cycle <= bound,
                 $sformatf("%s completed %0d cycles after its post, bound %0d", groups[i].describe(),
                           groups[i].done_cycle - groups[i].submit_cycle, bound));
    fw.wait_idle(400_000);
    sb.check_trace();
    $display("ver_pair_groups: suspends %0d and %0d on LUNs 0 and 1", susp_count(mnf_nand_pkg::TR_SUSPEND, CH, TGT, 0),
             susp_count(mnf_nand_pkg::TR_SUSPEND, CH, TGT, 1));
  endtask

  // Tags whose read or write sent its final event, and when, on one channel
  longint unsigned ver_final_cycle[int];
  longint unsigned ver_reset_cycle;

  task automatic ver_watch_finals(int ch);
    bit reset_seen;
    reset_seen = 0;
    forever begin
      @(posedge clk);
      if (u_dut.lev_valid[ch] && u_dut.lev_ready[ch]) begin
        logic [`MNF_LEV_W-1:0] lev;
        lev = u_dut.lev_data[`MNF_LEV_W*ch+:`MNF_LEV_W];
        if (lev[`MNF_LEV_EVT] inside {`MNF_EVT_DONE, `MNF_EVT_FAIL, `MNF_EVT_ABORTED, `MNF_EVT_TIMEOUT})
          ver_final_cycle[int'(lev[`MNF_LEV_TAG])] = cycle;
      end
      if (!reset_seen && u_dut.ch_reset_req[ch]) begin
        reset_seen = 1;
        ver_reset_cycle = cycle;
      end
    end
  endtask

  // A command that ended its NAND phase before the reset must not be aborted
  function automatic bit ver_past_nand(nfc_cmd cmd);
    if (!ver_final_cycle.exists(cmd.got_tag) || ver_reset_cycle == 0) return 0;
    return ver_final_cycle[cmd.got_tag] >= cmd.submit_cycle && ver_final_cycle[cmd.got_tag] < ver_reset_cycle;
  endfunction

  task automatic ver_reset_channel(int ch);
    $display("[%0d] soft reset of channel %0d", cycle, ch);
    foreach (sb.pending[cid])
      if (sb.pending[cid].ch == ch || (sb.pending[cid].opcode == OP_MOVE && sb.pending[cid].dch == ch))
        sb.pending[cid].status_set[ST_ABORTED] = 1;
    fw.write_reg(R_CH0 + 16'(16 * ch), 32'h1);
    holes_wait_channel_reset(ch);
  endtask

  // A channel reset inside the copy-back hold of a move. The source has been
  // read with 35h and decoded, and buf has taken the staging job that
  // encodes the slot, so seq has not yet taken the program. The move must
  // complete OK with the source data on the destination, because its data is
  // staged, and the die must see a legal program sequence after the FFh.
  task automatic test_ver_reset_copyback();
    localparam int CH = 3;
    localparam int TGT = 5;
    localparam int LUNSEL = 1;
    move_lun_t lun;
    nfc_cmd move;
    nfc_cmd moves[$];
    susp_entry_t found;
    longint unsigned program_taken;
    lun = move_lun(CH, TGT, LUNSEL);
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;
    fork
      ver_watch_finals(CH);
    join_none

    // Blocks 0x4a and 0x4e share plane 2
    void'(model.preload(CH, TGT, LUNSEL, 20'h04a20));
    move = make_move(lun, 20'h04a20, lun, 20'h04e21);
    fw.post(move);
    fw.doorbell(2);
    susp_wait_for(mnf_nand_pkg::TR_COPYBACK_READ, CH, TGT, LUNSEL, 0, 50_000, found);
    if (found == null) return;
    xor_wait_staging(CH, "the move's slot encode");
    ver_reset_channel(CH);
    program_taken = 0;
    fw.wait_idle(600_000);
    sb.check_trace();

    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (!susp_on_lun(entry, CH, TGT, LUNSEL) || entry.row != 20'h04e21) continue;
      if (entry.kind inside {mnf_nand_pkg::TR_PROGRAM, mnf_nand_pkg::TR_COPYBACK_PROGRAM} && program_taken == 0)
        program_taken = entry.cycle;
    end
    sb.check(ver_reset_cycle != 0 && (program_taken == 0 || program_taken > ver_reset_cycle),
             $sformatf("the reset (cycle %0d) did not land inside the hold, destination program at %0d",
                       ver_reset_cycle, program_taken));
    sb.check(move.got_status == ST_OK, $sformatf("%s: status %02h after a reset inside its copy-back hold",
                                                 move.describe(), move.got_status));
    sb.check(mnf_nand_pkg::error_count("copyback") == 0,
             "the die saw an 85h copy-back program after the FFh without a new 35h");

    // The LUN moves and reads normally after the reset
    holes_retrain(CH);
    if (move.got_status == ST_OK) begin
      fw.post(make_read(CH, TGT, LUNSEL, 20'h04e21, 4'hf));
      fw.doorbell(0);
      fw.wait_idle(400_000);
    end
    void'(model.preload(CH, TGT, LUNSEL, 20'h04a22));
    moves.push_back(make_move(lun, 20'h04a22, lun, 20'h04e23));
    move_batch(moves);
  endtask

  // A channel reset while staged programs, decodes and DMA-out of the
  // channel all hold work. Programs are posted only while none of the
  // channel holds staged units, so reads always find units to land in.
  // Short reads land often, and slow AXI R and W stretch the staging and the
  // DMA, because at the usual rates the three windows did not meet within
  // 300,000 cycles.
  localparam int VER_RESET_CH = 4;

  task automatic test_ver_reset_busy();
    nfc_cmd reads[$];
    nfc_cmd programs[$];
    nfc_cmd at_reset[$];
    nfc_cmd later[$];
    int held[STAGES];
    int waited;
    int posted;
    int aborted;
    bit staged_done[int];
    bit all_busy;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = 3_000;
    stage_channel = VER_RESET_CH;
    fork
      watch_stages();
      ver_watch_finals(VER_RESET_CH);
    join_none
    for (int t = 0; t < 8; t++)
      for (int r = 0; r < 4; r++) void'(model.preload(VER_RESET_CH, t, 0, 20'h03000 | (t << 4) | r));
    for (int t = 0; t < 8; t++) void'(model.preload(1, t, 0, 20'h03000 | t));

    // Traffic until the three stages hold work in one cycle
    axi_config::w_ready_pct = 15;
    axi_config::r_valid_pct = 10;
    all_busy = 0;
    posted = 0;
    for (waited = 0; waited < 300_000 && !all_busy; waited++) begin
      if (waited % 200 == 0 && on_channel_count(VER_RESET_CH) < 24) begin
        int tgt;
        tgt = $urandom % 8;
        reads.push_back(make_read(VER_RESET_CH, tgt, 0, 20'h03000 | (tgt << 4) | ($urandom % 4),
                                  4'($urandom % 15 + 1)));
        fw.post(reads[$]);
        if (waited % 2_000 == 0) begin
          reads.push_back(make_read(1, tgt, 0, 20'h03000 | tgt, 4'hf));
          fw.post(reads[$]);
        end
        fw.doorbell(0);
      end
      if (waited % 1_000 == 0 && stage_units.num() == 0) begin
        int tgt;
        tgt = posted % 8;
        programs.push_back(make_program(VER_RESET_CH, tgt, 1, 20'h05000 + (tgt << 8) + posted / 8));
        fw.post(programs[$]);
        fw.doorbell(1);
        posted++;
      end
      @(posedge clk);
      stage_count(held);
      all_busy = held[1] != 0 && held[2] != 0 && stage_units.num() != 0;
    end
    stage_count(held);
    $display("[%0d] ver_reset_busy: decoder %0d DMA %0d staged programs %0d die %0d after %0d cycles", cycle,
             held[1], held[2], stage_units.num(), held[0], waited);
    sb.check(all_busy, "staged programs, decodes and DMA-out never held work together");

    // Staged programs with their staging done keep their units and must go
    foreach (stage_units[tag]) if (!stage_staging.exists(tag)) staged_done[tag] = 1;
    foreach (sb.pending[cid]) if (sb.pending[cid].ch == VER_RESET_CH) at_reset.push_back(sb.pending[cid]);
    ver_reset_channel(VER_RESET_CH);
    axi_config::w_ready_pct = 100;
    axi_config::r_valid_pct = 100;
    fw.wait_idle(1_000_000);

    aborted = 0;
    foreach (at_reset[i]) begin
      nfc_cmd cmd;
      cmd = at_reset[i];
      if (sb.pending.exists(cmd.cid)) continue;
      if (cmd.got_status == ST_ABORTED) aborted++;
      sb.check(!(cmd.got_status == ST_ABORTED && ver_past_nand(cmd)),
               $sformatf("%s: ABORTED after its final event", cmd.describe()));
      if (cmd.opcode == OP_PROGRAM && staged_done.exists(cmd.got_tag))
        sb.check(cmd.got_status == ST_OK, $sformatf("%s: staged before the reset, status %02h", cmd.describe(),
                                                    cmd.got_status));
      if (cmd.opcode == OP_PROGRAM && cmd.got_status == ST_ABORTED) model.forget_page(cmd.lun(), cmd.row);
    end
    $display("ver_reset_busy: %0d commands on the channel at the reset, %0d aborted, %0d staged programs kept",
             at_reset.size(), aborted, staged_done.num());
    if (held[0] != 0) sb.check(aborted != 0, "the reset aborted nothing although seq held LUN operations");

    // Every later command of the channel succeeds
    holes_retrain(VER_RESET_CH);
    foreach (programs[i])
      if (programs[i].got_status == ST_OK)
        later.push_back(make_read(VER_RESET_CH, programs[i].tgt, 1, programs[i].row, 4'hf));
    for (int t = 0; t < 8; t++) begin
      later.push_back(make_read(VER_RESET_CH, t, 0, 20'h03000 | (t << 4), 4'hf));
      later.push_back(make_program(VER_RESET_CH, t, 1, 20'h05800 + (t << 8)));
    end
    foreach (later[i]) fw.post(later[i]);
    ring_all();
    fw.wait_idle(1_000_000);
    foreach (later[i])
      sb.check(later[i].got_status == ST_OK, $sformatf("%s: status %02h after the reset", later[i].describe(),
                                                       later[i].got_status));
  endtask

  // A parity page aborted by a channel reset while its program is in the
  // array. The context is free after the reset, REGEN_PARITY fills another
  // one, and the new parity page on another die rebuilds a dead member.
  task automatic test_ver_parity_reset_regen();
    rec_stripe stripe;
    nfc_cmd parity;
    nfc_cmd regen;
    nfc_cmd new_parity;
    susp_entry_t found;
    int planned[int];
    int parity_ch;
    longint posted;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    rec_configure(32'h4, '{}, 8'h89);
    sb.check_trace();
    sb.keep_trace = 1;

    stripe = rec_make_stripe(9, 4, 44, 1, 20'h05a40, 2);
    parity_ch = stripe.parity_die / 8;
    rec_program_members(stripe);
    parity = rec_parity_cmd(stripe);
    posted = longint'(cycle);
    fw.post(parity);
    parity.status_set = 0;
    parity.status_set[ST_ABORTED] = 1;
    fw.doorbell(1);
    susp_wait_for(mnf_nand_pkg::TR_PROGRAM, parity_ch, stripe.parity_die % 8, stripe.lunsel, posted, 100_000,
                  found);
    if (found == null) return;
    ver_reset_channel(parity_ch);
    fw.wait_idle(400_000);
    sb.check(parity.got_status == ST_ABORTED && !parity.got_inpar,
             $sformatf("%s: status %02h IN_PARITY %0d after a reset in tPROG", parity.describe(),
                       parity.got_status, parity.got_inpar));
    model.forget_page(parity.lun(), parity.row);
    model.release_ctx(stripe.ctx);
    expect_ctx_free("after the parity page aborted in the array");
    holes_retrain(parity_ch);

    // Regenerate into context 7 and program it one die further on
    regen = make_regen(stripe, stripe.parity_die, 7);
    fw.submit(regen);
    fw.wait_idle(1_000_000);
    sb.check(regen.got_status == ST_OK, $sformatf("%s: status %02h", regen.describe(), regen.got_status));
    stripe.parity_die = 45;
    stripe.ctx = 7;
    new_parity = rec_parity_cmd(stripe);
    fw.submit(new_parity);
    fw.wait_idle(400_000);
    sb.check(new_parity.got_status == ST_OK, $sformatf("%s: status %02h", new_parity.describe(),
                                                       new_parity.got_status));
    model.release_ctx(7);
    expect_ctx_free("after the regenerated parity page");
    fw.submit(make_parity_check(new_parity));
    fw.wait_idle(400_000);

    rec_kill_page(stripe.dies[2], stripe.lunsel, stripe.row);
    rec_post_planned(rec_stripe_read(stripe, stripe.dies[2], 4'hf), planned);
    fw.doorbell(0);
    fw.wait_idle(2_500_000);
    $display("ver_parity_reset_regen: planned%s, %s", rec_plan_text(planned), rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 4,
             $sformatf("the rebuild fixed %0d codewords through the regenerated parity, the test needs 4",
                       rec.fixed[rec_model::STEP_REBUILD]));
  endtask

  // Parity page reads with NO_CRC. The parity page is shifted so that some
  // codewords fail at the default offset and pass at ladder level 1. With
  // NO_RCV they must end UNCORR without a recovery read. Without it the
  // ladder must decode them without the CRC check, as the first decode did.
  // The stripe has four members because the XOR of an odd number of sector
  // CRCs is the good CRC of the XOR, and only bad CRC slots show the check.
  localparam int VER_PARITY_DRIFT = 6;

  function automatic bit [3:0] ver_weak_parity(nfc_cmd parity);
    nfc_cmd probe;
    probe = new();
    probe.ch = parity.ch;
    probe.tgt = parity.tgt;
    probe.lunsel = parity.lunsel;
    probe.row = parity.row;
    probe.flags[FLAG_NO_CRC] = 1'b1;
    mnf_nand_pkg::set_page_drift(parity.ch, parity.tgt, parity.lunsel, 20'(parity.row), VER_PARITY_DRIFT);
    for (int step = 0; step < 40; step++) begin
      real scale;
      bit [3:0] failing;
      bit fits;
      scale = 1.0 + 0.25 * real'(step);
      mnf_nand_pkg::set_page_rber_scale(parity.ch, parity.tgt, parity.lunsel, 20'(parity.row), scale);
      failing = 4'h0;
      fits = 1'b1;
      for (int k = 0; k < 4; k++) begin
        int iter;
        int where;
        where = rec_model::get().classify(probe, model.scramble, model.bf_max_iter, k, iter);
        if (where == rec_model::STEP_FIRST) continue;
        failing[k] = 1'b1;
        if (where != 2) fits = 1'b0;
      end
      if (fits && failing != 4'h0) return failing;
    end
    return 4'h0;
  endfunction

  task automatic test_ver_parity_nocrc();
    rec_stripe stripe;
    nfc_cmd parity;
    nfc_cmd plain;
    nfc_cmd no_rcv;
    nfc_cmd with_rcv;
    bit [3:0] failing;
    int level_reads;
    int crc_bad;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    rec_configure(32'h1, '{-VER_PARITY_DRIFT, VER_PARITY_DRIFT}, 8'h89);
    sb.check_trace();
    sb.keep_trace = 1;

    stripe = rec_make_stripe(6, 4, 27, 0, 20'h05b10, 1);
    rec_program_members(stripe);
    parity = rec_parity_cmd(stripe);
    fw.submit(parity);
    fw.wait_idle(400_000);
    sb.check(parity.got_status == ST_OK, $sformatf("%s: status %02h", parity.describe(), parity.got_status));
    model.release_ctx(stripe.ctx);
    plain = make_parity_check(parity);
    fw.submit(plain);
    fw.wait_idle(400_000);
    sb.check(plain.got_status == ST_OK, $sformatf("%s: status %02h before the shift", plain.describe(),
                                                  plain.got_status));
    crc_bad = 0;
    for (int k = 0; k < 4; k++) if (plain.data_known[k] && mnf_dv_crc_errors(plain.expect_cw[k].bytes) != 0) crc_bad++;
    sb.check(crc_bad == 4, $sformatf("%0d of 4 parity codewords carry bad sector CRCs", crc_bad));

    failing = ver_weak_parity(parity);
    sb.check(failing != 4'h0, "no error scale makes the parity page fail first and pass at level 1");
    $display("ver_parity_nocrc: parity codewords %b fail their first decode", failing);

    sb.check_trace();
    level_reads = rec_feature_count(rec.level[1]);
    no_rcv = make_parity_check(parity);
    fw.submit(no_rcv);
    fw.wait_idle(400_000);
    sb.check_trace();
    sb.check(no_rcv.got_status == ST_UNCORR && no_rcv.got_unc == failing,
             $sformatf("%s: NO_CRC and NO_RCV, status %02h mask %b, expected UNCORR %b", no_rcv.describe(),
                       no_rcv.got_status, no_rcv.got_unc, failing));
    sb.check(rec_feature_count(rec.level[1]) == level_reads && rec.entered == 0,
             "a NO_RCV parity read went to recovery");

    with_rcv = make_read(parity.ch, parity.tgt, parity.lunsel, parity.row, 4'hf);
    with_rcv.flags[FLAG_NO_CRC] = 1'b1;
    fw.submit(with_rcv);
    fw.wait_idle(400_000);
    sb.check_trace();
    sb.check(with_rcv.got_status == ST_OK && with_rcv.got_unc == 4'h0,
             $sformatf("%s: NO_CRC only, status %02h mask %b, the ladder should fix %b", with_rcv.describe(),
                       with_rcv.got_status, with_rcv.got_unc, failing));
    sb.check(rec_feature_count(rec.level[1]) == level_reads + $countones(failing),
             $sformatf("%0d reads at level 1 for %0d failing parity codewords",
                       rec_feature_count(rec.level[1]) - level_reads, $countones(failing)));
    rec_check_restored();
  endtask

  function automatic bit ver_defaults(string name);
    case (name)
      "ver_rcv_soft_timeout", "ver_rcv_soft_fail": max_cycles = 1_000_000;
      "ver_rcv_soft_aborted": max_cycles = 1_400_000;
      "ver_deadline_two": max_cycles = 1_500_000;
      "ver_pair_groups": max_cycles = 3_000_000;
      "ver_reset_copyback", "ver_parity_nocrc": max_cycles = 1_500_000;
      "ver_reset_busy": max_cycles = 2_500_000;
      "ver_parity_reset_regen": max_cycles = 5_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic ver_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "ver_rcv_soft_timeout": test_ver_rcv_soft_timeout();
      "ver_rcv_soft_aborted": test_ver_rcv_soft_aborted();
      "ver_rcv_soft_fail": test_ver_rcv_soft_fail();
      "ver_deadline_two": test_ver_deadline_two();
      "ver_pair_groups": test_ver_pair_groups();
      "ver_reset_copyback": test_ver_reset_copyback();
      "ver_reset_busy": test_ver_reset_busy();
      "ver_parity_reset_regen": test_ver_parity_reset_regen();
      "ver_parity_nocrc": test_ver_parity_nocrc();
      default: found = 1'b0;
    endcase
  endtask
