// Cache-program chains of four-plane groups, included into tb_top

  // tPROG is short to keep the runs brief, but well above CACHE_LEAD, so
  // that every lead point falls inside the running group's array time.
  localparam longint CP_T_PROG = 40_000;
  localparam int CP_MIN_TIME = 2_000;
  localparam longint CP_LEAD = 28_000;

  // Lead for the cases that need the next group confirmed well before the
  // running one ends
  localparam longint CP_LONG_LEAD = 36_000;
  localparam int CP_BASE = 32'h0e0;

  typedef enum int {
    CP_BEFORE_LEAD,
    CP_STAGING,
    CP_FIRST_PLANE,
    CP_AFTER_15H
  } cp_phase_e;

  task automatic cp_start(longint lead);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    bit [31:0] unused;
    bit slverr;
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = BOUND_T_R;
    cfg.t_prog = CP_T_PROG;
    fw.ltim[0] = 32'(BOUND_T_R);
    fw.ltim[1] = 32'(CP_T_PROG);
    fw.ctrl_value = 32'h7;
    fw.sched_ctrl = 32'h7;
    bring_up();
    susp_configure(CP_MIN_TIME, 4, 4, 4_000_000);
    fw.apb_transfer(1'b1, BOUND_R_CACHE_LEAD, 32'(lead), unused, slverr);
    sb.check(!slverr, "CACHE_LEAD is not in the register file");
    sb.check_trace();
    sb.keep_trace = 1;
    bound_watch_ar();
  endtask

  function automatic int cp_row(int group, int plane);
    return ((CP_BASE + plane) << 8) + group;
  endfunction

  // Page g of every plane for g below groups, posted plane by plane so that sched groups them
  task automatic cp_post_chain(int ch, int tgt, int lunsel, int groups, output nfc_cmd programs[$]);
    programs.delete();
    for (int g = 0; g < groups; g++)
      for (int plane = 0; plane < 4; plane++) begin
        programs.push_back(make_program(ch, tgt, lunsel, cp_row(g, plane)));
        fw.post(programs[$]);
      end
  endtask

  // Confirm of a group's last plane, 15h or 10h, or null
  function automatic susp_entry_t cp_confirm(int ch, int tgt, int lunsel, int group);
    susp_entry_t found;
    found = bound_row_entry(mnf_nand_pkg::TR_CACHE_PROGRAM, ch, tgt, lunsel, cp_row(group, 3));
    if (found == null) found = bound_row_entry(mnf_nand_pkg::TR_PROGRAM, ch, tgt, lunsel, cp_row(group, 3));
    return found;
  endfunction

  task automatic cp_wait_confirm(int ch, int tgt, int lunsel, int group, longint max_wait, output susp_entry_t found);
    found = null;
    for (longint waited = 0; waited < max_wait && found == null; waited += 50) begin
      fw.wait_cycles(50);
      sb.check_trace();
      found = cp_confirm(ch, tgt, lunsel, group);
    end
    sb.check(found != null, $sformatf("group %0d of ch%0d t%0d l%0d not confirmed within %0d cycles", group, ch,
                                      tgt, lunsel, max_wait));
  endtask

  // Whether a group went as one four-plane cache group (15h)
  function automatic bit cp_is_cache_group(susp_entry_t confirm);
    return confirm != null && confirm.kind == mnf_nand_pkg::TR_CACHE_PROGRAM && confirm.plane_mask == 4'hf;
  endfunction

  // The chain rules on the die. Every group but the last goes as a
  // four-plane 15h group and the last with 10h on an idle LUN. A group
  // behind a running 15h group starts staging no earlier than the lead
  // point of the running group and is loaded while that group programs.
  // The lead point may only move later, by suspensions.
  function automatic void cp_check_chain(int ch, int tgt, int lunsel, int groups, nfc_cmd programs[$],
                                         longint lead);
    susp_entry_t confirms[$];
    susp_entry_t ends[$];
    for (int g = 0; g < groups; g++) begin
      confirms.push_back(cp_confirm(ch, tgt, lunsel, g));
      ends.push_back(bound_row_entry(mnf_nand_pkg::TR_DONE, ch, tgt, lunsel, cp_row(g, 0)));
      $display("CP ch%0d t%0d l%0d group %0d: %s planes %b at %0d, array end %0d, staged %0d", ch, tgt, lunsel, g,
               confirms[g] == null ? "not confirmed" : confirms[g].kind.name(),
               confirms[g] == null ? 4'h0 : confirms[g].plane_mask, confirms[g] == null ? -1 : confirms[g].cycle,
               ends[g] == null ? -1 : ends[g].cycle, bound_staged_at(programs[4 * g]));
      sb.check(ends[g] != null && ends[g].plane_mask == 4'hf,
               $sformatf("ch%0d t%0d l%0d group %0d did not end as one four-plane group", ch, tgt, lunsel, g));
    end
    for (int g = 0; g < groups - 1; g++)
      sb.check(cp_is_cache_group(confirms[g]),
               $sformatf("ch%0d t%0d l%0d group %0d did not go as a four-plane 15h group", ch, tgt, lunsel, g));
    sb.check(confirms[groups - 1] != null && confirms[groups - 1].kind == mnf_nand_pkg::TR_PROGRAM &&
             confirms[groups - 1].plane_mask == 4'hf,
             $sformatf("ch%0d t%0d l%0d: the last group did not go as a four-plane 10h group", ch, tgt, lunsel));
    if (confirms[groups - 1] != null && ends[groups - 2] != null)
      sb.check(confirms[groups - 1].cycle > ends[groups - 2].cycle,
               $sformatf("ch%0d t%0d l%0d: the last group's 10h came before the group ahead of it had ended", ch,
                         tgt, lunsel));
    for (int g = 1; g < groups - 1; g++) begin
      longint staged;
      susp_entry_t load;
      if (confirms[g - 1] == null || ends[g - 1] == null) continue;
      staged = bound_staged_at(programs[4 * g]);
      load = bound_load_from(ch, tgt, lunsel, confirms[g - 1].cycle + 1);
      sb.check(staged >= confirms[g - 1].cycle + CP_T_PROG - lead,
               $sformatf("ch%0d t%0d l%0d group %0d started staging at %0d, before its lead point %0d", ch, tgt,
                         lunsel, g, staged, confirms[g - 1].cycle + CP_T_PROG - lead));
      sb.check(load != null && load.start_cycle < ends[g - 1].cycle,
               $sformatf("ch%0d t%0d l%0d group %0d was not loaded while group %0d programmed", ch, tgt, lunsel, g,
                         g - 1));
    end
    sb.check(mnf_nand_pkg::error_count("cache_hazard") == 0, "a cache register was overwritten or read over");
    sb.check(mnf_nand_pkg::error_count("multi_lun") == 0, "another LUN was addressed inside a group");
  endfunction

  // Statuses from the model, and one page of every group read back through
  // it, a different plane and codeword each time. The scoreboard has already
  // compared every programmed page on the die with the model.
  task automatic cp_read_back(nfc_cmd programs[$]);
    foreach (programs[i]) begin
      sb.check(programs[i].got_status == ST_OK || programs[i].status_set[ST_PROG_FAIL] ||
               programs[i].status_set[ST_ABORTED],
               $sformatf("%s: status %02h", programs[i].describe(), programs[i].got_status));
      if (programs[i].got_status == ST_OK && i % 4 == (i / 4) % 4)
        fw.post(make_read(programs[i].ch, programs[i].tgt, programs[i].lunsel, programs[i].row, 4'(1 << (i % 4))));
    end
    fw.doorbell(0);
    fw.wait_idle(400_000);
  endtask

  // Four groups on one LUN: 15h, 15h behind it, 15h again, then 10h
  task automatic test_cp_chain_one_lun();
    localparam int CH = 3;
    localparam int TGT = 5;
    localparam int LUNSEL = 0;
    localparam int GROUPS = 4;
    nfc_cmd programs[$];
    susp_entry_t first;
    cp_start(CP_LEAD);
    cp_post_chain(CH, TGT, LUNSEL, GROUPS, programs);
    fw.doorbell(1);
    cp_wait_confirm(CH, TGT, LUNSEL, 0, 100_000, first);
    fw.wait_idle(int'(GROUPS + 2) * int'(CP_T_PROG + CP_LEAD));
    sb.check_trace();
    cp_check_chain(CH, TGT, LUNSEL, GROUPS, programs, CP_LEAD);
    foreach (programs[i])
      sb.check(programs[i].got_status == ST_OK, $sformatf("%s: status %02h", programs[i].describe(),
                                                          programs[i].got_status));
    cp_read_back(programs);
  endtask

  // Chains of three groups on both LUNs of one target. No group may be
  // interleaved with the other LUN, and each LUN chains on its own.
  task automatic test_cp_chain_two_luns();
    localparam int CH = 5;
    localparam int TGT = 2;
    localparam int GROUPS = 3;
    nfc_cmd programs[2][$];
    susp_entry_t first;
    cp_start(CP_LEAD);
    for (int l = 0; l < 2; l++) cp_post_chain(CH, TGT, l, GROUPS, programs[l]);
    fw.doorbell(1);
    cp_wait_confirm(CH, TGT, 0, 0, 150_000, first);
    fw.wait_idle(int'(2 * GROUPS + 2) * int'(CP_T_PROG + CP_LEAD));
    sb.check_trace();
    for (int l = 0; l < 2; l++) begin
      cp_check_chain(CH, TGT, l, GROUPS, programs[l], CP_LEAD);
      foreach (programs[l][i])
        sb.check(programs[l][i].got_status == ST_OK, $sformatf("%s: status %02h", programs[l][i].describe(),
                                                               programs[l][i].got_status));
    end

    // Both chains overlapped in time, so the LUNs really ran side by side
    begin
      susp_entry_t starts[2];
      susp_entry_t ends[2];
      for (int l = 0; l < 2; l++) begin
        starts[l] = cp_confirm(CH, TGT, l, 0);
        ends[l] = bound_row_entry(mnf_nand_pkg::TR_DONE, CH, TGT, l, cp_row(GROUPS - 1, 0));
      end
      sb.check(starts[0] != null && starts[1] != null && ends[0] != null && ends[1] != null &&
               starts[0].cycle < ends[1].cycle && starts[1].cycle < ends[0].cycle,
               "the chains of the two LUNs did not overlap");
    end
    cp_read_back(programs[0]);
    cp_read_back(programs[1]);
  endtask

  // A read posted at one phase of a three-group chain: early in group 0,
  // while group 1 stages, with group 1's first plane loaded, or once group
  // 1 is confirmed with 15h behind the running group 0. The read must
  // complete within the bound of the suspend rules. Before the lead point
  // nothing holds the suspend but the minimum time, which has passed. In the
  // other phases the group is completed first, so the read waits at most
  // CACHE_LEAD, the poll that sees group 0 end, group 1's minimum time, a
  // suspend and the read itself.
  task automatic test_cp_read_phase(cp_phase_e phase);
    localparam int GROUPS = 3;
    int ch;
    int tgt;
    int lunsel;
    int rows[$];
    nfc_cmd programs[$];
    nfc_cmd probe;
    susp_entry_t first;
    susp_entry_t trigger;
    susp_entry_t first_end;
    susp_entry_t second;
    susp_entry_t load;
    susp_entry_t sense;
    longint staged;
    longint bound;
    longint lead;
    ch = 1 + int'(phase);
    tgt = 3 + int'(phase);
    lunsel = int'(phase) % 2;
    lead = phase == CP_AFTER_15H ? CP_LONG_LEAD : CP_LEAD;
    cp_start(lead);
    void'(susp_preload(ch, tgt, lunsel, 32'h2c0 + int'(phase), 1, rows));
    cp_post_chain(ch, tgt, lunsel, GROUPS, programs);
    fw.doorbell(1);
    cp_wait_confirm(ch, tgt, lunsel, 0, 100_000, first);
    if (first == null) return;
    sb.check(cp_is_cache_group(first),
             $sformatf("group 0 went as %s with planes %b, not as a four-plane 15h group, so the case is not reached",
                       first.kind.name(), first.plane_mask));
    if (!cp_is_cache_group(first)) return;

    case (phase)
      CP_BEFORE_LEAD: fw.wait_cycles(CP_MIN_TIME + 2_000);
      CP_STAGING: bound_wait_staged(programs[4], CP_T_PROG, staged);
      CP_FIRST_PLANE: bound_wait_row(mnf_nand_pkg::TR_PROGRAM_MP, ch, tgt, lunsel, cp_row(1, 0), CP_T_PROG,
                                     trigger);
      default: bound_wait_row(mnf_nand_pkg::TR_CACHE_PROGRAM, ch, tgt, lunsel, cp_row(1, 3), CP_T_PROG, trigger);
    endcase
    probe = make_read(ch, tgt, lunsel, rows[0], 4'h2);
    fw.submit(probe);
    bound_wait_done(probe, 3 * CP_T_PROG);
    fw.wait_idle(int'(GROUPS + 2) * int'(CP_T_PROG + CP_LEAD));
    sb.check_trace();

    first_end = bound_row_entry(mnf_nand_pkg::TR_DONE, ch, tgt, lunsel, cp_row(0, 0));
    second = cp_confirm(ch, tgt, lunsel, 1);
    load = bound_load_from(ch, tgt, lunsel, first.cycle + 1);
    sense = bound_sense(ch, tgt, lunsel, rows[0]);
    $display("CP %s: probe posted at %0d, group 0 confirmed at %0d and ended at %0d, group 1 staged at %0d, loaded from %0d, confirmed at %0d, probe sensed at %0d",
             phase.name(), probe.submit_cycle, first.cycle, first_end == null ? -1 : first_end.cycle,
             bound_staged_at(programs[4]), load == null ? -1 : load.start_cycle, second == null ? -1 : second.cycle,
             sense == null ? -1 : sense.cycle);

    // The probe came in the phase it was meant for
    case (phase)
      CP_BEFORE_LEAD: begin
        sb.check(longint'(probe.submit_cycle) < first.cycle + CP_T_PROG - lead,
                 "the read came after group 0's lead point, so the case was not reached");
        sb.check(sense != null && first_end != null && sense.cycle < first_end.cycle,
                 "the read was not sensed inside group 0's array time");
        sb.check(bound_suspend_count(ch, tgt, lunsel, first.cycle, first_end == null ? longint'(cycle) :
                                     first_end.cycle) >= 1, "group 0 was never suspended");
      end
      CP_STAGING: begin
        sb.check(staged >= 0 && (load == null || longint'(probe.submit_cycle) < load.start_cycle),
                 "the read came after group 1's load had started, so the case was not reached");
      end
      CP_FIRST_PLANE: begin
        sb.check(trigger != null && second != null && longint'(probe.submit_cycle) < second.cycle,
                 "the read came after group 1's last plane, so the case was not reached");
      end
      default: begin
        sb.check(trigger != null && first_end != null && longint'(probe.submit_cycle) < first_end.cycle,
                 "the read came after group 0 had ended, so the case was not reached");
        if (second != null && first_end != null)
          sb.check(bound_suspend_count(ch, tgt, lunsel, second.cycle, first_end.cycle) == 0,
                   "a suspend reached the die while group 1 waited in the cache registers");
      end
    endcase

    // Never inside an open group
    for (int g = 0; g < GROUPS; g++) begin
      susp_entry_t opened;
      susp_entry_t closed;
      opened = bound_row_entry(mnf_nand_pkg::TR_PROGRAM_MP, ch, tgt, lunsel, cp_row(g, 0));
      closed = cp_confirm(ch, tgt, lunsel, g);
      if (opened != null && closed != null && sense != null)
        sb.check(!(sense.cycle > opened.cycle && sense.cycle < closed.cycle),
                 $sformatf("the read reached the die inside group %0d", g));
    end

    bound = bound_suspend() + bound_read();
    if (phase != CP_BEFORE_LEAD) bound += lead + longint'(fw.ltim[6]) + longint'(CP_MIN_TIME);
    bound_judge($sformatf("read %s", phase.name()), probe, longint'(probe.submit_cycle), bound);
    cp_check_chain(ch, tgt, lunsel, GROUPS, programs, lead);
    cp_read_back(programs);
  endtask

  // Failing planes in chained groups, one report path each. On LUN 0,
  // plane 1 of group 0 fails (FAILC at the RDY after group 1's 15h) and
  // plane 3 of the 10h group 2 (FAIL with RDY and ARDY). On LUN 1, plane 0
  // of group 1 fails, the last 15h group, which is polled until ARDY and
  // reported from FAIL because the 10h group waits for it. A failed group
  // is left erased on the die, and every plane of it completes PROG_FAIL.
  task automatic test_cp_group_fail();
    localparam int CH = 6;
    localparam int TGT = 4;
    localparam int GROUPS = 3;
    nfc_cmd programs[2][$];
    susp_entry_t first;
    bit failing[2][GROUPS] = '{'{1'b1, 1'b0, 1'b1}, '{1'b0, 1'b1, 1'b0}};
    int planes[2][GROUPS] = '{'{1, 0, 3}, '{0, 0, 0}};
    cp_start(CP_LEAD);
    for (int l = 0; l < 2; l++) begin
      for (int g = 0; g < GROUPS; g++)
        if (failing[l][g]) mnf_nand_pkg::inject_program_fail(CH, TGT, l, 20'(cp_row(g, planes[l][g])));
      cp_post_chain(CH, TGT, l, GROUPS, programs[l]);
      foreach (programs[l][i]) if (failing[l][i / 4]) fail_expect_prog_fail(programs[l][i]);
    end
    fw.doorbell(1);
    cp_wait_confirm(CH, TGT, 0, 0, 150_000, first);
    fw.wait_idle(int'(2 * GROUPS + 2) * int'(CP_T_PROG + CP_LEAD));
    sb.check_trace();

    for (int l = 0; l < 2; l++) begin
      cp_check_chain(CH, TGT, l, GROUPS, programs[l], CP_LEAD);
      for (int g = 0; g < GROUPS; g++) begin
        susp_entry_t done;
        done = bound_row_entry(mnf_nand_pkg::TR_DONE, CH, TGT, l, cp_row(g, 0));
        sb.check(done != null && done.status[0] == failing[l][g],
                 $sformatf("LUN %0d group %0d: die status %02h, the group %s", l, g, done == null ? 8'h00 : done.status,
                           failing[l][g] ? "must fail" : "must pass"));
        for (int plane = 0; plane < 4; plane++) begin
          nfc_cmd cmd;
          byte unsigned expected;
          cmd = programs[l][4 * g + plane];
          expected = failing[l][g] ? ST_PROG_FAIL : ST_OK;
          sb.check(cmd.got_status == expected, $sformatf("LUN %0d group %0d plane %0d: status %02h, expected %02h", l,
                                                         g, plane, cmd.got_status, expected));
          if (failing[l][g])
            sb.check(!mnf_nand_pkg::page_programmed(CH, TGT, l, 20'(cmd.row)),
                     $sformatf("LUN %0d group %0d plane %0d programmed although its group failed", l, g, plane));
        end
      end
      cp_read_back(programs[l]);
    end
  endtask

  // A channel reset with group 0 in the array and group 1 confirmed with
  // 15h behind it. seq had both, so both end ABORTED and stay erased on the
  // die. Group 2 waits in sched for group 1's final event, so it is dropped
  // ABORTED too, and a group posted after the retraining must go through.
  task automatic test_cp_chain_reset();
    localparam int CH = 4;
    localparam int TGT = 7;
    localparam int LUNSEL = 1;
    localparam int GROUPS = 3;
    nfc_cmd programs[$];
    nfc_cmd again[$];
    susp_entry_t first;
    susp_entry_t trigger;
    susp_entry_t first_end;
    longint reset_at;
    cp_start(CP_LONG_LEAD);
    cp_post_chain(CH, TGT, LUNSEL, GROUPS, programs);
    fw.doorbell(1);
    cp_wait_confirm(CH, TGT, LUNSEL, 0, 100_000, first);
    if (first == null) return;
    sb.check(cp_is_cache_group(first),
             $sformatf("group 0 went as %s with planes %b, not as a four-plane 15h group, so the case is not reached",
                       first.kind.name(), first.plane_mask));
    if (!cp_is_cache_group(first)) return;

    bound_wait_row(mnf_nand_pkg::TR_CACHE_PROGRAM, CH, TGT, LUNSEL, cp_row(1, 3), CP_T_PROG, trigger);
    if (trigger == null) return;
    reset_at = longint'(cycle);
    ver_reset_channel(CH);
    fw.wait_idle(400_000);
    sb.check_trace();

    first_end = bound_row_entry(mnf_nand_pkg::TR_DONE, CH, TGT, LUNSEL, cp_row(0, 0));
    $display("CP reset at %0d, group 0 confirmed at %0d, group 1 at %0d, group 0 array end %0d", reset_at,
             first.cycle, trigger.cycle, first_end == null ? -1 : first_end.cycle);
    sb.check(first_end == null || first_end.cycle > reset_at,
             "group 0 had left the array before the reset, so the case was not reached");
    foreach (programs[i]) begin
      bit programmed;
      programmed = mnf_nand_pkg::page_programmed(CH, TGT, LUNSEL, 20'(programs[i].row));
      sb.check(programs[i].got_status == ST_ABORTED,
               $sformatf("%s: status %02h, the reset cut the chain", programs[i].describe(), programs[i].got_status));
      sb.check(!programmed || programs[i].got_status == ST_OK,
               $sformatf("%s: programmed on the die although it ended %02h", programs[i].describe(),
                         programs[i].got_status));
      if (programs[i].got_status == ST_ABORTED) model.forget_page(programs[i].lun(), programs[i].row);
    end
    sb.check(mnf_nand_pkg::error_count("cache_hazard") == 0, "a cache register was overwritten or read over");

    // The LUN works again
    holes_retrain(CH);
    for (int plane = 0; plane < 4; plane++) begin
      again.push_back(make_program(CH, TGT, LUNSEL, cp_row(0, plane)));
      fw.post(again[$]);
    end
    fw.doorbell(1);
    fw.wait_idle(int'(2 * (CP_T_PROG + CP_LEAD)));
    foreach (again[i])
      sb.check(again[i].got_status == ST_OK, $sformatf("%s after the reset: status %02h", again[i].describe(),
                                                       again[i].got_status));
    cp_read_back(again);
  endtask

  function automatic bit cp_defaults(string name);
    case (name)
      "cp_chain_one_lun", "cp_chain_two_luns", "cp_group_fail", "cp_chain_reset", "cp_read_before_lead",
          "cp_read_staging", "cp_read_first_plane", "cp_read_after_15h":
        max_cycles = 600_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic cp_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "cp_chain_one_lun": test_cp_chain_one_lun();
      "cp_chain_two_luns": test_cp_chain_two_luns();
      "cp_read_before_lead": test_cp_read_phase(CP_BEFORE_LEAD);
      "cp_read_staging": test_cp_read_phase(CP_STAGING);
      "cp_read_first_plane": test_cp_read_phase(CP_FIRST_PLANE);
      "cp_read_after_15h": test_cp_read_phase(CP_AFTER_15H);
      "cp_group_fail": test_cp_group_fail();
      "cp_chain_reset": test_cp_chain_reset();
      default: found = 1'b0;
    endcase
  endtask
