// Channel reset tests, included into tb_top

  localparam int RST_SRC_CH = 2;
  localparam int RST_DEST_CH = 5;
  localparam int RST_LONG_TR = 60_000;
  localparam int RST_LONG_TPROG = 120_000;

  nfc_cmd rst_bystanders[$];

  task automatic rst_setup();
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;
    rst_bystanders.delete();
    fork
      ver_watch_streams();
    join_none
  endtask

  task automatic rst_set_timing(int t_r, int t_prog);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = t_r;
    cfg.t_prog = t_prog;
  endtask

  // A read and a program on every channel not in the list, posted just
  // before a reset, which must all end OK
  task automatic rst_post_bystanders(bit [7:0] skip, int row);
    for (int ch = 0; ch < 8; ch++) begin
      if (skip[ch]) continue;
      void'(model.preload(ch, 6, 1, row));
      rst_bystanders.push_back(make_read(ch, 6, 1, row, 4'hf));
      fw.post(rst_bystanders[$]);
      rst_bystanders.push_back(make_program(ch, 7, 1, row));
      fw.post(rst_bystanders[$]);
    end
    fw.doorbell(0);
    fw.doorbell(1);
  endtask

  function automatic void rst_check_bystanders();
    foreach (rst_bystanders[i])
      sb.check(rst_bystanders[i].got_status == ST_OK,
               $sformatf("%s on a channel not reset: status %02h", rst_bystanders[i].describe(),
                         rst_bystanders[i].got_status));
  endfunction

  // Waits until the die starts the page read of a move's source
  task automatic rst_wait_source_read(nfc_cmd move, longint posted, output bit seen);
    susp_entry_t found;
    susp_wait_for(mnf_nand_pkg::TR_READ, move.ch, move.tgt, move.lunsel, posted, 60_000, found);
    seen = found != null;
  endtask

  // An aborted move: once, ABORTED, destination untouched
  function automatic void rst_check_aborted_move(nfc_cmd move, string when);
    sb.check(!sb.pending.exists(move.cid), $sformatf("%s never completed", move.describe()));
    sb.check(move.got_status == ST_ABORTED, $sformatf("%s: status %02h %s, ABORTED expected", move.describe(),
                                                     move.got_status, when));
    sb.check(!mnf_nand_pkg::page_programmed(move.dch, move.dtgt, move.dlunsel, 20'(move.drow)),
             $sformatf("%s: the aborted move programmed its destination", move.describe()));
    if (move.got_status == ST_ABORTED) model.forget_page(ver_dest_lun(move), move.drow);
  endfunction

  // Final NAND event of the move's tag (its source read) before its completion
  function automatic longint unsigned rst_source_end(nfc_cmd move);
    longint unsigned last;
    last = 0;
    if (ver_nand_done.exists(move.got_tag))
      foreach (ver_nand_done[move.got_tag][i])
        if (ver_nand_done[move.got_tag][i] >= move.submit_cycle && ver_nand_done[move.got_tag][i] <= move.done_cycle)
          last = ver_nand_done[move.got_tag][i];
    return last;
  endfunction

  // The destination channel is reset while the move's source read is in
  // tR on another channel. The move must end ABORTED, after its source read.
  task automatic test_rst_move_remote_src();
    nfc_cmd move;
    nfc_cmd moves[$];
    longint posted;
    longint unsigned source_end;
    bit seen;
    rst_setup();
    void'(model.preload(RST_SRC_CH, 2, 0, 20'h04a10));
    void'(model.preload(RST_SRC_CH, 2, 0, 20'h04a11));

    rst_set_timing(RST_LONG_TR, 6_000);
    move = make_move(move_lun(RST_SRC_CH, 2, 0), 20'h04a10, move_lun(RST_DEST_CH, 3, 0), 20'h05101);
    posted = longint'(cycle);
    fw.submit(move);
    rst_wait_source_read(move, posted, seen);
    if (!seen) return;
    rst_set_timing(2_000, 6_000);

    rst_post_bystanders(8'h1 << RST_DEST_CH, 20'h03600);
    ver_reset_channel(RST_DEST_CH);
    fw.wait_idle(1_000_000);
    rst_check_aborted_move(move, "after a reset of its destination channel");
    source_end = rst_source_end(move);
    $display("rst_move_remote_src: %s status %02h at %0d, source read ended at %0d, reset from %0d",
             move.describe(), move.got_status, move.done_cycle, source_end,
             ver_reset_start[RST_DEST_CH].size() != 0 ? ver_reset_start[RST_DEST_CH][0] : 0);
    sb.check(source_end != 0 && source_end > ver_reset_start[RST_DEST_CH][0],
             "the source read did not end after the reset started, so the case was not reached");
    rst_check_bystanders();

    // The relocation slot is free and the destination works again
    holes_retrain(RST_DEST_CH);
    moves.push_back(make_move(move_lun(RST_SRC_CH, 2, 0), 20'h04a11, move_lun(RST_DEST_CH, 3, 0), 20'h05102));
    move_batch(moves);
  endtask

  // The source channel is reset while the move's source read is in tR, so
  // the read is lost. The move must end ABORTED, like any command of a reset
  // channel, and not with the status of a lost recovery read.
  task automatic test_rst_move_lost_src();
    nfc_cmd move;
    nfc_cmd moves[$];
    longint posted;
    bit seen;
    rst_setup();
    void'(model.preload(RST_SRC_CH, 2, 0, 20'h04a10));
    void'(model.preload(RST_SRC_CH, 2, 0, 20'h04a11));

    rst_set_timing(RST_LONG_TR, 6_000);
    move = make_move(move_lun(RST_SRC_CH, 2, 0), 20'h04a10, move_lun(RST_DEST_CH, 3, 0), 20'h05101);
    posted = longint'(cycle);
    fw.submit(move);
    rst_wait_source_read(move, posted, seen);
    if (!seen) return;
    rst_set_timing(2_000, 6_000);

    rst_post_bystanders(8'h1 << RST_SRC_CH, 20'h03600);
    ver_reset_channel(RST_SRC_CH);
    fw.wait_idle(1_000_000);
    rst_check_aborted_move(move, "after its source read was lost to a reset");
    $display("rst_move_lost_src: %s status %02h at %0d, reset from %0d", move.describe(), move.got_status,
             move.done_cycle, ver_reset_start[RST_SRC_CH].size() != 0 ? ver_reset_start[RST_SRC_CH][0] : 0);
    rst_check_bystanders();

    holes_retrain(RST_SRC_CH);
    moves.push_back(make_move(move_lun(RST_SRC_CH, 2, 0), 20'h04a11, move_lun(RST_DEST_CH, 3, 0), 20'h05102));
    move_batch(moves);
  endtask

  // Moves A and B hold both relocation slots with their programs behind
  // long programs on the destination channel. Move C, from channel 3 to
  // channel 6, waits for a slot while channel 3 is reset twice. C must end
  // ABORTED without reading its source, because the first reset already
  // doomed it. Two resets bring a one-bit epoch back to its fetch value.
  task automatic test_rst_move_slot_twice();
    localparam int C_SRC_CH = 3;
    nfc_cmd holds[2];
    nfc_cmd held[2];
    nfc_cmd late;
    nfc_cmd moves[$];
    longint posted;
    bit slots_held;
    rst_setup();
    void'(model.preload(RST_SRC_CH, 2, 0, 20'h04a10));
    void'(model.preload(RST_SRC_CH, 3, 0, 20'h04a10));
    void'(model.preload(C_SRC_CH, 1, 0, 20'h04a20));
    void'(model.preload(C_SRC_CH, 1, 0, 20'h04a21));

    // Long programs on the two destination LUNs
    rst_set_timing(2_000, RST_LONG_TPROG);
    for (int i = 0; i < 2; i++) begin
      susp_entry_t found;
      posted = longint'(cycle);
      holds[i] = make_program(RST_DEST_CH, 3 + i, 0, 20'h05100);
      fw.submit(holds[i]);
      susp_wait_for(mnf_nand_pkg::TR_PROGRAM, RST_DEST_CH, 3 + i, 0, posted, 60_000, found);
      if (found == null) return;
    end
    rst_set_timing(2_000, 6_000);

    // A and B take the slots, C waits
    for (int i = 0; i < 2; i++) begin
      held[i] = make_move(move_lun(RST_SRC_CH, 2 + i, 0), 20'h04a10, move_lun(RST_DEST_CH, 3 + i, 0), 20'h05101);
      fw.submit(held[i]);
    end
    fw.wait_cycles(10_000);
    late = make_move(move_lun(C_SRC_CH, 1, 0), 20'h04a20, move_lun(6, 2, 0), 20'h05101);
    posted = longint'(cycle);
    fw.submit(late);
    fw.wait_cycles(2_000);

    rst_post_bystanders(8'h1 << C_SRC_CH | 8'h1 << RST_DEST_CH, 20'h03600);
    ver_reset_channel(C_SRC_CH);
    ver_reset_channel(C_SRC_CH);
    slots_held = sb.pending.exists(held[0].cid) && sb.pending.exists(held[1].cid);
    $display("[%0d] rst_move_slot_twice: two resets of channel %0d done, moves A and B %s", cycle, C_SRC_CH,
             slots_held ? "still hold both slots" : "no longer both pending");
    sb.check(slots_held, "a relocation slot came free before the second reset ended, so the case was not reached");
    fw.wait_idle(1_000_000);

    rst_check_aborted_move(late, "after two resets of its source channel while it waited for a slot");
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.cycle > posted && entry.kind == mnf_nand_pkg::TR_READ && entry.channel == C_SRC_CH &&
          entry.target == 1 && entry.lun == 0 && entry.row == 20'h04a20)
        sb.error($sformatf("the source of %s was read at %0d after the resets", late.describe(), entry.cycle));
    end
    foreach (holds[i])
      sb.check(holds[i].got_status == ST_OK, $sformatf("%s: status %02h", holds[i].describe(), holds[i].got_status));
    foreach (held[i])
      sb.check(held[i].got_status == ST_OK, $sformatf("%s: status %02h", held[i].describe(), held[i].got_status));
    rst_check_bystanders();

    // Back in NV-DDR3, the next move from the channel runs
    holes_retrain(C_SRC_CH);
    moves.push_back(make_move(move_lun(C_SRC_CH, 1, 0), 20'h04a21, move_lun(6, 2, 0), 20'h05102));
    move_batch(moves);
  endtask

  // A PROG_PARITY waits for its last member, which is queued behind a long
  // program on its LUN, when the parity page's channel is reset. The parity
  // page ends ABORTED, the member still goes into the context, and the
  // context is free once the member has completed. REGEN_PARITY then fills
  // another context, the parity goes to another die, and a rebuild of a
  // member from it returns the member's data.
  task automatic test_rst_parity_regen();
    rec_stripe stripe;
    nfc_cmd members[$];
    nfc_cmd hold;
    nfc_cmd last;
    nfc_cmd parity;
    nfc_cmd regen;
    nfc_cmd new_parity;
    susp_entry_t found;
    int planned[int];
    int parity_ch;
    int last_die;
    longint posted;
    rec_model rec;
    rec = rec_model::get();
    rst_setup();
    rec_configure(32'h4, '{}, 8'h89);

    // Dies 9, 14 and 19 first, die 24 last, parity on die 44
    stripe = rec_make_stripe(9, 4, 44, 1, 20'h05a40, 2);
    parity_ch = stripe.parity_die / 8;
    last_die = stripe.dies[3];
    for (int i = 0; i < 3; i++) begin
      members.push_back(make_program(stripe.dies[i] / 8, stripe.dies[i] % 8, stripe.lunsel, stripe.row));
      members[$].flags[FLAG_XOR] = 1'b1;
      members[$].xctx = stripe.ctx;
      fw.post(members[$]);
    end
    fw.doorbell(1);
    fw.wait_idle(1_000_000);

    rst_set_timing(2_000, RST_LONG_TPROG);
    hold = make_program(last_die / 8, last_die % 8, stripe.lunsel, 20'h05a00);
    posted = longint'(cycle);
    fw.submit(hold);
    susp_wait_for(mnf_nand_pkg::TR_PROGRAM, last_die / 8, last_die % 8, stripe.lunsel, posted, 60_000, found);
    if (found == null) return;
    rst_set_timing(2_000, 6_000);
    last = make_program(last_die / 8, last_die % 8, stripe.lunsel, stripe.row);
    last.flags[FLAG_XOR] = 1'b1;
    last.xctx = stripe.ctx;
    fw.post(last);
    members.push_back(last);
    parity = rec_parity_cmd(stripe);
    fw.post(parity);
    parity.status_set = 0;
    parity.status_set[ST_ABORTED] = 1;
    fw.doorbell(1);
    fw.wait_cycles(5_000);
    sb.check(sb.pending.exists(last.cid) && sb.pending.exists(parity.cid),
             "the last member or the parity page completed before the reset");

    rst_post_bystanders(8'h1 << parity_ch | 8'h1 << (last_die / 8), 20'h03600);
    ver_reset_channel(parity_ch);
    fw.wait_idle(1_000_000);
    sb.check(parity.got_status == ST_ABORTED && !parity.got_inpar,
             $sformatf("%s: status %02h IN_PARITY %0d after a reset while it waited for a member",
                       parity.describe(), parity.got_status, parity.got_inpar));
    sb.check(!mnf_nand_pkg::page_programmed(parity.ch, parity.tgt, parity.lunsel, 20'(parity.row)),
             "the aborted parity page reached the die");
    foreach (members[i])
      sb.check(members[i].got_status == ST_OK && members[i].got_inpar,
               $sformatf("%s: status %02h IN_PARITY %0d", members[i].describe(), members[i].got_status,
                         members[i].got_inpar));
    sb.check(hold.got_status == ST_OK, $sformatf("%s: status %02h", hold.describe(), hold.got_status));
    rst_check_bystanders();
    model.forget_page(parity.lun(), parity.row);
    model.release_ctx(stripe.ctx);
    expect_ctx_free("once every member fetched before the aborted parity page completed");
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
    $display("rst_parity_regen: planned%s, %s", rec_plan_text(planned), rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 4,
             $sformatf("the rebuild fixed %0d codewords through the regenerated parity, the test needs 4",
                       rec.fixed[rec_model::STEP_REBUILD]));
  endtask

  // A staged program whose std has left the stager but whose LUN operation
  // seq has not taken when the reset frees the channel's units. Staging is
  // slowed on R so that the page-holding jobs of the channel end inside the
  // reset, when seq takes nothing, and reads of the channel keep the LUN
  // operation queue busy up to the reset. Every program must complete once,
  // OK when its staging held all four units, and the channel must run
  // afterwards.
  localparam int RST_SLICE_CH = 4;

  int rst_std_held;
  int rst_std_held_tags[int];
  int rst_kept_units;
  bit rst_std_watching;

  task automatic rst_watch_std();
    bit freeing;
    while (rst_std_watching) begin
      @(posedge clk);
      if (u_dut.ch_reset_req[RST_SLICE_CH] && u_dut.std_valid && !u_dut.std_ready &&
          tag_channel[u_dut.std_data[8:0]] == RST_SLICE_CH) begin
        rst_std_held++;
        rst_std_held_tags[int'(u_dut.std_data[8:0])] = 1;
      end
      // units of the channel that buf keeps as staged when it frees the rest
      freeing = u_dut.u_buf.u_reset.g_reset[RST_SLICE_CH].state_reg == 3'd3 &&
                u_dut.u_buf.u_reset.free_grant[RST_SLICE_CH];
      if (freeing)
        rst_kept_units += $countones(u_dut.u_buf.u_reset.staged_reg[RST_SLICE_CH*8+:8] &
                                     u_dut.u_buf.u_reset.owned_reg[RST_SLICE_CH*8+:8]);
    end
  endtask

  // What each unit still owes the reset of a channel
  function automatic void rst_show_reset(int ch);
    $display("[%0d] reset of channel %0d: done seq %0b sched %0b buf %0b rr %0b, sched quiet %0b old %0b, %0d LUN operations queued, std valid %0b ready %0b",
             cycle, ch, u_dut.ch_reset_done_seq[ch], u_dut.ch_reset_done_sched[ch], u_dut.ch_reset_done_buf[ch],
             u_dut.ch_reset_done_rr[ch], u_dut.u_sched.ch_quiet[ch], u_dut.u_sched.old_left[ch],
             u_dut.u_sched.lop_count[ch*3+:3], u_dut.std_valid, u_dut.std_ready);
  endfunction

  task automatic test_rst_staged_slice();
    nfc_cmd programs[$];
    nfc_cmd reads[$];
    nfc_cmd later[$];
    bit staged_done[int];
    int waited;
    rst_setup();
    stage_channel = RST_SLICE_CH;
    rst_std_held = 0;
    rst_kept_units = 0;
    rst_std_held_tags.delete();
    rst_std_watching = 1;
    fork
      watch_stages();
      rst_watch_std();
    join_none
    for (int t = 0; t < 8; t++) void'(model.preload(RST_SLICE_CH, t, 1, 20'h03700 + t));

    // Programs on every target, staged slowly
    axi_config::r_valid_pct = 8;
    for (int t = 0; t < 8; t++) begin
      programs.push_back(make_program(RST_SLICE_CH, t, 0, 20'h05300 + t));
      fw.post(programs[$]);
    end
    fw.doorbell(1);
    for (waited = 0; waited < 200_000 && stage_staging.num() < 2; waited += 10) fw.wait_cycles(10);
    sb.check(stage_staging.num() >= 2, "fewer than two staging jobs of the channel ran at once");

    // Reads for the LUN operation queue. Their descriptors come over the
    // slowed R as well, so the reset waits for a LUN operation of the
    // channel in sched's queue while a staging job is still out, for at most
    // 20,000 cycles.
    for (int t = 0; t < 8; t++) begin
      reads.push_back(make_read(RST_SLICE_CH, t, 1, 20'h03700 + t, 4'hf));
      fw.post(reads[$]);
    end
    fw.doorbell(0);
    for (waited = 0; waited < 20_000; waited++) begin
      @(posedge clk);
      if (u_dut.u_sched.lop_count[RST_SLICE_CH*3+:3] != 3'd0 && stage_staging.num() != 0) break;
    end
    $display("[%0d] %0d LUN operations of channel %0d queued in sched, %0d staging jobs", cycle,
             u_dut.u_sched.lop_count[RST_SLICE_CH*3+:3], RST_SLICE_CH, stage_staging.num());
    foreach (stage_units[tag]) if (!stage_staging.exists(tag)) staged_done[tag] = 1;
    rst_post_bystanders(8'h1 << RST_SLICE_CH, 20'h03600);
    ver_reset_channel(RST_SLICE_CH);
    if (u_dut.ch_reset_req[RST_SLICE_CH]) rst_show_reset(RST_SLICE_CH);
    axi_config::r_valid_pct = 100;
    // What was posted before the reset runs after it in SDR timing mode 0,
    // at about 18,400 cycles a codeword, so the staged pages and the reads
    // can need more than a million cycles.
    fw.wait_idle(2_000_000);
    rst_std_watching = 0;
    $display("rst_staged_slice: %0d units kept as staged at the free, std of the channel held at buf for %0d cycles in the reset (tags %p), %0d programs staged before it",
             rst_kept_units, rst_std_held, rst_std_held_tags, staged_done.num());
    sb.check(rst_kept_units != 0,
             "buf kept no unit of a staged program of the reset channel when it freed the rest, so the case was not reached");

    foreach (programs[i]) begin
      nfc_cmd cmd;
      cmd = programs[i];
      sb.check(!sb.pending.exists(cmd.cid), $sformatf("%s never completed", cmd.describe()));
      sb.check(cmd.got_status inside {ST_OK, ST_ABORTED} && !cmd.got_inpar,
               $sformatf("%s: status %02h IN_PARITY %0d", cmd.describe(), cmd.got_status, cmd.got_inpar));
      if (staged_done.exists(cmd.got_tag) || rst_std_held_tags.exists(cmd.got_tag))
        sb.check(cmd.got_status == ST_OK, $sformatf("%s: staged before or during the reset, status %02h",
                                                    cmd.describe(), cmd.got_status));
      if (cmd.got_status == ST_ABORTED) model.forget_page(cmd.lun(), cmd.row);
    end
    foreach (reads[i])
      sb.check(reads[i].got_status inside {ST_OK, ST_ABORTED},
               $sformatf("%s: status %02h", reads[i].describe(), reads[i].got_status));
    rst_check_bystanders();

    // Every unit of the channel is back: two full rounds of pages
    holes_retrain(RST_SLICE_CH);
    foreach (programs[i])
      if (programs[i].got_status == ST_OK)
        later.push_back(make_read(RST_SLICE_CH, programs[i].tgt, 0, programs[i].row, 4'hf));
    for (int round = 0; round < 2; round++)
      for (int t = 0; t < 8; t++) begin
        later.push_back(make_program(RST_SLICE_CH, t, round, 20'h05400 + t));
        later.push_back(make_read(RST_SLICE_CH, t, 1, 20'h03700 + t, 4'hf));
      end
    foreach (later[i]) fw.post(later[i]);
    ring_all();
    fw.wait_idle(1_000_000);
    foreach (later[i])
      sb.check(later[i].got_status == ST_OK, $sformatf("%s after the reset: status %02h", later[i].describe(),
                                                       later[i].got_status));
  endtask

  function automatic bit rst_defaults(string name);
    case (name)
      "rst_move_remote_src", "rst_move_lost_src": max_cycles = 2_000_000;
      "rst_move_slot_twice": max_cycles = 3_000_000;
      "rst_parity_regen": max_cycles = 5_000_000;
      "rst_staged_slice": max_cycles = 3_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic rst_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "rst_move_remote_src": test_rst_move_remote_src();
      "rst_move_lost_src": test_rst_move_lost_src();
      "rst_move_slot_twice": test_rst_move_slot_twice();
      "rst_parity_regen": test_rst_parity_regen();
      "rst_staged_slice": test_rst_staged_slice();
      default: found = 1'b0;
    endcase
  endtask
