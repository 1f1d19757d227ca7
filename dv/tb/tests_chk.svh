// Checker tests: a short reset from random state and a long host stall, included into tb_top

  // Short reset
  //
  // The start-up sequence holds rst_n low for eight edges. For chk_short_reset
  // we raise it again after one edge (two on an odd seed), so the block leaves
  // reset straight from its random initial state with every assertion live.
  // The raise waits half a cycle past the negedge, because drive_reset writes
  // rst_n at that negedge too.
  int chk_reset_cycles;
  int chk_reset_edges;

  initial begin
    chk_reset_edges = 0;
    chk_reset_cycles = 0;
    @(negedge clk);
    if (test_name == "chk_short_reset") begin
      chk_reset_cycles = 1 + seed % 2;
      repeat (chk_reset_cycles - 1) @(negedge clk);
      #0.5 rst_n = 1'b1;
    end
  end

  always @(posedge clk)
    if (!rst_n) chk_reset_edges++;

  task automatic test_chk_short_reset();
    nfc_cmd reads[$];
    nfc_cmd programs[$];
    $display("chk_short_reset: rst_n low for %0d edges from random state", chk_reset_edges);
    sb.check(chk_reset_edges == chk_reset_cycles,
             $sformatf("reset held for %0d edges, %0d intended", chk_reset_edges, chk_reset_cycles));
    bring_up();

    // Reads of preloaded pages and programs, on every channel
    for (int i = 0; i < 16; i++) begin
      int ch;
      int tgt;
      int lunsel;
      spread_lun(i * 3, ch, tgt, lunsel);
      void'(model.preload(ch, tgt, lunsel, 20'h03000 + i));
      reads.push_back(make_read(ch, tgt, lunsel, 20'h03000 + i, 4'hf));
      fw.post(reads[$]);
      programs.push_back(make_program(ch, tgt, lunsel, 20'h03100 + i));
      fw.post(programs[$]);
    end
    ring_all();
    fw.wait_idle(3_000_000);

    // Programmed pages read back
    foreach (programs[i]) begin
      reads.push_back(make_read(programs[i].ch, programs[i].tgt, programs[i].lunsel, programs[i].row, 4'hf));
      fw.post(reads[$]);
    end
    ring_all();
    fw.wait_idle(3_000_000);

    foreach (programs[i])
      sb.check(programs[i].got_status == ST_OK,
               $sformatf("%s: status %02h", programs[i].describe(), programs[i].got_status));
    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK, $sformatf("%s: status %02h", reads[i].describe(), reads[i].got_status));
  endtask

  // Host stall
  //
  // Eight page reads, one a channel, and host memory holds WREADY (even seed)
  // or BVALID (odd seed) low once the first W beat is in. The hold must keep
  // a DMA-out job waiting longer than the bound that a fixed L of 4,000
  // cycles gives (2 L + 60 x 144), or the test has not reached its case.
  // A DMA-out job starts to wait about 2,600 cycles into a B hold, so the
  // hold is 21,000 to 25,000 cycles.
  localparam longint CHK_FIXED_DMA_BOUND = 2 * 4000 + 60 * 144;

  longint chk_dmo_wait;
  longint chk_dmo_wait_longest;

  task automatic chk_watch_dmo();
    chk_dmo_wait = 0;
    chk_dmo_wait_longest = 0;
    forever begin
      @(posedge clk);
      if (u_dut.dmo_valid && !u_dut.dmo_ready) chk_dmo_wait++;
      else chk_dmo_wait = 0;
      if (chk_dmo_wait > chk_dmo_wait_longest) chk_dmo_wait_longest = chk_dmo_wait;
    end
  endtask

  task automatic test_chk_host_stall();
    nfc_cmd reads[$];
    bit hold_b;
    int hold_cycles;
    int held;
    int beats_before;
    hold_b = seed % 2 == 1;
    hold_cycles = 21_000 + int'($urandom % 4001);
    bring_up();
    for (int ch = 0; ch < 8; ch++) begin
      void'(model.preload(ch, ch, 0, 20'h02400 + ch));
      reads.push_back(make_read(ch, ch, 0, 20'h02400 + ch, 4'hf));
      fw.post(reads[$]);
    end
    fork
      chk_watch_dmo();
    join_none

    beats_before = u_axi.w_beats;
    fw.doorbell(0);
    while (u_axi.w_beats == beats_before) @(posedge clk);
    if (hold_b) axi_config::b_valid_pct = 0;
    else axi_config::w_ready_pct = 0;
    held = 0;
    repeat (hold_cycles) begin
      @(posedge clk);
      if (hold_b ? (u_axi.writes_total != 0 && !bvalid) : (wvalid && !wready)) held++;
    end
    axi_config::b_valid_pct = 100;
    axi_config::w_ready_pct = 100;
    fw.wait_idle(3_000_000);

    $display("chk_host_stall: %s held for %0d cycles, %0d of them with the block waiting, longest DMA-out wait %0d",
             hold_b ? "BVALID" : "WREADY", hold_cycles, held, chk_dmo_wait_longest);
    sb.check(held >= hold_cycles - 1000,
             $sformatf("the block waited on the host for only %0d of %0d held cycles", held, hold_cycles));
    sb.check(chk_dmo_wait_longest > CHK_FIXED_DMA_BOUND,
             $sformatf("longest DMA-out wait %0d, not past %0d", chk_dmo_wait_longest, CHK_FIXED_DMA_BOUND));
    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK, $sformatf("%s: status %02h", reads[i].describe(), reads[i].got_status));
  endtask

  function automatic bit chk_defaults(string name);
    case (name)
      "chk_short_reset", "chk_host_stall": begin
        use_ddr = 1;
        max_cycles = 2_000_000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic chk_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "chk_short_reset": test_chk_short_reset();
      "chk_host_stall": test_chk_host_stall();
      default: found = 1'b0;
    endcase
  endtask
