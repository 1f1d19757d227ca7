// Scheduler corner cases at the top level, included into tb_top

  localparam int SCHED_MIN_TIME = 60_000;
  localparam longint SCHED_T_BERS = 160_000;

  // Confirms (10h, 15h, D0h) on the dies in the window before a cycle
  function automatic int sched_confirms(longint end_cycle, int ch = -1, int tgt = -1, int lunsel = -1);
    int count;
    count = 0;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.cycle >= end_cycle || entry.cycle < end_cycle - SCHED_MIN_TIME) continue;
      if (ch >= 0 && !susp_on_lun(entry, ch, tgt, lunsel)) continue;
      if (entry.kind inside {mnf_nand_pkg::TR_PROGRAM, mnf_nand_pkg::TR_CACHE_PROGRAM, mnf_nand_pkg::TR_ERASE})
        count++;
    end
    return count;
  endfunction

  task automatic sched_wait_done(nfc_cmd cmd, int max_wait);
    int waited;
    waited = 0;
    while (sb.pending.exists(cmd.cid) && waited < max_wait) begin
      fw.wait_cycles(50);
      waited += 50;
    end
    sb.check(!sb.pending.exists(cmd.cid), $sformatf("%s not done after %0d cycles", cmd.describe(), max_wait));
  endtask

  // An erase on the LUN is followed by a read of another block of it. The
  // erase must be suspended SUSP_MIN_TIME after its confirm, and the read
  // must end long before the erase.
  task automatic sched_suspended_erase(int ch, int tgt, int lunsel, int read_row, string what, int all_before,
                                       int lun_before);
    nfc_cmd erase;
    nfc_cmd read;
    susp_entry_t start;
    susp_windows windows;
    longint posted;
    // Every LUN but the victim had an erase in the first case, so we look for
    // this erase's confirm only from its own post on.
    posted = longint'(sb.cycle);
    erase = fw.new_cmd(OP_ERASE, ch, tgt, lunsel, 20'h33100, 4'h0);
    fw.submit(erase);
    susp_wait_for(mnf_nand_pkg::TR_ERASE, ch, tgt, lunsel, posted, 40_000, start);
    if (start == null) return;
    $display("sched_deadline_full: %s erase confirmed at %0d, %0d confirms on all dies and %0d on its LUN in the %0d cycles before",
             what, start.cycle, sched_confirms(start.cycle), sched_confirms(start.cycle, ch, tgt, lunsel),
             SCHED_MIN_TIME);
    sb.check(sched_confirms(start.cycle) >= all_before && sched_confirms(start.cycle, ch, tgt, lunsel) >= lun_before,
             $sformatf("%s: the erase started with fewer earlier confirms than the case needs", what));
    read = make_read(ch, tgt, lunsel, read_row, 4'h2);
    fw.submit(read);
    sched_wait_done(erase, 400_000);
    sb.check_trace();

    windows = susp_scan(ch, tgt, lunsel, start, 8'hd0);
    sb.check(windows.suspends.size() >= 1, $sformatf("%s: the erase was never suspended", what));
    if (windows.suspends.size() >= 1) begin
      longint delay;
      delay = windows.suspends[0] - windows.confirm;
      sb.check(delay >= SCHED_MIN_TIME && delay <= SCHED_MIN_TIME + 2_000,
               $sformatf("%s: suspend %0d cycles after the confirm, SUSP_MIN_TIME is %0d", what, delay,
                         SCHED_MIN_TIME));
    end
    sb.check(read.done_cycle != 0 && read.done_cycle < erase.done_cycle,
             $sformatf("%s: the read did not complete before the erase", what));
  endtask

  // A write that starts while 128 or more writes have started within
  // SUSP_MIN_TIME, and one that starts while its own LUN has three, are both
  // suspended on time. 127 LUNs get a long erase and the victim LUN a short
  // program, then an erase with a read behind it. Later another LUN runs
  // three programs back to back and then an erase with a read behind it.
  task automatic test_sched_deadline_full();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int victim_ch;
    int victim_tgt;
    int victim_lun;
    int second_ch;
    int second_tgt;
    int second_lun;
    nfc_cmd victim_program;
    nfc_cmd programs[$];
    susp_entry_t start;
    victim_ch = 3;
    victim_tgt = 5;
    victim_lun = 1;
    second_ch = 6;
    second_tgt = 2;
    second_lun = 0;
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_bers = SCHED_T_BERS;
    fw.ltim[2] = 32'(SCHED_T_BERS);
    fw.ctrl_value = 32'h7;
    bring_up();
    susp_configure(SCHED_MIN_TIME, 2, 1, 4_000_000);
    void'(model.preload(victim_ch, victim_tgt, victim_lun, 20'h20003));
    void'(model.preload(second_ch, second_tgt, second_lun, 20'h20013));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int lun = 0; lun < 128; lun++) begin
      int ch;
      int tgt;
      int lunsel;
      ch = lun / 16;
      tgt = (lun / 2) % 8;
      lunsel = lun % 2;
      if (ch == victim_ch && tgt == victim_tgt && lunsel == victim_lun) continue;
      fw.post(fw.new_cmd(OP_ERASE, ch, tgt, lunsel, 20'h31000, 4'h0));
    end
    victim_program = make_program(victim_ch, victim_tgt, victim_lun, 20'h30000);
    fw.post(victim_program);
    fw.doorbell(1);
    sched_wait_done(victim_program, 60_000);
    sched_suspended_erase(victim_ch, victim_tgt, victim_lun, 20'h20003, "queue full", 128, 1);
    fw.wait_idle(600_000);

    for (int page = 0; page < 3; page++) begin
      programs.push_back(make_program(second_ch, second_tgt, second_lun, 20'h32000 + page));
      fw.post(programs[$]);
    end
    fw.doorbell(1);
    sched_wait_done(programs[2], 80_000);
    sched_suspended_erase(second_ch, second_tgt, second_lun, 20'h20013, "three on its LUN", 3, 3);
  endtask

  // The rebuild starts while the stripe's PROG_PARITY still waits in sched,
  // queued behind a long erase of another block on the parity page's LUN.
  // The recovery read of the parity page must wait for that program, so the
  // codeword is rebuilt from the new parity.
  task automatic test_sched_rebuild_queued();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    rec_stripe stripe;
    nfc_cmd erase;
    nfc_cmd read;
    longint parity_start;
    longint parity_done;
    longint first_member;
    longint parity_read;
    int offsets[$];
    rec_model rec;
    rec = rec_model::get();
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_bers = SCHED_T_BERS;
    fw.ltim[2] = 32'(SCHED_T_BERS);
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h4, offsets, 8'h89);

    stripe = rec_make_stripe(21, 4, 44, 0, 20'h05400, 5);
    rec_program_members(stripe);
    rec_kill_page(stripe.dies[1], stripe.lunsel, stripe.row);
    erase = fw.new_cmd(OP_ERASE, stripe.parity_die / 8, stripe.parity_die % 8, stripe.lunsel, 20'h0a000, 4'h0);
    erase.ring = 1;
    fw.post(erase);
    fw.post(rec_parity_cmd(stripe));
    fw.doorbell(1);
    fw.wait_cycles(2_000);
    read = rec_stripe_read(stripe, stripe.dies[1], 4'h4);
    fw.post(read);
    fw.doorbell(0);
    fw.wait_idle(1_500_000);
    model.release_ctx(stripe.ctx);

    $display("sched_rebuild_queued: %s", rec.summary());
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 1, "the model does not see the codeword rebuilt");
    sb.check_trace();
    parity_start = -1;
    parity_done = -1;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.channel * 8 + entry.target != stripe.parity_die || entry.lun != stripe.lunsel ||
          entry.row != 20'(stripe.row))
        continue;
      if (entry.kind == mnf_nand_pkg::TR_PROGRAM && parity_start < 0) parity_start = entry.cycle;
      if (entry.kind == mnf_nand_pkg::TR_DONE && entry.opcode == 8'h10 && parity_done < 0)
        parity_done = entry.cycle;
    end
    first_member = -1;
    foreach (stripe.dies[i]) begin
      longint cycle;
      if (i == 1) continue;
      if (rec_first_read(stripe.dies[i], stripe.lunsel, stripe.row, 0, cycle) &&
          (first_member < 0 || cycle < first_member))
        first_member = cycle;
    end
    sb.check(parity_start >= 0 && parity_done >= 0, "the die shows no parity program");
    sb.check(rec_first_read(stripe.parity_die, stripe.lunsel, stripe.row, 0, parity_read),
             "the die shows no read of the parity page");
    $display("sched_rebuild_queued: first member read at %0d, parity program confirmed at %0d and done at %0d, parity read at %0d",
             first_member, parity_start, parity_done, parity_read);
    sb.check(first_member >= 0 && first_member < parity_start,
             "the rebuild did not start while the parity program was still queued");
    sb.check(parity_read > parity_done, "the parity page was read before its program ended");
  endtask

  function automatic bit sched_defaults(string name);
    case (name)
      "sched_deadline_full": max_cycles = 1_500_000;
      "sched_rebuild_queued": max_cycles = 3_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic sched_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "sched_deadline_full": test_sched_deadline_full();
      "sched_rebuild_queued": test_sched_rebuild_queued();
      default: found = 1'b0;
    endcase
  endtask
