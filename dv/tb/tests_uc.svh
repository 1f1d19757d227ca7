// Use-case runs, included into tb_top

  localparam longint unsigned UC1_RUN_CYCLES = 800_000;
  localparam longint unsigned UC1_WINDOW_CYCLES = 600_000;
  localparam real UC1_TARGET_GBPS = 10.2;

  // Takes completed reads off the in-flight list and counts the user bytes of
  // those that completed inside the window
  function automatic void retire_reads(ref nfc_cmd in_flight[$], ref int lun_depth[128],
                                       input longint unsigned window_start, longint unsigned window_end,
                                       ref int window_reads, ref longint unsigned window_bytes,
                                       ref int uncorrectable);
    for (int i = in_flight.size() - 1; i >= 0; i--) begin
      nfc_cmd cmd;
      cmd = in_flight[i];
      if (sb.pending.exists(cmd.cid)) continue;
      lun_depth[cmd.lun()]--;
      uncorrectable += $countones(cmd.got_unc);
      if (cmd.done_cycle >= window_start && cmd.done_cycle < window_end) begin
        window_reads++;
        window_bytes += longint'(DATA_BYTES) * (4 - $countones(cmd.got_unc));
      end
      in_flight.delete(i);
    end
  endfunction

  // Use case 1: random 16 KiB single-plane reads over every LUN
  task automatic test_uc1(longint unsigned run_cycles, longint unsigned window_cycles, bit judge);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int rows[128][$];
    nfc_cmd in_flight[$];
    int lun_depth[128];
    int depth;
    longint unsigned start;
    longint unsigned window_start;
    longint unsigned window_bytes;
    int window_reads;
    int uncorrectable;
    int issued;
    real seconds;
    real gbps;

    // 50 us tR, RBER 1e-3, AXI latency of 0.1 to 5 us
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = 20_000;
    fw.ltim[0] = 32'(cfg.t_r);
    mnf_nand_pkg::set_rber(1.0e-3);
    axi_config::rd_lat_min = 40;
    axi_config::rd_lat_max = 2000;
    axi_config::wr_lat_min = 40;
    axi_config::wr_lat_max = 2000;
    fw.sq_log2[0] = 9;
    fw.cq_log2 = 9;

    // Pages are preloaded after setup, which sets the scrambler
    bring_up();

    // Eight random pages on every LUN
    for (int lun = 0; lun < 128; lun++) begin
      for (int i = 0; i < 8; i++) begin
        int row;
        row = int'({12'($urandom_range(16, 4095)), 8'($urandom)});
        void'(model.preload(lun / 16, (lun / 2) % 8, lun % 2, row));
        rows[lun].push_back(row);
      end
      lun_depth[lun] = 0;
    end

    // Three reads queued on every LUN keep each die busy through its tR
    depth = 3;
    start = cycle;
    window_start = start + run_cycles - window_cycles;
    window_bytes = 0;
    window_reads = 0;
    uncorrectable = 0;
    issued = 0;
    while (cycle < start + run_cycles) begin
      int posted;

      retire_reads(in_flight, lun_depth, window_start, start + run_cycles, window_reads, window_bytes,
                   uncorrectable);

      // Refill on random LUNs that are below their depth
      posted = 0;
      while (in_flight.size() < 128 * depth) begin
        int lun;
        nfc_cmd cmd;
        lun = $urandom_range(0, 127);
        while (lun_depth[lun] >= depth) lun = (lun + 1) % 128;
        cmd = make_read(lun / 16, (lun / 2) % 8, lun % 2, rows[lun][$urandom_range(0, 7)], 4'hf);
        fw.post(cmd);
        in_flight.push_back(cmd);
        lun_depth[lun]++;
        posted++;
        issued++;
      end
      if (posted != 0) fw.doorbell(0);
      fw.wait_cycles(200);
    end
    retire_reads(in_flight, lun_depth, window_start, start + run_cycles, window_reads, window_bytes,
                 uncorrectable);

    seconds = real'(window_cycles) * 2.5e-9;
    gbps = real'(window_bytes) / seconds / 1.0e9;
    $display("UC1 %0d reads issued, %0d completed in the last %0d cycles, %0d uncorrectable codewords",
             issued, window_reads, window_cycles, uncorrectable);
    $display("UC1 user throughput %.2f GB/s over %.2f ms, target %.1f GB/s: %s", gbps, seconds * 1.0e3,
             UC1_TARGET_GBPS, !judge ? "not judged at this scale" : (gbps >= UC1_TARGET_GBPS) ? "PASS" : "MISS");
    report_bf_cycles();
    fw.wait_idle(2_000_000);
  endtask

  function automatic bit uc_defaults(string name);
    case (name)
      "uc1": begin
        use_ddr = 1;
        max_cycles = 2_000_000;
      end
      "uc1_short": begin
        use_ddr = 1;
        max_cycles = 600_000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic uc_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "uc1": test_uc1(UC1_RUN_CYCLES, UC1_WINDOW_CYCLES, 1'b1);
      "uc1_short": test_uc1(UC1_RUN_CYCLES / 8, UC1_WINDOW_CYCLES / 8, 1'b0);
      default: found = 1'b0;
    endcase
  endtask
