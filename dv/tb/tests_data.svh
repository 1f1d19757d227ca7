// Stripe parity tests of the data path: cancelled members and REGEN_PARITY

  localparam byte unsigned DATA_ST_PARITY_FAIL = 8'h09;
  localparam byte unsigned DATA_ST_LUN_FAILED = 8'h0b;

  // Stripe dies of a REGEN_PARITY or a stripe read go in dwords 4 and 5
  function automatic nfc_cmd make_regen(rec_stripe stripe, int die, int ctx);
    nfc_cmd cmd;
    bit [63:0] dies;
    dies = 64'd0;
    foreach (stripe.dies[i]) dies[stripe.dies[i]] = 1'b1;
    cmd = fw.new_cmd(OP_REGEN_PARITY, die / 8, die % 8, stripe.lunsel, stripe.row, 4'h0);
    cmd.xctx = ctx;
    cmd.drow = int'(dies[31:0]);
    cmd.fdata = dies[63:32];
    return cmd;
  endfunction

  // Parity page read back without CRC check or recovery
  function automatic nfc_cmd make_parity_check(nfc_cmd parity);
    nfc_cmd cmd;
    cmd = make_read(parity.ch, parity.tgt, parity.lunsel, parity.row, 4'hf);
    cmd.flags[FLAG_NO_CRC] = 1'b1;
    cmd.flags[FLAG_NO_RCV] = 1'b1;
    return cmd;
  endfunction

  // A member for a LUN that a program timeout has marked failed is staged
  // and accumulated, then completes LUN_FAILED. Its context's PROG_PARITY
  // must still go, and the parity page must hold every member.
  task automatic test_xor_member_failed();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    nfc_cmd cmd;
    nfc_cmd failed;
    nfc_cmd parity;
    int saved_prog;
    fw.ltim[7] = 40_000;
    bring_up();
    cfg = mnf_nand_pkg::nand_cfg();
    saved_prog = cfg.t_prog;

    cfg.t_prog = 10_000_000;
    cmd = make_program(6, 4, 0, 20'h00e50);
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_TIMEOUT] = 1;
    fw.doorbell(1);
    fw.wait_idle(200_000);
    cfg.t_prog = saved_prog;

    for (int i = 0; i < 4; i++) begin
      cmd = make_member(i, 2, 0, 3);
      fw.post(cmd);
    end
    failed = make_program(6, 4, 0, 20'h00e51);
    failed.flags[FLAG_XOR] = 1'b1;
    failed.xctx = 3;
    fw.post(failed);
    failed.status_set = 0;
    failed.status_set[DATA_ST_LUN_FAILED] = 1;
    fw.doorbell(1);
    fw.wait_idle(400_000);
    sb.check(failed.got_status == DATA_ST_LUN_FAILED,
             $sformatf("%s: status %02h, the LUN was marked failed", failed.describe(), failed.got_status));
    sb.check(failed.got_inpar, $sformatf("%s: IN_PARITY clear on an accumulated member", failed.describe()));

    parity = make_parity(5, 5, 0, 3);
    fw.post(parity);
    fw.doorbell(1);
    fw.wait_idle(400_000);
    sb.check(parity.got_status == ST_OK, $sformatf("%s: status %02h", parity.describe(), parity.got_status));
    model.release_ctx(3);
    expect_ctx_free("after the parity page");
    fw.submit(make_parity_check(parity));
    fw.wait_idle(400_000);
  endtask

  // The channel's units are held by reads whose W beats the AXI model does
  // not take, so a member's staging waits for units when the channel is
  // reset. The reads ask for far more codewords than the channel has units,
  // so a unit that frees early goes straight back to a read. The member is
  // cancelled from its context's count and completes ABORTED without
  // IN_PARITY, and the context's PROG_PARITY then goes.
  task automatic test_xor_member_reset();
    int ch;
    int waited;
    nfc_cmd cmd;
    nfc_cmd member;
    nfc_cmd parity;
    nfc_cmd reads[$];
    bit seen_stage;
    bit [31:0] value;
    ch = 2;
    bring_up();
    for (int t = 0; t < 8; t++) void'(model.preload(ch, t, 0, 20'h03000 | t));
    for (int i = 0; i < 3; i++) begin
      cmd = make_member(i + 4, 1, 0, 2);
      fw.post(cmd);
    end
    fw.doorbell(1);
    fw.wait_idle(400_000);

    // Reads that have not left their die at the reset end ABORTED
    axi_config::w_ready_pct = 0;
    for (int t = 0; t < 8; t++) begin
      if (t == 5) continue;
      cmd = make_read(ch, t, 0, 20'h03000 | t, 4'hf);
      fw.post(cmd);
      cmd.status_set[ST_ABORTED] = 1;
      for (int k = 0; k < 4; k++) cmd.lenient[k] = 1;
      reads.push_back(cmd);
    end
    fw.doorbell(0);
    fw.wait_cycles(30_000);

    member = make_member(ch, 5, 1, 2);
    fw.post(member);
    member.status_set = 0;
    member.status_set[ST_ABORTED] = 1;
    fw.doorbell(1);
    waited = 0;
    seen_stage = 0;
    while (!seen_stage && waited < 50_000) begin
      @(posedge clk);
      waited++;
      seen_stage = u_dut.stg_valid && u_dut.stg_ready && int'(u_dut.stg_data[11:9]) == ch;
    end
    sb.check(seen_stage, "the member's staging job never reached the buffer");
    fw.wait_cycles(2_000);
    sb.check(u_dut.u_buf.u_alloc.stage_req[ch], "the member's staging is not waiting for units at the reset");

    fw.write_reg(R_CH0 + 16'(16 * ch), 32'h1);
    fw.wait_cycles(2_000);
    axi_config::w_ready_pct = 100;
    waited = 0;
    value = 32'h1;
    while (value[0] && waited < 100) begin
      fw.wait_cycles(1_000);
      fw.read_reg(R_CH0 + 16'(16 * ch), value);
      waited++;
    end
    sb.check(!value[0], "the channel reset did not finish");
    fw.wait_idle(400_000);
    sb.check(member.got_status == ST_ABORTED,
             $sformatf("%s: status %02h, its staging was waiting for units", member.describe(), member.got_status));
    sb.check(!member.got_inpar, $sformatf("%s: IN_PARITY set on a member that was never staged",
                                          member.describe()));
    if (!member.got_inpar) model.accumulate(2, member.expect_cw);
    model.forget_page(member.lun(), member.row);

    parity = make_parity(7, 6, 1, 2);
    fw.post(parity);
    fw.doorbell(1);
    fw.wait_idle(400_000);
    sb.check(parity.got_status == ST_OK, $sformatf("%s: status %02h", parity.describe(), parity.got_status));
    model.release_ctx(2);
    expect_ctx_free("after the parity page");
    fw.submit(make_parity_check(parity));
    fw.wait_idle(400_000);
  endtask

  // A parity page program that fails completes PARITY_FAIL
  task automatic test_xor_parity_fail();
    rec_stripe stripe;
    nfc_cmd parity;
    bring_up();
    stripe = rec_make_stripe(3, 5, 60, 0, 20'h05200, 4);
    rec_program_members(stripe);
    mnf_nand_pkg::inject_program_fail(stripe.parity_die / 8, stripe.parity_die % 8, stripe.lunsel,
                                      20'(stripe.row));
    parity = rec_parity_cmd(stripe);
    fw.post(parity);
    parity.status_set = 0;
    parity.status_set[DATA_ST_PARITY_FAIL] = 1;
    parity.nand_expect_erased = 1;
    model.pages.delete(ref_model::key(parity.lun(), parity.row));
    fw.doorbell(1);
    fw.wait_idle(400_000);
    sb.check(parity.got_status == DATA_ST_PARITY_FAIL,
             $sformatf("%s: status %02h after an injected program failure", parity.describe(), parity.got_status));
    model.release_ctx(stripe.ctx);
    expect_ctx_free("after the failed parity page");
  endtask

  // The parity page of a stripe fails to program. REGEN_PARITY refills a
  // free context from the members, a PROG_PARITY writes it to another die,
  // and a dead member page is then rebuilt through the new parity page. A
  // REGEN_PARITY that names an open context completes INV_CTX.
  task automatic test_xor_regen();
    rec_stripe stripe;
    rec_stripe other;
    nfc_cmd parity;
    nfc_cmd regen;
    nfc_cmd refused;
    int planned[int];
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    rec_configure(32'h7, '{2, -2}, 8'h89);

    stripe = rec_make_stripe(3, 5, 60, 0, 20'h05200, 4);
    rec_program_members(stripe);
    mnf_nand_pkg::inject_program_fail(stripe.parity_die / 8, stripe.parity_die % 8, stripe.lunsel,
                                      20'(stripe.row));
    parity = rec_parity_cmd(stripe);
    fw.post(parity);
    // The status itself is checked by xor_parity_fail
    parity.status_set = 0;
    parity.status_set[DATA_ST_PARITY_FAIL] = 1;
    parity.status_set[ST_PROG_FAIL] = 1;
    parity.nand_expect_erased = 1;
    model.pages.delete(ref_model::key(parity.lun(), parity.row));
    fw.doorbell(1);
    fw.wait_idle(400_000);
    sb.check(parity.got_status != ST_OK, "the parity page programmed in spite of the injected failure");
    model.release_ctx(stripe.ctx);

    // An open context is refused
    other = rec_make_stripe(10, 1, 20, 0, 20'h05300, 1);
    rec_program_members(other);
    refused = make_regen(stripe, stripe.parity_die, other.ctx);
    fw.submit(refused);
    fw.wait_idle(400_000);
    sb.check(refused.got_status == ST_INV_CTX,
             $sformatf("%s: status %02h naming an open context", refused.describe(), refused.got_status));

    regen = make_regen(stripe, stripe.parity_die, 6);
    fw.submit(regen);
    fw.wait_idle(1_000_000);
    sb.check(regen.got_status == ST_OK, $sformatf("%s: status %02h", regen.describe(), regen.got_status));
    expect_ctx_free("after the regeneration");

    stripe.parity_die = 61;
    stripe.ctx = 6;
    fw.post(rec_parity_cmd(stripe));
    fw.doorbell(1);
    fw.wait_idle(400_000);
    model.release_ctx(6);
    expect_ctx_free("after the new parity page");
    fw.submit(make_parity_check(stripe.parity));
    fw.wait_idle(400_000);

    rec_kill_page(stripe.dies[2], stripe.lunsel, stripe.row);
    rec_post_planned(rec_stripe_read(stripe, stripe.dies[2], 4'hf), planned);
    fw.doorbell(0);
    fw.wait_idle(2_500_000);
    $display("xor_regen: planned%s", rec_plan_text(planned));
    $display("xor_regen: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 4,
             $sformatf("the rebuild fixed %0d codewords through the new parity page, the test needs 4",
                       rec.fixed[rec_model::STEP_REBUILD]));
  endtask

  function automatic bit data_defaults(string name);
    case (name)
      "xor_member_failed", "xor_member_reset", "xor_parity_fail": max_cycles = 2_000_000;
      "xor_regen": max_cycles = 5_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic data_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "xor_member_failed": test_xor_member_failed();
      "xor_member_reset": test_xor_member_reset();
      "xor_parity_fail": test_xor_parity_fail();
      "xor_regen": test_xor_regen();
      default: found = 1'b0;
    endcase
  endtask
