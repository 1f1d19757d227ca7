// Tests of the design review's failing cases, included into tb_top

  // LUN operation and staging job fields, as in mnf_defs.vh
  localparam int REVIEW_LOP_W = 160;
  localparam int REVIEW_LOP_OP = 9;
  localparam int REVIEW_LOP_STAGED = 145;
  localparam bit [3:0] REVIEW_LOPC_PROGRAM = 4'd1;

  // Stripe helpers

  function automatic rec_stripe review_stripe(int dies[$], int parity_die, int lunsel, int row, int ctx);
    rec_stripe stripe;
    stripe = new();
    foreach (dies[i]) stripe.dies.push_back(dies[i]);
    stripe.parity_die = parity_die;
    stripe.lunsel = lunsel;
    stripe.row = row;
    stripe.ctx = ctx;
    return stripe;
  endfunction

  function automatic nfc_cmd review_member(int die, int lunsel, int row, int ctx);
    nfc_cmd cmd;
    cmd = make_program(die / 8, die % 8, lunsel, row);
    cmd.flags[FLAG_XOR] = 1'b1;
    cmd.xctx = ctx;
    return cmd;
  endfunction

  // Members in the program ring, not yet rung
  task automatic review_post_members(rec_stripe stripe, ref nfc_cmd members[$]);
    foreach (stripe.dies[i]) begin
      nfc_cmd cmd;
      cmd = review_member(stripe.dies[i], stripe.lunsel, stripe.row, stripe.ctx);
      fw.post(cmd);
      members.push_back(cmd);
    end
  endtask

  function automatic void review_set_scale(int die, int lunsel, int row, real scale);
    mnf_nand_pkg::set_page_rber_scale(die / 8, die % 8, lunsel, 20'(row), scale);
  endfunction

  // Kills the page of each named die in turn and reads one codeword of it
  // naming its stripe. The model must see every such codeword rebuilt from
  // what the dies hold, and the scoreboard holds the design to the model.
  task automatic review_rebuild_each(rec_stripe stripes[$], int rounds, ref int planned[int]);
    for (int i = 0; i < rounds; i++) begin
      foreach (stripes[s]) begin
        nfc_cmd cmd;
        int die;
        if (i >= stripes[s].dies.size()) continue;
        die = stripes[s].dies[i];
        rec_kill_page(die, stripes[s].lunsel, stripes[s].row);
        cmd = rec_stripe_read(stripes[s], die, 4'(1 << (i % 4)));
        rec_post_planned(cmd, planned);
      end
      fw.doorbell(0);
      fw.wait_idle(1_000_000);
      foreach (stripes[s])
        if (i < stripes[s].dies.size()) review_set_scale(stripes[s].dies[i], stripes[s].lunsel, stripes[s].row, 1.0);
    end
  endtask

  function automatic int review_planned(int planned[int], int step);
    return planned.exists(step) ? planned[step] : 0;
  endfunction

  // Die trace lookups over sb.kept_trace

  function automatic longint review_trace_cycle(mnf_nand_pkg::trace_kind_e kind, int die, int lunsel, int row,
                                                bit block_only, bit last);
    longint found;
    found = -1;
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      bit row_match;
      entry = sb.kept_trace[i];
      if (entry.kind != kind || entry.channel * 8 + entry.target != die || entry.lun != lunsel) continue;
      row_match = block_only ? (entry.row & 20'hfff00) == 20'(row & 32'hfff00) : entry.row == 20'(row);
      if (!row_match) continue;
      found = entry.cycle;
      if (!last) return found;
    end
    return found;
  endfunction

  function automatic longint review_program_cycle(int die, int lunsel, int row);
    longint found;
    found = review_trace_cycle(mnf_nand_pkg::TR_PROGRAM, die, lunsel, row, 0, 0);
    if (found < 0) found = review_trace_cycle(mnf_nand_pkg::TR_PROGRAM_MP, die, lunsel, row, 0, 0);
    if (found < 0) found = review_trace_cycle(mnf_nand_pkg::TR_CACHE_PROGRAM, die, lunsel, row, 0, 0);
    return found;
  endfunction

  task automatic review_wait_trace(mnf_nand_pkg::trace_kind_e kind, int die, int lunsel, int row, int limit,
                                   string what);
    int waited;
    waited = 0;
    sb.check_trace();
    while (review_trace_cycle(kind, die, lunsel, row, 1, 0) < 0 && waited < limit) begin
      fw.wait_cycles(200);
      waited += 200;
      sb.check_trace();
    end
    sb.check(review_trace_cycle(kind, die, lunsel, row, 1, 0) >= 0,
             $sformatf("%s not seen on the die within %0d cycles", what, limit));
  endtask

  // Finding 7: a member LUN is held in a long erase while the PROG_PARITY of
  // its stripe is posted. The parity page must wait for that member, and the
  // context, once free, must start the next stripe empty. Every member of
  // both stripes is then rebuilt from the dies.
  task automatic test_dr7_parity_erase();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    rec_stripe stripes[$];
    nfc_cmd members[$];
    nfc_cmd erase;
    nfc_cmd parity;
    nfc_cmd late;
    int planned[int];
    int offsets[$];
    int busy_die;
    int ctx;
    int waited;
    bit [31:0] value;
    longint erase_done;
    longint parity_program;
    longint busy_program;
    rec_model rec;
    rec = rec_model::get();

    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_bers = 160_000;
    fw.ltim[2] = 32'(cfg.t_bers);
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h4, offsets, 8'h89);
    ctx = 3;
    busy_die = 29;
    stripes.push_back(review_stripe('{2, 11, 20, 29, 38, 47}, 56, 0, 20'h06100, ctx));
    stripes.push_back(review_stripe('{5, 14, 23, 29, 41, 50}, 60, 0, 20'h06200, ctx));

    // Erase, members, parity page and a late member, in one batch
    erase = fw.new_cmd(OP_ERASE, busy_die / 8, busy_die % 8, 0, 20'h07000, 4'h0);
    fw.post(erase);
    review_post_members(stripes[0], members);
    parity = rec_parity_cmd(stripes[0]);
    fw.post(parity);
    late = review_member(62, 0, 20'h06300, ctx);
    fw.post(late);
    sb.check(late.status_set == (16'd1 << ST_INV_CTX), "model does not predict INV_CTX for the late member");
    fw.doorbell(1);

    // While the erase runs, the other members finish and the parity waits
    review_wait_trace(mnf_nand_pkg::TR_ERASE, busy_die, 0, 20'h07000, 20_000, "the long erase");
    fw.wait_cycles(60_000);
    sb.check_trace();
    sb.check(review_trace_cycle(mnf_nand_pkg::TR_DONE, busy_die, 0, 20'h07000, 1, 0) < 0,
             "the erase ended before the check, so the case was not set up");
    sb.check(!mnf_nand_pkg::page_programmed(busy_die / 8, busy_die % 8, 0, 20'h06100),
             "the member of the erasing LUN was programmed during the erase");
    sb.check(!mnf_nand_pkg::page_programmed(parity.ch, parity.tgt, parity.lunsel, 20'(parity.row)),
             "the parity page was programmed while a member LUN was still erasing");
    expect_ctx_free("while a member waits behind the erase");

    // The context reads free once the parity page's data is on the NAND, and
    // the next stripe goes into it at once
    waited = 0;
    do begin
      fw.read_reg(R_XOR_CTX_FREE, value);
      if (!value[ctx]) begin
        fw.wait_cycles(500);
        waited += 500;
      end
    end while (!value[ctx] && waited < 600_000);
    sb.check(value[ctx], $sformatf("context %0d not free within 600,000 cycles of the check", ctx));
    model.release_ctx(ctx);
    review_post_members(stripes[1], members);
    fw.post(rec_parity_cmd(stripes[1]));
    fw.doorbell(1);
    fw.wait_idle(1_000_000);
    model.release_ctx(ctx);
    expect_ctx_free("after the second parity page");

    sb.check_trace();
    erase_done = review_trace_cycle(mnf_nand_pkg::TR_DONE, busy_die, 0, 20'h07000, 1, 0);
    busy_program = review_program_cycle(busy_die, 0, 20'h06100);
    parity_program = review_program_cycle(parity.ch * 8 + parity.tgt, parity.lunsel, parity.row);
    $display("dr7: erase done at %0d, member of the erasing LUN programmed at %0d, parity page at %0d",
             erase_done, busy_program, parity_program);
    sb.check(erase_done >= 0 && parity_program > erase_done,
             "the parity page reached the die before the erase of a member LUN ended");
    foreach (members[i])
      sb.check(members[i].got_status == ST_OK && members[i].got_inpar,
               $sformatf("%s: status %02h IN_PARITY %0d", members[i].describe(), members[i].got_status,
                         members[i].got_inpar));

    // Rebuild every member of both stripes
    review_rebuild_each(stripes, 6, planned);
    $display("dr7: planned%s", rec_plan_text(planned));
    $display("dr7: %s", rec.summary());
    sb.check(review_planned(planned, rec_model::STEP_REBUILD) == 12,
             $sformatf("the model rebuilds %0d of the 12 killed codewords from the dies",
                       review_planned(planned, rec_model::STEP_REBUILD)));
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 12,
             $sformatf("%0d codewords settled as rebuilt, 12 expected", rec.fixed[rec_model::STEP_REBUILD]));
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
  endtask

  // Finding 16: three moves into one block, fetched in page order. The first
  // move's source LUN is busy with an erase, so the second and third decode
  // first. The die must still program the block in fetch order.
  task automatic test_dr16_move_order();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    move_lun_t sources[3];
    move_lun_t dest;
    nfc_cmd moves[$];
    nfc_cmd erase;
    longint source_read[3];
    int source_row[3];
    int block_row;
    int rows[$];
    int r_beats;
    int w_beats;

    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_bers = 40_000;
    fw.ltim[2] = 32'(cfg.t_bers);
    sb.keep_trace = 1;
    bring_up();
    sources[0] = move_lun(1, 2, 0);
    sources[1] = move_lun(5, 4, 1);
    sources[2] = move_lun(6, 1, 0);
    dest = move_lun(3, 6, 0);
    block_row = 20'h1b000;
    for (int i = 0; i < 3; i++) begin
      source_row[i] = 20'h0a010 + 16 * i;
      void'(model.preload(sources[i].ch, sources[i].tgt, sources[i].lunsel, source_row[i]));
    end

    erase = fw.new_cmd(OP_ERASE, sources[0].ch, sources[0].tgt, sources[0].lunsel, 20'h0b000, 4'h0);
    fw.submit(erase);
    review_wait_trace(mnf_nand_pkg::TR_ERASE, sources[0].ch * 8 + sources[0].tgt, sources[0].lunsel, 20'h0b000,
                      20_000, "the erase of the first source LUN");

    r_beats = u_axi.r_beats;
    w_beats = u_axi.w_beats;
    for (int i = 0; i < 3; i++) begin
      moves.push_back(make_move(sources[i], source_row[i], dest, block_row + i));
      fw.post(moves[i]);
    end
    fw.doorbell(2);
    fw.wait_idle(1_000_000);
    sb.check_trace();

    // Two descriptor beats per move, one completion beat per command
    sb.check(u_axi.r_beats - r_beats == 6 && u_axi.w_beats - w_beats == 4,
             $sformatf("%0d read and %0d write beats for three moves and one erase completion",
                       u_axi.r_beats - r_beats, u_axi.w_beats - w_beats));
    for (int i = 0; i < 3; i++) begin
      source_read[i] = review_trace_cycle(mnf_nand_pkg::TR_READ, sources[i].ch * 8 + sources[i].tgt,
                                          sources[i].lunsel, source_row[i], 0, 0);
      sb.check(moves[i].got_status == ST_OK, $sformatf("%s: move status %02h", moves[i].describe(),
                                                      moves[i].got_status));
    end
    $display("dr16: source reads at %0d, %0d and %0d", source_read[0], source_read[1], source_read[2]);
    sb.check(source_read[1] >= 0 && source_read[0] > source_read[1],
             "the first move's source was read before the second's, so the case was not set up");

    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.channel != dest.ch || entry.target != dest.tgt || entry.lun != dest.lunsel) continue;
      if (entry.kind != mnf_nand_pkg::TR_PROGRAM && entry.kind != mnf_nand_pkg::TR_PROGRAM_MP &&
          entry.kind != mnf_nand_pkg::TR_CACHE_PROGRAM)
        continue;
      if ((entry.row & 20'hfff00) == block_row) rows.push_back(int'(entry.row));
    end
    sb.check(rows.size() == 3, $sformatf("die programmed %0d pages of the block, 3 moves posted", rows.size()));
    foreach (rows[i])
      sb.check(rows[i] == block_row + i, $sformatf("program %0d of the block went to row %05h, fetch order gives %05h",
                                                   i, rows[i], block_row + i));

    foreach (moves[i]) fw.post(make_read(dest.ch, dest.tgt, dest.lunsel, block_row + i, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(1_000_000);
  endtask

  // Finding 18: full-page reads of dead pages on channel 4 fail into
  // recovery while the parity pages of their stripes, also on channel 4,
  // wait behind an erase. The parity pages need channel units that the failed
  // reads must not hold, and the rebuilds need the parity pages.
  task automatic test_dr18_rebuild_units();
    rec_stripe stripes[$];
    nfc_cmd members[$];
    nfc_cmd dead[$];
    nfc_cmd parities[$];
    int planned[int];
    int channel;
    int parity_die;
    rec_model rec;
    rec = rec_model::get();

    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h7, '{2, -2, 4, -4, 6, -6, 8, -8}, 8'h89);
    channel = 4;
    parity_die = channel * 8 + 7;
    for (int s = 0; s < 2; s++)
      stripes.push_back(review_stripe('{s, 8 + s, 16 + s, channel * 8 + s}, parity_die, 0, 20'h0c000 + (s << 8),
                                      1 + s));
    foreach (stripes[s]) review_post_members(stripes[s], members);
    fw.doorbell(1);
    fw.wait_idle(1_000_000);

    foreach (stripes[s]) rec_kill_page(channel * 8 + s, 0, stripes[s].row);
    for (int t = 0; t < 6; t++) void'(model.preload(channel, t, 1, 20'h0c800 + t));

    // The parity LUN erases first, so its PROG_PARITY stages only after the
    // dead reads have landed and failed
    fw.post(fw.new_cmd(OP_ERASE, channel, 7, 0, 20'h0d000, 4'h0));
    foreach (stripes[s]) begin
      parities.push_back(rec_parity_cmd(stripes[s]));
      fw.post(parities[s]);
    end
    fw.doorbell(1);
    foreach (stripes[s]) begin
      nfc_cmd cmd;
      cmd = rec_stripe_read(stripes[s], channel * 8 + s, 4'hf);
      fw.post(cmd);
      dead.push_back(cmd);
    end
    for (int t = 0; t < 6; t++) fw.post(make_read(channel, t, 1, 20'h0c800 + t, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(3_000_000);
    foreach (stripes[s]) model.release_ctx(stripes[s].ctx);

    sb.check_trace();
    $display("dr18: %s", rec.summary());
    foreach (stripes[s]) begin
      longint first_read;
      longint last_read;
      longint program_at;
      first_read = review_trace_cycle(mnf_nand_pkg::TR_READ, channel * 8 + s, 0, stripes[s].row, 0, 0);
      last_read = review_trace_cycle(mnf_nand_pkg::TR_READ, channel * 8 + s, 0, stripes[s].row, 0, 1);
      program_at = review_program_cycle(parity_die, 0, stripes[s].row);
      $display("dr18: stripe %0d dead page read from %0d to %0d, parity page programmed at %0d", s, first_read,
               last_read, program_at);
      sb.check(program_at > first_read && program_at < last_read,
               $sformatf("stripe %0d: the parity page was not programmed while its dead page was in recovery", s));
      sb.check(dead[s].got_status == ST_OK, $sformatf("%s: status %02h, the rebuild must save it",
                                                     dead[s].describe(), dead[s].got_status));
    end
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 8,
             $sformatf("%0d codewords settled as rebuilt, 8 expected", rec.fixed[rec_model::STEP_REBUILD]));
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
  endtask

  // Finding 12: a stripe whose members are staged while their channel is
  // reset and while some of their AXI reads fail. Each program completion
  // tells firmware whether the page is in the parity. Aborted members in the
  // parity are programmed again without the XOR flag, the others leave the
  // stripe, and then the parity page must rebuild every kind of member.
  task automatic test_dr12_reset_staging();
    rec_stripe stripe;
    nfc_cmd members[$];
    nfc_cmd retries[$];
    nfc_cmd parity;
    nfc_cmd cmd;
    int planned[int];
    int offsets[$];
    int reset_ch;
    int ctx;
    int row;
    int dies[$];
    int waited;
    int aborted;
    int aborted_in;
    int chosen[$];
    int none[$];
    bit [31:0] value;
    rec_model rec;
    rec = rec_model::get();

    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    rec_configure(32'h4, offsets, 8'h89);
    reset_ch = 2;
    ctx = 6;
    row = 20'h0e000;
    stage_channel = reset_ch;
    fork
      watch_stages();
    join_none

    // Slow AXI reads keep the members in staging
    axi_config::rd_lat_min = 600;
    axi_config::rd_lat_max = 2000;
    dies = '{0, 1, 8, 9, 40, 41, 48, 49};
    for (int t = 0; t < 8; t++) dies.push_back(reset_ch * 8 + t);
    foreach (dies[i]) begin
      cmd = fw.new_cmd(OP_PROGRAM, dies[i] / 8, dies[i] % 8, 1, row, 4'hf);
      cmd.flags[FLAG_XOR] = 1'b1;
      cmd.xctx = ctx;
      fw.attach_buffers(cmd);
      if (dies[i] == 1) axi_config::add_error(cmd.sg[2] + 1024, 64, 2'b11);
      if (dies[i] == 9) axi_config::add_error(cmd.meta_ptr + 256, 32, 2'b10);
      if (dies[i] == reset_ch * 8 + 5) axi_config::add_error(cmd.sg[0], 32, 2'b11);
      fw.fill_program_buffers(cmd);
      fw.post(cmd);
      members.push_back(cmd);
    end
    fw.doorbell(1);

    // Reset once a member of the channel has been accumulated and another is
    // in staging, so that aborted members both in and out of the parity exist
    waited = 0;
    while ((stage_staging.num() == 0 || xor_done_cycles.num() == 0) && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    sb.check(stage_staging.num() != 0, "no member of the reset channel reached staging");
    foreach (sb.pending[cid])
      if (sb.pending[cid].ch == reset_ch) begin
        sb.pending[cid].status_set[ST_ABORTED] = 1;
        for (int k = 0; k < 4; k++) sb.pending[cid].lenient[k] = 1;
      end
    $display("[%0d] dr12: soft reset of channel %0d with %0d staging jobs of it open", cycle, reset_ch,
             stage_staging.num());
    fw.write_reg(R_CH0 + 16'(16 * reset_ch), 32'h1);
    waited = 0;
    do begin
      fw.wait_cycles(500);
      waited += 500;
      fw.read_reg(R_CH0 + 16'(16 * reset_ch), value);
    end while (value[0] && waited < 400_000);
    sb.check(!value[0], "CH_CTRL.RESET still set 400,000 cycles after the write");
    fw.wait_idle(1_000_000);
    axi_config::rd_lat_min = 8;
    axi_config::rd_lat_max = 40;

    // Back to NV-DDR3 on the reset channel
    fw.submit(fw.new_cmd(OP_MODE_SWITCH, reset_ch, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.submit(fw.new_cmd(OP_TRAIN, reset_ch, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.read_reg(R_CH0 + 16'(16 * reset_ch + 12), value);
    sb.check(value[7:0] == 8'hff && value[23:16] == 8'h00, $sformatf("reset channel CH_TRAIN %h", value));

    // IN_PARITY of every member, and the stripe firmware keeps
    stripe = review_stripe(none, 55, 1, row, ctx);
    aborted = 0;
    aborted_in = 0;
    foreach (members[i]) begin
      bit in_parity;
      int die;
      cmd = members[i];
      die = cmd.ch * 8 + cmd.tgt;
      case (cmd.got_status)
        ST_OK: in_parity = 1;
        ST_HOST_BUS: in_parity = 0;
        ST_ABORTED: begin
          in_parity = accumulated(cmd);
          aborted++;
          sb.check(!mnf_nand_pkg::page_programmed(cmd.ch, cmd.tgt, cmd.lunsel, 20'(row)),
                   $sformatf("%s: aborted, but the page is programmed on the die", cmd.describe()));
        end
        default: begin
          in_parity = 0;
          sb.error($sformatf("%s: status %02h", cmd.describe(), cmd.got_status));
        end
      endcase
      sb.check(cmd.got_inpar == in_parity, $sformatf("%s: status %02h with IN_PARITY %0d, expected %0d",
                                                    cmd.describe(), cmd.got_status, cmd.got_inpar, in_parity));
      if (cmd.got_status == ST_ABORTED) begin
        if (in_parity) begin
          nfc_cmd again;
          aborted_in++;
          again = fw.new_cmd(OP_PROGRAM, cmd.ch, cmd.tgt, cmd.lunsel, row, 4'hf);
          fw.attach_buffers(again);
          for (int k = 0; k < 4; k++) again.expect_cw[k] = cmd.expect_cw[k];
          fw.fill_program_buffers(again);
          retries.push_back(again);
        end else begin
          if (cmd.status_set[ST_OK]) model.accumulate(ctx, cmd.expect_cw);
          model.pages.delete(ref_model::key(cmd.lun(), row));
        end
      end
      if (in_parity) stripe.dies.push_back(die);
    end
    $display("dr12: %0d members aborted, %0d of them in the parity; stripe of %0d dies", aborted, aborted_in,
             stripe.dies.size());
    sb.check(aborted > 0, "the reset aborted no member");
    foreach (retries[i]) fw.post(retries[i]);
    fw.doorbell(1);
    fw.wait_idle(400_000);

    parity = rec_parity_cmd(stripe);
    fw.submit(parity);
    fw.wait_idle(600_000);
    model.release_ctx(ctx);

    // Rebuild a member of each kind: programmed again after the abort, OK on
    // the reset channel, OK elsewhere
    foreach (stripe.dies[i]) begin
      int die;
      bit retried;
      die = stripe.dies[i];
      retried = 0;
      foreach (retries[j]) if (retries[j].ch * 8 + retries[j].tgt == die) retried = 1;
      if (retried && chosen.size() == 0) chosen.push_back(i);
    end
    for (int pass = 0; pass < 2; pass++)
      foreach (stripe.dies[i]) begin
        bit taken;
        taken = 0;
        foreach (chosen[c]) if (chosen[c] == i) taken = 1;
        if (!taken && ((stripe.dies[i] / 8 == reset_ch) == (pass == 0))) begin
          chosen.push_back(i);
          break;
        end
      end
    foreach (chosen[c]) begin
      int die;
      die = stripe.dies[chosen[c]];
      rec_kill_page(die, stripe.lunsel, row);
      cmd = rec_stripe_read(stripe, die, 4'(1 << (c % 4)));
      rec_post_planned(cmd, planned);
      fw.doorbell(0);
      fw.wait_idle(600_000);
      review_set_scale(die, stripe.lunsel, row, 1.0);
    end
    $display("dr12: planned%s", rec_plan_text(planned));
    $display("dr12: %s", rec.summary());
    sb.check(review_planned(planned, rec_model::STEP_REBUILD) == chosen.size(),
             $sformatf("the model rebuilds %0d of %0d killed codewords from the dies",
                       review_planned(planned, rec_model::STEP_REBUILD), chosen.size()));
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == chosen.size(),
             $sformatf("%0d codewords settled as rebuilt, %0d expected", rec.fixed[rec_model::STEP_REBUILD],
                       chosen.size()));
  endtask

  // Completion ring bursts seen on the AXI write address channel
  int review_cq_slot[$];
  int review_cq_count[$];

  task automatic review_watch_cq();
    forever begin
      @(posedge clk);
      if (awvalid && awready && awaddr >= fw.cq_base && awaddr < fw.cq_base + (64'd32 << fw.cq_log2)) begin
        review_cq_slot.push_back(int'((awaddr - fw.cq_base) >> 5));
        review_cq_count.push_back(int'(awlen) + 1);
      end
    end
  endtask

  // Finding 3: completions pile up while the ring is full, and when firmware
  // frees the ring they are ready together. Their burst must be split at the
  // ring's end into two bursts of consecutive slots.
  task automatic test_dr3_cq_burst_wrap();
    bit [31:0] value;
    int tail;
    int first_burst;
    int stall;
    int held;
    int waited;
    int last;
    fw.cq_log2 = 3;
    fw.coal_count = 2;
    fw.coal_timer = 200;
    bring_up();
    fork
      review_watch_cq();
    join_none
    for (int i = 0; i < 16; i++) void'(model.preload(i % 8, i / 8, 0, 20'h00710 + i));

    // Tail to slot 5, so that six waiting entries reach past the end
    fw.read_reg(R_CQ_TAIL, value);
    tail = int'(value[11:0]);
    for (int i = 0; i < (13 - tail) % 8; i++) fw.post(make_read(i % 8, i / 8, 0, 20'h00710 + i, 4'h1));
    fw.doorbell(0);
    fw.wait_idle(400_000);

    // Firmware can take an entry before its write response, and CQ_TAIL moves
    // only after it, so we give the tail time to settle
    waited = 0;
    do begin
      fw.read_reg(R_CQ_TAIL, value);
      if (value[11:0] != 12'd5) begin
        fw.wait_cycles(100);
        waited += 100;
      end
    end while (value[11:0] != 12'd5 && waited < 10_000);
    sb.check(value[11:0] == 12'd5, $sformatf("CQ_TAIL %0d before the stall, 5 expected", value[11:0]));

    // Thirteen reads with firmware away: seven fill the ring, six wait
    fw.service_on = 0;
    for (int i = 0; i < 13; i++) fw.post(make_read(i % 8, i / 8, 0, 20'h00710 + i, 4'(1 << (i % 4))));
    fw.doorbell(0);
    waited = 0;
    stall = 0;
    last = -1;
    while (stall < 20_000 && waited < 400_000) begin
      fw.wait_cycles(1_000);
      waited += 1_000;
      fw.read_reg(R_CQ_TAIL, value);
      if (int'(value[11:0]) == last) stall += 1_000;
      else stall = 0;
      last = int'(value[11:0]);
    end
    sb.check(last == 4, $sformatf("CQ_TAIL settles at %0d with the ring full, 4 expected", last));
    first_burst = review_cq_slot.size();
    held = sb.pending.num() - 7;
    sb.check(held == 6, $sformatf("%0d completions outstanding past the full ring, 6 expected", held));
    fw.service_on = 1;
    fw.wait_idle(400_000);

    $write("dr3: bursts after the ring freed:");
    for (int i = first_burst; i < review_cq_slot.size(); i++)
      $write(" %0d+%0d", review_cq_slot[i], review_cq_count[i]);
    $display("");
    sb.check(review_cq_slot.size() >= first_burst + 2, "fewer than two completion bursts after the ring freed");
    if (review_cq_slot.size() >= first_burst + 2) begin
      sb.check(review_cq_slot[first_burst] == 4 && review_cq_count[first_burst] == 4,
               $sformatf("first burst after the ring freed covers slots %0d to %0d, 4 to 7 expected",
                         review_cq_slot[first_burst], review_cq_slot[first_burst] + review_cq_count[first_burst] - 1));
      sb.check(review_cq_slot[first_burst+1] == 0 && review_cq_count[first_burst+1] == 2,
               $sformatf("second burst covers slots %0d to %0d, 0 to 1 expected", review_cq_slot[first_burst+1],
                         review_cq_slot[first_burst+1] + review_cq_count[first_burst+1] - 1));
    end
    foreach (review_cq_slot[i])
      sb.check(review_cq_slot[i] + review_cq_count[i] <= 8,
               $sformatf("completion burst of %0d entries at slot %0d crosses the ring's end", review_cq_count[i],
                         review_cq_slot[i]));
  endtask

  // Unit pressure on one channel, from the channel-buffer and LUN operation
  // streams: cycles in which seq waits for a unit, units granted to reads
  // while program staging is open, and programs sent staged while a read waits
  int review_wait_cycles;
  int review_read_grants;
  int review_grants_while_staging;
  int review_staged_while_waiting;

  task automatic review_watch_units(int ch);
    bit staging[int];
    forever begin
      bit waiting;
      @(posedge clk);
      waiting = u_dut.ualloc_valid[ch] && !u_dut.ualloc_ready[ch];
      if (waiting) review_wait_cycles++;
      if (u_dut.stg_valid && u_dut.stg_ready && int'(u_dut.stg_data[11:9]) == ch)
        staging[int'(u_dut.stg_data[8:0])] = 1;
      if (u_dut.std_valid && u_dut.std_ready) staging.delete(int'(u_dut.std_data[8:0]));
      if (u_dut.ualloc_valid[ch] && u_dut.ualloc_ready[ch]) begin
        review_read_grants++;
        if (staging.num() != 0) review_grants_while_staging++;
      end
      if (u_dut.lop_valid[ch] && u_dut.lop_ready[ch] &&
          u_dut.lop_data[REVIEW_LOP_W*ch+REVIEW_LOP_OP+:4] == REVIEW_LOPC_PROGRAM &&
          u_dut.lop_data[REVIEW_LOP_W*ch+REVIEW_LOP_STAGED] && waiting)
        review_staged_while_waiting++;
    end
  endtask

  // Finding 5: 4 KiB reads and page programs of every LUN of one channel,
  // queued together, with slow AXI writes holding read units and slow AXI
  // reads holding staging units
  task automatic test_dr5_alloc_mixed();
    nfc_cmd programs[$];
    int ch;
    int next_page[16];
    ch = 5;
    axi_config::w_ready_pct = 35;
    axi_config::wr_lat_min = 100;
    axi_config::wr_lat_max = 600;
    axi_config::rd_lat_min = 200;
    axi_config::rd_lat_max = 1200;
    bring_up();
    fork
      review_watch_units(ch);
    join_none
    for (int l = 0; l < 16; l++)
      for (int p = 0; p < 2; p++) void'(model.preload(ch, l / 2, l % 2, 20'h0f000 + (l << 4) + p));

    for (int wave = 0; wave < 3; wave++) begin
      for (int i = 0; i < 32; i++) begin
        int l;
        l = $urandom % 16;
        fw.post(make_read(ch, l / 2, l % 2, 20'h0f000 + (l << 4) + int'($urandom % 2), 4'(1 << ($urandom % 4))));
        if (i % 4 == 3) begin
          nfc_cmd cmd;
          l = (8 * wave + i / 4) % 16;
          cmd = make_program(ch, l / 2, l % 2, 20'h10000 + (l << 8) + next_page[l]);
          next_page[l]++;
          fw.post(cmd);
          programs.push_back(cmd);
        end
      end
      ring_all();
      fw.wait_cycles(5_000);
    end
    fw.wait_idle(2_000_000);

    $display("dr5: %0d cycles with seq waiting for a unit, %0d read grants, %0d of them while staging was open, %0d programs sent while a read waited",
             review_wait_cycles, review_read_grants, review_grants_while_staging, review_staged_while_waiting);
    sb.check(review_wait_cycles > 0, "seq never waited for a unit, so the channel never ran out");
    sb.check(review_grants_while_staging > 0, "no read got a unit while program staging was open");
    sb.check(review_staged_while_waiting > 0, "no staged program went out while a read waited for a unit");

    axi_config::set_stress(100, 8, 40);
    foreach (programs[i])
      fw.post(make_read(ch, programs[i].tgt, programs[i].lunsel, programs[i].row, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(1_000_000);
  endtask

  function automatic bit review_defaults(string name);
    case (name)
      "dr7_parity_erase", "dr12_reset_staging", "dr18_rebuild_units": begin
        use_ddr = 1;
        max_cycles = 3_000_000;
      end
      "dr16_move_order", "dr3_cq_burst_wrap", "dr5_alloc_mixed": begin
        use_ddr = 1;
        max_cycles = 1_500_000;
      end
      "dr2_uc2_latency": begin
        use_ddr = 1;
        max_cycles = 4_000_000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic review_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "dr7_parity_erase": test_dr7_parity_erase();
      "dr16_move_order": test_dr16_move_order();
      "dr18_rebuild_units": test_dr18_rebuild_units();
      "dr12_reset_staging": test_dr12_reset_staging();
      "dr3_cq_burst_wrap": test_dr3_cq_burst_wrap();
      "dr5_alloc_mixed": test_dr5_alloc_mixed();
      // Use case 2 with the AXI model at the latency of use case 1
      "dr2_uc2_latency": begin
        axi_config::rd_lat_min = 40;
        axi_config::rd_lat_max = 2000;
        axi_config::wr_lat_min = 40;
        axi_config::wr_lat_max = 2000;
        test_uc2(UC2_RUN_CYCLES, UC2_WINDOW_CYCLES, 1'b1);
      end
      default: found = 1'b0;
    endcase
  endtask
