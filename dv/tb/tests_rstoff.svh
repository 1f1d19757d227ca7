// Channel reset in the middle of a recovery ladder read, included into tb_top

  localparam int RSTOFF_CH = 3;
  localparam int RSTOFF_TGT = 5;
  localparam int RSTOFF_LUNSEL = 1;
  localparam int RSTOFF_BLOCK_ROW = 32'h03c00;
  localparam int RSTOFF_KNOWN = 4;

  // Cycle of the soft reset, inside the first ladder read at seed 1300. A run
  // with the reset moved past the ladder (+rstoff_at=600000) showed the
  // level's Set Features at cycle 8,487 and its restore at 12,556 on the die.
  // +rstoff_at moves the reset again when the schedule before it changes.
  localparam longint RSTOFF_AT = 10_000;

  function automatic bit rstoff_on_lun(mnf_nand_pkg::mnf_nand_trace entry);
    return entry.channel == RSTOFF_CH && entry.target == RSTOFF_TGT && entry.lun == RSTOFF_LUNSEL;
  endfunction

  // First LUN Set Features of the offset address on our LUN from a cycle on,
  // with or without the given value
  function automatic longint rstoff_feature(bit [31:0] value, bit equal, longint from);
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.cycle < from || !rstoff_on_lun(entry) || entry.kind != mnf_nand_pkg::TR_LUN_SET_FEAT ||
          entry.feature_addr != rec_feat_addr)
        continue;
      if ((entry.feature_data == value) == equal) return entry.cycle;
    end
    return -1;
  endfunction

  function automatic longint rstoff_first(mnf_nand_pkg::trace_kind_e kinds[$], bit target_wide, longint from);
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      bit wanted;
      entry = sb.kept_trace[i];
      if (entry.cycle < from || entry.channel != RSTOFF_CH || entry.target != RSTOFF_TGT) continue;
      if (!target_wide && entry.lun != RSTOFF_LUNSEL) continue;
      wanted = 0;
      foreach (kinds[k]) if (entry.kind == kinds[k]) wanted = 1;
      if (wanted) return entry.cycle;
    end
    return -1;
  endfunction

  // A weak codeword on LUN 1 of target 5, channel 3, goes into the ladder,
  // whose first level moves the read level by +8. The channel is reset while
  // that level is set and its page read runs, so the recovery read ends
  // ABORTED with the LUN still at the offset. After the reset, the mode
  // switch and the training, clean pages of the same LUN are read. The model
  // reads them at the default offset, and a LUN left at +8 has about eight
  // times their errors, so ITER or the recovery steps would differ.
  task automatic test_rstoff_ladder_reset();
    rec_model rec;
    nfc_cmd weak_read;
    nfc_cmd known[$];
    longint reset_at;
    longint level_set;
    longint level_cleared;
    longint target_reset;
    longint restore;
    longint next_read;
    int weak_step;
    int weak_iter;
    bit waiting;

    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h7, '{8, -8, 6, -6, 4, -4, 2, -2}, 8'ha0);

    // Weak page, one codeword, best level -6
    void'(model.preload(RSTOFF_CH, RSTOFF_TGT, RSTOFF_LUNSEL, RSTOFF_BLOCK_ROW + 1));
    mnf_nand_pkg::set_page_rber_scale(RSTOFF_CH, RSTOFF_TGT, RSTOFF_LUNSEL, 20'(RSTOFF_BLOCK_ROW + 1), 1.5);
    mnf_nand_pkg::set_page_drift(RSTOFF_CH, RSTOFF_TGT, RSTOFF_LUNSEL, 20'(RSTOFF_BLOCK_ROW + 1), -6);
    weak_read = make_read(RSTOFF_CH, RSTOFF_TGT, RSTOFF_LUNSEL, RSTOFF_BLOCK_ROW + 1, 4'b0001);
    weak_step = rec.classify(weak_read, model.scramble, model.bf_max_iter, 0, weak_iter);
    $display("rstoff: weak codeword planned for step %0d", weak_step);
    sb.check(weak_step >= 1 && weak_step < rec_model::STEP_SOFT,
             $sformatf("the weak codeword is planned for step %0d, the test needs a ladder level", weak_step));
    fw.post(weak_read);
    weak_read.status_set[ST_ABORTED] = 1'b1;
    fw.doorbell(0);

    // Soft reset while the first level is set
    reset_at = RSTOFF_AT;
    void'($value$plusargs("rstoff_at=%d", reset_at));
    while (cycle < longint'(reset_at)) fw.wait_cycles(1);
    $display("[%0d] rstoff: soft reset of channel %0d", cycle, RSTOFF_CH);
    fw.write_reg(R_CH0 + 16'(16 * RSTOFF_CH), 32'h1);
    holes_wait_channel_reset(RSTOFF_CH);
    for (int waited = 0; waited < 200_000 && sb.pending.exists(weak_read.cid); waited += 100) fw.wait_cycles(100);
    sb.check(!sb.pending.exists(weak_read.cid) && weak_read.got_status == ST_ABORTED,
             $sformatf("%s: completed %02h, the reset should have aborted its recovery", weak_read.describe(),
                       weak_read.got_status));
    holes_retrain(RSTOFF_CH);

    // Known pages of the same LUN at the default offset
    for (int i = 0; i < RSTOFF_KNOWN; i++) begin
      int row;
      row = RSTOFF_BLOCK_ROW + 2 + i;
      void'(model.preload(RSTOFF_CH, RSTOFF_TGT, RSTOFF_LUNSEL, row));
      known.push_back(make_read(RSTOFF_CH, RSTOFF_TGT, RSTOFF_LUNSEL, row, 4'hf));
      for (int k = 0; k < 4; k++) begin
        int iter;
        int step;
        step = rec.classify(known[i], model.scramble, model.bf_max_iter, k, iter);
        $display("rstoff: row %05h codeword %0d planned for step %0d, ITER %0d", row, k, step, iter);
      end
      fw.post(known[i]);
    end
    fw.doorbell(0);
    waiting = 1;
    for (int waited = 0; waited < 400_000 && waiting; waited += 100) begin
      fw.wait_cycles(100);
      waiting = 0;
      foreach (known[i]) if (sb.pending.exists(known[i].cid)) waiting = 1;
    end
    foreach (known[i])
      sb.check(!sb.pending.exists(known[i].cid) && known[i].got_status == ST_OK && known[i].got_unc == 0,
               $sformatf("%s: read of known data after the reset: status %02h unc %h", known[i].describe(),
                         known[i].got_status, known[i].got_unc));

    // The case on the die, then the restore ahead of the next page read
    sb.check_trace();
    level_set = rstoff_feature(rec.level[0], 1, 0);
    level_cleared = rstoff_feature(rec.default_offset, 1, level_set);
    target_reset = rstoff_first('{mnf_nand_pkg::TR_RESET}, 1, level_set);
    restore = rstoff_feature(rec.default_offset, 1, target_reset);
    next_read = rstoff_first('{mnf_nand_pkg::TR_READ, mnf_nand_pkg::TR_READ_MP, mnf_nand_pkg::TR_CACHE_READ,
                               mnf_nand_pkg::TR_COPYBACK_READ, mnf_nand_pkg::TR_PROGRAM,
                               mnf_nand_pkg::TR_ERASE}, 0, target_reset);
    $display("rstoff: level Set Features at %0d, FFh at %0d, first default Set Features after the level at %0d, after the FFh at %0d, next page operation at %0d",
             level_set, target_reset, level_cleared, restore, next_read);
    sb.check(level_set >= 0 && target_reset > level_set && (level_cleared < 0 || level_cleared > target_reset),
             $sformatf("the reset did not land between the level's Set Features (%0d) and its restore (%0d), FFh at %0d",
                       level_set, level_cleared, target_reset));
    sb.check(restore > target_reset && next_read > restore,
             $sformatf("no restore between the FFh at %0d and the next page operation at %0d (restore at %0d)",
                       target_reset, next_read, restore));
    rec_check_restored();
  endtask

  function automatic bit rstoff_defaults(string name);
    case (name)
      "rstoff_ladder_reset": max_cycles = 1_500_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic rstoff_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "rstoff_ladder_reset": test_rstoff_ladder_reset();
      default: found = 1'b0;
    endcase
  endtask
