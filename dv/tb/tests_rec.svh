// Read recovery and failed-operation tests, included into tb_top

  localparam bit [15:0] R_RR_FEAT_ADDR = 16'h0604;
  localparam bit [15:0] R_RR_LEVELS = 16'h0608;
  localparam bit [15:0] R_RR_DEFAULT = 16'h060c;
  localparam bit [15:0] R_RR_LEVEL0 = 16'h0610;
  localparam bit [15:0] R_RR_SOFT0 = 16'h0650;
  localparam bit [15:0] R_RR_LLR_TABLE = 16'h0660;
  localparam bit [15:0] R_MS_MAX_ITER = 16'h0704;
  localparam bit [15:0] R_MS_NORM = 16'h0708;

  // Descrambling inverts all three reads of about half the bits, so entry
  // 7 - i must be entry i with the other sign. Indices 0 and 7 are confident,
  // the rest weak and signed like the default read.
  localparam bit [23:0] REC_LLR_TABLE = {3'd7, 3'd1, 3'd5, 3'd1, 3'd5, 3'd1, 3'd5, 3'd3};
  localparam int REC_SOFT_STEP = 4;

  bit [7:0] rec_feat_addr = 8'h89;
  nfc_cmd rec_last;

  // P2 to P4 carry the step number, so every step's Set Features is told apart
  // in the die trace; the die moves its read level by P1 only
  function automatic bit [31:0] rec_level_value(int n, int p1);
    return {8'hc0 | 8'(n), 16'h0000, 8'(p1)};
  endfunction

  function automatic bit [31:0] rec_soft_value(int n);
    int p1;
    p1 = (n == 1) ? -REC_SOFT_STEP : (n == 2) ? REC_SOFT_STEP : 0;
    return {8'hd0 | 8'(n), 16'h0000, 8'(p1)};
  endfunction

  task automatic rec_set_ctrl(bit [31:0] ctrl);
    fw.write_reg(R_RR_CTRL, ctrl);
    fw.rr_ctrl = ctrl;
    model.rr_ctrl = ctrl;
    rec_model::get().ctrl = ctrl;
  endtask

  // Recovery registers and their copies in the reference model
  task automatic rec_configure(bit [31:0] ctrl, int offsets[$], bit [7:0] feat_addr);
    rec_model rec;
    rec = rec_model::get();
    rec_set_ctrl(ctrl);
    rec_feat_addr = feat_addr;
    mnf_nand_pkg::nand_cfg().offset_faddr = feat_addr;
    fw.write_reg(R_RR_FEAT_ADDR, {24'h0, feat_addr});
    fw.write_reg(R_RR_DEFAULT, 32'h0);
    rec.default_offset = 32'h0;
    model.read_offset = 8'h00;
    fw.write_reg(R_RR_LEVELS, 32'(offsets.size()));
    rec.levels = offsets.size();
    foreach (offsets[n]) begin
      rec.level[n] = rec_level_value(n, offsets[n]);
      fw.write_reg(R_RR_LEVEL0 + 16'(4 * n), rec.level[n]);
    end
    for (int n = 0; n < 3; n++) begin
      rec.soft_offset[n] = rec_soft_value(n);
      fw.write_reg(R_RR_SOFT0 + 16'(4 * n), rec.soft_offset[n]);
    end
    rec.llr_table = REC_LLR_TABLE;
    fw.write_reg(R_RR_LLR_TABLE, {8'h0, REC_LLR_TABLE});
    rec.ms_max_iter = 20;
    fw.write_reg(R_MS_MAX_ITER, 32'd20);
    rec.ms_norm = 12;
    fw.write_reg(R_MS_NORM, 32'd12);
  endtask

  // Page kinds: clean, drifted (a ladder level helps), noisy (soft read
  // helps) and dead (nothing helps)
  typedef enum int {
    REC_CLEAN,
    REC_DRIFT,
    REC_NOISY,
    REC_DEAD
  } rec_kind_e;

  // Preloads a page of the given kind, posts a read of it and counts where
  // the model expects each selected codeword to end
  task automatic rec_read_page(int ch, int tgt, int lunsel, int row, rec_kind_e kind, ref int planned[int],
                               input bit [3:0] mask = 4'hf, input bit no_rcv = 0);
    real scale;
    int drift;
    nfc_cmd cmd;
    case (kind)
      REC_CLEAN: begin
        scale = 1.0;
        drift = 0;
      end
      REC_DRIFT: begin
        scale = 1.0 + 0.25 * real'($urandom % 4);
        drift = int'(3 + $urandom % 6) * (($urandom % 2 != 0) ? 1 : -1);
      end
      REC_NOISY: begin
        scale = 4.0 + real'($urandom % 5);
        drift = 0;
      end
      default: begin
        scale = 14.0 + real'($urandom % 6);
        drift = 0;
      end
    endcase
    void'(model.preload(ch, tgt, lunsel, row));
    mnf_nand_pkg::set_page_rber_scale(ch, tgt, lunsel, 20'(row), scale);
    mnf_nand_pkg::set_page_drift(ch, tgt, lunsel, 20'(row), drift);
    cmd = make_read(ch, tgt, lunsel, row, mask);
    cmd.flags[FLAG_NO_CRC] = ($urandom % 8 == 0);
    cmd.flags[FLAG_NO_RCV] = no_rcv;
    for (int k = 0; k < 4; k++) begin
      int iter;
      int step;
      if (!mask[k]) continue;
      step = rec_model::get().classify(cmd, model.scramble, model.bf_max_iter, k, iter);
      if (no_rcv || model.rr_ctrl[2:0] == 0) step = (step == rec_model::STEP_FIRST) ? step : rec_model::STEP_UNC;
      planned[step] = planned.exists(step) ? planned[step] + 1 : 1;
    end
    fw.post(cmd);
    rec_last = cmd;
  endtask

  function automatic string rec_plan_text(int planned[int]);
    string text;
    text = "";
    foreach (planned[step]) text = {text, $sformatf(" step %0d: %0d", step, planned[step])};
    return text;
  endfunction

  // Codewords the model has seen fixed by any ladder level so far
  function automatic int rec_ladder_fixed();
    int total;
    total = 0;
    for (int n = 1; n <= 15; n++) total += rec_model::get().fixed[n];
    return total;
  endfunction

  // LUN Set Features of the read offset in the die trace with this value
  function automatic int rec_feature_count(bit [31:0] value);
    int count;
    count = 0;
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.kind == mnf_nand_pkg::TR_LUN_SET_FEAT && entry.feature_addr == rec_feat_addr &&
          entry.feature_data == value)
        count++;
    end
    return count;
  endfunction

  // Every recovery step ends with the LUN back at the default offset
  task automatic rec_check_restored();
    bit [31:0] last[int];
    sb.check_trace();
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.kind == mnf_nand_pkg::TR_LUN_SET_FEAT && entry.feature_addr == rec_feat_addr)
        last[entry.channel * 16 + entry.target * 2 + entry.lun] = entry.feature_data;
    end
    foreach (last[lun])
      sb.check(last[lun] == rec_model::get().default_offset,
               $sformatf("LUN %0d left at read offset %08h, default %08h", lun, last[lun],
                         rec_model::get().default_offset));
  endtask

  // Each ladder step reads once at its level, each soft read once at the two
  // outer offsets
  task automatic rec_check_steps();
    rec_model rec;
    rec = rec_model::get();
    sb.check_trace();
    for (int n = 0; n < rec.levels; n++)
      sb.check(rec_feature_count(rec.level[n]) == rec.level_reads[n],
               $sformatf("die saw %0d Set Features of ladder level %0d, the model expects %0d steps",
                         rec_feature_count(rec.level[n]), n, rec.level_reads[n]));
    for (int r = 1; r < 3; r++)
      sb.check(rec_feature_count(rec.soft_offset[r]) == rec.soft_steps,
               $sformatf("die saw %0d Set Features of soft read %0d, the model expects %0d soft reads",
                         rec_feature_count(rec.soft_offset[r]), r, rec.soft_steps));
    rec_check_restored();
  endtask

  function automatic int rec_row(int i);
    return ((40 + i) << 8) | int'($urandom % 256);
  endfunction

  // Pages of one kind mixed with clean ones over every channel; the counts
  // the model settles must show the kind's own step at work
  task automatic test_rec_kind(rec_kind_e kind, int offsets[$], int min_hits);
    int planned[int];
    int pages;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h7, offsets, (kind == REC_DRIFT) ? 8'ha0 : 8'h89);
    axi_config::set_stress(85, 8, 120);
    pages = 12 * scale;
    for (int i = 0; i < pages; i++) begin
      int ch;
      int tgt;
      int lunsel;
      bit [3:0] mask;
      spread_lun(i * 3 + 1, ch, tgt, lunsel);
      mask = ($urandom % 4 == 0) ? 4'($urandom % 15 + 1) : 4'hf;
      rec_read_page(ch, tgt, lunsel, rec_row(i), (i % 4 == 3) ? REC_CLEAN : kind, planned, mask);
      if (i % 4 == 3) fw.doorbell(0);
    end
    fw.doorbell(0);
    fw.wait_idle(3_000_000);
    $display("rec: planned%s", rec_plan_text(planned));
    $display("rec: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    case (kind)
      REC_DRIFT: begin
        int levels_used;
        levels_used = 0;
        for (int n = 1; n <= 15; n++) if (rec.fixed[n] != 0) levels_used++;
        sb.check(rec_ladder_fixed() >= min_hits && levels_used >= 2,
                 $sformatf("ladder fixed %0d codewords at %0d levels, the test needs %0d at two or more",
                           rec_ladder_fixed(), levels_used, min_hits));
      end
      REC_NOISY:
        sb.check(rec.fixed[rec_model::STEP_SOFT] >= min_hits,
                 $sformatf("soft read fixed %0d codewords, the test needs %0d", rec.fixed[rec_model::STEP_SOFT],
                           min_hits));
      default:
        sb.check(rec.fixed[rec_model::STEP_UNC] >= min_hits,
                 $sformatf("%0d codewords uncorrectable, the test needs %0d", rec.fixed[rec_model::STEP_UNC],
                           min_hits));
    endcase
    rec_check_steps();
  endtask

  // RR_CTRL with steps switched off, and NO_RCV, in three rounds
  task automatic test_rec_ctrl();
    int offsets[$];
    int planned[int];
    int round_ctrl[3];
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    offsets = '{2, -2, 4, -4, 6, -6, 8, -8};
    rec_configure(32'h7, offsets, 8'h89);
    round_ctrl = '{32'h1, 32'h2, 32'h4};
    for (int round = 0; round < 3; round++) begin
      int ladder_before;
      int soft_before;
      int entered_before;
      ladder_before = rec_ladder_fixed();
      soft_before = rec.fixed[rec_model::STEP_SOFT];
      entered_before = rec.entered;
      rec_set_ctrl(round_ctrl[round]);
      for (int i = 0; i < 8 * scale; i++) begin
        int ch;
        int tgt;
        int lunsel;
        spread_lun(round * 40 + i * 5 + 2, ch, tgt, lunsel);
        rec_read_page(ch, tgt, lunsel, rec_row(round * 16 + i), (i % 2 == 0) ? REC_DRIFT : REC_NOISY, planned,
                      4'hf, i == 3);
      end
      fw.doorbell(0);
      fw.wait_idle(3_000_000);
      $display("rec: RR_CTRL %0h: %s", round_ctrl[round], rec.summary());
      case (round)
        0: sb.check(rec_ladder_fixed() > ladder_before && rec.fixed[rec_model::STEP_SOFT] == soft_before,
                    "RETRY alone: the ladder fixed nothing or the soft read ran");
        1: sb.check(rec_ladder_fixed() == ladder_before && rec.fixed[rec_model::STEP_SOFT] > soft_before,
                    "SOFT alone: the soft read fixed nothing or the ladder ran");
        default: sb.check(rec.entered > entered_before && rec_ladder_fixed() == ladder_before &&
                          rec.fixed[rec_model::STEP_SOFT] == soft_before,
                          "REBUILD alone: no codeword went to recovery, or a ladder or soft step ran");
      endcase
    end
    $display("rec: planned%s", rec_plan_text(planned));
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    rec_check_steps();
  endtask

  // A failed program leaves the page erased and a failed erase leaves the
  // block as it was; both report their status
  task automatic test_rec_fail_status();
    int offsets[$];
    nfc_cmd cmd;
    page_state saved;
    page_state saved_other;
    int row;
    int block_row;
    int planned[int];
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    offsets = '{2, -2};
    rec_configure(32'h7, offsets, 8'h89);

    // Program fail, then the page read back erased and programmed again
    row = 20'h2a010;
    mnf_nand_pkg::inject_program_fail(2, 1, 0, 20'(row));
    cmd = make_program(2, 1, 0, row);
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_PROG_FAIL] = 1;
    cmd.nand_expect_erased = 1;
    model.pages.delete(ref_model::key(cmd.lun(), row));
    fw.doorbell(cmd.ring);
    fw.wait_idle(400_000);
    sb.check(cmd.got_status == ST_PROG_FAIL, $sformatf("%s: status %02h after an injected program failure",
                                                       cmd.describe(), cmd.got_status));
    sb.check(!mnf_nand_pkg::page_programmed(2, 1, 0, 20'(row)), "failed program left data on the die");
    fw.submit(make_read(2, 1, 0, row, 4'hf));
    fw.wait_idle(400_000);
    cmd = make_program(2, 1, 0, row);
    fw.submit(cmd);
    fw.wait_idle(400_000);
    fw.submit(make_read(2, 1, 0, row, 4'hf));
    fw.wait_idle(400_000);

    // Erase fail: the block keeps its pages, a read finds the old data
    block_row = 20'h2b000;
    void'(model.preload(5, 3, 1, block_row + 7));
    rec_read_page(5, 3, 1, block_row + 9, REC_CLEAN, planned);
    fw.doorbell(0);
    fw.wait_idle(400_000);
    mnf_nand_pkg::inject_erase_fail(5, 3, 1, 20'(block_row));
    saved = model.lookup(5 * 16 + 3 * 2 + 1, block_row + 7);
    saved_other = model.lookup(5 * 16 + 3 * 2 + 1, block_row + 9);
    cmd = fw.new_cmd(OP_ERASE, 5, 3, 1, block_row, 4'h0);
    fw.post(cmd);
    cmd.status_set = 0;
    cmd.status_set[ST_ERASE_FAIL] = 1;
    model.set_page(cmd.lun(), block_row + 7, saved);
    model.set_page(cmd.lun(), block_row + 9, saved_other);
    fw.doorbell(cmd.ring);
    fw.wait_idle(400_000);
    sb.check(cmd.got_status == ST_ERASE_FAIL, $sformatf("%s: status %02h after an injected erase failure",
                                                        cmd.describe(), cmd.got_status));
    sb.check(mnf_nand_pkg::page_programmed(5, 3, 1, 20'(block_row + 7)), "failed erase emptied the block");
    fw.submit(make_read(5, 3, 1, block_row + 7, 4'hf));
    fw.wait_idle(400_000);

    // Then a good erase
    cmd = fw.new_cmd(OP_ERASE, 5, 3, 1, block_row, 4'h0);
    fw.submit(cmd);
    fw.wait_idle(400_000);
    sb.check(cmd.got_status == ST_OK, $sformatf("%s: status %02h", cmd.describe(), cmd.got_status));
  endtask

  // While one channel walks a long recovery, reads of the other seven channels
  // complete as fast as on an idle block
  task automatic test_rec_other_channels();
    int offsets[$];
    int planned[int];
    nfc_cmd slow;
    longint unsigned base_latency;
    longint unsigned worst;
    int waves;
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    offsets = '{1, -1, 2, -2, 3, -3, 4, -4, 5, -5, 6, -6};
    rec_configure(32'h7, offsets, 8'h89);

    // Reference latency of one read per channel on an idle block
    base_latency = 0;
    begin
      nfc_cmd idle_reads[$];
      for (int c = 1; c < 8; c++) begin
        nfc_cmd cmd;
        int row;
        row = rec_row(c);
        void'(model.preload(c, 2, 0, row));
        cmd = make_read(c, 2, 0, row, 4'hf);
        fw.post(cmd);
        idle_reads.push_back(cmd);
      end
      fw.doorbell(0);
      fw.wait_idle(400_000);
      foreach (idle_reads[i])
        if (idle_reads[i].done_cycle - idle_reads[i].submit_cycle > base_latency)
          base_latency = idle_reads[i].done_cycle - idle_reads[i].submit_cycle;
    end

    // A dead page on channel 0 goes through every step
    rec_read_page(0, 0, 0, rec_row(20), REC_DEAD, planned, 4'h1);
    slow = rec_last;
    fw.doorbell(0);
    fw.wait_cycles(6000);

    worst = 0;
    waves = 0;
    while (sb.pending.exists(slow.cid) && waves < 6) begin
      nfc_cmd wave[$];
      for (int c = 1; c < 8; c++) begin
        nfc_cmd cmd;
        int row;
        row = rec_row(30 + waves * 8 + c);
        void'(model.preload(c, 3, 1, row));
        cmd = make_read(c, 3, 1, row, 4'hf);
        fw.post(cmd);
        wave.push_back(cmd);
      end
      fw.doorbell(0);
      foreach (wave[i]) while (sb.pending.exists(wave[i].cid)) fw.wait_cycles(50);
      foreach (wave[i]) if (wave[i].done_cycle - wave[i].submit_cycle > worst)
        worst = wave[i].done_cycle - wave[i].submit_cycle;
      waves++;
    end
    fw.wait_idle(1_000_000);
    $display("rec: idle read latency %0d cycles, worst during recovery %0d over %0d waves, recovery %0d cycles",
             base_latency, worst, waves, slow.done_cycle - slow.submit_cycle);
    sb.check(waves >= 2, $sformatf("the recovery on channel 0 ended after %0d waves of other reads", waves));
    sb.check(worst <= 2 * base_latency + 2000,
             $sformatf("reads of other channels took %0d cycles during a recovery, %0d when idle", worst,
                       base_latency));
  endtask

  // Stripes for the rebuild tests: one page at the same row on each die of a
  // set, all at one LUN select, with the parity page on one of the dies
  class rec_stripe;
    int dies[$];
    int parity_die;
    int lunsel;
    int row;
    int ctx;
    nfc_cmd parity;

    function bit [63:0] die_mask();
      bit [63:0] mask;
      mask = 64'd0;
      foreach (dies[i]) mask[dies[i]] = 1'b1;
      mask[parity_die] = 1'b1;
      return mask;
    endfunction
  endclass

  function automatic rec_stripe rec_make_stripe(int first_die, int members, int parity_die, int lunsel,
                                                int row, int ctx);
    rec_stripe stripe;
    stripe = new();
    for (int i = 0; i < members; i++) stripe.dies.push_back((first_die + 5 * i) % 64);
    stripe.parity_die = parity_die;
    stripe.lunsel = lunsel;
    stripe.row = row;
    stripe.ctx = ctx;
    return stripe;
  endfunction

  // Members go out in the program ring and are waited for
  task automatic rec_program_members(rec_stripe stripe);
    foreach (stripe.dies[i]) begin
      nfc_cmd cmd;
      cmd = make_program(stripe.dies[i] / 8, stripe.dies[i] % 8, stripe.lunsel, stripe.row);
      cmd.flags[FLAG_XOR] = 1'b1;
      cmd.xctx = stripe.ctx;
      fw.post(cmd);
    end
    fw.doorbell(1);
    fw.wait_idle(1_000_000);
  endtask

  function automatic nfc_cmd rec_parity_cmd(rec_stripe stripe);
    nfc_cmd cmd;
    cmd = fw.new_cmd(OP_PROG_PARITY, stripe.parity_die / 8, stripe.parity_die % 8, stripe.lunsel,
                     stripe.row, 4'hf);
    cmd.ring = 1;
    cmd.xctx = stripe.ctx;
    stripe.parity = cmd;
    return cmd;
  endfunction

  // A READ that names its stripe: the parity page's channel and target in the
  // move destination fields, the dies in dwords 4 and 5
  function automatic nfc_cmd rec_stripe_read(rec_stripe stripe, int die, bit [3:0] mask);
    nfc_cmd cmd;
    bit [63:0] dies;
    dies = stripe.die_mask();
    cmd = make_read(die / 8, die % 8, stripe.lunsel, stripe.row, mask);
    cmd.flags[FLAG_XOR] = 1'b1;
    cmd.dch = stripe.parity_die / 8;
    cmd.dtgt = stripe.parity_die % 8;
    cmd.drow = int'(dies[31:0]);
    cmd.fdata = dies[63:32];
    return cmd;
  endfunction

  // Counts where the model expects each codeword of a read to end, then posts it
  task automatic rec_post_planned(nfc_cmd cmd, ref int planned[int]);
    for (int k = 0; k < 4; k++) begin
      int iter;
      int step;
      if (!cmd.mask[k]) continue;
      step = rec_model::get().classify(cmd, model.scramble, model.bf_max_iter, k, iter);
      planned[step] = planned.exists(step) ? planned[step] + 1 : 1;
    end
    fw.post(cmd);
  endtask

  function automatic void rec_kill_page(int die, int lunsel, int row);
    mnf_nand_pkg::set_page_rber_scale(die / 8, die % 8, lunsel, 20'(row), 16.0 + real'($urandom % 4));
  endfunction

  // Page reads of the stripe row on a die, in trace order
  function automatic int rec_first_read(int die, int lunsel, int row, longint after, output longint cycle);
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.kind == mnf_nand_pkg::TR_READ && entry.channel * 8 + entry.target == die &&
          entry.lun == lunsel && entry.row == 20'(row) && entry.cycle > after) begin
        cycle = entry.cycle;
        return 1;
      end
    end
    return 0;
  endfunction

  // Dead pages in two closed stripes. In stripe A every other page reads
  // back, so the rebuild saves the dead page. Stripe B has two dead pages,
  // so neither can be rebuilt and both codewords end uncorrectable.
  task automatic test_rec_rebuild();
    rec_stripe stripe_a;
    rec_stripe stripe_b;
    int planned[int];
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h7, '{2, -2}, 8'h89);

    stripe_a = rec_make_stripe(3, 5, 60, 0, 20'h05000, 2);
    stripe_b = rec_make_stripe(9, 4, 12, 1, 20'h05100, 3);
    rec_program_members(stripe_a);
    rec_program_members(stripe_b);
    fw.post(rec_parity_cmd(stripe_a));
    fw.post(rec_parity_cmd(stripe_b));
    fw.doorbell(1);
    fw.wait_idle(1_000_000);
    model.release_ctx(stripe_a.ctx);
    model.release_ctx(stripe_b.ctx);

    rec_kill_page(stripe_a.dies[1], stripe_a.lunsel, stripe_a.row);
    rec_kill_page(stripe_b.dies[0], stripe_b.lunsel, stripe_b.row);
    rec_kill_page(stripe_b.dies[2], stripe_b.lunsel, stripe_b.row);
    rec_post_planned(rec_stripe_read(stripe_a, stripe_a.dies[1], 4'h5), planned);
    rec_post_planned(rec_stripe_read(stripe_a, stripe_a.dies[3], 4'h2), planned);
    rec_post_planned(rec_stripe_read(stripe_b, stripe_b.dies[0], 4'h8), planned);
    fw.doorbell(0);
    fw.wait_idle(2_500_000);

    $display("rec: planned%s", rec_plan_text(planned));
    $display("rec: %s", rec.summary());
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
    sb.check(rec.fixed[rec_model::STEP_REBUILD] >= 2,
             $sformatf("the rebuild fixed %0d codewords, the test needs 2", rec.fixed[rec_model::STEP_REBUILD]));
    sb.check(rec.rebuilds >= 3, $sformatf("%0d rebuilds ran in the model, the test needs 3", rec.rebuilds));
    rec_check_steps();
  endtask

  // The read is posted together with its stripe's parity page, so the
  // rebuild starts while that page is still programming. The member read of
  // the parity page must come after the program has finished.
  task automatic test_rec_rebuild_busy();
    rec_stripe stripe;
    nfc_cmd read;
    longint parity_done;
    longint first_member;
    longint parity_read;
    int offsets[$];
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1.0e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h4, offsets, 8'h89);

    stripe = rec_make_stripe(17, 4, 40, 1, 20'h05200, 6);
    rec_program_members(stripe);
    rec_kill_page(stripe.dies[2], stripe.lunsel, stripe.row);
    fw.post(rec_parity_cmd(stripe));
    read = rec_stripe_read(stripe, stripe.dies[2], 4'h1);
    fw.doorbell(1);
    fw.wait_cycles(200);
    fw.post(read);
    fw.doorbell(0);
    fw.wait_idle(1_500_000);
    model.release_ctx(stripe.ctx);

    $display("rec: %s", rec.summary());
    sb.check(rec.fixed[rec_model::STEP_REBUILD] == 1, "the model does not see the codeword rebuilt");
    sb.check_trace();
    parity_done = -1;
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.kind == mnf_nand_pkg::TR_DONE && entry.channel * 8 + entry.target == stripe.parity_die &&
          entry.lun == stripe.lunsel && entry.row == 20'(stripe.row) && entry.opcode == 8'h10 &&
          parity_done < 0)
        parity_done = entry.cycle;
    end
    first_member = -1;
    foreach (stripe.dies[i]) begin
      longint cycle;
      if (i == 2) continue;
      if (rec_first_read(stripe.dies[i], stripe.lunsel, stripe.row, 0, cycle) &&
          (first_member < 0 || cycle < first_member))
        first_member = cycle;
    end
    sb.check(parity_done >= 0, "the die shows no end of the parity program");
    sb.check(rec_first_read(stripe.parity_die, stripe.lunsel, stripe.row, 0, parity_read),
             "the die shows no read of the parity page");
    $display("rec: parity program done at %0d, first member read at %0d, parity read at %0d", parity_done,
             first_member, parity_read);
    sb.check(first_member >= 0 && first_member < parity_done,
             "the rebuild did not start while the parity page was programming");
    sb.check(parity_read > parity_done, "the parity page was read before its program ended");
  endtask

  function automatic bit rec_defaults(string name);
    case (name)
      "rec_ladder", "rec_soft", "rec_unc", "rec_ctrl": begin
        use_ddr = 1;
        max_cycles = 3_000_000;
      end
      "rec_fail_status", "rec_other_channels": begin
        use_ddr = 1;
        max_cycles = 2_000_000;
      end
      "rec_rebuild", "rec_rebuild_busy": begin
        use_ddr = 1;
        max_cycles = 4_000_000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic rec_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "rec_ladder": test_rec_kind(REC_DRIFT, '{2, -2, 4, -4, 6, -6, 8, -8}, 8);
      "rec_soft": test_rec_kind(REC_NOISY, '{1, -1}, 8);
      "rec_unc": test_rec_kind(REC_DEAD, '{2, -2}, 8);
      "rec_ctrl": test_rec_ctrl();
      "rec_fail_status": test_rec_fail_status();
      "rec_other_channels": test_rec_other_channels();
      "rec_rebuild": test_rec_rebuild();
      "rec_rebuild_busy": test_rec_rebuild_busy();
      default: found = 1'b0;
    endcase
  endtask
