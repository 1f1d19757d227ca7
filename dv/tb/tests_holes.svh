// Lost recovery reads, miscorrection, raw DMA and the reduced use case 3 case, included into tb_top

  localparam byte unsigned HOLES_ST_LUN_FAILED = 8'h0b;
  localparam int HOLES_DEAD_ROW = (40 << 8) | 7;

  // A dead page with one selected codeword whose first decode must fail
  task automatic holes_dead_read(int ch, int tgt, int lunsel, output nfc_cmd cmd);
    int iter;
    int step;
    void'(model.preload(ch, tgt, lunsel, HOLES_DEAD_ROW));
    mnf_nand_pkg::set_page_rber_scale(ch, tgt, lunsel, 20'(HOLES_DEAD_ROW), 16.0);
    cmd = make_read(ch, tgt, lunsel, HOLES_DEAD_ROW, 4'b0001);
    step = rec_model::get().classify(cmd, model.scramble, model.bf_max_iter, 0, iter);
    sb.check(step != rec_model::STEP_FIRST, "the dead codeword passes its first decode in the model");
  endtask

  task automatic holes_wait_channel_reset(int ch);
    bit [31:0] value;
    int waited;
    value = 32'h1;
    for (waited = 0; waited < 400_000 && value[0]; waited += 200) begin
      fw.wait_cycles(200);
      fw.read_reg(R_CH0 + 16'(16 * ch), value);
    end
    sb.check(!value[0], $sformatf("CH_CTRL.RESET of channel %0d still set after %0d cycles", ch, waited));
  endtask

  task automatic holes_retrain(int ch);
    bit [31:0] value;
    fw.submit(fw.new_cmd(OP_MODE_SWITCH, ch, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.submit(fw.new_cmd(OP_TRAIN, ch, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.read_reg(R_CH0 + 16'(16 * ch), value);
    sb.check(value[1], $sformatf("channel %0d not back in NV-DDR3", ch));
  endtask

  // The ladder read of recovery finds a die that stays busy past LTIM_TIMEOUT
  task automatic test_holes_rec_timeout();
    localparam int CH = 2;
    localparam int TGT = 1;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    susp_entry_t found;
    nfc_cmd cmd;
    bit [31:0] value;
    fw.ltim[7] = 40_000;
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h1, '{-2, 2}, 8'h89);
    cfg = mnf_nand_pkg::nand_cfg();

    holes_dead_read(CH, TGT, 0, cmd);
    rec_model::get().lost_status[cmd.lun()] = ST_TIMEOUT;
    fw.post(cmd);
    fw.doorbell(0);

    // The host read has sampled its tR, so only recovery reads are slow
    susp_wait_for(mnf_nand_pkg::TR_READ, CH, TGT, 0, 0, 50_000, found);
    cfg.t_r = 100_000;
    fw.wait_idle(300_000);
    sb.check(rec_feature_count(rec_model::get().level[0]) == 1,
             "the first ladder level was not set on the die exactly once");
    fw.read_reg(R_CH0 + 16'(16 * CH + 4), value);
    sb.check(value[2*TGT], $sformatf("CH_STATUS of channel %0d reads %04h after the recovery read timed out", CH,
                                     value[15:0]));

    // A RESET of the target clears the failed LUN
    cfg.t_r = 2000;
    fw.submit(fw.new_cmd(OP_RESET, CH, TGT, 0, 0, 4'h0));
    fw.wait_idle(300_000);
    fw.read_reg(R_CH0 + 16'(16 * CH + 4), value);
    sb.check(value[15:0] == 16'h0, $sformatf("CH_STATUS of channel %0d reads %04h after the reset", CH, value[15:0]));
  endtask

  // A channel reset lands while the ladder read of recovery is on the die
  task automatic test_holes_rec_aborted();
    localparam int CH = 3;
    localparam int TGT = 2;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    susp_entry_t feature;
    susp_entry_t found;
    nfc_cmd cmd;
    nfc_cmd after;
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h1, '{-2, 2}, 8'h89);
    cfg = mnf_nand_pkg::nand_cfg();

    holes_dead_read(CH, TGT, 0, cmd);
    rec_model::get().lost_status[cmd.lun()] = ST_ABORTED;
    fw.post(cmd);
    fw.doorbell(0);
    susp_wait_for(mnf_nand_pkg::TR_READ, CH, TGT, 0, 0, 50_000, found);
    cfg.t_r = 100_000;

    // Offset of level 0 set, then the offset read confirmed
    susp_wait_for(mnf_nand_pkg::TR_LUN_SET_FEAT, CH, TGT, 0, found.cycle + 1, 50_000, feature);
    susp_wait_for(mnf_nand_pkg::TR_READ, CH, TGT, 0, feature.cycle, 50_000, found);
    fw.write_reg(R_CH0 + 16'(16 * CH), 32'h1);
    holes_wait_channel_reset(CH);
    fw.wait_idle(200_000);
    cfg.t_r = 2000;

    // The channel works again after a new mode switch and training
    holes_retrain(CH);
    after = make_read(CH, TGT + 1, 0, 'h01200, 4'hf);
    void'(model.preload(CH, TGT + 1, 0, 'h01200));
    fw.post(after);
    fw.doorbell(0);
    fw.wait_idle(200_000);
  endtask

  // An erase that times out marks the LUN failed while a codeword of that
  // LUN waits for its recovery read, which then ends with FAIL
  task automatic test_holes_rec_fail();
    localparam int CH = 5;
    localparam int TGT = 3;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    susp_entry_t found;
    nfc_cmd cmd;
    nfc_cmd erase;
    bit [31:0] value;
    fw.ltim[7] = 40_000;
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h1, '{-2, 2}, 8'h89);
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_bers = 10_000_000;

    holes_dead_read(CH, TGT, 1, cmd);
    rec_model::get().lost_status[cmd.lun()] = HOLES_ST_LUN_FAILED;
    fw.post(cmd);
    fw.doorbell(0);

    // The erase is fetched while the read is in seq, so it runs before the
    // recovery read asks for the LUN
    susp_wait_for(mnf_nand_pkg::TR_READ, CH, TGT, 1, 0, 50_000, found);
    erase = fw.new_cmd(OP_ERASE, CH, TGT, 1, 'h07700, 4'h0);
    fw.post(erase);
    erase.status_set = 0;
    erase.status_set[ST_TIMEOUT] = 1;
    fw.doorbell(1);
    fw.wait_idle(300_000);
    sb.check(rec_feature_count(rec_model::get().level[0]) == 0,
             "a ladder read reached the die of a LUN marked failed");
    sb.check(sb.traced_erases == 1, $sformatf("die saw %0d erases, expected the one that timed out",
                                              sb.traced_erases));

    cfg.t_bers = 12_000;
    fw.submit(fw.new_cmd(OP_RESET, CH, TGT, 0, 0, 4'h0));
    fw.wait_idle(300_000);
    fw.read_reg(R_CH0 + 16'(16 * CH + 4), value);
    sb.check(value[15:0] == 16'h0, $sformatf("CH_STATUS of channel %0d reads %04h after the reset", CH, value[15:0]));
  endtask

  // Error patterns that are themselves codewords: the received word has a
  // zero syndrome and the CRCs fail, so the decoder must report a miscorrection
  task automatic holes_preload_miscorrect(int ch, int tgt, int lunsel, int row, bit [3:0] wrong);
    page_state page;
    byte unsigned data[];
    page = new();
    page.kind = PAGE_DATA;
    page.scrambled = model.scramble;
    data = new[mnf_nand_pkg::PAGE_BYTES];
    for (int k = 0; k < 4; k++) begin
      cw_image error_pattern;
      byte unsigned raw[CW_BYTES];
      page.cw[k] = new();
      page.cw[k].randomize_info();
      if (wrong[k]) begin
        error_pattern = new();
        for (int i = 0; i < INFO_BYTES; i++) error_pattern.bytes[i] = 8'($urandom);
        for (int i = 0; i < INFO_BYTES; i++) page.cw[k].bytes[i] ^= error_pattern.bytes[i];
      end
      page.cw[k].nand_image(model.scramble, row, k, raw);
      for (int i = 0; i < CW_BYTES; i++) data[CW_BYTES*k+i] = raw[i];
      if (wrong[k])
        sb.check(mnf_dv_crc_errors(page.cw[k].bytes) != 0,
                 $sformatf("miscorrection pattern of codeword %0d left every CRC good", k));
    end
    mnf_nand_pkg::preload_page(ch, tgt, lunsel, 20'(row), data);
    model.set_page(ch * 16 + tgt * 2 + lunsel, row, page);
  endtask

  task automatic test_holes_miscorrect();
    int decoded;
    int failed;
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    decoded = model.decoded_codewords;
    failed = model.failed_codewords;
    for (int i = 0; i < 8; i++) begin
      nfc_cmd cmd;
      int row;
      row = 'h02100 + i;
      holes_preload_miscorrect(i, i % 8, 0, row, 4'b0101);
      cmd = make_read(i, i % 8, 0, row, 4'hf);
      cmd.flags[FLAG_NO_RCV] = (i % 2 == 0);
      fw.post(cmd);
    end
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check(model.failed_codewords - failed >= 16,
             $sformatf("only %0d of %0d codewords failed in the model", model.failed_codewords - failed,
                       model.decoded_codewords - decoded));
  endtask

  // Parameter pages in NV-DDR3 go to the host as raw DMA jobs
  task automatic test_holes_param_page();
    nfc_cmd cmds[8];
    bring_up();
    for (int c = 0; c < 8; c++) post_param_page(c, c, cmds[c]);
    fw.doorbell(3);
    fw.wait_idle(400_000);
    for (int c = 0; c < 8; c++) begin
      bit good;
      check_param_page(cmds[c], good);
    end
  endtask

  // Use case 3 on one target: a four-plane program group runs with suspend
  // and cache read on, and single-codeword reads of random pages and
  // codewords of both LUNs queue behind it
  task automatic test_holes_susp_cache_cw();
    localparam int CH = 1;
    localparam int TGT = 2;
    int rows[2][$];
    nfc_cmd group[4];
    susp_entry_t start;
    int cache_reads;
    int suspends;
    mnf_nand_pkg::set_rber(1.0e-3);
    susp_slow_dies();
    bring_up();
    susp_configure(4000, 4, 4, 400_000);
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
      for (int plane = 0; plane < 4; plane++) begin
        group[plane] = make_program(CH, TGT, 0, ((12'h100 + plane) << 8) + round);
        fw.post(group[plane]);
      end
      fw.doorbell(1);
      susp_wait_for(mnf_nand_pkg::TR_PROGRAM, CH, TGT, 0, cycle, 80_000, start);
      for (int i = 0; i < 12; i++) begin
        int l;
        l = (i % 3 == 2) ? 1 : 0;
        fw.post(make_read(CH, TGT, l, rows[l][$urandom_range(0, 3)], 4'(1 << $urandom_range(0, 3))));
      end
      fw.doorbell(0);
      fw.wait_idle(600_000);
    end
    sb.check_trace();
    cache_reads = susp_count(mnf_nand_pkg::TR_CACHE_READ, CH, TGT, 0);
    suspends = susp_count(mnf_nand_pkg::TR_SUSPEND, CH, TGT, 0);
    $display("HOLES cache read confirms %0d, suspends %0d on the programming LUN", cache_reads, suspends);
    sb.check(suspends >= 1, "no suspend for the reads behind the program groups");
  endtask

  // Late suspends, as in use case 3 at 1:64:512: a SUSPEND reaches the die
  // after its program has ended but before seq has polled the end. seq
  // waits longer for a program than the die takes, and the other LUN of the
  // target erases meanwhile, so R/B stays low and only seq's timer ends the
  // wait. Reads posted in that gap must give one SUSPEND, which finds
  // nothing to suspend, and no further SUSPEND for the ended program.
  task automatic test_holes_susp_late();
    localparam int LUNS = 4;
    localparam int DIE_PROG = 60_000;
    localparam int SEQ_PROG = 100_000;
    localparam int READ_AT = 72_000;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int chs[LUNS];
    int tgts[LUNS];
    int rows[LUNS][$];
    nfc_cmd programs[LUNS];
    susp_entry_t confirms[LUNS];
    longint first;
    longint last;
    mnf_nand_pkg::set_rber(1.0e-3);
    susp_slow_dies();
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_prog = DIE_PROG;
    cfg.t_bers = 400_000;
    fw.ltim[1] = 32'(SEQ_PROG);
    fw.ltim[2] = 32'(cfg.t_bers);
    bring_up();
    susp_configure(1000, 4, 1, 4_000_000);
    foreach (chs[i]) begin
      int picked[$];
      chs[i] = 2 * i + 1;
      tgts[i] = (3 * i + 1) % 8;
      void'(susp_preload(chs[i], tgts[i], 1, 12'h220 + i, 3, picked));
      rows[i] = picked;
    end
    sb.check_trace();
    sb.keep_trace = 1;

    foreach (chs[i]) begin
      fw.post(fw.new_cmd(OP_ERASE, chs[i], tgts[i], 0, 20'h31000, 4'h0));
      programs[i] = make_program(chs[i], tgts[i], 1, 20'h07d00 + i);
      fw.post(programs[i]);
    end
    fw.doorbell(1);
    first = -1;
    last = -1;
    foreach (chs[i]) begin
      susp_wait_for(mnf_nand_pkg::TR_PROGRAM, chs[i], tgts[i], 1, 0, 60_000, confirms[i]);
      if (confirms[i] == null) return;
      if (first < 0 || confirms[i].cycle < first) first = confirms[i].cycle;
      if (confirms[i].cycle > last) last = confirms[i].cycle;
    end
    sb.check(last - first < SEQ_PROG - READ_AT - 4_000,
             $sformatf("program confirms spread over %0d cycles, too wide for one read time", last - first));

    // The reads go between the die's end of every program and seq's poll
    while (longint'(cycle) < last + READ_AT) fw.wait_cycles(100);
    foreach (chs[i])
      foreach (rows[i][r]) fw.post(make_read(chs[i], tgts[i], 1, rows[i][r], 4'(1 << r)));
    fw.doorbell(0);
    fw.wait_idle(600_000);
    sb.check_trace();

    foreach (chs[i]) begin
      int suspends;
      int late;
      suspends = 0;
      late = 0;
      foreach (sb.kept_trace[k]) begin
        susp_entry_t entry;
        entry = sb.kept_trace[k];
        if (entry.kind != mnf_nand_pkg::TR_SUSPEND || !susp_on_lun(entry, chs[i], tgts[i], 1)) continue;
        suspends++;
        if (entry.text == "nothing to suspend") late++;
      end
      $display("HOLES ch%0d t%0d l1: program confirmed at %0d, %0d suspends, %0d with nothing to suspend", chs[i],
               tgts[i], confirms[i].cycle, suspends, late);
      sb.check(late >= 1, $sformatf("ch%0d: no SUSPEND reached the LUN after its program had ended", chs[i]));
      sb.check(suspends <= 1, $sformatf("ch%0d: %0d SUSPENDs for one program that had already ended", chs[i],
                                        suspends));
      sb.check(programs[i].got_status == ST_OK, $sformatf("ch%0d: program status %02h", chs[i],
                                                         programs[i].got_status));
    end
  endtask

  function automatic bit holes_defaults(string name);
    case (name)
      "holes_rec_timeout", "holes_rec_fail": max_cycles = 800_000;
      "holes_rec_aborted": max_cycles = 1_200_000;
      "holes_miscorrect", "holes_param_page": max_cycles = 600_000;
      "holes_susp_cache_cw": max_cycles = 2_000_000;
      "holes_susp_late": max_cycles = 1_500_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic holes_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "holes_rec_timeout": test_holes_rec_timeout();
      "holes_rec_aborted": test_holes_rec_aborted();
      "holes_rec_fail": test_holes_rec_fail();
      "holes_miscorrect": test_holes_miscorrect();
      "holes_param_page": test_holes_param_page();
      "holes_susp_cache_cw": test_holes_susp_cache_cw();
      "holes_susp_late": test_holes_susp_late();
      default: found = 1'b0;
    endcase
  endtask
