// Rebuild tests, included into tb_top

  // Where the model says codeword k of a stripe member ends when it is read
  // on its own, with its CRC check on
  function automatic int rbld_member_class(int die, int lunsel, int row, int k);
    nfc_cmd member;
    int iter;
    member = new();
    member.ch = die / 8;
    member.tgt = die % 8;
    member.lunsel = lunsel;
    member.row = row;
    return rec_model::get().classify(member, model.scramble, model.bf_max_iter, k, iter);
  endfunction

  function automatic bit rbld_is_ladder(int step);
    return step >= 1 && step <= 15;
  endfunction

  // Closed stripe: members in the program ring, then the parity page
  task automatic rbld_close_stripe(rec_stripe stripe);
    rec_program_members(stripe);
    fw.post(rec_parity_cmd(stripe));
    fw.doorbell(1);
    fw.wait_idle(1_000_000);
    model.release_ctx(stripe.ctx);
  endtask

  // The model must see the dead page's codewords rebuilt into the data that
  // was programmed, and the read must have completed OK
  task automatic rbld_check_rebuilt(nfc_cmd read, page_state page);
    sb.check(read.got_status == ST_OK, $sformatf("%s: status %02h unc %h, expected a rebuilt read",
                                                 read.describe(), read.got_status, read.got_unc));
    for (int k = 0; k < 4; k++) begin
      int differ;
      if (!read.mask[k]) continue;
      if (!read.data_known[k] || read.expect_cw[k] == null) begin
        sb.check(0, $sformatf("%s: the model has no rebuilt data for codeword %0d", read.describe(), k));
        continue;
      end
      differ = 0;
      for (int i = 0; i < INFO_BYTES; i++) if (read.expect_cw[k].bytes[i] != page.cw[k].bytes[i]) differ++;
      sb.check(differ == 0, $sformatf("%s: rebuilt codeword %0d differs from the programmed page in %0d bytes",
                                      read.describe(), k, differ));
    end
  endtask

  // A dead page in a five-page stripe, with one other member that decodes
  // only with the soft read (use_soft) or only after a ladder level.
  // The member is tuned until the model puts every read codeword where the
  // test needs it.
  task automatic test_rbld_member(bit use_soft);
    rec_stripe stripe;
    nfc_cmd read;
    page_state page;
    int planned[int];
    int member;
    int dead;
    bit [3:0] mask;
    bit tuned;
    int member_ladder;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    if (use_soft) rec_configure(32'h7, '{1, -1}, 8'h89);
    else rec_configure(32'h7, '{2, -2, 4, -4, 6, -6, 8, -8}, 8'ha0);

    stripe = rec_make_stripe(3, 5, 60, 0, use_soft ? 20'h06100 : 20'h06000, 2);
    rbld_close_stripe(stripe);
    dead = stripe.dies[1];
    member = stripe.dies[3];
    mask = 4'h3;

    // Member tuning
    tuned = 0;
    for (int attempt = 0; attempt < 24 && !tuned; attempt++) begin
      real scale;
      int drift;
      if (use_soft) begin
        scale = 4.0 + 0.5 * real'(attempt % 12);
        drift = 0;
      end else begin
        scale = 1.0 + 0.25 * real'(attempt / 8);
        drift = (5 + (attempt % 8) / 2) * ((attempt % 2 != 0) ? -1 : 1);
      end
      mnf_nand_pkg::set_page_rber_scale(member / 8, member % 8, stripe.lunsel, 20'(stripe.row), scale);
      mnf_nand_pkg::set_page_drift(member / 8, member % 8, stripe.lunsel, 20'(stripe.row), drift);
      tuned = 1;
      for (int k = 0; k < 4; k++) begin
        int step;
        if (!mask[k]) continue;
        step = rbld_member_class(member, stripe.lunsel, stripe.row, k);
        if (use_soft ? step != rec_model::STEP_SOFT : !rbld_is_ladder(step)) tuned = 0;
      end
      if (tuned) $display("rbld: member die %0d at RBER scale %0.2f, drift %0d", member, scale, drift);
    end
    sb.check(tuned, $sformatf("no member setting found that needs the %s", use_soft ? "soft read" : "ladder"));

    // The dead page
    page = model.lookup(dead / 8 * 16 + dead % 8 * 2 + stripe.lunsel, stripe.row);
    rec_kill_page(dead, stripe.lunsel, stripe.row);
    read = rec_stripe_read(stripe, dead, mask);
    rec_post_planned(read, planned);
    sb.check(planned.exists(rec_model::STEP_REBUILD) && planned[rec_model::STEP_REBUILD] == 2,
             $sformatf("the model does not plan both codewords rebuilt:%s", rec_plan_text(planned)));
    fw.doorbell(0);
    fw.wait_idle(2_500_000);

    $display("rbld: planned%s", rec_plan_text(planned));
    $display("rbld: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 2,
             $sformatf("the rebuild fixed %0d codewords, the test needs 2", rec.fixed[rec_model::STEP_REBUILD]));
    member_ladder = 0;
    for (int n = 1; n <= 15; n++) member_ladder += rec.member_fixed[n];
    if (use_soft)
      sb.check(rec.member_fixed[rec_model::STEP_SOFT] == 2,
               $sformatf("the soft read fixed %0d member codewords, the test needs 2",
                         rec.member_fixed[rec_model::STEP_SOFT]));
    else
      sb.check(member_ladder == 2, $sformatf("the ladder fixed %0d member codewords, the test needs 2",
                                             member_ladder));
    rbld_check_rebuilt(read, page);
    rec_check_steps();
  endtask

  // Drift and noise of one member page until the model sends codeword k of
  // it down the ladder
  function automatic bit rbld_tune_ladder(rec_stripe stripe, int member, int k);
    for (int attempt = 0; attempt < 24; attempt++) begin
      real scale;
      int drift;
      scale = 1.0 + 0.25 * real'(attempt / 8);
      drift = (5 + (attempt % 8) / 2) * ((attempt % 2 != 0) ? -1 : 1);
      mnf_nand_pkg::set_page_rber_scale(member / 8, member % 8, stripe.lunsel, 20'(stripe.row), scale);
      mnf_nand_pkg::set_page_drift(member / 8, member % 8, stripe.lunsel, 20'(stripe.row), drift);
      if (rbld_is_ladder(rbld_member_class(member, stripe.lunsel, stripe.row, k))) begin
        $display("rbld: member die %0d at RBER scale %0.2f, drift %0d", member, scale, drift);
        return 1;
      end
    end
    return 0;
  endfunction

  // Two members on channels 0 and 2 fail their first decode in the same
  // wave of member reads, and both must come back through their own ladders
  // before the dead page is rebuilt
  task automatic test_rbld_ladder_pair();
    rec_stripe stripe;
    nfc_cmd read;
    page_state page;
    int planned[int];
    int dead;
    int pair[2];
    longint first_read[2];
    longint second_read[2];
    int member_ladder;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h7, '{2, -2, 4, -4, 6, -6, 8, -8}, 8'ha0);

    stripe = rec_make_stripe(3, 5, 60, 0, 20'h06400, 2);
    rbld_close_stripe(stripe);
    dead = stripe.dies[1];
    pair[0] = stripe.dies[0];
    pair[1] = stripe.dies[3];
    sb.check(pair[0] / 8 != pair[1] / 8, "the two ladder members share a channel");
    foreach (pair[m])
      sb.check(rbld_tune_ladder(stripe, pair[m], 0),
               $sformatf("no setting of member die %0d found that needs the ladder", pair[m]));

    page = model.lookup(dead / 8 * 16 + dead % 8 * 2 + stripe.lunsel, stripe.row);
    rec_kill_page(dead, stripe.lunsel, stripe.row);
    read = rec_stripe_read(stripe, dead, 4'h1);
    rec_post_planned(read, planned);
    sb.check(planned.exists(rec_model::STEP_REBUILD) && planned[rec_model::STEP_REBUILD] == 1,
             $sformatf("the model does not plan the codeword rebuilt:%s", rec_plan_text(planned)));
    fw.doorbell(0);
    fw.wait_idle(2_500_000);

    $display("rbld: planned%s", rec_plan_text(planned));
    $display("rbld: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 1,
             $sformatf("the rebuild fixed %0d codewords, the test needs 1", rec.fixed[rec_model::STEP_REBUILD]));
    member_ladder = 0;
    for (int n = 1; n <= 15; n++) member_ladder += rec.member_fixed[n];
    sb.check(member_ladder == 2, $sformatf("the ladder fixed %0d member codewords, the test needs 2",
                                           member_ladder));
    rbld_check_rebuilt(read, page);
    rec_check_steps();

    // The first read of each member comes before the ladder read of the other
    foreach (pair[m]) begin
      first_read[m] = -1;
      second_read[m] = -1;
      if (rec_first_read(pair[m], stripe.lunsel, stripe.row, longint'(read.submit_cycle), first_read[m]))
        void'(rec_first_read(pair[m], stripe.lunsel, stripe.row, first_read[m], second_read[m]));
      $display("rbld: member die %0d read at %0d, ladder read at %0d", pair[m], first_read[m], second_read[m]);
      sb.check(first_read[m] >= 0 && second_read[m] > first_read[m],
               $sformatf("the die shows no default and ladder read of member die %0d", pair[m]));
    end
    sb.check(first_read[1] < second_read[0] && first_read[0] < second_read[1],
             "the two ladder members were not read at the same time");
  endtask

  // The members are programmed and REGEN_PARITY is posted behind them in the
  // same ring. Each member program waits on its LUN behind a program of
  // another block, so the walk meets member programs that are still queued
  // as well as running. The parity goes to another die and is read back,
  // and a dead member page is then rebuilt through it.
  task automatic test_rbld_regen_early();
    rec_stripe stripe;
    nfc_cmd programs[$];
    nfc_cmd regen;
    nfc_cmd read;
    page_state page;
    longint last_program_done;
    int planned[int];
    int regen_ctx;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h7, '{2, -2}, 8'h89);

    // Fillers, members without XOR, then the regeneration
    stripe = rec_make_stripe(3, 5, 60, 0, 20'h06200, 5);
    regen_ctx = stripe.ctx;
    foreach (stripe.dies[i])
      fw.post(make_program(stripe.dies[i] / 8, stripe.dies[i] % 8, stripe.lunsel, stripe.row + 20'h400));
    foreach (stripe.dies[i]) begin
      nfc_cmd cmd;
      cmd = make_program(stripe.dies[i] / 8, stripe.dies[i] % 8, stripe.lunsel, stripe.row);
      fw.post(cmd);
      programs.push_back(cmd);
    end
    regen = make_regen(stripe, stripe.parity_die, regen_ctx);
    regen.ring = 1;
    fw.post(regen);
    fw.doorbell(1);
    fw.wait_idle(1_500_000);
    sb.check(regen.got_status == ST_OK, $sformatf("%s: status %02h", regen.describe(), regen.got_status));

    // Every member page read after its own program ended
    sb.check_trace();
    last_program_done = -1;
    foreach (stripe.dies[i]) begin
      longint done;
      longint first_read;
      done = -1;
      foreach (sb.kept_trace[t]) begin
        mnf_nand_pkg::mnf_nand_trace entry;
        entry = sb.kept_trace[t];
        if (entry.kind == mnf_nand_pkg::TR_DONE && entry.channel * 8 + entry.target == stripe.dies[i] &&
            entry.lun == stripe.lunsel && entry.row == 20'(stripe.row) && entry.opcode == 8'h10 && done < 0)
          done = entry.cycle;
      end
      sb.check(done >= 0, $sformatf("the die shows no end of the program of die %0d", stripe.dies[i]));
      if (done > last_program_done) last_program_done = done;
      if (rec_first_read(stripe.dies[i], stripe.lunsel, stripe.row, 0, first_read)) begin
        $display("rbld: die %0d program done at %0d, first member read at %0d", stripe.dies[i], done,
                 first_read);
        sb.check(first_read > done, $sformatf("member die %0d was read at %0d, before its program ended at %0d",
                                              stripe.dies[i], first_read, done));
      end else begin
        sb.check(0, $sformatf("the die shows no member read of die %0d", stripe.dies[i]));
      end
    end
    $display("rbld: REGEN_PARITY posted at %0d, last member program done at %0d", regen.submit_cycle,
             last_program_done);
    sb.check(longint'(regen.submit_cycle) < last_program_done,
             "every member program had ended before REGEN_PARITY was posted");

    // New parity page on die 61, read back
    stripe.parity_die = 61;
    fw.post(rec_parity_cmd(stripe));
    fw.doorbell(1);
    fw.wait_idle(400_000);
    model.release_ctx(regen_ctx);
    fw.submit(make_parity_check(stripe.parity));
    fw.wait_idle(400_000);

    // A dead member rebuilt through the new parity page
    page = model.lookup(stripe.dies[2] / 8 * 16 + stripe.dies[2] % 8 * 2 + stripe.lunsel, stripe.row);
    rec_kill_page(stripe.dies[2], stripe.lunsel, stripe.row);
    read = rec_stripe_read(stripe, stripe.dies[2], 4'hf);
    rec_post_planned(read, planned);
    fw.doorbell(0);
    fw.wait_idle(2_500_000);
    $display("rbld: planned%s", rec_plan_text(planned));
    $display("rbld: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    rbld_check_rebuilt(read, page);
  endtask

  // A rebuild of one codeword in a stripe of 31 data pages and the parity
  // page, timed from the first member read to the completion
  task automatic test_rbld_stripe32();
    rec_stripe stripe;
    nfc_cmd read;
    page_state page;
    int planned[int];
    int dead;
    longint first_member;
    longint rebuild_cycles;
    bit [63:0] dies;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h7, '{2, -2}, 8'h89);

    stripe = rec_make_stripe(1, 31, (1 + 5 * 31) % 64, 1, 20'h06300, 3);
    sb.check($countones(stripe.die_mask()) == 32, "the stripe does not span 32 dies");
    rbld_close_stripe(stripe);

    dead = stripe.dies[17];
    page = model.lookup(dead / 8 * 16 + dead % 8 * 2 + stripe.lunsel, stripe.row);
    rec_kill_page(dead, stripe.lunsel, stripe.row);
    read = rec_stripe_read(stripe, dead, 4'h4);
    rec_post_planned(read, planned);
    sb.check(planned.exists(rec_model::STEP_REBUILD), $sformatf("the model plans no rebuild:%s",
                                                                rec_plan_text(planned)));
    fw.doorbell(0);
    fw.wait_idle(3_000_000);

    $display("rbld: planned%s", rec_plan_text(planned));
    $display("rbld: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(rec.member_reads == 31, $sformatf("the model counts %0d member reads, the stripe has 31",
                                               rec.member_reads));
    rbld_check_rebuilt(read, page);

    // Rebuild time
    sb.check_trace();
    first_member = -1;
    dies = stripe.die_mask();
    for (int d = 0; d < 64; d++) begin
      longint cycle;
      if (!dies[d] || d == dead) continue;
      if (rec_first_read(d, stripe.lunsel, stripe.row, longint'(read.submit_cycle), cycle) &&
          (first_member < 0 || cycle < first_member))
        first_member = cycle;
    end
    sb.check(first_member >= 0, "the die shows no member read");
    if (first_member >= 0 && read.done_cycle != 0) begin
      rebuild_cycles = longint'(read.done_cycle) - first_member;
      $display("RBLD stripe32 rebuild time: %0d cycles (%0.1f us)", rebuild_cycles,
               real'(rebuild_cycles) * 2.5e-3);
    end
  endtask

  function automatic bit rbld_defaults(string name);
    case (name)
      "rbld_member_ladder", "rbld_member_soft", "rbld_regen_early", "rbld_ladder_pair": max_cycles = 4_000_000;
      "rbld_stripe32": max_cycles = 6_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic rbld_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "rbld_member_ladder": test_rbld_member(1'b0);
      "rbld_member_soft": test_rbld_member(1'b1);
      "rbld_ladder_pair": test_rbld_ladder_pair();
      "rbld_regen_early": test_rbld_regen_early();
      "rbld_stripe32": test_rbld_stripe32();
      default: found = 1'b0;
    endcase
  endtask
