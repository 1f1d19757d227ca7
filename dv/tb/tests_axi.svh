// AXI limit tests, included into tb_top

  localparam int AXI_LIMIT = 32;
  localparam int AXI_LIMIT_PAGES = 64;
  localparam int AXI_LIMIT_STALL = 30_000;

  // Outstanding bursts of one direction over a stall window
  typedef struct {
    int peak;
    longint unsigned first_at_limit;
    int below_after_limit;
    int at_end;
  } axi_window_t;

  task automatic axi_watch_window(bit writes, int cycles, output axi_window_t window);
    window.peak = 0;
    window.first_at_limit = 0;
    window.below_after_limit = 0;
    repeat (cycles) begin
      int count;
      @(posedge clk);
      count = writes ? u_axi.writes_total : u_axi.reads_total;
      if (count > window.peak) window.peak = count;
      if (count >= AXI_LIMIT && window.first_at_limit == 0) window.first_at_limit = cycle;
      if (window.first_at_limit != 0 && count < AXI_LIMIT) window.below_after_limit++;
    end
    window.at_end = writes ? u_axi.writes_total : u_axi.reads_total;
  endtask

  function automatic void axi_judge_window(string kind, axi_window_t window, longint unsigned stall_start);
    $display("axi_%s_limit: peak %0d outstanding in the stall, 32 first at %0d (stall from %0d), %0d at its end, model maximum %0d",
             kind, window.peak, window.first_at_limit, stall_start, window.at_end,
             kind == "write" ? u_axi.max_writes_out : u_axi.max_reads_out);
    sb.check(window.peak <= AXI_LIMIT, $sformatf("%0d %ss outstanding in the stall", window.peak, kind));
    sb.check(window.peak >= AXI_LIMIT, $sformatf("only %0d %ss outstanding in the stall, 32 allowed", window.peak,
                                                 kind));
    sb.check(window.below_after_limit == 0 && window.at_end == AXI_LIMIT,
             $sformatf("%s count left 32 for %0d cycles without a response, %0d at the stall's end", kind,
                       window.below_after_limit, window.at_end));
  endfunction

  // Reads of full pages on every channel land with short B latency, then B
  // is held. DMA-out must stop at 32 write bursts outstanding and resume
  // when B returns.
  task automatic test_axi_write_limit();
    nfc_cmd reads[$];
    axi_window_t window;
    longint unsigned stall_start;
    int aw_before;
    bring_up();
    axi_config::wr_lat_min = 2;
    axi_config::wr_lat_max = 4;
    for (int i = 0; i < AXI_LIMIT_PAGES; i++) begin
      int ch;
      int tgt;
      int lunsel;
      spread_lun(i, ch, tgt, lunsel);
      void'(model.preload(ch, tgt, lunsel, 20'h07100 + i));
      reads.push_back(make_read(ch, tgt, lunsel, 20'h07100 + i, 4'hf));
      fw.post(reads[$]);
    end
    u_dut.u_mnf_wait_chk.host_latency = 4000 + AXI_LIMIT_STALL;

    // Hold B from the first data burst on
    aw_before = u_axi.aw_count;
    fw.doorbell(0);
    while (u_axi.aw_count == aw_before) @(posedge clk);
    axi_config::b_valid_pct = 0;
    stall_start = cycle;
    axi_watch_window(1, AXI_LIMIT_STALL, window);
    axi_config::b_valid_pct = 100;
    fw.wait_idle(3_000_000);

    axi_judge_window("write", window, stall_start);
    sb.check(u_axi.max_writes_out <= AXI_LIMIT, $sformatf("%0d writes outstanding at most", u_axi.max_writes_out));
    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK, $sformatf("%s: status %02h", reads[i].describe(), reads[i].got_status));
  endtask

  // Programs on every channel stage with short R latency, then R is held.
  // The stager fills the 30 data read IDs, and fetches posted on two rings
  // during the stall take IDs 0 and 1, so the block can reach exactly 32.
  task automatic test_axi_read_limit();
    nfc_cmd programs[$];
    nfc_cmd reads[$];
    nfc_cmd late[$];
    axi_window_t window;
    longint unsigned stall_start;
    bit [31:0] head;
    int waited;
    bring_up();
    axi_config::rd_lat_min = 2;
    axi_config::rd_lat_max = 4;
    for (int i = 0; i < AXI_LIMIT_PAGES; i++) begin
      int ch;
      int tgt;
      int lunsel;
      spread_lun(i, ch, tgt, lunsel);
      programs.push_back(make_program(ch, tgt, lunsel, 20'h05200 + i));
      programs[$].ring = 1;
      fw.post(programs[$]);
    end
    for (int i = 0; i < 16; i++) begin
      int ch;
      int tgt;
      int lunsel;
      spread_lun(i + 64, ch, tgt, lunsel);
      void'(model.preload(ch, tgt, lunsel, 20'h07200 + i));
    end
    u_dut.u_mnf_wait_chk.host_latency = 4000 + AXI_LIMIT_STALL;

    // Hold R once every program has been fetched
    fw.doorbell(1);
    waited = 0;
    do begin
      fw.read_reg(sq_reg(1, 'h14), head);
      waited++;
    end while (int'(head[11:0]) != fw.sq_tail[1] && waited < 5000);
    sb.check(int'(head[11:0]) == fw.sq_tail[1], "the programs were not all fetched");
    axi_config::r_valid_pct = 0;
    stall_start = cycle;

    // Two more fetches into the stall
    for (int i = 0; i < 16; i++) begin
      int ch;
      int tgt;
      int lunsel;
      spread_lun(i + 64, ch, tgt, lunsel);
      late.push_back(make_read(ch, tgt, lunsel, 20'h07200 + i, 4'hf));
      late[$].ring = (i < 8) ? 0 : 2;
      fw.post(late[$]);
    end
    fw.doorbell(0);
    fw.doorbell(2);
    axi_watch_window(0, AXI_LIMIT_STALL, window);
    axi_config::r_valid_pct = 100;
    fw.wait_idle(3_000_000);

    axi_judge_window("read", window, stall_start);
    sb.check(u_axi.max_reads_out <= AXI_LIMIT, $sformatf("%0d reads outstanding at most", u_axi.max_reads_out));
    foreach (late[i])
      sb.check(late[i].got_status == ST_OK, $sformatf("%s: status %02h", late[i].describe(), late[i].got_status));

    // Every page holds its data
    foreach (programs[i]) begin
      sb.check(programs[i].got_status == ST_OK, $sformatf("%s: status %02h", programs[i].describe(),
                                                         programs[i].got_status));
      if (programs[i].got_status != ST_OK) continue;
      reads.push_back(make_read(programs[i].ch, programs[i].tgt, programs[i].lunsel, programs[i].row, 4'hf));
      fw.post(reads[$]);
    end
    fw.doorbell(0);
    fw.wait_idle(2_000_000);
    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK, $sformatf("%s: read back status %02h", reads[i].describe(),
                                                      reads[i].got_status));
  endtask

  function automatic bit axi_defaults(string name);
    case (name)
      "axi_write_limit", "axi_read_limit": max_cycles = 2_000_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic axi_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "axi_write_limit": test_axi_write_limit();
      "axi_read_limit": test_axi_read_limit();
      default: found = 1'b0;
    endcase
  endtask
