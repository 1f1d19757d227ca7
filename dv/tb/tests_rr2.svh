// Soft reads of several LUNs at once, included into tb_top

  // Cycles with both soft regions held, and with that while the decoder works
  int rr2_both_held;
  int rr2_both_decoding;

  task automatic rr2_watch_regions();
    forever begin
      @(negedge clk);
      if (u_dut.u_rr.u_rcv.u_ctx.region_valid_reg == 2'b11) begin
        rr2_both_held++;
        if (u_dut.u_rr.u_rcv.u_ctx.owner_valid_reg) rr2_both_decoding++;
      end
    end
  endtask

  // Noisy pages on eight LUNs of different channels, soft read only. Every
  // failing codeword goes straight to the soft step, so up to four contexts
  // want a region at once and two of them must read while the other decodes.
  task automatic test_rr_soft_parallel();
    nfc_cmd reads[$];
    int failing;
    int no_levels[$];
    longint unsigned start;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h2, no_levels, 8'h89);
    fork
      rr2_watch_regions();
    join_none

    start = cycle;
    rr_post_weak(8, 5, 72, 0, 4.0, rec_model::STEP_SOFT, reads, failing);
    fw.wait_idle(3_000_000);

    rr_check_reads(reads, "soft read");
    sb.check(failing >= 8, $sformatf("only %0d codewords fail their first decode", failing));
    sb.check(rec.fixed[rec_model::STEP_SOFT] == failing,
             $sformatf("the model saw %0d codewords fixed by the soft read, %0d failed their first decode",
                       rec.fixed[rec_model::STEP_SOFT], failing));
    sb.check_trace();
    for (int n = 0; n < 3; n++)
      sb.check(rec_feature_count(rec.soft_offset[n]) == failing,
               $sformatf("%0d soft reads %0d for %0d failing codewords", rec_feature_count(rec.soft_offset[n]), n,
                         failing));
    rec_check_restored();
    sb.check(rr2_both_decoding > 0,
             $sformatf("the soft regions were never both held while the decoder worked (%0d cycles both held)",
                       rr2_both_held));
    $display("rr2: %0d reads, %0d codewords recovered by the soft read in %0d cycles, both regions held for %0d cycles, %0d of them while decoding",
             reads.size(), failing, cycle - start, rr2_both_held, rr2_both_decoding);
  endtask

  function automatic bit rr2_defaults(string name);
    case (name)
      "rr_soft_parallel": begin
        use_ddr = 1;
        max_cycles = 3_000_000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic rr2_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "rr_soft_parallel": test_rr_soft_parallel();
      default: found = 1'b0;
    endcase
  endtask
