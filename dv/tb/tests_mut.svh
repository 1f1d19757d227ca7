// Tests written for mutants that the other tests let through, included into tb_top

  // AXI W held off in the middle of a page while reads keep landing and
  // decoding, so decode results back up behind the DMA-out queue
  localparam int STALL_CYCLES = 40_000;
  localparam int STALL_AFTER_BEATS = 40;

  int stall_held;

  task automatic hold_axi_writes(int beats_before);
    int stalls_before;
    while (u_axi.w_beats < beats_before + STALL_AFTER_BEATS) @(posedge clk);
    axi_config::w_ready_pct = 0;
    stalls_before = u_axi.stall_cycles;
    repeat (STALL_CYCLES) @(posedge clk);
    stall_held = u_axi.stall_cycles - stalls_before;
    axi_config::w_ready_pct = 100;
  endtask

  task automatic test_axi_write_stall();
    int pages;
    int beats_before;
    bring_up();
    pages = 32 * scale;
    for (int i = 0; i < pages; i++) begin
      int ch;
      int tgt;
      int lunsel;
      int row;
      spread_lun(i, ch, tgt, lunsel);
      row = 20'h07000 + i;
      void'(model.preload(ch, tgt, lunsel, row));
      fw.post(make_read(ch, tgt, lunsel, row, 4'hf));
    end

    // The hold is far past the host latency the wait bounds assume
    u_dut.u_mnf_wait_chk.host_latency = 4000 + STALL_CYCLES;
    stall_held = 0;
    beats_before = u_axi.w_beats;
    fork
      hold_axi_writes(beats_before);
    join_none
    fw.doorbell(0);
    fw.wait_idle(3_000_000);

    // The hold must have met W data, or the test proved nothing
    $display("axi_write_stall: W held for %0d cycles, %0d of them with the block stalled", STALL_CYCLES,
             stall_held);
    sb.check(stall_held >= STALL_CYCLES / 2,
             $sformatf("the block waited on AXI for only %0d of the %0d held cycles", stall_held, STALL_CYCLES));
  endtask

  // PROG_PARITY with XOR_CTX_FREE polled throughout. The context may read
  // free only once the parity page's data has gone to the die.
  localparam real CORE_PERIOD_NS = 2.5;

  task automatic test_xor_ctx_release();
    nfc_cmd parity;
    int ctx;
    bit seen;
    longint unsigned poll_start;
    realtime free_time;
    realtime data_start;
    int program_index;
    int burst_index;
    bit [31:0] value;
    bring_up();
    ctx = 3;
    sb.keep_trace = 1;

    // Open the stripe
    for (int i = 0; i < 4; i++) begin
      int ch;
      int tgt;
      int lunsel;
      spread_lun(i * 5 + 2, ch, tgt, lunsel);
      fw.post(make_member(ch, tgt, lunsel, ctx));
    end
    fw.doorbell(1);
    fw.wait_idle(3_000_000);
    expect_ctx_free("with the stripe open");

    // Close it and poll
    parity = make_parity(5, 6, 0, ctx);
    fw.post(parity);
    fw.doorbell(1);
    seen = 0;
    poll_start = cycle;
    while (!seen && cycle - poll_start < 400_000) begin
      fw.read_reg(R_XOR_CTX_FREE, value);
      if (value[ctx]) begin
        seen = 1;
        free_time = $realtime;
      end
    end
    fw.wait_idle(3_000_000);
    model.release_ctx(ctx);
    expect_ctx_free("after the parity page");
    sb.check(seen, $sformatf("context %0d never read free while its parity page was written", ctx));

    // Start of the last data-in burst before the parity page's 10h
    sb.check_trace();
    program_index = -1;
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.kind == mnf_nand_pkg::TR_PROGRAM && entry.channel == parity.ch && entry.target == parity.tgt &&
          entry.lun == parity.lunsel && entry.row == 20'(parity.row))
        program_index = i;
    end
    burst_index = -1;
    for (int i = 0; i < program_index; i++) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.kind == mnf_nand_pkg::TR_DATA_IN && entry.channel == parity.ch && entry.target == parity.tgt &&
          entry.lun == parity.lunsel)
        burst_index = i;
    end
    sb.check(program_index >= 0 && burst_index >= 0,
             $sformatf("die trace has no program with data for parity row %05h", parity.row));
    if (!seen || program_index < 0 || burst_index < 0) return;

    data_start = sb.kept_trace[burst_index].stamp -
                 CORE_PERIOD_NS * real'(sb.kept_trace[burst_index].cycle - sb.kept_trace[burst_index].start_cycle);
    $display("xor_ctx_release: context %0d read free at %0t, last parity data burst %0t to %0t, 10h at %0t",
             ctx, free_time, data_start, sb.kept_trace[burst_index].stamp, sb.kept_trace[program_index].stamp);
    sb.check(free_time >= data_start,
             $sformatf("context %0d read free at %0t, before the parity page's last data burst began at %0t",
                       ctx, free_time, data_start));
  endtask

  function automatic bit mutant_defaults(string name);
    case (name)
      "axi_write_stall": begin
        max_cycles = 1_000_000;
        use_ddr = 1;
      end
      "xor_ctx_release": begin
        max_cycles = 2_000_000;
        use_ddr = 1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic mutant_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "axi_write_stall": test_axi_write_stall();
      "xor_ctx_release": test_xor_ctx_release();
      default: found = 1'b0;
    endcase
  endtask
