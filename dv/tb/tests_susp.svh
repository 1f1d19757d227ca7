// Suspend, aging, barrier, cache and multi-plane corner cases, included into tb_top

  localparam bit [15:0] SUSP_R_MIN_TIME = 16'h0200;
  localparam bit [15:0] SUSP_R_MAX_COUNT = 16'h0204;
  localparam bit [15:0] SUSP_R_READS = 16'h0208;
  localparam bit [15:0] SUSP_R_AGING = 16'h020c;

  localparam longint SUSP_T_PROG = 60_000;
  localparam longint SUSP_T_BERS = 60_000;

  typedef mnf_nand_pkg::mnf_nand_trace susp_entry_t;

  // Register setup, after bring_up so that the channels are already in NV-DDR3
  task automatic susp_configure(int min_time, int max_count, int reads, int aging);
    fw.write_reg(SUSP_R_MIN_TIME, 32'(min_time));
    fw.write_reg(SUSP_R_MAX_COUNT, 32'(max_count));
    fw.write_reg(SUSP_R_READS, 32'(reads));
    fw.write_reg(SUSP_R_AGING, 32'(aging));
  endtask

  // Long array times so that reads can arrive while a program or erase runs
  task automatic susp_slow_dies();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_prog = SUSP_T_PROG;
    cfg.t_bers = SUSP_T_BERS;
    fw.ltim[1] = 32'(SUSP_T_PROG);
    fw.ltim[2] = 32'(SUSP_T_BERS);
    fw.ctrl_value = 32'h7;
  endtask

  function automatic bit susp_on_lun(susp_entry_t entry, int ch, int tgt, int lunsel);
    return entry.channel == ch && entry.target == tgt && entry.lun == lunsel;
  endfunction

  // First kept entry of a kind on a LUN at or after a cycle, or null
  function automatic susp_entry_t susp_find(mnf_nand_pkg::trace_kind_e kind, int ch, int tgt, int lunsel,
                                            longint from);
    susp_entry_t found;
    found = null;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.kind != kind || !susp_on_lun(entry, ch, tgt, lunsel) || entry.cycle < from) continue;
      if (found == null || entry.cycle < found.cycle) found = entry;
    end
    return found;
  endfunction

  task automatic susp_wait_for(mnf_nand_pkg::trace_kind_e kind, int ch, int tgt, int lunsel, longint from,
                               int max_wait, output susp_entry_t found);
    int waited;
    waited = 0;
    found = null;
    while (waited < max_wait) begin
      fw.wait_cycles(50);
      waited += 50;
      sb.check_trace();
      found = susp_find(kind, ch, tgt, lunsel, from);
      if (found != null) break;
    end
    sb.check(found != null, $sformatf("no %s on ch%0d t%0d l%0d within %0d cycles", kind.name(), ch, tgt,
                                      lunsel, max_wait));
  endtask

  // Suspend windows of one write, from its confirm to its array end
  class susp_windows;
    longint confirm;
    longint done;
    longint busy;
    longint suspends[$];
    longint resumes[$];
    longint reads[$];
    int reads_in[$];
    int reads_outside;
    int idle_suspends;
  endclass

  function automatic susp_windows susp_scan(int ch, int tgt, int lunsel, susp_entry_t start,
                                            bit [7:0] done_op);
    susp_windows result;
    susp_entry_t done;
    result = new();
    result.confirm = start.cycle;
    done = null;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.kind != mnf_nand_pkg::TR_DONE || entry.opcode != done_op) continue;
      if (!susp_on_lun(entry, ch, tgt, lunsel) || entry.cycle <= start.cycle) continue;
      if (done == null || entry.cycle < done.cycle) done = entry;
    end
    sb.check(done != null, $sformatf("ch%0d t%0d l%0d: no end of the operation confirmed at %0d", ch, tgt,
                                     lunsel, start.cycle));
    if (done == null) return result;
    result.done = done.cycle;
    result.busy = done.busy_cycles;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (!susp_on_lun(entry, ch, tgt, lunsel) || entry.cycle <= result.confirm || entry.cycle > result.done)
        continue;
      case (entry.kind)
        mnf_nand_pkg::TR_SUSPEND: begin
          if (entry.text == "") result.suspends.push_back(entry.cycle);
          else result.idle_suspends++;
        end
        mnf_nand_pkg::TR_RESUME: if (entry.text == "") result.resumes.push_back(entry.cycle);
        mnf_nand_pkg::TR_READ, mnf_nand_pkg::TR_READ_MP, mnf_nand_pkg::TR_CACHE_READ:
          result.reads.push_back(entry.cycle);
        default: ;
      endcase
    end
    result.suspends.sort();
    result.resumes.sort();
    result.reads.sort();
    foreach (result.suspends[s]) begin
      int count;
      count = 0;
      foreach (result.reads[r]) begin
        if (result.reads[r] > result.suspends[s] &&
            (s >= result.resumes.size() || result.reads[r] < result.resumes[s]))
          count++;
      end
      result.reads_in.push_back(count);
    end
    result.reads_outside = result.reads.size();
    foreach (result.reads_in[s]) result.reads_outside -= result.reads_in[s];
    $display("SUSP ch%0d t%0d l%0d: confirm %0d, end %0d (array busy %0d), %0d suspends, %0d resumes, %0d reads inside",
             ch, tgt, lunsel, result.confirm, result.done, result.busy, result.suspends.size(),
             result.resumes.size(), result.reads.size());
    foreach (result.suspends[s])
      $display("SUSP   suspend at %0d (%0d after the confirm), resume at %0d, %0d reads", result.suspends[s],
               result.suspends[s] - result.confirm, s < result.resumes.size() ? result.resumes[s] : -1,
               result.reads_in[s]);
    return result;
  endfunction

  // Pages to read, outside every block a test writes
  function automatic int susp_preload(int ch, int tgt, int lunsel, int block, int count, ref int rows[$]);
    for (int i = 0; i < count; i++) begin
      int row;
      row = (block << 8) + 16 * i + 3;
      void'(model.preload(ch, tgt, lunsel, row));
      rows.push_back(row);
    end
    return count;
  endfunction

  // A read served inside the suspension of a program or erase, finished
  // before it. The write starts first, its confirm is seen on the die, and
  // then the reads are posted. With reads_per_suspend 1 and max_count 2, three
  // reads give two suspends of one read each, and the third read waits for the
  // end of the write.
  // The minimum time is checked only with check_min, from the die's confirm,
  // so that the other rules of these tests show on their own.
  task automatic test_susp_write_read(bit erase, int reads, int min_time, int max_count, int per_suspend,
                                      bit check_min);
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    nfc_cmd write_cmd;
    nfc_cmd read_cmds[$];
    susp_entry_t start;
    susp_windows windows;
    int served_first;
    ch = 2;
    tgt = 3;
    lunsel = 0;
    susp_slow_dies();
    bring_up();
    susp_configure(min_time, max_count, per_suspend, 4_000_000);
    void'(susp_preload(ch, tgt, lunsel, 12'h200, reads, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    if (erase) write_cmd = fw.new_cmd(OP_ERASE, ch, tgt, lunsel, 20'h07300, 4'h0);
    else write_cmd = make_program(ch, tgt, lunsel, 20'h07305);
    fw.submit(write_cmd);
    susp_wait_for(erase ? mnf_nand_pkg::TR_ERASE : mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, 0, 40_000, start);
    if (start == null) return;

    foreach (rows[i]) begin
      nfc_cmd cmd;
      cmd = make_read(ch, tgt, lunsel, rows[i], 4'(1 << (i % 4)));
      fw.post(cmd);
      read_cmds.push_back(cmd);
    end
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check_trace();

    windows = susp_scan(ch, tgt, lunsel, start, erase ? 8'hd0 : 8'h10);
    sb.check(windows.suspends.size() >= 1, "no suspend although reads were queued behind a running write");
    sb.check(windows.suspends.size() <= max_count,
             $sformatf("%0d suspends of one operation, SUSP_MAX_COUNT is %0d", windows.suspends.size(), max_count));
    sb.check(windows.resumes.size() == windows.suspends.size(),
             $sformatf("%0d suspends but %0d resumes", windows.suspends.size(), windows.resumes.size()));
    foreach (windows.suspends[s]) begin
      if (check_min)
        sb.check(windows.suspends[s] - windows.confirm >= min_time,
                 $sformatf("suspend %0d cycles after the confirm, SUSP_MIN_TIME is %0d",
                           windows.suspends[s] - windows.confirm, min_time));
      sb.check(windows.reads_in[s] <= per_suspend,
               $sformatf("%0d reads in one suspend, SUSP_READS is %0d", windows.reads_in[s], per_suspend));
      sb.check(windows.reads_in[s] >= 1, "a suspend served no read");
    end
    sb.check(windows.reads_outside == 0,
             $sformatf("%0d reads reached the LUN while its write ran and was not suspended", windows.reads_outside));
    sb.check(windows.busy >= (erase ? SUSP_T_BERS : SUSP_T_PROG),
             $sformatf("array busy %0d cycles, shorter than the die time", windows.busy));

    // Served reads complete before the write, the rest after it
    served_first = 0;
    foreach (read_cmds[i]) if (read_cmds[i].done_cycle < write_cmd.done_cycle) served_first++;
    sb.check(served_first >= 1, "no read completed before the suspended write");
    sb.check(served_first == windows.reads.size(),
             $sformatf("%0d reads completed before the write, the die served %0d inside it", served_first,
                       windows.reads.size()));
    if (reads > max_count * per_suspend)
      sb.check(windows.reads.size() == max_count * per_suspend,
               $sformatf("%0d reads inside the write, %0d expected with every suspend used", windows.reads.size(),
                         max_count * per_suspend));
    else
      sb.check(windows.reads.size() == reads,
               $sformatf("%0d of %0d reads served inside the write", windows.reads.size(), reads));
  endtask

  // Resume with nothing left to serve: one issuable read and one read of the
  // page under program, which is held. The LUN resumes after the one read.
  task automatic test_susp_resume_idle();
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    nfc_cmd write_cmd;
    nfc_cmd held;
    nfc_cmd free_read;
    susp_entry_t start;
    susp_entry_t free_data;
    susp_windows windows;
    ch = 6;
    tgt = 1;
    lunsel = 1;
    susp_slow_dies();
    bring_up();
    susp_configure(2000, 4, 4, 4_000_000);
    void'(susp_preload(ch, tgt, lunsel, 12'h210, 1, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    write_cmd = make_program(ch, tgt, lunsel, 20'h07405);
    fw.submit(write_cmd);
    susp_wait_for(mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, 0, 40_000, start);
    if (start == null) return;
    // The free read goes first, because a held read at the head of the
    // LUN's list holds the reads behind it as well
    free_read = make_read(ch, tgt, lunsel, rows[0], 4'h2);
    held = make_read(ch, tgt, lunsel, 20'h07405, 4'hf);
    fw.post(free_read);
    fw.post(held);
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check_trace();

    windows = susp_scan(ch, tgt, lunsel, start, 8'h10);
    sb.check(windows.suspends.size() == 1, $sformatf("%0d suspends, expected one", windows.suspends.size()));
    sb.check(windows.resumes.size() == 1, $sformatf("%0d resumes, expected one", windows.resumes.size()));
    sb.check(windows.reads.size() == 1, $sformatf("%0d reads served during the program, expected the free one only",
                                                  windows.reads.size()));
    if (windows.resumes.size() == 1 && windows.reads.size() == 1) begin
      // The resume follows the end of the one read's data, with no more reads to serve
      free_data = susp_find(mnf_nand_pkg::TR_DATA_OUT, ch, tgt, lunsel, windows.reads[0]);
      sb.check(free_data != null && free_data.cycle <= windows.resumes[0],
               "resume before the served read's data left the LUN");
      if (free_data != null)
        $display("SUSP resume %0d cycles after the served read's data", windows.resumes[0] - free_data.cycle);
      sb.check(free_data != null && windows.resumes[0] - free_data.cycle <= 2_000,
               "the LUN stayed suspended with no issuable read");
    end
    sb.check(free_read.done_cycle < write_cmd.done_cycle, "the free read did not complete before the program");
    sb.check(held.done_cycle > write_cmd.done_cycle, "the held read completed before its program");
  endtask

  // A read of the page under program is held and never triggers a suspend
  task automatic test_susp_held_read();
    int ch;
    int tgt;
    int lunsel;
    nfc_cmd write_cmd;
    nfc_cmd held[$];
    susp_entry_t start;
    susp_entry_t read_entry;
    susp_windows windows;
    ch = 1;
    tgt = 5;
    lunsel = 0;
    susp_slow_dies();
    bring_up();
    susp_configure(0, 4, 4, 4_000_000);
    sb.check_trace();
    sb.keep_trace = 1;

    write_cmd = make_program(ch, tgt, lunsel, 20'h07507);
    fw.submit(write_cmd);
    susp_wait_for(mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, 0, 40_000, start);
    if (start == null) return;
    for (int i = 0; i < 3; i++) begin
      nfc_cmd cmd;
      cmd = make_read(ch, tgt, lunsel, 20'h07507, 4'(1 << i));
      fw.post(cmd);
      held.push_back(cmd);
    end
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check_trace();

    windows = susp_scan(ch, tgt, lunsel, start, 8'h10);
    sb.check(windows.suspends.size() == 0 && windows.idle_suspends == 0,
             $sformatf("a held read triggered %0d suspends", windows.suspends.size() + windows.idle_suspends));
    read_entry = susp_find(mnf_nand_pkg::TR_READ, ch, tgt, lunsel, start.cycle);
    sb.check(read_entry != null && read_entry.cycle > windows.done, "a held read reached the die before its program ended");
    foreach (held[i]) sb.check(held[i].done_cycle > write_cmd.done_cycle, "a held read completed before its program");
  endtask

  // Aging: a write queued behind a stream of reads goes within AGING_LIMIT.
  // On the die it is suspended for the reads still queued, like any write.
  localparam int SUSP_AGING_LIMIT = 20_000;

  task automatic test_susp_aging(bit erase);
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    nfc_cmd write_cmd;
    longint posted;
    susp_entry_t start;
    susp_entry_t data_in;
    susp_windows windows;
    longint waited;
    longint bound;
    ch = 5;
    tgt = 2;
    lunsel = 1;
    susp_slow_dies();
    bring_up();
    susp_configure(0, 4, 4, SUSP_AGING_LIMIT);
    void'(susp_preload(ch, tgt, lunsel, 12'h220, 8, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    // Three reads, the write, then a read stream that outlasts the limit
    for (int i = 0; i < 3; i++) fw.post(make_read(ch, tgt, lunsel, rows[i], 4'h1));
    fw.doorbell(0);
    fw.wait_cycles(200);
    if (erase) write_cmd = fw.new_cmd(OP_ERASE, ch, tgt, lunsel, 20'h07600, 4'h0);
    else write_cmd = make_program(ch, tgt, lunsel, 20'h07605);
    fw.submit(write_cmd);
    posted = sb.cycle;
    for (int i = 0; i < 40; i++) begin
      fw.post(make_read(ch, tgt, lunsel, rows[i % 8], 4'(1 << (i % 4))));
      if (i % 8 == 7) fw.doorbell(0);
    end
    fw.doorbell(0);
    fw.wait_idle(1_000_000);
    sb.check_trace();

    start = susp_find(erase ? mnf_nand_pkg::TR_ERASE : mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, 0);
    sb.check(start != null, "the write never reached the die");
    if (start == null) return;
    windows = susp_scan(ch, tgt, lunsel, start, erase ? 8'hd0 : 8'h10);

    // Reads still queue behind the aged write, so it is suspended, at most
    // SUSP_MAX_COUNT times for SUSP_READS reads each
    sb.check(windows.suspends.size() >= 1, "the aged write was never suspended for the reads queued behind it");
    sb.check(windows.suspends.size() + windows.idle_suspends <= 4,
             $sformatf("the aged write was suspended %0d times, maximum 4",
                       windows.suspends.size() + windows.idle_suspends));
    foreach (windows.reads_in[k])
      sb.check(windows.reads_in[k] <= 4, $sformatf("suspension %0d served %0d reads, limit 4", k, windows.reads_in[k]));
    sb.check(windows.reads_outside == 0, $sformatf("%0d reads reached the LUN outside a suspension of the aged write",
                                                   windows.reads_outside));

    // The write's first bus cycle: its data burst for a program, the confirm for an erase
    if (erase) begin
      waited = start.cycle - longint'(posted);
    end else begin
      data_in = susp_find(mnf_nand_pkg::TR_DATA_IN, ch, tgt, lunsel, 0);
      sb.check(data_in != null, "no program data on the die");
      if (data_in == null) return;
      waited = data_in.start_cycle - longint'(posted);
    end

    // Bound: the limit, one read already running (tR and a codeword), and
    // the staging of a page at four bytes a cycle twice over (AXI and encoder)
    bound = SUSP_AGING_LIMIT + 2_000 + 1_152 + 2 * 4_608 + 1_000;
    $display("SUSP aging: the %s started %0d cycles after its doorbell, limit %0d, bound %0d", erase ? "erase" : "program",
             waited, SUSP_AGING_LIMIT, bound);
    sb.check(waited <= bound, $sformatf("the write waited %0d cycles behind reads, bound %0d", waited, bound));
  endtask

  // Mode switch with commands queued and suspend on. The barrier must resume
  // the suspended LUN, let its program finish, send Set Features to every
  // target, and then run every command that waited behind it.
  task automatic test_susp_mode_switch();
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    int other_rows[$];
    nfc_cmd write_cmd;
    nfc_cmd mode_cmd;
    nfc_cmd queued[$];
    susp_entry_t start;
    susp_entry_t suspend;
    susp_windows windows;
    longint first_feature;
    int features;
    ch = 4;
    tgt = 1;
    lunsel = 0;
    susp_slow_dies();
    bring_up();
    susp_configure(1000, 4, 1, 4_000_000);
    void'(susp_preload(ch, tgt, lunsel, 12'h230, 4, rows));
    void'(susp_preload(ch, 3, 1, 12'h231, 4, other_rows));
    sb.check_trace();
    sb.keep_trace = 1;

    write_cmd = make_program(ch, tgt, lunsel, 20'h07705);
    fw.submit(write_cmd);
    susp_wait_for(mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, 0, 40_000, start);
    if (start == null) return;
    foreach (rows[i]) begin
      nfc_cmd cmd;
      cmd = make_read(ch, tgt, lunsel, rows[i], 4'h1);
      fw.post(cmd);
      queued.push_back(cmd);
    end
    fw.doorbell(0);
    susp_wait_for(mnf_nand_pkg::TR_SUSPEND, ch, tgt, lunsel, start.cycle, 20_000, suspend);
    if (suspend == null) return;

    // The switch, and traffic on the same channel behind it
    mode_cmd = fw.new_cmd(OP_MODE_SWITCH, ch, 0, 0, 0, 4'h0);
    fw.submit(mode_cmd);
    foreach (other_rows[i]) begin
      nfc_cmd cmd;
      cmd = make_read(ch, 3, 1, other_rows[i], 4'hf);
      fw.post(cmd);
      queued.push_back(cmd);
    end
    fw.doorbell(0);
    queued.push_back(make_program(ch, 6, 0, 20'h07805));
    fw.submit(queued[$]);
    fw.wait_idle(800_000);
    sb.check_trace();

    windows = susp_scan(ch, tgt, lunsel, start, 8'h10);
    first_feature = -1;
    features = 0;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.kind != mnf_nand_pkg::TR_SET_FEAT || entry.channel != ch || entry.cycle < start.cycle) continue;
      features++;
      if (first_feature < 0 || entry.cycle < first_feature) first_feature = entry.cycle;
    end
    $display("SUSP mode switch: %0d Set Features on channel %0d, the first at %0d; program ended at %0d",
             features, ch, first_feature, windows.done);
    sb.check(features >= 8, $sformatf("%0d Set Features on channel %0d, expected one per target", features, ch));
    sb.check(windows.resumes.size() == windows.suspends.size(), "the suspended LUN was not resumed");
    sb.check(first_feature > windows.done, "Set Features went out before the suspended program ended");
    foreach (windows.resumes[r])
      sb.check(windows.resumes[r] < first_feature, "a resume came after the switch");

    // Nothing starts on the channel between the barrier's last suspend state and the switch
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.channel != ch || entry.cycle <= mode_cmd.submit_cycle || entry.cycle >= first_feature) continue;
      sb.check(entry.kind != mnf_nand_pkg::TR_SUSPEND, $sformatf("suspend at %0d behind the mode switch", entry.cycle));
    end
    foreach (queued[i])
      sb.check(queued[i].got_status == ST_OK, $sformatf("%s: status %02h behind the mode switch",
                                                        queued[i].describe(), queued[i].got_status));
    sb.check(mode_cmd.got_status == ST_OK, $sformatf("mode switch status %02h", mode_cmd.got_status));
  endtask

  // Cache program stream on one LUN with reads to it and to its channel
  // neighbours, suspend on (design review, case 6); with check_suspend the
  // same stream also checks that no suspend reaches the LUN while a program
  // page waits in its cache register (case 14)
  task automatic test_susp_cache_program(bit check_suspend);
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    int neighbour_rows[$];
    int cache_programs;
    ch = 3;
    tgt = 4;
    lunsel = 0;
    susp_slow_dies();
    bring_up();
    susp_configure(check_suspend ? 0 : 2000, 4, 2, 4_000_000);
    void'(susp_preload(ch, tgt, lunsel, 12'h240, 6, rows));
    void'(susp_preload(ch, tgt, 1, 12'h241, 4, neighbour_rows));
    void'(susp_preload(ch, 5, 0, 12'h242, 4, neighbour_rows));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int page = 0; page < 8; page++) fw.post(make_program(ch, tgt, lunsel, 20'h07900 + page));
    fw.doorbell(1);
    for (int i = 0; i < 12; i++) begin
      fw.wait_cycles(3_000);
      if (i % 2 == 0) fw.post(make_read(ch, tgt, lunsel, rows[i / 2], 4'(1 << (i % 4))));
      else fw.post(make_read(ch, i % 4 == 1 ? tgt : 5, i % 4 == 1 ? 1 : 0, neighbour_rows[i / 2 % 8], 4'hf));
      fw.doorbell(0);
    end
    fw.wait_idle(2_000_000);
    sb.check_trace();

    cache_programs = 0;
    foreach (sb.kept_trace[i])
      if (sb.kept_trace[i].kind == mnf_nand_pkg::TR_CACHE_PROGRAM && susp_on_lun(sb.kept_trace[i], ch, tgt, lunsel))
        cache_programs++;
    $display("SUSP cache program: %0d pages went out with 15h", cache_programs);
    sb.check(cache_programs >= 1, "no cache program reached the die, so the case was not exercised");
    sb.check(mnf_nand_pkg::error_count("cache_hazard") == 0, "a read overwrote a cache register holding program data");

    // The cache register holds a page from the confirm of a page sent behind
    // a running 15h page until that running page ends. A 15h page alone in
    // its array may be suspended.
    if (check_suspend) begin
      foreach (sb.kept_trace[i]) begin
        susp_entry_t entry;
        entry = sb.kept_trace[i];
        if (entry.kind != mnf_nand_pkg::TR_SUSPEND || entry.text != "" || !susp_on_lun(entry, ch, tgt, lunsel))
          continue;
        foreach (sb.kept_trace[j]) begin
          susp_entry_t running;
          susp_entry_t done;
          susp_entry_t behind;
          running = sb.kept_trace[j];
          if (running.kind != mnf_nand_pkg::TR_CACHE_PROGRAM || !susp_on_lun(running, ch, tgt, lunsel) ||
              running.cycle >= entry.cycle)
            continue;
          done = bound_row_entry(mnf_nand_pkg::TR_DONE, ch, tgt, lunsel, int'(running.row));
          if (done != null && done.cycle <= entry.cycle) continue;
          behind = bound_confirm(ch, tgt, lunsel, running.cycle + 1);
          sb.check(behind == null || behind.cycle > entry.cycle,
                   $sformatf("suspend at %0d with row %05h in the cache register behind row %05h", entry.cycle,
                             behind == null ? 0 : behind.row, running.row));
        end
      end
    end
  endtask

  // A read suspends a program while a cache read is pending (requirements,
  // corner cases). Sequential reads of one LUN are cache-read candidates,
  // a program of the LUN runs, and more reads arrive while it runs.
  task automatic test_susp_cache_read();
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    nfc_cmd write_cmd;
    susp_entry_t start;
    susp_windows windows;
    int cache_reads;
    ch = 7;
    tgt = 6;
    lunsel = 1;
    susp_slow_dies();
    bring_up();
    susp_configure(2000, 4, 2, 4_000_000);
    for (int page = 0; page < 8; page++) begin
      void'(model.preload(ch, tgt, lunsel, 20'h25000 + page));
      rows.push_back(20'h25000 + page);
    end
    sb.check_trace();
    sb.keep_trace = 1;

    foreach (rows[i]) if (i < 4) fw.post(make_read(ch, tgt, lunsel, rows[i], 4'hf));
    fw.doorbell(0);
    write_cmd = make_program(ch, tgt, lunsel, 20'h07a05);
    fw.submit(write_cmd);
    susp_wait_for(mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, 0, 80_000, start);
    if (start == null) return;
    foreach (rows[i]) if (i >= 4) fw.post(make_read(ch, tgt, lunsel, rows[i], 4'hf));
    fw.doorbell(0);
    fw.wait_idle(800_000);
    sb.check_trace();

    windows = susp_scan(ch, tgt, lunsel, start, 8'h10);
    sb.check(windows.suspends.size() >= 1, "no suspend for the reads behind the program");
    cache_reads = 0;
    foreach (sb.kept_trace[i])
      if (sb.kept_trace[i].kind == mnf_nand_pkg::TR_CACHE_READ && susp_on_lun(sb.kept_trace[i], ch, tgt, lunsel))
        cache_reads++;
    $display("SUSP cache read: %0d cache read confirms on the LUN", cache_reads);
    sb.check(cache_reads >= 1, "no cache read reached the die, so no cache read was pending");
  endtask

  // Count of one trace kind on a LUN
  function automatic int susp_count(mnf_nand_pkg::trace_kind_e kind, int ch, int tgt, int lunsel);
    int count;
    count = 0;
    foreach (sb.kept_trace[i])
      if (sb.kept_trace[i].kind == kind && susp_on_lun(sb.kept_trace[i], ch, tgt, lunsel)) count++;
    return count;
  endfunction

  // Six reads of one LUN queued together run as one cache read chain: the
  // first page with 30h, the other five with 31h, each sensed while the page
  // before it is read out, and one 3Fh for the last page. The sequential
  // variant reads consecutive pages, the other one scattered rows and
  // codeword masks with holes. The reads are checked against the reference
  // model like every completion. The other LUN of the target reads beside
  // the chain, so that its polls change the die's selected LUN.
  task automatic test_cache_read_chain(bit sequential);
    localparam int READS = 6;
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    int other_rows[$];
    bit [3:0] masks[READS] = '{4'hf, 4'b0110, 4'b1000, 4'b0101, 4'hf, 4'b1011};
    nfc_cmd reads[$];
    int plain_reads;
    int cache_reads;
    int cache_ends;
    int order_ok;
    ch = 1;
    tgt = 5;
    lunsel = 0;
    bring_up();
    for (int i = 0; i < READS; i++) begin
      int row;
      row = sequential ? 20'h26000 + i : 20'h26000 + 20'h105 * i;
      void'(model.preload(ch, tgt, lunsel, row));
      rows.push_back(row);
    end
    void'(susp_preload(ch, tgt, 1, 12'h270, 2, other_rows));
    sb.check_trace();
    sb.keep_trace = 1;

    foreach (rows[i]) begin
      nfc_cmd cmd;
      cmd = make_read(ch, tgt, lunsel, rows[i], sequential ? 4'hf : masks[i]);
      fw.post(cmd);
      reads.push_back(cmd);
    end
    foreach (other_rows[i]) fw.post(make_read(ch, tgt, 1, other_rows[i], 4'hf));
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check_trace();

    plain_reads = susp_count(mnf_nand_pkg::TR_READ, ch, tgt, lunsel);
    cache_reads = susp_count(mnf_nand_pkg::TR_CACHE_READ, ch, tgt, lunsel);
    cache_ends = susp_count(mnf_nand_pkg::TR_CACHE_END, ch, tgt, lunsel);
    $display("CACHE %s: %0d page reads, %0d cache reads, %0d 3Fh", sequential ? "sequential" : "random",
             plain_reads, cache_reads, cache_ends);
    sb.check(plain_reads == 1, $sformatf("%0d page reads (30h), expected 1", plain_reads));
    sb.check(cache_reads == READS - 1, $sformatf("%0d cache reads (31h), expected %0d", cache_reads, READS - 1));
    sb.check(cache_ends == 1, $sformatf("%0d 3Fh, expected 1", cache_ends));

    // The die senses the rows in the posted order
    order_ok = 1;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (!susp_on_lun(entry, ch, tgt, lunsel)) continue;
      if (entry.kind != mnf_nand_pkg::TR_READ && entry.kind != mnf_nand_pkg::TR_CACHE_READ) continue;
      if (rows.size() == 0 || entry.row != rows[0]) order_ok = 0;
      if (rows.size() != 0) void'(rows.pop_front());
    end
    sb.check(order_ok && rows.size() == 0, "the die did not sense the rows in the posted order");
    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK, $sformatf("read %0d completed with status %02h", i,
                                                        reads[i].got_status));
  endtask

  // Eight programs of consecutive pages of one LUN, queued together, go as
  // cache programs (15h) and read back through the reference model.
  task automatic test_cache_program_chain();
    localparam int PAGES = 8;
    int ch;
    int tgt;
    int lunsel;
    int cache_programs;
    ch = 6;
    tgt = 1;
    lunsel = 1;
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;
    for (int page = 0; page < PAGES; page++) fw.post(make_program(ch, tgt, lunsel, 20'h07b00 + page));
    fw.doorbell(1);
    fw.wait_idle(600_000);
    for (int page = 0; page < PAGES; page++) fw.post(make_read(ch, tgt, lunsel, 20'h07b00 + page, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check_trace();
    cache_programs = susp_count(mnf_nand_pkg::TR_CACHE_PROGRAM, ch, tgt, lunsel);
    $display("CACHE program: %0d pages with 15h of %0d", cache_programs, PAGES);
    sb.check(cache_programs >= PAGES - 1,
             $sformatf("%0d cache programs (15h), expected at least %0d", cache_programs, PAGES - 1));
  endtask

  // Four-plane program and erase groups on one LUN while the other LUN of
  // its target is busy with reads. The die fails any address or data of
  // the other LUN between a group's first 80h and its 10h.
  task automatic test_susp_mp_other_lun();
    int ch;
    int tgt;
    int rows[$];
    int full_programs;
    int full_erases;
    int members;
    ch = 5;
    tgt = 2;
    bring_up();
    void'(susp_preload(ch, tgt, 1, 12'h250, 8, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    // Erase groups of blocks 0x080 to 0x087, programs of their first pages
    for (int group = 0; group < 2; group++)
      for (int plane = 0; plane < 4; plane++)
        fw.post(fw.new_cmd(OP_ERASE, ch, tgt, 0, ((12'h080 + 4 * group + plane) << 8), 4'h0));
    for (int group = 0; group < 2; group++)
      for (int page = 0; page < 2; page++)
        for (int plane = 0; plane < 4; plane++)
          fw.post(make_program(ch, tgt, 0, ((12'h080 + 4 * group + plane) << 8) + page));
    fw.doorbell(1);
    for (int i = 0; i < 24; i++) begin
      fw.post(make_read(ch, tgt, 1, rows[i % 8], 4'(1 << (i % 4))));
      if (i % 4 == 3) begin
        fw.doorbell(0);
        fw.wait_cycles(1_500);
      end
    end
    fw.wait_idle(1_000_000);
    sb.check_trace();

    full_programs = 0;
    full_erases = 0;
    members = 0;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (!susp_on_lun(entry, ch, tgt, 0)) continue;
      if (entry.kind == mnf_nand_pkg::TR_PROGRAM_MP || entry.kind == mnf_nand_pkg::TR_ERASE_MP) members++;
      if ((entry.kind == mnf_nand_pkg::TR_PROGRAM || entry.kind == mnf_nand_pkg::TR_CACHE_PROGRAM) &&
          entry.plane_mask == 4'hf)
        full_programs++;
      if (entry.kind == mnf_nand_pkg::TR_ERASE && entry.plane_mask == 4'hf) full_erases++;
    end
    $display("SUSP multi-plane: %0d four-plane programs, %0d four-plane erases, %0d queued members",
             full_programs, full_erases, members);
    sb.check(full_programs == 4, $sformatf("%0d of 4 program groups reached the die with four planes", full_programs));
    sb.check(full_erases == 2, $sformatf("%0d of 2 erase groups reached the die with four planes", full_erases));
    sb.check(mnf_nand_pkg::error_count("multi_lun") == 0, "the other LUN had a bus phase during a group");
  endtask

  // Reads that arrive while the last page of a cache program chain is in the
  // array suspend it. Three programs of one LUN go as two 15h pages and a
  // last page with 10h, and the reads are posted once that 10h is on the die.
  task automatic test_susp_cache_last();
    localparam int PAGES = 3;
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    nfc_cmd programs[$];
    nfc_cmd reads[$];
    susp_entry_t start;
    susp_windows windows;
    int cache_pages;
    ch = 1;
    tgt = 2;
    lunsel = 0;
    susp_slow_dies();
    bring_up();
    susp_configure(2000, 2, 1, 4_000_000);
    void'(susp_preload(ch, tgt, lunsel, 12'h260, 2, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    for (int page = 0; page < PAGES; page++) begin
      programs.push_back(make_program(ch, tgt, lunsel, 20'h07c00 + page));
      fw.post(programs[$]);
    end
    fw.doorbell(1);
    susp_wait_for(mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, 0, int'(4 * SUSP_T_PROG), start);
    if (start == null) return;
    sb.check(start.row == 20'h07c00 + PAGES - 1,
             $sformatf("the first page with 10h is row %05h, not the last page of the chain", start.row));

    foreach (rows[i]) begin
      reads.push_back(make_read(ch, tgt, lunsel, rows[i], 4'(1 << i)));
      fw.post(reads[$]);
    end
    fw.doorbell(0);
    fw.wait_idle(600_000);
    sb.check_trace();

    cache_pages = susp_count(mnf_nand_pkg::TR_CACHE_PROGRAM, ch, tgt, lunsel);
    $display("SUSP cache chain: %0d pages with 15h before the last page", cache_pages);
    sb.check(cache_pages == PAGES - 1, $sformatf("%0d pages with 15h, expected %0d", cache_pages, PAGES - 1));
    windows = susp_scan(ch, tgt, lunsel, start, 8'h10);
    sb.check(windows.suspends.size() >= 1, "the last page of the chain was never suspended");
    sb.check(windows.resumes.size() == windows.suspends.size(),
             $sformatf("%0d suspends but %0d resumes", windows.suspends.size(), windows.resumes.size()));
    foreach (reads[i])
      sb.check(reads[i].done_cycle != 0 && reads[i].done_cycle < programs[PAGES - 1].done_cycle,
               $sformatf("read %0d did not complete before the last page", i));
    sb.check(mnf_nand_pkg::error_count("cache_hazard") == 0, "a read overwrote a cache register holding program data");
  endtask

  function automatic bit susp_defaults(string name);
    case (name)
      "susp_program_read", "susp_erase_read", "susp_many_reads", "susp_resume_idle", "susp_held_read",
          "susp_min_time", "susp_erase_min_time":
        max_cycles = 800_000;
      "susp_program_aging", "susp_erase_aging": max_cycles = 1_200_000;
      "susp_mode_switch": max_cycles = 1_200_000;
      "susp_dr6_cache_program", "susp_dr14_cache_suspend", "susp_cache_read": max_cycles = 2_000_000;
      "susp_mp_other_lun": max_cycles = 1_200_000;
      "susp_cache_last": max_cycles = 1_200_000;
      "cache_read_seq", "cache_read_random": max_cycles = 800_000;
      "cache_program": max_cycles = 1_500_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic susp_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "susp_program_read": test_susp_write_read(1'b0, 3, 4000, 2, 1, 1'b0);
      "susp_erase_read": test_susp_write_read(1'b1, 3, 4000, 2, 1, 1'b0);
      "susp_many_reads": test_susp_write_read(1'b0, 4, 2000, 1, 4, 1'b0);
      "susp_min_time": test_susp_write_read(1'b0, 3, 4000, 2, 1, 1'b1);
      "susp_erase_min_time": test_susp_write_read(1'b1, 3, 4000, 2, 1, 1'b1);
      "susp_resume_idle": test_susp_resume_idle();
      "susp_held_read": test_susp_held_read();
      "susp_program_aging": test_susp_aging(1'b0);
      "susp_erase_aging": test_susp_aging(1'b1);
      "susp_mode_switch": test_susp_mode_switch();
      "susp_dr6_cache_program": test_susp_cache_program(1'b0);
      "susp_dr14_cache_suspend": test_susp_cache_program(1'b1);
      "susp_cache_read": test_susp_cache_read();
      "susp_mp_other_lun": test_susp_mp_other_lun();
      "susp_cache_last": test_susp_cache_last();
      "cache_read_seq": test_cache_read_chain(1'b1);
      "cache_read_random": test_cache_read_chain(1'b0);
      "cache_program": test_cache_program_chain();
      default: found = 1'b0;
    endcase
  endtask
