// Suspend bound tests, included into tb_top

  localparam longint BOUND_T_R = 8_000;
  localparam longint BOUND_T_PROG = 200_000;
  localparam longint BOUND_T_BERS = 400_000;
  localparam int BOUND_MIN_TIME = 2_000;

  // CACHE_LEAD per plane. It is not a register yet, and the specification's
  // example gives 28,000 cycles for a four-plane group in NV-DDR3.
  localparam longint BOUND_LEAD_PER_PLANE = 7_000;

  // Array times long enough that a read waiting for a whole write shows
  task automatic bound_dies();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = BOUND_T_R;
    cfg.t_prog = BOUND_T_PROG;
    cfg.t_bers = BOUND_T_BERS;
    fw.ltim[0] = 32'(BOUND_T_R);
    fw.ltim[1] = 32'(BOUND_T_PROG);
    fw.ltim[2] = 32'(BOUND_T_BERS);
    fw.ctrl_value = 32'h7;
  endtask

  // One RESUME and Ts = tSUS + 2 x LTIM_POLL
  function automatic longint bound_suspend();
    return mnf_nand_pkg::nand_cfg().t_sus + 2 * longint'(fw.ltim[6]) + 200;
  endfunction

  // A one-codeword read on a free LUN: fetch, tR, a poll, the codeword on
  // the bus, the BF wait bound, DMA and the completion write
  function automatic longint bound_read();
    return BOUND_T_R + longint'(fw.ltim[6]) + 1_152 + 5_260 + 1_000;
  endfunction

  function automatic longint bound_lead(int planes);
    return longint'(planes) * BOUND_LEAD_PER_PLANE;
  endfunction

  // Wait for a LUN whose write is held off by a chain page, then the read
  function automatic longint bound_chain(int planes);
    longint held;
    held = bound_lead(planes) > BOUND_MIN_TIME ? bound_lead(planes) : BOUND_MIN_TIME;
    return held + bound_suspend() + bound_read();
  endfunction

  function automatic void bound_judge(string what, nfc_cmd cmd, longint from, longint bound);
    longint waited;
    waited = cmd.done_cycle == 0 ? -1 : longint'(cmd.done_cycle) - from;
    $display("BOUND %s: completed %0d cycles (%.1f us) after %0d, bound %0d cycles (%.1f us)", what, waited,
             2.5e-3 * real'(waited), from, bound, 2.5e-3 * real'(bound));
    sb.check(cmd.done_cycle != 0, $sformatf("%s never completed", what));
    sb.check(waited <= bound, $sformatf("%s completed %0d cycles after %0d, bound %0d", what, waited, from, bound));
  endfunction

  task automatic bound_wait_done(nfc_cmd cmd, longint max_wait);
    for (longint waited = 0; waited < max_wait && cmd.done_cycle == 0; waited += 100) fw.wait_cycles(100);
  endtask

  // First confirm of a program page or group on a LUN (10h or 15h) at or after a cycle
  function automatic susp_entry_t bound_confirm(int ch, int tgt, int lunsel, longint from);
    susp_entry_t plain;
    susp_entry_t cache;
    plain = susp_find(mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, from);
    cache = susp_find(mnf_nand_pkg::TR_CACHE_PROGRAM, ch, tgt, lunsel, from);
    if (plain == null) return cache;
    if (cache == null || plain.cycle < cache.cycle) return plain;
    return cache;
  endfunction

  task automatic bound_wait_confirm(int ch, int tgt, int lunsel, longint from, longint max_wait,
                                    output susp_entry_t found);
    found = null;
    for (longint waited = 0; waited < max_wait && found == null; waited += 50) begin
      fw.wait_cycles(50);
      sb.check_trace();
      found = bound_confirm(ch, tgt, lunsel, from);
    end
    sb.check(found != null, $sformatf("no program confirm on ch%0d t%0d l%0d within %0d cycles", ch, tgt, lunsel,
                                      max_wait));
  endtask

  // First sense of a row on a LUN, plain or cache read
  function automatic susp_entry_t bound_sense(int ch, int tgt, int lunsel, int row);
    susp_entry_t found;
    found = null;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.kind != mnf_nand_pkg::TR_READ && entry.kind != mnf_nand_pkg::TR_CACHE_READ) continue;
      if (!susp_on_lun(entry, ch, tgt, lunsel) || entry.row != 20'(row)) continue;
      if (found == null || entry.cycle < found.cycle) found = entry;
    end
    return found;
  endfunction

  // Die end of a program on a LUN after a cycle. A resumed cache page ends
  // with 10h, so both confirms count, and the reads' own ends do not.
  function automatic susp_entry_t bound_array_end(int ch, int tgt, int lunsel, longint from);
    susp_entry_t found;
    found = null;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.kind != mnf_nand_pkg::TR_DONE || !susp_on_lun(entry, ch, tgt, lunsel) || entry.cycle < from) continue;
      if (entry.opcode != 8'h10 && entry.opcode != 8'h15) continue;
      if (found == null || entry.cycle < found.cycle) found = entry;
    end
    return found;
  endfunction

  // An aged write and the reads behind it. Three reads go first, so that
  // the write waits past AGING_LIMIT, and one read is fetched after it. The
  // aged write goes ahead of that read and must then be suspended for it.
  // A probe read posted once that read is done needs a second suspend.
  task automatic test_bound_aged(bit erase);
    localparam int CH = 2;
    localparam int TGT = 3;
    localparam int LUNSEL = 0;
    localparam int AGING = 4_096;
    int rows[$];
    nfc_cmd write_cmd;
    nfc_cmd behind;
    nfc_cmd probe;
    susp_entry_t start;
    susp_entry_t first_data;
    susp_entry_t behind_sense;
    susp_windows windows;
    longint went_out;
    bound_dies();
    bring_up();
    susp_configure(BOUND_MIN_TIME, 4, 4, AGING);
    void'(susp_preload(CH, TGT, LUNSEL, 12'h280, 5, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int i = 0; i < 3; i++) fw.post(make_read(CH, TGT, LUNSEL, rows[i], 4'(1 << i)));
    fw.doorbell(0);
    fw.wait_cycles(200);
    if (erase) write_cmd = fw.new_cmd(OP_ERASE, CH, TGT, LUNSEL, 20'h07300, 4'h0);
    else write_cmd = make_program(CH, TGT, LUNSEL, 20'h07305);
    fw.submit(write_cmd);
    fw.wait_cycles(1_000);
    behind = make_read(CH, TGT, LUNSEL, rows[3], 4'h8);
    fw.submit(behind);
    susp_wait_for(erase ? mnf_nand_pkg::TR_ERASE : mnf_nand_pkg::TR_PROGRAM, CH, TGT, LUNSEL, 0, 200_000, start);
    if (start == null) return;

    // The probe goes once the read behind the write is done
    bound_wait_done(behind, erase ? BOUND_T_BERS : BOUND_T_PROG);
    probe = make_read(CH, TGT, LUNSEL, rows[4], 4'h1);
    fw.submit(probe);
    fw.wait_idle(int'(2 * BOUND_T_BERS));
    sb.check_trace();

    // The write must have aged before it went out
    if (erase) begin
      went_out = start.cycle;
    end else begin
      first_data = susp_find(mnf_nand_pkg::TR_DATA_IN, CH, TGT, LUNSEL, 0);
      went_out = first_data == null ? start.cycle : first_data.start_cycle;
    end
    $display("BOUND %s went out %0d cycles after its doorbell, AGING_LIMIT %0d", erase ? "erase" : "program",
             went_out - longint'(write_cmd.submit_cycle), AGING);
    sb.check(went_out - longint'(write_cmd.submit_cycle) > AGING,
             "the write went out before it aged, so the case was not reached");
    behind_sense = bound_sense(CH, TGT, LUNSEL, rows[3]);
    sb.check(behind_sense != null && behind_sense.cycle > start.cycle,
             "the read fetched after the aged write reached the die before it");

    windows = susp_scan(CH, TGT, LUNSEL, start, erase ? 8'hd0 : 8'h10);
    sb.check(windows.suspends.size() >= 1, "the aged write was never suspended");
    bound_judge("read behind the aged write, from its confirm", behind, start.cycle,
                BOUND_MIN_TIME + bound_suspend() + bound_read());
    bound_judge("probe read at the aged write", probe, longint'(probe.submit_cycle), bound_suspend() + bound_read());
    sb.check(probe.done_cycle != 0 && probe.done_cycle < write_cmd.done_cycle,
             "the probe read did not complete before the write");
  endtask

  // A cache page (15h) whose cache register has emptied, with the next page
  // of the chain still far from its lead time, is suspended like a plain
  // program
  task automatic test_bound_cache_empty();
    localparam int CH = 3;
    localparam int TGT = 4;
    localparam int LUNSEL = 0;
    int rows[$];
    nfc_cmd programs[$];
    nfc_cmd probe;
    susp_entry_t first;
    susp_entry_t sense;
    susp_entry_t array_end;
    bound_dies();
    bring_up();
    susp_configure(BOUND_MIN_TIME, 4, 4, 4_000_000);
    void'(susp_preload(CH, TGT, LUNSEL, 12'h281, 1, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int page = 0; page < 3; page++) begin
      programs.push_back(make_program(CH, TGT, LUNSEL, 20'h07900 + page));
      fw.post(programs[$]);
    end
    fw.doorbell(1);
    bound_wait_confirm(CH, TGT, LUNSEL, 0, 100_000, first);
    if (first == null) return;
    sb.check(first.kind == mnf_nand_pkg::TR_CACHE_PROGRAM && first.row == 20'h07900,
             $sformatf("the first page went as %s of row %05h, not as a cache page of row 07900", first.kind.name(),
                       first.row));

    // Past tCBSY and the minimum time, long before the next page's lead time
    fw.wait_cycles(BOUND_MIN_TIME + 2_000);
    probe = make_read(CH, TGT, LUNSEL, rows[0], 4'h4);
    fw.submit(probe);
    bound_wait_done(probe, 2 * BOUND_T_PROG);
    sb.check_trace();

    array_end = bound_array_end(CH, TGT, LUNSEL, first.cycle);
    sense = bound_sense(CH, TGT, LUNSEL, rows[0]);
    sb.check(sense != null && (array_end == null || sense.cycle < array_end.cycle),
             "the probe read was not sensed inside the cache page's array time");
    sb.check(susp_find(mnf_nand_pkg::TR_SUSPEND, CH, TGT, LUNSEL, first.cycle) != null,
             "the cache page was never suspended");
    bound_judge("probe read at a cache page with an empty cache register", probe, longint'(probe.submit_cycle),
                bound_suspend() + bound_read());
    sb.check(mnf_nand_pkg::error_count("cache_hazard") == 0, "a read overwrote a cache register holding program data");
    fw.wait_idle(int'(4 * BOUND_T_PROG));
  endtask

  // Four-plane cache program groups on one LUN. The read is posted when the
  // first plane of the second group has been loaded, so that group must be
  // completed and the read then waits for at most its lead, the end of the
  // running group and a suspend of the loaded one.
  task automatic test_bound_chain_staged();
    localparam int CH = 4;
    localparam int TGT = 2;
    localparam int LUNSEL = 1;
    int rows[$];
    nfc_cmd probe;
    susp_entry_t first;
    susp_entry_t load;
    susp_entry_t second;
    longint expected_end;
    longint bound;
    bound_dies();
    bring_up();
    susp_configure(BOUND_MIN_TIME, 4, 4, 4_000_000);
    void'(susp_preload(CH, TGT, LUNSEL, 12'h282, 1, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int page = 0; page < 3; page++)
      for (int plane = 0; plane < 4; plane++)
        fw.post(make_program(CH, TGT, LUNSEL, ((12'h0c0 + plane) << 8) + page));
    fw.doorbell(1);
    bound_wait_confirm(CH, TGT, LUNSEL, 0, 150_000, first);
    if (first == null) return;
    sb.check(first.kind == mnf_nand_pkg::TR_CACHE_PROGRAM && first.plane_mask == 4'hf,
             $sformatf("the first group went as %s with planes %b, not as a four-plane cache group",
                       first.kind.name(), first.plane_mask));

    // First plane of the next group on the die
    susp_wait_for(mnf_nand_pkg::TR_DATA_IN, CH, TGT, LUNSEL, first.cycle + 1, int'(BOUND_T_PROG + 50_000), load);
    if (load == null) return;
    probe = make_read(CH, TGT, LUNSEL, rows[0], 4'h2);
    fw.submit(probe);
    bound_wait_done(probe, 3 * BOUND_T_PROG);
    sb.check_trace();

    expected_end = first.cycle + BOUND_T_PROG;
    $display("BOUND next group's first load at %0d, %0d cycles before the running group's expected end, lead %0d",
             load.start_cycle, expected_end - load.start_cycle, bound_lead(4));
    sb.check(load.start_cycle >= expected_end - bound_lead(4),
             "the next group was loaded earlier than its lead time before the running group's end");
    second = bound_confirm(CH, TGT, LUNSEL, first.cycle + 1);
    sb.check(second != null && longint'(probe.submit_cycle) < second.cycle,
             "the probe read came after the next group was loaded, so the case was not reached");
    if (second != null)
      sb.check(second.plane_mask == 4'hf, $sformatf("the next group went with planes %b", second.plane_mask));
    bound = bound_chain(4);
    bound_judge("probe read at a partly loaded chain group", probe, longint'(probe.submit_cycle), bound);
    sb.check(mnf_nand_pkg::error_count("cache_hazard") == 0, "a read overwrote a cache register holding program data");
    sb.check(mnf_nand_pkg::error_count("multi_lun") == 0, "another LUN was addressed inside a group");
    fw.wait_idle(int'(5 * BOUND_T_PROG));
  endtask

  // A single-page chain. The read is posted as the staging of the next page
  // fetches its last codeword from the host, so that it reaches sched while
  // that page is staged or handed to seq and before its load.
  task automatic test_bound_cache_handed();
    localparam int CH = 5;
    localparam int TGT = 6;
    localparam int LUNSEL = 0;
    int rows[$];
    nfc_cmd programs[$];
    nfc_cmd probe;
    susp_entry_t first;
    susp_entry_t load;
    bit fetched;
    longint bound;
    bound_dies();
    bring_up();
    susp_configure(BOUND_MIN_TIME, 4, 4, 4_000_000);
    void'(susp_preload(CH, TGT, LUNSEL, 12'h283, 1, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int page = 0; page < 3; page++) begin
      programs.push_back(make_program(CH, TGT, LUNSEL, 20'h07a00 + page));
      fw.post(programs[$]);
    end
    fw.doorbell(1);
    bound_wait_confirm(CH, TGT, LUNSEL, 0, 100_000, first);
    if (first == null) return;
    sb.check(first.kind == mnf_nand_pkg::TR_CACHE_PROGRAM,
             $sformatf("the first page went as %s, not as a cache page", first.kind.name()));

    // The next page's last scatter entry on AR
    fetched = 0;
    for (longint waited = 0; waited < BOUND_T_PROG + 50_000 && !fetched; waited++) begin
      @(posedge clk);
      if (arvalid && arready && araddr == programs[1].sg[3]) fetched = 1;
    end
    sb.check(fetched, "the next page's data was never fetched");
    if (!fetched) return;
    probe = make_read(CH, TGT, LUNSEL, rows[0], 4'h1);
    fw.submit(probe);
    bound_wait_done(probe, 3 * BOUND_T_PROG);
    sb.check_trace();

    load = susp_find(mnf_nand_pkg::TR_DATA_IN, CH, TGT, LUNSEL, first.cycle + 1);
    $display("BOUND probe posted at %0d, next page loaded from %0d", probe.submit_cycle,
             load == null ? -1 : load.start_cycle);
    sb.check(load != null && longint'(probe.submit_cycle) < load.start_cycle,
             "the probe read came after the next page's load had started, so the case was not reached");
    bound = bound_chain(1);
    bound_judge("probe read at a cache page handed to seq", probe, longint'(probe.submit_cycle), bound);
    sb.check(mnf_nand_pkg::error_count("cache_hazard") == 0, "a read overwrote a cache register holding program data");
    fw.wait_idle(int'(4 * BOUND_T_PROG));
  endtask

  // SUSP_MAX_COUNT 2 and one read per suspend. Two reads each get a
  // suspend, and the third, posted after the second resume, waits for the
  // end of the program and then goes at once.
  task automatic test_bound_max_count();
    localparam int CH = 6;
    localparam int TGT = 1;
    localparam int LUNSEL = 1;
    int rows[$];
    nfc_cmd write_cmd;
    nfc_cmd reads[3];
    susp_entry_t start;
    susp_entry_t array_end;
    susp_entry_t last_sense;
    susp_windows windows;
    bound_dies();
    bring_up();
    susp_configure(BOUND_MIN_TIME, 2, 1, 4_000_000);
    void'(susp_preload(CH, TGT, LUNSEL, 12'h284, 3, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    write_cmd = make_program(CH, TGT, LUNSEL, 20'h07d05);
    fw.submit(write_cmd);
    susp_wait_for(mnf_nand_pkg::TR_PROGRAM, CH, TGT, LUNSEL, 0, 40_000, start);
    if (start == null) return;
    fw.wait_cycles(BOUND_MIN_TIME);
    for (int i = 0; i < 3; i++) begin
      reads[i] = make_read(CH, TGT, LUNSEL, rows[i], 4'(1 << i));
      fw.submit(reads[i]);
      if (i < 2) bound_wait_done(reads[i], BOUND_T_PROG);
    end
    fw.wait_idle(int'(2 * BOUND_T_PROG));
    sb.check_trace();

    windows = susp_scan(CH, TGT, LUNSEL, start, 8'h10);
    sb.check(windows.suspends.size() == 2, $sformatf("%0d suspends, SUSP_MAX_COUNT is 2", windows.suspends.size()));
    for (int i = 0; i < 2; i++)
      bound_judge($sformatf("read %0d with a suspend left", i), reads[i], longint'(reads[i].submit_cycle),
                  bound_suspend() + bound_read());
    array_end = bound_array_end(CH, TGT, LUNSEL, start.cycle + 1);
    last_sense = bound_sense(CH, TGT, LUNSEL, rows[2]);
    sb.check(array_end != null, "no array end of the program");
    if (array_end == null) return;
    sb.check(last_sense != null && last_sense.cycle > array_end.cycle,
             "the read after the last suspend reached the die inside the program");
    bound_judge("read after the last suspend, from the program's array end", reads[2], array_end.cycle,
                longint'(fw.ltim[6]) + bound_read());
  endtask

  function automatic bit bound_defaults(string name);
    case (name)
      "bound_aged_program", "bound_max_count": max_cycles = 800_000;
      "bound_aged_erase": max_cycles = 1_400_000;
      "bound_cache_empty", "bound_cache_handed": max_cycles = 1_400_000;
      "bound_chain_staged": max_cycles = 1_600_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic bound_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "bound_aged_program": test_bound_aged(1'b0);
      "bound_aged_erase": test_bound_aged(1'b1);
      "bound_cache_empty": test_bound_cache_empty();
      "bound_chain_staged": test_bound_chain_staged();
      "bound_cache_handed": test_bound_cache_handed();
      "bound_max_count": test_bound_max_count();
      default: found = 1'b0;
    endcase
  endtask
