// Top-level tests, included into tb_top

  // Die and register timing

  function automatic bit [127:0] pack_timing(bit [7:0] fields[16]);
    bit [127:0] packed_fields;
    for (int i = 0; i < 16; i++) packed_fields[8*i+:8] = fields[i];
    return packed_fields;
  endfunction

  // The dies are told that their SDR minimums are this fast, so a page moves at
  // four cycles a byte instead of the 32 of timing mode 0.
  task automatic configure_dies();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    cfg = mnf_nand_pkg::nand_cfg();
    fw.tim_sdr = '{8'd4, 8'd2, 8'd2, 8'd2, 8'd2, 8'd8, 8'd8, 8'd16,
                   8'd4, 8'd8, 8'd8, 8'd2, 8'd0, 8'd0, 8'd0, 8'd0};
    cfg.set_mode_min(0, pack_timing(fw.tim_sdr));
    cfg.set_timing(0, pack_timing(fw.tim_sdr));
    cfg.set_timing(1, pack_timing(fw.tim_ddr));
    cfg.t_r = 2000;
    cfg.t_prog = 6000;
    cfg.t_bers = 12000;
    fw.ltim[0] = 32'(cfg.t_r);
    fw.ltim[1] = 32'(cfg.t_prog);
    fw.ltim[2] = 32'(cfg.t_bers);
    fw.ltim[3] = 32'(cfg.t_feat);
    fw.ltim[4] = 32'(cfg.t_rst);
    fw.ltim[5] = 32'(cfg.t_itc);
    fw.ltim[6] = 32'd200;
    fw.ltim[7] = 32'd4_000_000;
  endtask

  // Common steps

  task automatic bring_up();
    fw.setup();
    fork
      fw.service();
    join_none
    if (use_ddr) switch_to_ddr();
  endtask

  task automatic switch_to_ddr();
    bit [31:0] value;
    for (int c = 0; c < 8; c++) begin
      nfc_cmd cmd;
      cmd = fw.new_cmd(OP_MODE_SWITCH, c, 0, 0, 0, 4'h0);
      fw.submit(cmd);
    end
    fw.wait_idle(400_000);
    for (int c = 0; c < 8; c++) begin
      fw.read_reg(R_CH0 + 16'(16 * c), value);
      sb.check(value[1], $sformatf("channel %0d not in NV-DDR3 after the mode switch", c));
    end

    // Read DQ training before any NV-DDR3 data or status is read
    for (int c = 0; c < 8; c++) begin
      nfc_cmd cmd;
      cmd = fw.new_cmd(OP_TRAIN, c, 0, 0, 0, 4'h0);
      fw.submit(cmd);
    end
    fw.wait_idle(400_000);
    for (int c = 0; c < 8; c++) begin
      fw.read_reg(R_CH0 + 16'(16 * c + 12), value);
      sb.check(value[7:0] == 8'hff, $sformatf("channel %0d trained bits %02h", c, value[7:0]));
    end
  endtask

  // LUN i of a spread that touches every channel before reusing one
  function automatic void spread_lun(int i, output int ch, output int tgt, output int lunsel);
    ch = i % 8;
    tgt = (i / 8) % 8;
    lunsel = (i / 64) % 2;
  endfunction

  function automatic nfc_cmd make_read(int ch, int tgt, int lunsel, int row, bit [3:0] mask,
                                       int sg_offset = 0);
    nfc_cmd cmd;
    cmd = fw.new_cmd(OP_READ, ch, tgt, lunsel, row, mask);
    fw.attach_buffers(cmd, sg_offset);
    return cmd;
  endfunction

  function automatic nfc_cmd make_program(int ch, int tgt, int lunsel, int row, int sg_offset = 0);
    nfc_cmd cmd;
    cmd = fw.new_cmd(OP_PROGRAM, ch, tgt, lunsel, row, 4'hf);
    fw.attach_buffers(cmd, sg_offset);
    fw.fill_program_buffers(cmd);
    return cmd;
  endfunction

  task automatic ring_all();
    for (int r = 0; r < 4; r++) fw.doorbell(r);
  endtask

  `include "tests_basic.svh"
  `include "tests_ddr.svh"
  `include "tests_ecc.svh"
  `include "tests_random.svh"
  `include "tests_uc.svh"
  `include "tests_rec.svh"
  `include "tests_susp.svh"
  `include "tests_xor.svh"
  `include "tests_rr.svh"
  `include "tests_rr2.svh"
  `include "tests_mp.svh"
  `include "tests_chan.svh"
  `include "tests_move.svh"
  `include "tests_mut.svh"
  `include "tests_holes.svh"
  `include "tests_review.svh"
  `include "tests_sched.svh"
  `include "tests_data.svh"
  `include "tests_cache.svh"
  `include "tests_cb.svh"
  `include "tests_fail.svh"
  `include "tests_hang.svh"
  `include "tests_ver.svh"
  `include "tests_stager.svh"
  `include "tests_seqbus.svh"
  `include "tests_rst.svh"
  `include "tests_rst2.svh"
  `include "tests_axi.svh"
  `include "tests_rbld.svh"
  `include "tests_bound.svh"
  `include "tests_chk.svh"
  `include "tests_fix.svh"
  `include "tests_fix2.svh"
  `include "tests_review2.svh"
  `include "tests_ord.svh"
  `include "tests_ptr.svh"
  `include "tests_ord2.svh"
  `include "tests_tw.svh"
  `include "tests_wait.svh"
  `include "tests_gc.svh"
  `include "tests_cp.svh"
  `include "tests_rstoff.svh"

  // Cycle budget and bus mode of each test, overridden by +max_cycles, +ddr and +scale
  function automatic void test_defaults();
    scale = 1;
    use_ddr = 0;
    max_cycles = 1_000_000;
    if (basic_defaults(test_name)) return;
    if (ddr_defaults(test_name)) return;
    if (ecc_defaults(test_name)) return;
    if (random_defaults(test_name)) return;
    if (uc_defaults(test_name)) return;
    if (rec_defaults(test_name)) return;
    if (susp_defaults(test_name)) return;
    if (xor_defaults(test_name)) return;
    if (rr_defaults(test_name)) return;
    if (rr2_defaults(test_name)) return;
    if (mp_defaults(test_name)) return;
    if (chan_defaults(test_name)) return;
    if (move_defaults(test_name)) return;
    if (mutant_defaults(test_name)) return;
    if (holes_defaults(test_name)) return;
    if (review_defaults(test_name)) return;
    if (sched_defaults(test_name)) return;
    if (data_defaults(test_name)) return;
    if (cache_defaults(test_name)) return;
    if (cb_defaults(test_name)) return;
    if (fail_defaults(test_name)) return;
    if (hang_defaults(test_name)) return;
    if (ver_defaults(test_name)) return;
    if (stager_defaults(test_name)) return;
    if (seqbus_defaults(test_name)) return;
    if (rst_defaults(test_name)) return;
    if (rst2_defaults(test_name)) return;
    if (axi_defaults(test_name)) return;
    if (rbld_defaults(test_name)) return;
    if (bound_defaults(test_name)) return;
    if (chk_defaults(test_name)) return;
    // fix2 ahead of fix, so its cache read reselect variants take those names
    if (fix2_defaults(test_name)) return;
    if (review2_defaults(test_name)) return;
    if (fix_defaults(test_name)) return;
    if (ord_defaults(test_name)) return;
    if (ptr_defaults(test_name)) return;
    if (ord2_defaults(test_name)) return;
    if (tw_defaults(test_name)) return;
    if (wait_defaults(test_name)) return;
    if (gc_defaults(test_name)) return;
    if (cp_defaults(test_name)) return;
    if (rstoff_defaults(test_name)) return;
  endfunction

  task automatic run_test();
    bit found;
    basic_run(test_name, found);
    if (found) return;
    ddr_run(test_name, found);
    if (found) return;
    ecc_run(test_name, found);
    if (found) return;
    random_run(test_name, found);
    if (found) return;
    uc_run(test_name, found);
    if (found) return;
    rec_run(test_name, found);
    if (found) return;
    susp_run(test_name, found);
    if (found) return;
    xor_run(test_name, found);
    if (found) return;
    rr_run(test_name, found);
    if (found) return;
    rr2_run(test_name, found);
    if (found) return;
    mp_run(test_name, found);
    if (found) return;
    chan_run(test_name, found);
    if (found) return;
    move_run(test_name, found);
    if (found) return;
    mutant_run(test_name, found);
    if (found) return;
    holes_run(test_name, found);
    if (found) return;
    review_run(test_name, found);
    if (found) return;
    sched_run(test_name, found);
    if (found) return;
    data_run(test_name, found);
    if (found) return;
    cache_run(test_name, found);
    if (found) return;
    cb_run(test_name, found);
    if (found) return;
    fail_run(test_name, found);
    if (found) return;
    hang_run(test_name, found);
    if (found) return;
    ver_run(test_name, found);
    if (found) return;
    stager_run(test_name, found);
    if (found) return;
    seqbus_run(test_name, found);
    if (found) return;
    rst_run(test_name, found);
    if (found) return;
    rst2_run(test_name, found);
    if (found) return;
    axi_run(test_name, found);
    if (found) return;
    rbld_run(test_name, found);
    if (found) return;
    bound_run(test_name, found);
    if (found) return;
    chk_run(test_name, found);
    if (found) return;
    fix2_run(test_name, found);
    if (found) return;
    fix_run(test_name, found);
    if (found) return;
    ord_run_test(test_name, found);
    if (found) return;
    ord2_run(test_name, found);
    if (found) return;
    review2_run(test_name, found);
    if (found) return;
    ptr_run(test_name, found);
    if (found) return;
    tw_run(test_name, found);
    if (found) return;
    wait_run(test_name, found);
    if (found) return;
    gc_run(test_name, found);
    if (found) return;
    cp_run(test_name, found);
    if (found) return;
    rstoff_run(test_name, found);
    if (found) return;
    $display("TEST %s FAIL: unknown test", test_name);
    $fatal(1, "unknown test %s", test_name);
  endtask

  // End of test: nothing left, counters agree, no model or checker complaints
  task automatic finish_test();
    bit [31:0] value;
    fw.wait_idle(1_000_000);
    if (test_name != "apb_regs") begin
      fw.wait_cycles(fw.coal_timer + 100);
      sb.check(sb.pending.num() == 0, $sformatf("%0d commands without completion", sb.pending.num()));
      fw.check_idle_registers();
      fw.read_reg(R_CMD_DONE_COUNT, value);
      sb.check(int'(value) == sb.completed - sb.completed_at_reset,
               $sformatf("CMD_DONE_COUNT %0d, firmware took %0d", value, sb.completed - sb.completed_at_reset));
      sb.check(u_dut.u_mnf_top_chk.open_tokens() == 0,
               $sformatf("%0d tokens without a completion entry", u_dut.u_mnf_top_chk.open_tokens()));
    end
    sb.check_trace();
    sb.check(mnf_nand_pkg::error_total() == 0,
             $sformatf("die models report %0d protocol or timing errors", mnf_nand_pkg::error_total()));
    sb.check(u_axi.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_axi.protocol_errors));
    $display("TEST %s: %0d checks, %0d completions, %0d lost to reset, %0d cycles, AXI %0d reads %0d writes (%0d at most on one ID), die %0d programs %0d erases",
             test_name, sb.checks, sb.completed, sb.lost, cycle, u_axi.ar_count, u_axi.aw_count, u_axi.max_per_id,
             sb.traced_programs, sb.traced_erases);
    if (sb.errors == 0) begin
      $display("TEST %s PASS", test_name);
      $finish;
    end else begin
      $display("TEST %s FAIL: %0d errors", test_name, sb.errors);
      $fatal(1, "test failed");
    end
  endtask
