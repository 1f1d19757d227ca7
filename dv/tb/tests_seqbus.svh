// Bus time of suspended writes, included into tb_top

  localparam int RESUME_POLLS_MAX = 4;

  // A program is suspended once for one read and then resumed. The resumed
  // program must be polled only near its end, because every poll before it
  // takes bus time from the other LUNs. We count the 78h polls of the LUN
  // from the resume to the end of the program on the die.
  task automatic test_resume_polls(bit erase);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    int entry_polls;
    int resume_polls;
    longint last_poll;
    nfc_cmd write_cmd;
    nfc_cmd read_cmd;
    susp_entry_t start;
    susp_windows windows;
    ch = 5;
    tgt = 2;
    lunsel = 1;
    susp_slow_dies();
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.trace_status = 1;
    bring_up();
    susp_configure(4000, 1, 1, 4_000_000);
    void'(susp_preload(ch, tgt, lunsel, 12'h220, 1, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    if (erase) write_cmd = fw.new_cmd(OP_ERASE, ch, tgt, lunsel, 20'h07600, 4'h0);
    else write_cmd = make_program(ch, tgt, lunsel, 20'h07605);
    fw.submit(write_cmd);
    susp_wait_for(erase ? mnf_nand_pkg::TR_ERASE : mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, 0, 40_000, start);
    if (start == null) return;

    read_cmd = make_read(ch, tgt, lunsel, rows[0], 4'h1);
    fw.post(read_cmd);
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check_trace();

    windows = susp_scan(ch, tgt, lunsel, start, erase ? 8'hd0 : 8'h10);
    sb.check(windows.suspends.size() == 1 && windows.resumes.size() == 1,
             $sformatf("%0d suspends and %0d resumes, one of each expected", windows.suspends.size(),
                       windows.resumes.size()));
    sb.check(read_cmd.done_cycle != 0 && read_cmd.done_cycle < write_cmd.done_cycle,
             "the read did not complete inside the suspended write");
    if (windows.resumes.size() != 1 || windows.suspends.size() != 1) return;

    // Polls while entering the suspend and after the resume
    entry_polls = 0;
    resume_polls = 0;
    last_poll = -1;
    foreach (sb.kept_trace[i]) begin
      susp_entry_t entry;
      entry = sb.kept_trace[i];
      if (entry.kind != mnf_nand_pkg::TR_STATUS_EN || !susp_on_lun(entry, ch, tgt, lunsel)) continue;
      if (entry.cycle > windows.suspends[0] && windows.reads.size() != 0 && entry.cycle < windows.reads[0])
        entry_polls++;
      if (entry.cycle > windows.resumes[0]) begin
        resume_polls++;
        if (entry.cycle > last_poll) last_poll = entry.cycle;
      end
    end
    $display("RESUME %s: %0d polls entering the suspend, %0d polls from the resume at %0d to the end at %0d, last poll at %0d",
             erase ? "erase" : "program", entry_polls, resume_polls, windows.resumes[0], windows.done, last_poll);
    sb.check(resume_polls >= 1, "no poll after the resume");
    sb.check(resume_polls <= RESUME_POLLS_MAX,
             $sformatf("%0d polls of the resumed %s, at most %0d expected", resume_polls,
                       erase ? "erase" : "program", RESUME_POLLS_MAX));
    sb.check(last_poll >= windows.done, "the last poll came before the end of the resumed operation");
  endtask

  function automatic bit seqbus_defaults(string name);
    case (name)
      "resume_polls", "resume_polls_erase": max_cycles = 800_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic seqbus_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "resume_polls": test_resume_polls(1'b0);
      "resume_polls_erase": test_resume_polls(1'b1);
      default: found = 1'b0;
    endcase
  endtask
