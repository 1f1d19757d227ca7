// Lost soft reads, suspend of writes started with every deadline armed, use case 3 reductions, included into tb_top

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

  function automatic bit ver_defaults(string name);
    case (name)
      "ver_rcv_soft_timeout", "ver_rcv_soft_fail": max_cycles = 1_000_000;
      "ver_rcv_soft_aborted": max_cycles = 1_400_000;
      "ver_deadline_two": max_cycles = 1_500_000;
      "ver_pair_groups": max_cycles = 3_000_000;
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
      default: found = 1'b0;
    endcase
  endtask
