// Use-case runs, included into tb_top

  localparam longint unsigned UC1_RUN_CYCLES = 800_000;
  localparam longint unsigned UC1_WINDOW_CYCLES = 600_000;
  localparam real UC1_TARGET_GBPS = 10.2;
  localparam real UC1_BF_RBER = 2.0e-3;
  localparam int UC1_BF_TARGET_CYCLES = 288;

  // Use case 3 run, declared here because the dispatch below uses it
  localparam longint unsigned UC3_RUN_CYCLES = 800_000;
  localparam longint unsigned UC3_WARM_CYCLES = 200_000;
  localparam int UC3_GROUPS_IN_FLIGHT = 80;
  localparam real UC3_LATENCY_TARGET_US = 150.0;
  localparam real UC3_BUS_BUDGET_US = 0.9;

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
      perf.add_user(longint'(DATA_BYTES) * (4 - $countones(cmd.got_unc)), cmd.done_cycle);
      in_flight.delete(i);
    end
  endfunction

  // Use case 1: random 16 KiB single-plane reads over every LUN. The
  // variants write SCHED_CTRL with a rule off to measure what it costs.
  task automatic test_uc1(longint unsigned run_cycles, longint unsigned window_cycles, bit judge,
                          bit [31:0] sched_ctrl = 32'h7, real rber = 1.0e-3, bit judge_bf = 1'b0);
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

    // 50 us tR, AXI latency of 0.1 to 5 us
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = 20_000;
    fw.ltim[0] = 32'(cfg.t_r);
    mnf_nand_pkg::set_rber(rber);
    axi_config::rd_lat_min = 40;
    axi_config::rd_lat_max = 2000;
    axi_config::wr_lat_min = 40;
    axi_config::wr_lat_max = 2000;
    fw.sq_log2[0] = 9;
    fw.cq_log2 = 9;
    fw.sched_ctrl = sched_ctrl;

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

    sb.check_trace();
    sb.keep_trace = 1;

    // Three reads queued on every LUN keep each die busy through its tR
    depth = 3;
    start = cycle;
    window_start = start + run_cycles - window_cycles;
    window_bytes = 0;
    window_reads = 0;
    uncorrectable = 0;
    issued = 0;
    perf.start("UC1", window_start, start + run_cycles);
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
    $display("UC1 SCHED_CTRL %0h, RBER %.1e, %0d reads issued, %0d completed in the last %0d cycles, %0d uncorrectable codewords",
             sched_ctrl, rber, issued, window_reads, window_cycles, uncorrectable);
    $display("UC1 user throughput %.2f GB/s over %.2f ms, target %.1f GB/s: %s", gbps, seconds * 1.0e3,
             UC1_TARGET_GBPS, !judge ? "not judged in this run" : (gbps >= UC1_TARGET_GBPS) ? "PASS" : "MISS");
    report_bf_cycles();

    // Decoder occupancy since reset, with the real buffer taking the results
    if (judge_bf)
      for (int d = 0; d < 2; d++) begin
        real average;
        average = bf_jobs[d] == 0 ? 0.0 : real'(bf_busy[d]) / real'(bf_jobs[d]);
        $display("UC1 BF%0d %0d codewords at RBER %.1e, %.1f busy cycles per codeword, target %0d cycles: %s", d,
                 bf_jobs[d], rber, average, UC1_BF_TARGET_CYCLES,
                 (bf_jobs[d] != 0 && average <= real'(UC1_BF_TARGET_CYCLES)) ? "PASS" : "MISS");
      end
    fw.wait_idle(2_000_000);
    sb.check_trace();
    uc_trace_data("UC1", sb.kept_trace, longint'(window_start), longint'(start + run_cycles));
    sb.kept_trace.delete();
    sb.keep_trace = 0;
  endtask

  // Use case 2: four-plane programs with stripe parity, E:P = 1:64
  localparam longint unsigned UC2_RUN_CYCLES = 800_000;
  localparam longint unsigned UC2_WINDOW_CYCLES = 600_000;
  localparam real UC2_BUS_BOUND_GBPS = 11.02;
  localparam real UC2_TARGET_GBPS = 0.85 * UC2_BUS_BOUND_GBPS;

  // A stripe group is four LUNs of every channel, 32 dies. Group g stripes
  // plane p into context 4(g mod 2) + p, so two groups fill while the other
  // two program, and a group's contexts are reused two groups later.
  function automatic int uc2_die(int group, int j);
    return (j / 4) * 16 + 4 * group + j % 4;
  endfunction

  function automatic void uc2_retire(ref nfc_cmd members[$], input longint unsigned window_start,
                                     longint unsigned window_end, ref longint unsigned window_bytes,
                                     ref int window_programs, ref int failed);
    for (int i = members.size() - 1; i >= 0; i--) begin
      nfc_cmd cmd;
      cmd = members[i];
      if (sb.pending.exists(cmd.cid)) continue;
      if (cmd.got_status != ST_OK) begin
        failed++;
      end else begin
        perf.add_user(4 * DATA_BYTES, cmd.done_cycle);
        if (cmd.done_cycle >= window_start && cmd.done_cycle < window_end) begin
          window_programs++;
          window_bytes += 4 * DATA_BYTES;
        end
      end
      members.delete(i);
    end
  endfunction

  task automatic test_uc2(longint unsigned run_cycles, longint unsigned window_cycles, bit judge,
                          bit [31:0] sched_ctrl = 32'h7);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int next_page[128];
    int erases_done[128];
    nfc_cmd erasing[128];
    nfc_cmd members[$];
    longint unsigned start;
    longint unsigned window_start;
    longint unsigned window_bytes;
    int window_programs;
    int failed;
    int batches;
    int groups;
    int next_erase;
    int erases;
    int parity_pages;
    int parity_end[2];
    bit parity_posted[2];
    real seconds;
    real gbps;

    // tPROG 300 us, tBERS 2 ms
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_prog = 120_000;
    cfg.t_bers = 800_000;
    fw.ltim[1] = 32'(cfg.t_prog);
    fw.ltim[2] = 32'(cfg.t_bers);
    fw.sq_log2[1] = 9;
    fw.cq_log2 = 9;
    fw.sched_ctrl = sched_ctrl;
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;

    start = cycle;
    window_start = start + run_cycles - window_cycles;
    window_bytes = 0;
    window_programs = 0;
    failed = 0;
    batches = 0;
    groups = 0;
    next_erase = 64;
    erases = 0;
    parity_pages = 0;
    perf.start("UC2", window_start, start + run_cycles);
    while (cycle < start + run_cycles) begin
      int group;
      int ctx_base;
      int dies[$];
      int parity_die;
      bit [31:0] free_mask;

      group = batches % 4;
      ctx_base = 4 * (group % 2);

      // The group's contexts must be free, and tags left for a whole batch.
      // A context reads free again only after q has fetched the PROG_PARITY
      // that closes it, so we also wait for SQ_HEAD of ring 1 to pass the
      // last parity page posted into these contexts. Before that fetch the
      // register can still show the contexts free.
      forever begin
        bit [31:0] head;
        int size;
        int unfetched;
        bit closed;
        uc2_retire(members, window_start, start + run_cycles, window_bytes, window_programs, failed);
        fw.read_reg(sq_reg(1, 'h14), head);
        fw.read_reg(R_XOR_CTX_FREE, free_mask);
        size = 1 << fw.sq_log2[1];
        unfetched = (fw.sq_tail[1] - int'(head[11:0]) + size) % size;
        closed = !parity_posted[group % 2] ||
                 unfetched <= (fw.sq_tail[1] - parity_end[group % 2] + size) % size;
        perf.wait_note = $sformatf("batch %0d waits for contexts %0d to %0d (XOR_CTX_FREE %02h), %0d descriptors of ring 1 unfetched, parity of these contexts %s, %0d commands pending",
                                   batches, ctx_base, ctx_base + 3, free_mask[7:0], unfetched,
                                   closed ? "fetched" : "not fetched", sb.pending.num());
        if (closed && ((free_mask >> ctx_base) & 32'hf) == 32'hf && sb.pending.num() <= 512 - 140) break;
        fw.wait_cycles(200);
      end
      for (int x = ctx_base; x < ctx_base + 4; x++) model.release_ctx(x);

      // Dies still erasing sit the stripe out, the last die takes the parity
      for (int j = 0; j < 32; j++) begin
        int die;
        die = uc2_die(group, j);
        if (erasing[die] != null && sb.pending.exists(erasing[die].cid)) continue;
        dies.push_back(die);
      end
      parity_die = dies.pop_back();

      foreach (dies[i]) begin
        int die;
        die = dies[i];
        for (int p = 0; p < 4; p++) begin
          nfc_cmd cmd;
          cmd = make_program(die / 16, (die % 16) / 2, die % 2, ((16'h40 + p) << 8) | next_page[die]);
          cmd.flags[FLAG_XOR] = 1'b1;
          cmd.xctx = ctx_base + p;
          fw.post(cmd);
          members.push_back(cmd);
        end
        next_page[die]++;
      end
      for (int p = 0; p < 4; p++) begin
        nfc_cmd cmd;
        cmd = fw.new_cmd(OP_PROG_PARITY, parity_die / 16, (parity_die % 16) / 2, parity_die % 2,
                         ((16'h40 + p) << 8) | next_page[parity_die], 4'hf);
        cmd.ring = 1;
        cmd.xctx = ctx_base + p;
        fw.post(cmd);
        parity_pages++;
      end
      parity_end[group % 2] = fw.sq_tail[1];
      parity_posted[group % 2] = 1'b1;
      next_page[parity_die]++;
      groups += dies.size() + 1;

      // One four-plane erase for every 64 four-plane program groups, on a
      // die of this batch, which then sits out the stripes until it is done
      while (groups >= next_erase) begin
        int die;
        die = dies[erases % dies.size()];
        for (int p = 0; p < 4; p++) begin
          nfc_cmd cmd;
          cmd = fw.new_cmd(OP_ERASE, die / 16, (die % 16) / 2, die % 2,
                           (16'h80 + 4 * erases_done[die] + p) << 8, 4'h0);
          fw.post(cmd);
          erasing[die] = cmd;
        end
        erases_done[die]++;
        erases++;
        next_erase += 64;
      end
      fw.doorbell(1);
      batches++;
    end
    uc2_retire(members, window_start, start + run_cycles, window_bytes, window_programs, failed);

    seconds = real'(window_cycles) * 2.5e-9;
    gbps = real'(window_bytes) / seconds / 1.0e9;
    $display("UC2 SCHED_CTRL %0h, %0d batches, %0d parity pages, %0d four-plane erases, %0d member programs failed",
             sched_ctrl, batches, parity_pages, erases, failed);
    $display("UC2 %0d member pages completed in the last %0d cycles", window_programs * 4, window_cycles);
    $display("UC2 user throughput %.2f GB/s over %.2f ms, %.1f %% of the %.2f GB/s bus bound, target %.2f GB/s: %s",
             gbps, seconds * 1.0e3, 100.0 * gbps / UC2_BUS_BOUND_GBPS, UC2_BUS_BOUND_GBPS, UC2_TARGET_GBPS,
             !judge ? "not judged at this scale" : (gbps >= UC2_TARGET_GBPS) ? "PASS" : "MISS");
    fw.wait_idle(2_000_000);
    perf.report_groups();
    sb.check_trace();
    uc_trace_data("UC2", sb.kept_trace, longint'(window_start), longint'(start + run_cycles));
    sb.kept_trace.delete();
    sb.keep_trace = 0;
  endtask

  // Use case 6: bring-up from random state. The RTL starts from random
  // register contents (built with --x-initial unique, run with
  // +verilator+rand+reset+2 and the seed), and each channel's PHY model gets
  // random per-bit skew windows. Every target is reset and its parameter
  // page read and checked in SDR, then the channels switch to NV-DDR3, train,
  // and carry programs and reads, and one channel is reset in the middle of
  // that traffic.
  localparam bit [31:0] UC6_DDR_FEATURE = 32'h0000_0020;

  // Well inside the tPROG (120,000 cycles) of the first programs
  localparam int UC6_RESET_DELAY = 20_000;

  task automatic test_uc6();
    bit good;
    bit [31:0] value;
    int reset_ch;
    int aborted;
    int others_failed;
    nfc_cmd params[$];
    nfc_cmd features[8];
    nfc_cmd programs[$];
    nfc_cmd on_channel[$];
    nfc_cmd reads[$];
    for (int c = 0; c < 8; c++) random_skew(c);
    fw.setup();
    fork
      fw.service();
    join_none

    for (int c = 0; c < 8; c++)
      for (int t = 0; t < 8; t++) fw.post(fw.new_cmd(OP_RESET, c, t, 0, 0, 4'h0));
    fw.doorbell(3);
    fw.wait_idle(400_000);

    for (int c = 0; c < 8; c++)
      for (int t = 0; t < 8; t++) begin
        nfc_cmd cmd;
        post_param_page(c, t, cmd);
        params.push_back(cmd);
      end
    fw.doorbell(3);
    fw.wait_idle(1_000_000);
    good = 1;
    foreach (params[i]) begin
      bit page_good;
      check_param_page(params[i], page_good);
      good &= page_good;
    end
    $display("UC6 parameter pages: %0d read, CRC and contents %s", params.size(), good ? "correct" : "wrong");

    switch_to_ddr();
    for (int c = 0; c < 8; c++) begin
      expect_trained_taps(c, 8'hff);
      expect_train_result(c, 8'hff, 8'h01, 8'h00);
      post_feature(OP_GET_FEAT, c, $urandom % 8, 0, 8'h01, 32'd0, features[c]);
    end
    fw.doorbell(3);
    fw.wait_idle(200_000);
    for (int c = 0; c < 8; c++) expect_feature(features[c], UC6_DDR_FEATURE);

    // Traffic on every channel
    for (int i = 0; i < 32; i++) begin
      int ch;
      int tgt;
      int lunsel;
      spread_lun(i * 5, ch, tgt, lunsel);
      void'(model.preload(ch, tgt, lunsel, 20'h02000 + i));
      reads.push_back(make_read(ch, tgt, lunsel, 20'h02000 + i, 4'($urandom % 15 + 1)));
      fw.post(reads[$]);
      spread_lun(i * 7 + 1, ch, tgt, lunsel);
      programs.push_back(make_program(ch, tgt, lunsel, 20'h02100 + i));
      fw.post(programs[$]);
    end
    ring_all();

    // Channel reset in mid-traffic. Its commands may end OK or ABORTED, and
    // every other command keeps its exact prediction.
    reset_ch = $urandom % 8;
    fw.wait_cycles(UC6_RESET_DELAY);
    foreach (sb.pending[cid]) begin
      nfc_cmd cmd;
      cmd = sb.pending[cid];
      if (cmd.ch != reset_ch) continue;
      cmd.status_set[ST_ABORTED] = 1;
      for (int k = 0; k < 4; k++) cmd.lenient[k] = 1;
      on_channel.push_back(cmd);
    end
    $display("[%0d] UC6 reset of channel %0d with %0d of its commands in flight", cycle, reset_ch,
             on_channel.size());
    fw.write_reg(R_CH0 + 16'(16 * reset_ch), 32'h1);
    holes_wait_channel_reset(reset_ch);
    fw.wait_idle(1_500_000);
    holes_retrain(reset_ch);

    aborted = 0;
    foreach (on_channel[i]) begin
      if (on_channel[i].got_status == ST_ABORTED) aborted++;
      if (on_channel[i].opcode == OP_PROGRAM && on_channel[i].got_status != ST_OK)
        model.forget_page(on_channel[i].lun(), on_channel[i].row);
    end
    others_failed = 0;
    foreach (programs[i]) if (programs[i].ch != reset_ch && programs[i].got_status != ST_OK) others_failed++;
    foreach (reads[i]) if (reads[i].ch != reset_ch && reads[i].got_status != ST_OK) others_failed++;
    $display("UC6 channel %0d reset: %0d of its %0d commands in flight aborted, %0d commands of the other channels not OK",
             reset_ch, aborted, on_channel.size(), others_failed);
    sb.check(aborted > 0, $sformatf("the reset of channel %0d aborted no command", reset_ch));
    sb.check(others_failed == 0, $sformatf("%0d commands of the other channels not OK", others_failed));

    // Read back, the reset channel included
    foreach (programs[i])
      if (programs[i].got_status == ST_OK)
        fw.post(make_read(programs[i].ch, programs[i].tgt, programs[i].lunsel, programs[i].row, 4'hf));
    for (int t = 0; t < 8; t++) begin
      void'(model.preload(reset_ch, t, 0, 20'h02200 + t));
      fw.post(make_read(reset_ch, t, 0, 20'h02200 + t, 4'hf));
    end
    fw.doorbell(0);
    fw.wait_idle(1_500_000);

    $display("UC6 seed %0d: %0d errors in %0d checks, %0d completions: %s", seed, sb.errors, sb.checks,
             sb.completed, (sb.errors == 0 && sb.pending.num() == 0) ? "PASS" : "FAIL");
  endtask

  // Use case 5: moves of pages on every LUN to a LUN of another channel, at
  // RBER 1e-3, then every destination read back. The helpers are in
  // tests_move.svh.
  localparam int UC5_MOVES_PER_LUN = 2;

  task automatic test_uc5();
    nfc_cmd moves[$];
    int errors_before;
    int beats;
    int unc;
    longint unsigned start;
    longint unsigned cycles;
    real gbps;
    mnf_nand_pkg::set_rber(1.0e-3);
    fw.sq_log2[0] = 9;
    fw.sq_log2[2] = 9;
    fw.cq_log2 = 9;
    bring_up();
    for (int lun = 0; lun < 128; lun++) begin
      for (int i = 0; i < UC5_MOVES_PER_LUN; i++) begin
        int dest_lun;
        int row;
        dest_lun = (lun + 16 * (3 + i) + 1) % 128;
        row = ((32 + i) << 8) | (lun % 256);
        void'(model.preload(lun / 16, (lun / 2) % 8, lun % 2, row));
        moves.push_back(make_move(move_lun(lun / 16, (lun / 2) % 8, lun % 2), row,
                                  move_lun(dest_lun / 16, (dest_lun / 2) % 8, dest_lun % 2),
                                  ((48 + i) << 8) | lun));
      end
    end
    errors_before = sb.errors;
    start = sb.cycle;
    foreach (moves[i]) fw.post(moves[i]);
    move_beats_start();
    fw.doorbell(2);
    fw.wait_idle(4_000_000);
    cycles = sb.cycle - start;
    beats = move_data_beats(moves.size());
    unc = 0;
    foreach (moves[i]) begin
      if (moves[i].got_status != ST_OK) unc++;
      fw.post(make_read(moves[i].dch, moves[i].dtgt, moves[i].dlunsel, moves[i].drow, 4'hf));
    end
    fw.doorbell(0);
    fw.wait_idle(4_000_000);
    gbps = real'(moves.size()) * 4.0 * real'(DATA_BYTES) / (real'(cycles) * 2.5);
    $display("UC5 %0d moves in %0d cycles (%.2f GB/s of user data relocated), %0d not OK, %0d AXI data beats, %0d errors in the completion, die and read-back checks: %s",
             moves.size(), cycles, gbps, unc, beats, sb.errors - errors_before,
             (unc == 0 && beats == 0 && sb.errors == errors_before) ? "PASS" : "FAIL");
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
      "uc1_cache_off", "uc1_groups_off", "uc1_both_off", "uc1_bf": begin
        use_ddr = 1;
        max_cycles = 2_000_000;
      end
      "uc3_64", "uc3_256", "uc3_512", "uc3_64_cache_prog_off", "uc3_256_cache_prog_off", "uc3_512_cache_prog_off": begin
        use_ddr = 1;
        max_cycles = 3_500_000;
      end
      "uc3_late_suspend": begin
        use_ddr = 1;
        max_cycles = 1_000_000;
      end
      "uc3_short": begin
        use_ddr = 1;
        max_cycles = 1_500_000;
      end
      "uc2": begin
        use_ddr = 1;
        max_cycles = 4_000_000;
      end
      "uc2_cache_prog_off": begin
        use_ddr = 1;
        max_cycles = 4_000_000;
      end
      "uc2_short": begin
        use_ddr = 1;
        max_cycles = 2_000_000;
      end
      "uc6": begin
        use_ddr = 0;
        max_cycles = 4_000_000;
      end
      "uc5": begin
        use_ddr = 1;
        max_cycles = 6_000_000;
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
      "uc1_cache_off": test_uc1(UC1_RUN_CYCLES, UC1_WINDOW_CYCLES, 1'b1, 32'h6);
      "uc1_groups_off": test_uc1(UC1_RUN_CYCLES, UC1_WINDOW_CYCLES, 1'b1, 32'h3);
      "uc1_both_off": test_uc1(UC1_RUN_CYCLES, UC1_WINDOW_CYCLES, 1'b1, 32'h2);
      "uc1_bf": test_uc1(UC1_RUN_CYCLES, UC1_WINDOW_CYCLES, 1'b0, 32'h7, UC1_BF_RBER, 1'b1);
      "uc3_64": test_uc3(64, UC3_RUN_CYCLES, UC3_WARM_CYCLES, 1'b1);
      "uc3_256": test_uc3(256, UC3_RUN_CYCLES, UC3_WARM_CYCLES, 1'b1);
      "uc3_512": test_uc3(512, UC3_RUN_CYCLES, UC3_WARM_CYCLES, 1'b1);
      "uc3_64_cache_prog_off": test_uc3(64, UC3_RUN_CYCLES, UC3_WARM_CYCLES, 1'b1, 32'h5);
      "uc3_256_cache_prog_off": test_uc3(256, UC3_RUN_CYCLES, UC3_WARM_CYCLES, 1'b1, 32'h5);
      "uc3_512_cache_prog_off": test_uc3(512, UC3_RUN_CYCLES, UC3_WARM_CYCLES, 1'b1, 32'h5);
      "uc3_late_suspend": test_uc3_late_suspend();
      "uc3_short": test_uc3(512, UC3_RUN_CYCLES / 4, 0, 1'b0);
      "uc2": test_uc2(UC2_RUN_CYCLES, UC2_WINDOW_CYCLES, 1'b1);
      "uc2_short": test_uc2(UC2_RUN_CYCLES / 4, UC2_WINDOW_CYCLES / 4, 1'b0);
      "uc2_cache_prog_off": test_uc2(UC2_RUN_CYCLES, UC2_WINDOW_CYCLES, 1'b1, 32'h5);
      "uc6": test_uc6();
      "uc5": test_uc5();
      default: found = 1'b0;
    endcase
  endtask

  // Use case 3: reads, four-plane program groups and four-plane erases in
  // the ratio E:P:R = 1:64:reads_per_64, suspend on, reads of one codeword

  class uc3_group;
    nfc_cmd members[4];
  endclass

  // Suspends, resumes and cache reads as the dies logged them
  function automatic void uc3_trace_counts(ref mnf_nand_pkg::mnf_nand_trace kept[$], input longint window_begin,
                                           input longint window_end, output int cache_reads, output int suspends,
                                           output int resumes);
    cache_reads = 0;
    suspends = 0;
    resumes = 0;
    foreach (kept[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = kept[i];
      if (entry.cycle < window_begin || entry.cycle >= window_end) continue;
      case (entry.kind)
        mnf_nand_pkg::TR_CACHE_READ: cache_reads++;
        mnf_nand_pkg::TR_SUSPEND: if (entry.text == "") suspends++;
        mnf_nand_pkg::TR_RESUME: if (entry.text == "") resumes++;
        default: ;
      endcase
    end
  endfunction

  // Data bytes per channel that the dies logged in their bursts, as a share
  // of the window's beats, beside the pins' classes
  function automatic void uc_trace_data(string label, ref mnf_nand_pkg::mnf_nand_trace kept[$],
                                        input longint window_begin, input longint window_end);
    longint unsigned bytes_in[8];
    longint unsigned bytes_out[8];
    real beats;
    for (int c = 0; c < 8; c++) begin
      bytes_in[c] = 0;
      bytes_out[c] = 0;
    end
    foreach (kept[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = kept[i];
      if (entry.start_cycle < window_begin || entry.start_cycle >= window_end) continue;
      if (entry.kind == mnf_nand_pkg::TR_DATA_IN) bytes_in[entry.channel] += longint'(entry.bytes);
      if (entry.kind == mnf_nand_pkg::TR_DATA_OUT) bytes_out[entry.channel] += longint'(entry.bytes);
    end
    beats = 4.0 * real'(window_end - window_begin);
    for (int c = 0; c < 8; c++)
      $display("%s die trace ch%0d: data input %.1f %%, data output %.1f %% of the window's beats", label, c,
               100.0 * real'(bytes_in[c]) / beats, 100.0 * real'(bytes_out[c]) / beats);
  endfunction

  task automatic test_uc3(int reads_per_64, longint unsigned run_cycles, longint unsigned warm_cycles, bit judge,
                          bit [31:0] sched_ctrl = 32'h7);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int rows[128][$];
    int next_page[128];
    bit writing[128];
    uc3_group groups[$];
    nfc_cmd reads_out[$];
    nfc_cmd erases_out[$];
    real latencies[$];
    longint unsigned start;
    longint unsigned window_start;
    longint unsigned write_bytes;
    int groups_posted;
    int reads_posted;
    int read_credit;
    int erase_groups;
    int bus_reads;
    real bus_own;
    real bus_share;
    real bus_data;
    real bus_worst;
    int bus_unshared;
    real monitor_ns;
    int bus_cache_reads;
    int suspends;
    int resumes;
    real p99;
    real gbps;
    real seconds;
    int index;
    int unfinished;
    write_bytes = 0;
    unfinished = 0;

    // Die times of use cases 1 and 2: tR 50 us, tPROG 300 us, tBERS 2 ms
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = 20_000;
    cfg.t_prog = 120_000;
    cfg.t_bers = 800_000;
    fw.ltim[0] = 32'(cfg.t_r);
    fw.ltim[1] = 32'(cfg.t_prog);
    fw.ltim[2] = 32'(cfg.t_bers);
    mnf_nand_pkg::set_rber(1.0e-3);
    axi_config::rd_lat_min = 40;
    axi_config::rd_lat_max = 400;
    axi_config::wr_lat_min = 40;
    axi_config::wr_lat_max = 400;
    fw.sq_log2[0] = 9;
    fw.sq_log2[1] = 9;
    fw.sq_log2[3] = 6;
    fw.cq_log2 = 10;
    fw.ctrl_value = 32'h7;
    fw.sched_ctrl = sched_ctrl;

    // Mixed-traffic firmware: a short minimum time, and enough suspends for
    // the dozen reads that reach a LUN during one erase at 1:64:512
    fw.susp_min_time = 24'd2000;
    fw.susp_max_count = 4'd15;
    fw.susp_reads = 4'd8;
    bring_up();

    // Read pages in blocks 0x200 to 0x203, programs from block 0x100, erases from 0x300
    for (int lun = 0; lun < 128; lun++) begin
      for (int i = 0; i < 4; i++) begin
        int row;
        row = ((12'h200 + i) << 8) + int'($urandom_range(0, 255));
        void'(model.preload(lun / 16, (lun / 2) % 8, lun % 2, row));
        rows[lun].push_back(row);
      end
      next_page[lun] = 0;
      writing[lun] = 0;
    end
    sb.check_trace();
    sb.keep_trace = 1;

    start = cycle;
    window_start = start + warm_cycles;
    perf.start("UC3", window_start, start + run_cycles);
    groups_posted = 0;
    reads_posted = 0;
    read_credit = 0;
    erase_groups = 0;
    while (cycle < start + run_cycles) begin
      int posted_writes;
      int posted_reads;

      // Retire finished groups
      for (int g = groups.size() - 1; g >= 0; g--) begin
        bit done;
        done = 1;
        foreach (groups[g].members[k]) if (sb.pending.exists(groups[g].members[k].cid)) done = 0;
        if (!done) continue;
        writing[groups[g].members[0].lun()] = 0;
        foreach (groups[g].members[k]) begin
          nfc_cmd cmd;
          cmd = groups[g].members[k];
          if (cmd.got_status == ST_OK && cmd.done_cycle >= window_start) write_bytes += 4 * DATA_BYTES;
        end
        groups.delete(g);
      end

      // Keep the writes saturated, with reads and erases in the mix's ratio
      posted_writes = 0;
      posted_reads = 0;
      while (groups.size() < UC3_GROUPS_IN_FLIGHT) begin
        int lun;
        uc3_group group;
        lun = $urandom_range(0, 127);
        while (writing[lun] || next_page[lun] > 255) lun = (lun + 1) % 128;
        group = new();
        for (int plane = 0; plane < 4; plane++) begin
          group.members[plane] = make_program(lun / 16, (lun / 2) % 8, lun % 2,
                                              ((12'h100 + plane) << 8) + next_page[lun]);
          fw.post(group.members[plane]);
        end
        next_page[lun]++;
        writing[lun] = 1;
        groups.push_back(group);
        groups_posted++;
        posted_writes++;
        read_credit += reads_per_64;
        while (read_credit >= 64) begin
          int read_lun;
          nfc_cmd cmd;
          read_credit -= 64;
          read_lun = $urandom_range(0, 127);
          cmd = make_read(read_lun / 16, (read_lun / 2) % 8, read_lun % 2, rows[read_lun][$urandom_range(0, 3)],
                          4'(1 << $urandom_range(0, 3)));
          fw.post(cmd);
          reads_out.push_back(cmd);
          reads_posted++;
          posted_reads++;
        end
        if (groups_posted % 64 == 0) begin
          int erase_lun;
          erase_lun = $urandom_range(0, 127);
          for (int plane = 0; plane < 4; plane++) begin
            nfc_cmd cmd;
            cmd = fw.new_cmd(OP_ERASE, erase_lun / 16, (erase_lun / 2) % 8, erase_lun % 2,
                             (12'h300 + 4 * erase_groups + plane) << 8, 4'h0);
            fw.post(cmd);
            erases_out.push_back(cmd);
          end
          erase_groups++;
        end
      end
      if (posted_reads != 0) fw.doorbell(0);
      if (posted_writes != 0) fw.doorbell(1);
      fw.wait_cycles(200);
    end

    // Figures first, so that a write that never completes still leaves them
    for (int waited = 0; waited < 400_000; waited += 1_000) begin
      bit reads_left;
      reads_left = 0;
      foreach (reads_out[i]) if (sb.pending.exists(reads_out[i].cid)) reads_left = 1;
      if (!reads_left) break;
      fw.wait_cycles(1_000);
    end
    foreach (groups[g])
      foreach (groups[g].members[k])
        if (groups[g].members[k].got_status == ST_OK && groups[g].members[k].done_cycle >= window_start &&
            groups[g].members[k].done_cycle < start + run_cycles)
          write_bytes += DATA_BYTES * 4;
    sb.check_trace();

    // Read completion latency of the reads posted after the warm-up
    foreach (reads_out[i]) begin
      nfc_cmd cmd;
      cmd = reads_out[i];
      if (cmd.submit_cycle < window_start || cmd.submit_cycle >= start + run_cycles) continue;
      if (sb.pending.exists(cmd.cid)) begin
        unfinished++;
        latencies.push_back(real'(cycle - cmd.submit_cycle) * 2.5e-3);
      end else begin
        latencies.push_back(real'(cmd.done_cycle - cmd.submit_cycle) * 2.5e-3);
      end
    end
    latencies.sort();
    index = (latencies.size() * 99 + 99) / 100 - 1;
    p99 = latencies.size() == 0 ? 0.0 : latencies[index < 0 ? 0 : index];
    seconds = real'(run_cycles - warm_cycles) * 2.5e-9;
    gbps = real'(write_bytes) / seconds / 1.0e9;
    uc3_trace_counts(sb.kept_trace, longint'(window_start), longint'(start + run_cycles), bus_cache_reads, suspends,
                     resumes);
    perf_pin_reads(longint'(window_start), longint'(start + run_cycles), bus_reads, bus_own, bus_share, bus_data,
                   bus_worst, bus_unshared);
    sb.kept_trace.delete();

    $display("UC3 1:64:%0d SCHED_CTRL %0h, %0d program groups, %0d reads, %0d erase groups posted over %0d cycles",
             reads_per_64, sched_ctrl, groups_posted, reads_posted, erase_groups, run_cycles);
    sb.check(latencies.size() != 0, "no read completed in the window");
    $display("UC3 1:64:%0d read completion latency p99 %.1f us over %0d reads (median %.1f us, worst %.1f us), target %.0f us: %s",
             reads_per_64, p99, latencies.size(), latencies.size() == 0 ? 0.0 : latencies[latencies.size() / 2],
             latencies.size() == 0 ? 0.0 : latencies[$], UC3_LATENCY_TARGET_US,
             !judge ? "not judged at this scale" : latencies.size() == 0 ? "NOT RUN" :
             (p99 > UC3_LATENCY_TARGET_US) ? "MISS" : (unfinished != 0) ? "NOT JUDGED" : "PASS");
    if (unfinished != 0)
      $display("UC3 1:64:%0d %0d reads had not completed 400,000 cycles after the run; their age so far is counted",
               reads_per_64, unfinished);
    $display("UC3 1:64:%0d write throughput %.2f GB/s over the last %.2f ms; target 70 %% of use case 2's figure, which is not measured, so the ratio is NOT JUDGED",
             reads_per_64, gbps, seconds * 1.0e3);
    // The monitor's figure with suspend and resume, for comparison
    monitor_ns = 0.0;
    if (perf.window_reads != 0) begin
      for (int k = PH_READ_CMD; k <= PH_RESUME; k++) monitor_ns += real'(perf.phase_cycles[k]);
      monitor_ns = 2.5 * monitor_ns / real'(perf.window_reads);
    end
    $display("UC3 1:64:%0d read bus time beside the data beats on the die pins: %.0f ns (own cycles %.0f ns, share of suspend and resume %.0f ns, worst %.0f ns, data %.0f ns) over %0d reads, perf monitor %.0f ns over %0d reads, budget %.0f ns: %s",
             reads_per_64, 2.5 * (bus_own + bus_share), 2.5 * bus_own, 2.5 * bus_share, 2.5 * bus_worst,
             2.5 * bus_data, bus_reads, monitor_ns, perf.window_reads, UC3_BUS_BUDGET_US * 1.0e3,
             !judge ? "not judged at this scale" : bus_reads == 0 ? "NOT RUN" :
             (2.5 * (bus_own + bus_share) <= UC3_BUS_BUDGET_US * 1.0e3) ? "PASS" : "MISS");
    $display("UC3 1:64:%0d pins: %0d cache reads on the dies left out, %0d reads in a suspension not yet resumed at the end, %.0f ns of suspends with no read sensed",
             reads_per_64, bus_cache_reads, bus_unshared, 2.5 * real'(pin_unshared));
    $display("UC3 1:64:%0d suspends %0d, resumes %0d", reads_per_64, suspends, resumes);
    fw.wait_idle(2_000_000);
  endtask

  // A SUSPEND that reaches the die less than tSUS before its program ends
  // suspends nothing. The read let through after SUSPENDED must still get
  // its own data once its tR has passed.
  task automatic test_uc3_late_suspend();
    localparam int CH = 7;
    localparam int TGT = 3;
    localparam int T_PROG = 20_000;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    int rows[$];
    nfc_cmd write;
    nfc_cmd reads[$];
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = 8_000;
    cfg.t_prog = T_PROG;
    fw.ltim[0] = 32'(cfg.t_r);
    fw.ltim[1] = 32'(T_PROG);
    fw.ctrl_value = 32'h7;
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();

    // The SUSPEND goes 1,500 cycles before the program ends, well inside the
    // die's 4,000-cycle tSUS
    susp_configure(T_PROG - 1_500, 1, 1, 4_000_000);
    void'(susp_preload(CH, TGT, 0, 12'h260, 2, rows));
    sb.check_trace();
    sb.keep_trace = 1;

    write = make_program(CH, TGT, 0, 20'h07c00);
    fw.post(write);
    fw.doorbell(1);

    // Reads of the same LUN once the program is in the array
    fw.wait_cycles(8_000);
    foreach (rows[i]) begin
      reads.push_back(make_read(CH, TGT, 0, rows[i], 4'(4 << i)));
      fw.post(reads[$]);
    end
    fw.doorbell(0);
    fw.wait_idle(400_000);
    sb.check_trace();

    $display("uc3_late_suspend: suspends %0d, resumes %0d, program done at %0d, reads done at %0d and %0d",
             susp_count(mnf_nand_pkg::TR_SUSPEND, CH, TGT, 0), susp_count(mnf_nand_pkg::TR_RESUME, CH, TGT, 0),
             write.done_cycle, reads[0].done_cycle, reads[1].done_cycle);
    sb.check(susp_count(mnf_nand_pkg::TR_SUSPEND, CH, TGT, 0) != 0, "no SUSPEND reached the die");
  endtask
