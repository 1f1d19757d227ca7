// Rebuild against moves in the soft read, included into tb_top

  // A move source page on which exactly one codeword fails its first decode,
  // and the model sends that one to the soft read. Returns the codeword, or
  // -1 when no noise scale of the page fits.
  function automatic int fix2_soft_source(move_lun_t source, int row);
    void'(model.preload(source.ch, source.tgt, source.lunsel, row));
    mnf_nand_pkg::set_page_drift(source.ch, source.tgt, source.lunsel, 20'(row), 0);
    for (int step = 0; step < 48; step++) begin
      real scale;
      int steps[4];
      int failing;
      int soft_codeword;
      scale = 3.0 + 0.125 * real'(step);
      mnf_nand_pkg::set_page_rber_scale(source.ch, source.tgt, source.lunsel, 20'(row), scale);
      rr_classify(source.ch, source.tgt, source.lunsel, row, steps);
      failing = 0;
      soft_codeword = -1;
      for (int k = 0; k < 4; k++) begin
        if (steps[k] == rec_model::STEP_FIRST) continue;
        failing++;
        if (steps[k] == rec_model::STEP_SOFT) soft_codeword = k;
      end
      if (failing == 1 && soft_codeword >= 0) begin
        $display("fix2: source ch%0d t%0d l%0d row %05h at scale %0.3f fails codeword %0d only", source.ch,
                 source.tgt, source.lunsel, row, scale, soft_codeword);
        return soft_codeword;
      end
    end
    return -1;
  endfunction

  // Member page tuned until codeword k is saved by the soft read alone
  function automatic bit fix2_tune_member(rec_stripe stripe, int member, int k);
    for (int attempt = 0; attempt < 40; attempt++) begin
      real scale;
      scale = 4.0 + 0.25 * real'(attempt);
      mnf_nand_pkg::set_page_rber_scale(member / 8, member % 8, stripe.lunsel, 20'(stripe.row), scale);
      mnf_nand_pkg::set_page_drift(member / 8, member % 8, stripe.lunsel, 20'(stripe.row), 0);
      if (rbld_member_class(member, stripe.lunsel, stripe.row, k) == rec_model::STEP_SOFT) begin
        $display("fix2: member die %0d at RBER scale %0.2f needs the soft read for codeword %0d", member, scale, k);
        return 1;
      end
    end
    return 0;
  endfunction

  // A stripe of four members and its parity page. Member 0's codeword k is
  // dead, member 1's is saved only by the soft read, and a READ with XOR of
  // member 0 is posted on ring 0. Each MOVE is posted its own delay after
  // the READ, from a source whose one failing codeword only the soft read
  // saves. With two moves both soft regions can be held by moves waiting
  // for the rebuild region while the READ's member 1 waits for a soft region.
  task automatic fix2_regions(int k, int move_delay[$]);
    rec_stripe stripe;
    nfc_cmd read;
    nfc_cmd moves[$];
    nfc_cmd checks[$];
    page_state page;
    int planned[int];
    int dead;
    int member;
    bit sent[2];
    int posted;
    longint unsigned read_posted;
    move_lun_t sources[2];
    move_lun_t dests[2];
    int source_row;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h7, '{-RR_DRIFT}, 8'h89);

    // Stripe on dies 2, 7, 12 and 17, parity on die 30
    stripe = rec_make_stripe(2, 4, 30, 0, 20'h06600, 4);
    rbld_close_stripe(stripe);
    dead = stripe.dies[0];
    member = stripe.dies[1];
    sb.check(fix2_tune_member(stripe, member, k),
             $sformatf("no setting of member die %0d found that needs the soft read", member));
    for (int m = 2; m < 4; m++)
      sb.check(rbld_member_class(stripe.dies[m], stripe.lunsel, stripe.row, k) == rec_model::STEP_FIRST,
               $sformatf("member die %0d fails its first decode of codeword %0d", stripe.dies[m], k));

    // Move sources, each with one codeword for the soft read
    sources[0] = move_lun(5, 1, 1);
    sources[1] = move_lun(6, 3, 0);
    dests[0] = move_lun(7, 4, 1);
    dests[1] = move_lun(4, 6, 0);
    for (int m = 0; m < move_delay.size(); m++) begin
      int source_codeword;
      source_codeword = -1;
      for (source_row = 20'h06700 + m; source_row < 20'h06780 && source_codeword < 0; source_row += 2)
        source_codeword = fix2_soft_source(sources[m], source_row);
      source_row -= 2;
      sb.check(source_codeword >= 0, $sformatf("no source page with one soft codeword found on ch%0d",
                                                  sources[m].ch));
      moves.push_back(make_move(sources[m], source_row, dests[m], 20'h06800 + m));
    end

    // The READ, then the moves at their delays
    page = model.lookup(dead / 8 * 16 + dead % 8 * 2 + stripe.lunsel, stripe.row);
    rec_kill_page(dead, stripe.lunsel, stripe.row);
    read = rec_stripe_read(stripe, dead, 4'(1 << k));
    rec_post_planned(read, planned);
    sb.check(planned.exists(rec_model::STEP_REBUILD) && planned[rec_model::STEP_REBUILD] == 1,
             $sformatf("the model does not plan the codeword rebuilt:%s", rec_plan_text(planned)));
    fw.doorbell(0);
    read_posted = cycle;
    posted = 0;
    sent = '{0, 0};
    while (posted < moves.size()) begin
      foreach (moves[m])
        if (!sent[m] && cycle >= read_posted + longint'(move_delay[m])) begin
          fw.submit(moves[m]);
          sent[m] = 1;
          posted++;
          $display("fix2: move %0d posted %0d cycles after the read", m, cycle - read_posted);
        end
      if (posted < moves.size()) fw.wait_cycles(10);
    end
    fw.wait_idle(500_000);

    // Outcomes against the model
    $display("fix2: planned%s", rec_plan_text(planned));
    $display("fix2: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    rbld_check_rebuilt(read, page);
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 1,
             $sformatf("the rebuild fixed %0d codewords, the test needs 1", rec.fixed[rec_model::STEP_REBUILD]));
    sb.check(rec.member_fixed[rec_model::STEP_SOFT] == 1,
             $sformatf("the soft read fixed %0d member codewords, the test needs 1",
                       rec.member_fixed[rec_model::STEP_SOFT]));
    sb.check(rec.fixed[rec_model::STEP_SOFT] == moves.size(),
             $sformatf("the soft read fixed %0d move codewords, the test needs %0d", rec.fixed[rec_model::STEP_SOFT],
                       moves.size()));
    foreach (moves[m])
      sb.check(moves[m].got_status == ST_OK, $sformatf("%s: move status %02h", moves[m].describe(),
                                                      moves[m].got_status));
    if (sb.pending.num() != 0) return;
    rec_check_steps();

    // Destinations read back through the scoreboard
    foreach (moves[m]) begin
      checks.push_back(make_read(moves[m].dch, moves[m].dtgt, moves[m].dlunsel, moves[m].drow, 4'hf));
      fw.post(checks[$]);
    end
    fw.doorbell(0);
    fw.wait_idle(200_000);
    foreach (checks[i])
      sb.check(checks[i].got_status == ST_OK, $sformatf("%s: read-back status %02h", checks[i].describe(),
                                                       checks[i].got_status));
  endtask

  // Both moves land in the window of the fault text, at delays from the seed
  task automatic test_fix_rr_regions_many();
    int delays[$];
    int k;
    k = int'($urandom % 4);
    delays.push_back(6000 + int'($urandom % 10_001));
    delays.push_back(6000 + int'($urandom % 10_001));
    $display("fix2: codeword %0d, moves at %0d and %0d cycles", k, delays[0], delays[1]);
    fix2_regions(k, delays);
  endtask

  function automatic bit fix2_defaults(string name);
    case (name)
      "fix_rr_regions", "fix_rr_regions_one", "fix_rr_regions_many": max_cycles = 2_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic fix2_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "fix_rr_regions": fix2_regions(2, '{10_000, 10_000});
      "fix_rr_regions_one": fix2_regions(2, '{10_000});
      "fix_rr_regions_many": test_fix_rr_regions_many();
      default: found = 1'b0;
    endcase
  endtask
