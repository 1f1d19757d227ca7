// Stripe parity tests, included into tb_top

  int xor_next_page[128];

  // Pages of a LUN are programmed in order from block 0x40 on
  function automatic int xor_row(int lun);
    int row;
    row = (20'h04000 | xor_next_page[lun]);
    xor_next_page[lun]++;
    return row;
  endfunction

  function automatic int lun_of(int ch, int tgt, int lunsel);
    return ch * 16 + tgt * 2 + lunsel;
  endfunction

  function automatic nfc_cmd make_member(int ch, int tgt, int lunsel, int ctx);
    nfc_cmd cmd;
    cmd = fw.new_cmd(OP_PROGRAM, ch, tgt, lunsel, xor_row(lun_of(ch, tgt, lunsel)), 4'hf);
    cmd.flags[FLAG_XOR] = 1'b1;
    cmd.xctx = ctx;
    fw.attach_buffers(cmd);
    fw.fill_program_buffers(cmd);
    return cmd;
  endfunction

  // Posted in the program ring, so it is fetched after the members before it
  function automatic nfc_cmd make_parity(int ch, int tgt, int lunsel, int ctx);
    nfc_cmd cmd;
    cmd = fw.new_cmd(OP_PROG_PARITY, ch, tgt, lunsel, xor_row(lun_of(ch, tgt, lunsel)), 4'hf);
    cmd.ring = 1;
    cmd.xctx = ctx;
    return cmd;
  endfunction

  function automatic nfc_cmd make_parity_read(nfc_cmd parity);
    nfc_cmd cmd;
    cmd = make_read(parity.ch, parity.tgt, parity.lunsel, parity.row, 4'hf);
    cmd.flags[FLAG_NO_CRC] = 1'b1;
    return cmd;
  endfunction

  // Accept-to-done time of every ACC into an open context, taken at the
  // unit's ports. Only one stream job is issued at a time, so the oldest
  // open start belongs to the next stream answer.
  longint unsigned xor_acc_cycles;
  int xor_acc_jobs;

  task automatic watch_xor_acc();
    longint unsigned started[int];
    forever begin
      @(posedge clk);
      if (u_dut.u_xor.xj_valid && u_dut.u_xor.xj_ready && u_dut.u_xor.stream_take &&
          u_dut.u_xor.job_acc && u_dut.u_xor.job_open)
        started[int'(u_dut.u_xor.xj_data[8:0])] = cycle;
      if (u_dut.u_xor.xjd_valid && u_dut.u_xor.xjd_ready && started.exists(int'(u_dut.u_xor.xjd_data[8:0]))) begin
        xor_acc_cycles += cycle - started[int'(u_dut.u_xor.xjd_data[8:0])];
        xor_acc_jobs++;
        started.delete(int'(u_dut.u_xor.xjd_data[8:0]));
      end
    end
  endtask

  task automatic expect_ctx_free(string when);
    bit [31:0] value;
    fw.read_reg(R_XOR_CTX_FREE, value);
    sb.check(value == {24'd0, model.xor_free_mask()},
             $sformatf("XOR_CTX_FREE %02h %s, expected %02h", value, when, model.xor_free_mask()));
  endtask

  // One stripe of N members across dies, its parity page, a program that
  // names the closing context, then reads of every page
  task automatic test_xor_stripe();
    nfc_cmd members[$];
    nfc_cmd parity;
    nfc_cmd late;
    int count;
    int ctx;
    bring_up();
    count = 8 * scale;
    ctx = 5;
    expect_ctx_free("after reset");

    for (int i = 0; i < count; i++) begin
      int ch;
      int tgt;
      int lunsel;
      nfc_cmd cmd;
      spread_lun(i * 3, ch, tgt, lunsel);
      cmd = make_member(ch, tgt, lunsel, ctx);
      fw.post(cmd);
      members.push_back(cmd);
    end
    fw.doorbell(1);
    fw.wait_idle(3_000_000);
    expect_ctx_free("with the stripe open");

    parity = make_parity(7, 7, 1, ctx);
    fw.post(parity);
    late = make_member(6, 7, 1, ctx);
    fw.post(late);
    sb.check(late.status_set == (16'd1 << ST_INV_CTX), "model does not predict INV_CTX for the late member");
    fw.doorbell(1);
    fw.wait_idle(3_000_000);
    model.release_ctx(ctx);
    expect_ctx_free("after the parity page");

    fw.post(make_parity_read(parity));
    foreach (members[i]) fw.post(make_read(members[i].ch, members[i].tgt, members[i].lunsel, members[i].row, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(3_000_000);
  endtask

  // All eight contexts at once, reused round after round. Each round posts
  // the members and the parity pages in one batch, so a parity page waits
  // for members still queued behind busy LUNs.
  task automatic test_xor_reuse();
    nfc_cmd parities[$];
    int rounds;
    int members;
    bring_up();
    rounds = 3 * scale;
    members = 4;
    expect_ctx_free("after reset");
    fork
      watch_xor_acc();
    join_none

    for (int r = 0; r < rounds; r++) begin
      nfc_cmd round_parity[8];
      for (int m = 0; m < members; m++) begin
        for (int x = 0; x < 8; x++) begin
          int ch;
          int tgt;
          int lunsel;
          // Two members of a context share a LUN, so the second waits for the first
          spread_lun(16 * (r % 4) + 2 * x + m / 2, ch, tgt, lunsel);
          fw.post(make_member(ch, tgt, lunsel, x));
        end
      end
      for (int x = 0; x < 8; x++) begin
        int ch;
        int tgt;
        int lunsel;
        spread_lun(96 + 4 * x + (r % 4), ch, tgt, lunsel);
        round_parity[x] = make_parity(ch, tgt, lunsel, x);
        fw.post(round_parity[x]);
        parities.push_back(round_parity[x]);
        if (r == 0) fw.post(make_member(ch, tgt, lunsel ^ 1, x));
      end
      fw.doorbell(1);
      fw.wait_idle(4_000_000);
      for (int x = 0; x < 8; x++) model.release_ctx(x);
      expect_ctx_free($sformatf("after round %0d", r));
    end

    foreach (parities[i]) fw.post(make_parity_read(parities[i]));
    fw.doorbell(0);
    fw.wait_idle(3_000_000);
    sb.check(xor_acc_jobs > 0, "no ACC into an open context was seen");
    if (xor_acc_jobs > 0)
      $display("xor_reuse: %0d ACC jobs into open contexts, %.1f cycles from accept to done on average",
               xor_acc_jobs, real'(xor_acc_cycles) / xor_acc_jobs);
  endtask

  // Waits for the staging job of a channel to be taken by buf
  task automatic xor_wait_staging(int ch, string what);
    bit seen;
    seen = 0;
    for (int waited = 0; !seen && waited < 50_000; waited++) begin
      @(posedge clk);
      seen = u_dut.stg_valid && u_dut.stg_ready && int'(u_dut.stg_data[11:9]) == ch;
    end
    sb.check(seen, $sformatf("%s never reached the buffer", what));
  endtask

  // Waits until seq of a channel takes a PROGRAM from sched
  task automatic xor_wait_program_taken(int ch, string what);
    bit seen;
    seen = 0;
    for (int waited = 0; !seen && waited < 50_000; waited++) begin
      logic [`MNF_LOP_W-1:0] op;
      @(posedge clk);
      op = u_dut.lop_data[ch*`MNF_LOP_W+:`MNF_LOP_W];
      seen = u_dut.lop_valid[ch] && u_dut.lop_ready[ch] && op[`MNF_LOP_OP] == `MNF_LOPC_PROGRAM;
    end
    sb.check(seen, $sformatf("seq never took %s", what));
  endtask

  // A parity page waits in buf for a member queued behind an erase on its
  // LUN when the parity page's channel is reset. The erase outlasts the
  // reset, so the parity page is still waiting when buf's share of the reset
  // begins. The parity page completes
  // ABORTED, the member is still accumulated with IN_PARITY, and the
  // context must then come free, so that the next stripe can use it.
  task automatic test_xor_parity_wait_reset();
    localparam int CTX = 4;
    localparam int PARITY_CH = 5;
    nfc_cmd blocker;
    nfc_cmd late;
    nfc_cmd parity;
    nfc_cmd members[$];
    bit [31:0] value;
    bring_up();

    for (int i = 0; i < 2; i++) begin
      nfc_cmd cmd;
      cmd = make_member(i, 3, 0, CTX);
      fw.post(cmd);
      members.push_back(cmd);
    end
    fw.doorbell(1);
    fw.wait_idle(400_000);

    blocker = fw.new_cmd(OP_ERASE, 1, 2, 0, 20'h0b000, 4'h0);
    fw.post(blocker);
    late = make_member(1, 2, 0, CTX);
    fw.post(late);
    parity = make_parity(PARITY_CH, 4, 1, CTX);
    fw.post(parity);
    parity.status_set = 0;
    parity.status_set[ST_ABORTED] = 1;
    fw.doorbell(1);
    xor_wait_staging(PARITY_CH, "the parity page's staging job");
    fw.wait_cycles(500);
    sb.check(u_dut.xor_ctx_pending[CTX], "the parity page is not waiting for its member");

    $display("[%0d] xor_parity_wait_reset: soft reset of channel %0d", cycle, PARITY_CH);
    fw.write_reg(R_CH0 + 16'(16 * PARITY_CH), 32'h1);
    holes_wait_channel_reset(PARITY_CH);
    fw.wait_idle(600_000);
    sb.check(parity.got_status == ST_ABORTED && !parity.got_inpar,
             $sformatf("%s: status %02h IN_PARITY %0d after the reset", parity.describe(), parity.got_status,
                       parity.got_inpar));
    sb.check(late.got_status == ST_OK && late.got_inpar,
             $sformatf("%s: status %02h IN_PARITY %0d", late.describe(), late.got_status, late.got_inpar));
    model.forget_page(parity.lun(), parity.row);
    model.release_ctx(CTX);
    expect_ctx_free("after the aborted parity page and its last member");

    // The context takes a new stripe, and the new parity page holds it alone
    holes_retrain(PARITY_CH);
    members.delete();
    for (int i = 0; i < 3; i++) begin
      nfc_cmd cmd;
      cmd = make_member(i + 2, 6, 1, CTX);
      fw.post(cmd);
      members.push_back(cmd);
    end
    parity = make_parity(PARITY_CH, 5, 0, CTX);
    fw.post(parity);
    fw.doorbell(1);
    fw.wait_idle(600_000);
    model.release_ctx(CTX);
    expect_ctx_free("after the second parity page");
    fw.submit(make_parity_check(parity));
    foreach (members[i]) fw.post(make_read(members[i].ch, members[i].tgt, members[i].lunsel, members[i].row, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(600_000);
  endtask

  // A channel reset aborts a parity page that seq has taken. Its units are
  // freed, which releases the context, and firmware regenerates the parity
  // with REGEN_PARITY into another context and programs it on another die.
  // A dead member page is then rebuilt through the new parity page.
  task automatic test_xor_parity_reset_regen();
    rec_stripe stripe;
    nfc_cmd parity;
    nfc_cmd regen;
    int planned[int];
    int parity_ch;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    rec_configure(32'h7, '{2, -2}, 8'h89);

    stripe = rec_make_stripe(3, 5, 60, 0, 20'h05400, 4);
    parity_ch = stripe.parity_die / 8;
    rec_program_members(stripe);
    parity = rec_parity_cmd(stripe);
    fw.post(parity);
    parity.status_set = 0;
    parity.status_set[ST_ABORTED] = 1;
    fw.doorbell(1);
    xor_wait_program_taken(parity_ch, "the parity page");
    $display("[%0d] xor_parity_reset_regen: soft reset of channel %0d", cycle, parity_ch);
    fw.write_reg(R_CH0 + 16'(16 * parity_ch), 32'h1);
    holes_wait_channel_reset(parity_ch);
    fw.wait_idle(400_000);
    sb.check(parity.got_status == ST_ABORTED && !parity.got_inpar,
             $sformatf("%s: status %02h IN_PARITY %0d after the reset", parity.describe(), parity.got_status,
                       parity.got_inpar));
    model.forget_page(parity.lun(), parity.row);
    model.release_ctx(stripe.ctx);
    expect_ctx_free("after the aborted parity page");
    holes_retrain(parity_ch);

    regen = make_regen(stripe, stripe.parity_die, 6);
    fw.submit(regen);
    fw.wait_idle(1_000_000);
    sb.check(regen.got_status == ST_OK, $sformatf("%s: status %02h", regen.describe(), regen.got_status));
    stripe.parity_die = 61;
    stripe.ctx = 6;
    fw.post(rec_parity_cmd(stripe));
    fw.doorbell(1);
    fw.wait_idle(400_000);
    model.release_ctx(6);
    expect_ctx_free("after the new parity page");
    fw.submit(make_parity_check(stripe.parity));
    fw.wait_idle(400_000);

    rec_kill_page(stripe.dies[1], stripe.lunsel, stripe.row);
    rec_post_planned(rec_stripe_read(stripe, stripe.dies[1], 4'hf), planned);
    fw.doorbell(0);
    fw.wait_idle(2_500_000);
    $display("xor_parity_reset_regen: planned%s", rec_plan_text(planned));
    $display("xor_parity_reset_regen: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 4,
             $sformatf("the rebuild fixed %0d codewords through the new parity page, the test needs 4",
                       rec.fixed[rec_model::STEP_REBUILD]));
  endtask

  function automatic bit xor_defaults(string name);
    case (name)
      "xor_stripe", "xor_reuse": begin
        max_cycles = 3_000_000;
        use_ddr = 1;
      end
      "xor_parity_wait_reset": begin
        max_cycles = 3_000_000;
        use_ddr = 1;
      end
      "xor_parity_reset_regen": begin
        max_cycles = 5_000_000;
        use_ddr = 1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic xor_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "xor_stripe": test_xor_stripe();
      "xor_reuse": test_xor_reuse();
      "xor_parity_wait_reset": test_xor_parity_wait_reset();
      "xor_parity_reset_regen": test_xor_parity_reset_regen();
      default: found = 1'b0;
    endcase
  endtask
