// Program failures in cache chains, failed LUNs and suspend of a chain's last page, included into tb_top

  localparam byte unsigned FAIL_ST_LUN_FAILED = 8'h0b;

  typedef mnf_nand_pkg::mnf_nand_trace fail_entry_t;

  function automatic bit fail_on_lun(fail_entry_t entry, int ch, int tgt, int lunsel);
    return entry.channel == ch && entry.target == tgt && entry.lun == lunsel;
  endfunction

  // First kept entry of a kind on a LUN at a row, or null
  function automatic fail_entry_t fail_find(mnf_nand_pkg::trace_kind_e kind, int ch, int tgt, int lunsel, int row);
    foreach (sb.kept_trace[i]) begin
      fail_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.kind == kind && fail_on_lun(entry, ch, tgt, lunsel) && entry.row == 20'(row)) return entry;
    end
    return null;
  endfunction

  task automatic fail_wait_for(mnf_nand_pkg::trace_kind_e kind, int ch, int tgt, int lunsel, int row, int max_wait,
                               output fail_entry_t found);
    int waited;
    waited = 0;
    found = null;
    while (found == null && waited < max_wait) begin
      fw.wait_cycles(50);
      waited += 50;
      sb.check_trace();
      found = fail_find(kind, ch, tgt, lunsel, row);
    end
    sb.check(found != null, $sformatf("no %s of row %05h on ch%0d t%0d l%0d within %0d cycles", kind.name(), row, ch,
                                      tgt, lunsel, max_wait));
  endtask

  // A program whose die status will be FAIL: the page stays erased
  function automatic void fail_expect_prog_fail(nfc_cmd cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_PROG_FAIL] = 1;
    cmd.nand_expect_erased = 1;
    model.pages.delete(ref_model::key(cmd.lun(), cmd.row));
  endfunction

  // Three cache program chains of four pages on three channels, each with one
  // injected program failure: in a middle 15h page (reported from FAILC at the
  // next 15h), in the last 15h page (FAILC after the 10h) and in the 10h page
  // (FAIL). Exactly the failing page's command must end with PROG_FAIL.
  task automatic test_fail_cache_program();
    localparam int PAGES = 4;
    localparam int CHAINS = 3;
    nfc_cmd programs[CHAINS][PAGES];
    int failing[CHAINS] = '{1, 2, 3};
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;

    for (int c = 0; c < CHAINS; c++) begin
      int base;
      base = 20'h07c00 + 20'h100 * c;
      mnf_nand_pkg::inject_program_fail(1 + c, 2, c % 2, 20'(base + failing[c]));
      for (int page = 0; page < PAGES; page++) begin
        programs[c][page] = make_program(1 + c, 2, c % 2, base + page);
        fw.post(programs[c][page]);
        if (page == failing[c]) fail_expect_prog_fail(programs[c][page]);
      end
    end
    fw.doorbell(1);
    fw.wait_idle(400_000);
    sb.check_trace();

    for (int c = 0; c < CHAINS; c++) begin
      int ch;
      int lunsel;
      int row;
      int cache_pages;
      fail_entry_t confirm;
      fail_entry_t done;
      ch = 1 + c;
      lunsel = c % 2;
      row = programs[c][failing[c]].row;
      cache_pages = 0;
      for (int page = 0; page < PAGES; page++)
        if (fail_find(mnf_nand_pkg::TR_CACHE_PROGRAM, ch, 2, lunsel, programs[c][page].row) != null) cache_pages++;
      confirm = fail_find(mnf_nand_pkg::TR_CACHE_PROGRAM, ch, 2, lunsel, row);
      if (confirm == null && failing[c] == PAGES - 1) confirm = fail_find(mnf_nand_pkg::TR_PROGRAM, ch, 2, lunsel, row);
      done = fail_find(mnf_nand_pkg::TR_DONE, ch, 2, lunsel, row);
      $display("FAIL chain %0d: %0d of %0d pages with 15h, failing page %0d (row %05h) confirmed with %s, die status %02h",
               c, cache_pages, PAGES, failing[c], row, confirm == null ? "nothing" : confirm.kind.name(),
               done == null ? 8'h00 : done.status);
      sb.check(cache_pages >= PAGES - 1, $sformatf("chain %0d: %0d pages went with 15h, expected at least %0d", c,
                                                   cache_pages, PAGES - 1));
      sb.check(confirm != null, $sformatf("chain %0d: the failing page was not confirmed as a page of the chain", c));
      sb.check(done != null && done.status[0], $sformatf("chain %0d: the die did not fail row %05h", c, row));
      for (int page = 0; page < PAGES; page++) begin
        byte unsigned expected;
        expected = page == failing[c] ? ST_PROG_FAIL : ST_OK;
        sb.check(programs[c][page].got_status == expected,
                 $sformatf("chain %0d page %0d: status %02h, expected %02h", c, page, programs[c][page].got_status,
                           expected));
        if (page != failing[c]) fw.post(make_read(ch, 2, lunsel, programs[c][page].row, 4'hf));
      end
    end
    fw.doorbell(0);
    fw.wait_idle(400_000);
  endtask

  // Two programs staged for a LUN that a timeout has marked failed complete
  // LUN_FAILED, and then reads and programs of other targets of the channel,
  // which need its units, must all complete.
  task automatic test_fail_staged_lun();
    localparam int CH = 4;
    localparam int TGT = 6;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    nfc_cmd cmd;
    nfc_cmd refused[$];
    nfc_cmd programs[$];
    nfc_cmd reads[$];
    int saved_prog;
    fw.ltim[7] = 40_000;
    bring_up();
    cfg = mnf_nand_pkg::nand_cfg();
    saved_prog = cfg.t_prog;

    cfg.t_prog = 10_000_000;
    cmd = make_program(CH, TGT, 0, 20'h00e50);
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_TIMEOUT] = 1;
    fw.doorbell(1);
    fw.wait_idle(200_000);
    cfg.t_prog = saved_prog;
    sb.check(cmd.got_status == ST_TIMEOUT, $sformatf("%s: status %02h, expected TIMEOUT", cmd.describe(),
                                                     cmd.got_status));

    for (int i = 0; i < 2; i++) begin
      cmd = make_program(CH, TGT, 0, 20'h00e51 + i);
      fw.post(cmd);
      cmd.status_set = 0;
      cmd.status_set[FAIL_ST_LUN_FAILED] = 1;
      cmd.nand_expect_erased = 1;
      model.pages.delete(ref_model::key(cmd.lun(), cmd.row));
      refused.push_back(cmd);
    end
    fw.doorbell(1);
    fw.wait_idle(200_000);
    foreach (refused[i])
      sb.check(refused[i].got_status == FAIL_ST_LUN_FAILED,
               $sformatf("%s: status %02h, expected LUN_FAILED", refused[i].describe(), refused[i].got_status));

    // Work on the other targets of the channel, each needing channel units
    for (int t = 0; t < 4; t++) begin
      void'(model.preload(CH, t, 1, 20'h05300 + t));
      reads.push_back(make_read(CH, t, 1, 20'h05300 + t, 4'hf));
      fw.post(reads[$]);
    end
    for (int t = 0; t < 2; t++) begin
      programs.push_back(make_program(CH, t, 0, 20'h05400 + t));
      fw.post(programs[$]);
    end
    ring_all();
    fw.wait_idle(200_000);
    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK, $sformatf("%s: status %02h", reads[i].describe(), reads[i].got_status));
    foreach (programs[i]) begin
      sb.check(programs[i].got_status == ST_OK, $sformatf("%s: status %02h", programs[i].describe(),
                                                           programs[i].got_status));
      fw.post(make_read(CH, programs[i].tgt, 0, programs[i].row, 4'hf));
    end
    fw.doorbell(0);
    fw.wait_idle(200_000);
  endtask

  // A read posted while the last (10h) page of a cache program chain is in
  // the array. The page is a running program with nothing in the cache
  // register and no staged data, so the suspend rule applies and the read
  // must be served inside it rather than after the whole tPROG.
  task automatic test_fail_susp_cache_last();
    localparam int CH = 0;
    localparam int TGT = 5;
    localparam int LUNSEL = 1;
    localparam int T_PROG = 20_000;
    localparam int BASE = 20'h07e00;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    nfc_cmd programs[3];
    nfc_cmd read_cmd;
    fail_entry_t last_start;
    fail_entry_t last_done;
    fail_entry_t read_confirm;
    longint posted;
    longint suspend_at;
    int read_row;
    susp_slow_dies();
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_prog = T_PROG;
    fw.ltim[1] = 32'(T_PROG);
    bring_up();
    susp_configure(2000, 4, 2, 4_000_000);
    read_row = 20'h03205;
    void'(model.preload(CH, TGT, LUNSEL, read_row));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int page = 0; page < 3; page++) begin
      programs[page] = make_program(CH, TGT, LUNSEL, BASE + page);
      fw.post(programs[page]);
    end
    fw.doorbell(1);

    // The last page goes with 10h on an idle LUN, so the read is posted once
    // that page is in the array
    fail_wait_for(mnf_nand_pkg::TR_PROGRAM, CH, TGT, LUNSEL, BASE + 2, 4 * T_PROG, last_start);
    if (last_start == null) return;
    read_cmd = make_read(CH, TGT, LUNSEL, read_row, 4'hf);
    fw.post(read_cmd);
    posted = cycle;
    fw.doorbell(0);
    fw.wait_idle(4 * T_PROG);
    sb.check_trace();

    last_done = fail_find(mnf_nand_pkg::TR_DONE, CH, TGT, LUNSEL, BASE + 2);
    read_confirm = fail_find(mnf_nand_pkg::TR_READ, CH, TGT, LUNSEL, read_row);
    sb.check(fail_find(mnf_nand_pkg::TR_CACHE_PROGRAM, CH, TGT, LUNSEL, BASE) != null &&
             fail_find(mnf_nand_pkg::TR_CACHE_PROGRAM, CH, TGT, LUNSEL, BASE + 1) != null,
             "the first two programs did not go with 15h, so the case was not exercised");
    suspend_at = -1;
    foreach (sb.kept_trace[i]) begin
      fail_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.kind == mnf_nand_pkg::TR_SUSPEND && entry.text == "" && fail_on_lun(entry, CH, TGT, LUNSEL) &&
          entry.cycle >= last_start.cycle && suspend_at < 0)
        suspend_at = entry.cycle;
    end
    if (last_done == null || read_confirm == null) begin
      sb.check(0, "the last page's end or the read's confirm is missing from the die trace");
      return;
    end
    $display("FAIL suspend after a cache chain: last page in the array at %0d, read posted at %0d, suspend at %0d, read confirmed at %0d, last page ended at %0d, read completed %0d cycles after posting",
             last_start.cycle, posted, suspend_at, read_confirm.cycle, last_done.cycle,
             read_cmd.done_cycle - posted);
    sb.check(suspend_at >= 0 && read_confirm.cycle < last_done.cycle,
             $sformatf("the read waited %0d cycles for the last cache page instead of suspending it",
                       read_confirm.cycle - last_start.cycle));
    sb.check(read_cmd.done_cycle < programs[2].done_cycle, "the read completed after the last cache page");
  endtask

  function automatic bit fail_defaults(string name);
    case (name)
      "fail_cache_program": max_cycles = 600_000;
      "fail_staged_lun": max_cycles = 600_000;
      "fail_susp_cache_last": max_cycles = 400_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic fail_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "fail_cache_program": test_fail_cache_program();
      "fail_staged_lun": test_fail_staged_lun();
      "fail_susp_cache_last": test_fail_susp_cache_last();
      default: found = 1'b0;
    endcase
  endtask
