// Read recovery tests on weak pages, included into tb_top

  // A page whose best read level sits RR_DRIFT above the default. Ladder level
  // 0 reads below the default and level 1 at the page's best level.
  localparam int RR_DRIFT = 6;

  // Where each selected codeword of a page ends under the recovery registers
  // as they are set now, by the reference model
  function automatic void rr_classify(int ch, int tgt, int lunsel, int row, output int steps[4]);
    nfc_cmd probe;
    probe = new();
    probe.ch = ch;
    probe.tgt = tgt;
    probe.lunsel = lunsel;
    probe.row = row;
    for (int k = 0; k < 4; k++) begin
      int iter;
      steps[k] = rec_model::get().classify(probe, model.scramble, model.bf_max_iter, k, iter);
    end
  endfunction

  // A preloaded page at the given drift whose error scale is raised until at
  // least one codeword fails its first decode and every failing one ends at
  // the wanted step. Returns the failing codewords, or 0 if no scale fits.
  function automatic bit [3:0] rr_weak_page(int ch, int tgt, int lunsel, int row, int drift, real first_scale,
                                            int wanted);
    void'(model.preload(ch, tgt, lunsel, row));
    mnf_nand_pkg::set_page_drift(ch, tgt, lunsel, 20'(row), drift);
    for (int step = 0; step < 40; step++) begin
      real scale;
      int steps[4];
      bit [3:0] failing;
      bit fits;
      scale = first_scale + 0.25 * real'(step);
      mnf_nand_pkg::set_page_rber_scale(ch, tgt, lunsel, 20'(row), scale);
      rr_classify(ch, tgt, lunsel, row, steps);
      failing = 4'h0;
      fits = 1'b1;
      for (int k = 0; k < 4; k++) begin
        if (steps[k] == rec_model::STEP_FIRST) continue;
        failing[k] = 1'b1;
        if (steps[k] != wanted) fits = 1'b0;
      end
      if (fits && failing != 4'h0) begin
        $display("rr: page ch%0d t%0d l%0d row %05h at scale %0.2f fails its first decode in %b", ch, tgt,
                 lunsel, row, scale, failing);
        return failing;
      end
    end
    return 4'h0;
  endfunction

  // Weak pages on several channels posted as reads, and the number of
  // codewords that fail their first decode
  task automatic rr_post_weak(int pages, int spread, int block, int drift, real first_scale, int wanted,
                              ref nfc_cmd reads[$], output int failing);
    failing = 0;
    for (int i = 0; i < pages; i++) begin
      int ch;
      int tgt;
      int lunsel;
      int row;
      bit [3:0] weak_mask;
      nfc_cmd cmd;
      spread_lun(i * spread + 1, ch, tgt, lunsel);
      row = ((block + i) << 8) | int'($urandom % 256);
      weak_mask = rr_weak_page(ch, tgt, lunsel, row, drift, first_scale, wanted);
      sb.check(weak_mask != 4'h0, $sformatf("no weak page found on ch%0d t%0d l%0d", ch, tgt, lunsel));
      failing += $countones(weak_mask);
      cmd = make_read(ch, tgt, lunsel, row, 4'hf);
      reads.push_back(cmd);
      fw.post(cmd);
    end
    fw.doorbell(0);
  endtask

  task automatic rr_check_reads(nfc_cmd reads[$], string step);
    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK && reads[i].got_unc == 4'h0,
               $sformatf("%s: status %02h, uncorrectable %b after the %s", reads[i].describe(),
                         reads[i].got_status, reads[i].got_unc, step));
    sb.check(model.inexact_reads == 0, "a read was left without an exact prediction");
  endtask

  // The ladder alone. Level 0 makes things worse and level 1 reads at the
  // page's best level, so every failing codeword takes both steps.
  task automatic test_rr_ladder();
    nfc_cmd reads[$];
    int failing;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h1, '{-RR_DRIFT, RR_DRIFT}, 8'h89);
    rr_post_weak(4 * scale, 3, 40, RR_DRIFT, 1.0, 2, reads, failing);
    fw.wait_idle(2_000_000);

    rr_check_reads(reads, "ladder");
    sb.check(rec.fixed[2] == failing,
             $sformatf("the model saw %0d codewords fixed at level 1, %0d failed their first decode", rec.fixed[2],
                       failing));
    sb.check_trace();
    sb.check(rec_feature_count(rec.level[0]) == failing && rec_feature_count(rec.level[1]) == failing,
             $sformatf("%0d reads at level 0 and %0d at level 1 for %0d failing codewords",
                       rec_feature_count(rec.level[0]), rec_feature_count(rec.level[1]), failing));
    sb.check(rec_feature_count(rec.default_offset) == 2 * failing,
             $sformatf("%0d restores of the default offset for %0d offset reads",
                       rec_feature_count(rec.default_offset), 2 * failing));
    rec_check_restored();
    $display("rr: %0d reads, %0d codewords recovered by the ladder", reads.size(), failing);
  endtask

  // One ladder level that reads below the default, then the soft read. The
  // pages sit at their best level but are noisy, so no hard read decodes
  // and the three soft reads around the default do.
  task automatic test_rr_soft();
    nfc_cmd reads[$];
    int failing;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h3, '{-RR_DRIFT}, 8'h89);
    rr_post_weak(2 * scale, 5, 56, 0, 4.0, rec_model::STEP_SOFT, reads, failing);
    fw.wait_idle(3_000_000);

    rr_check_reads(reads, "soft read");
    sb.check(rec.fixed[rec_model::STEP_SOFT] == failing,
             $sformatf("the model saw %0d codewords fixed by the soft read, %0d failed their first decode",
                       rec.fixed[rec_model::STEP_SOFT], failing));
    sb.check_trace();
    sb.check(rec_feature_count(rec.level[0]) == failing,
             $sformatf("%0d ladder reads for %0d failing codewords", rec_feature_count(rec.level[0]), failing));
    for (int n = 0; n < 3; n++)
      sb.check(rec_feature_count(rec.soft_offset[n]) == failing,
               $sformatf("%0d soft reads %0d for %0d failing codewords", rec_feature_count(rec.soft_offset[n]), n,
                         failing));
    rec_check_restored();
    $display("rr: %0d reads, %0d codewords recovered by the soft read", reads.size(), failing);
  endtask

  function automatic bit rr_defaults(string name);
    case (name)
      "rr_ladder": begin
        use_ddr = 1;
        scale = 2;
        max_cycles = 2_000_000;
      end
      "rr_soft": begin
        use_ddr = 1;
        scale = 1;
        max_cycles = 3_000_000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic rr_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "rr_ladder": test_rr_ladder();
      "rr_soft": test_rr_soft();
      default: found = 1'b0;
    endcase
  endtask
