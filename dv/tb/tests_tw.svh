// Target-wide commands beside staged programs and cache chains, included into tb_top

  localparam longint TW_T_PROG = 20_000;
  localparam int TW_CHAIN = 4;
  localparam int TW_ROUND_LIMIT = 400_000;

  typedef enum int {
    TW_READ_ID,
    TW_GET_FEAT,
    TW_PARAM_PAGE
  } tw_kind_e;

  function automatic string tw_kind_name(tw_kind_e kind);
    case (kind)
      TW_READ_ID: return "READ_ID";
      TW_GET_FEAT: return "GET_FEAT";
      default: return "PARAM_PAGE";
    endcase
  endfunction

  function automatic mnf_nand_pkg::trace_kind_e tw_trace_kind(tw_kind_e kind);
    case (kind)
      TW_READ_ID: return mnf_nand_pkg::TR_READ_ID;
      TW_GET_FEAT: return mnf_nand_pkg::TR_GET_FEAT;
      default: return mnf_nand_pkg::TR_PARAM;
    endcase
  endfunction

  task automatic tw_post(tw_kind_e kind, int ch, int tgt, int lunsel, output nfc_cmd cmd);
    case (kind)
      TW_READ_ID: post_feature(OP_READ_ID, ch, tgt, lunsel, 8'h00, 32'd0, cmd);
      TW_GET_FEAT: post_feature(OP_GET_FEAT, ch, tgt, lunsel, 8'h82, 32'd0, cmd);
      default: begin
        cmd = fw.new_cmd(OP_PARAM_PAGE, ch, tgt, lunsel, 0, 4'h0);
        fw.attach_buffers(cmd);
        fw.post(cmd);
        cmd.status_set = 0;
        cmd.status_set[ST_OK] = 1;
      end
    endcase
  endtask

  // Data of a finished target-wide command against the die
  task automatic tw_check(tw_kind_e kind, nfc_cmd cmd, bit [31:0] feature_value);
    bit [63:0] data;
    bit found;
    bit good;
    sb.check(cmd.done_cycle != 0, $sformatf("%s: no completion", cmd.describe()));
    if (cmd.done_cycle == 0) return;
    case (kind)
      TW_READ_ID: begin
        data = completion_data(cmd, found);
        sb.check(cmd.got_status == ST_OK && found && data == fix_id_value(),
                 $sformatf("%s: status %02h, ID bytes %h, the die gives %h", cmd.describe(), cmd.got_status, data,
                           fix_id_value()));
      end
      TW_GET_FEAT: begin
        sb.check(cmd.got_status == ST_OK, $sformatf("%s: status %02h", cmd.describe(), cmd.got_status));
        expect_feature(cmd, feature_value);
      end
      default: check_param_page(cmd, good);
    endcase
  endtask

  // Cycle at which a command of a kind first reached a target after a cycle
  function automatic longint tw_die_cycle(tw_kind_e kind, int ch, int tgt, longint after);
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.kind == tw_trace_kind(kind) && entry.channel == ch && entry.target == tgt && entry.cycle > after)
        return entry.cycle;
    end
    return -1;
  endfunction

  // Confirm of a program row on the die, or -1
  function automatic longint tw_loaded_at(nfc_cmd cmd);
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (!(entry.kind inside {mnf_nand_pkg::TR_PROGRAM, mnf_nand_pkg::TR_CACHE_PROGRAM})) continue;
      if (entry.channel == cmd.ch && entry.target == cmd.tgt && entry.lun == cmd.lunsel && entry.row == 20'(cmd.row))
        return entry.cycle;
    end
    return -1;
  endfunction

  // Programs whose data sat in channel units at a cycle, from the first
  // fetch of their data to their confirm on the die
  function automatic int tw_staged_at(nfc_cmd programs[$], longint at);
    int held;
    held = 0;
    foreach (programs[i]) begin
      longint staged;
      longint loaded;
      staged = bound_staged_at(programs[i]);
      loaded = tw_loaded_at(programs[i]);
      if (staged >= 0 && staged <= at && (loaded < 0 || loaded > at)) held++;
    end
    return held;
  endfunction

  // Cache program chains on LUN 0 of targets 1 and 2 and cache read chains
  // on LUN 0 of targets 3 and 4, with plain programs on both LUNs of the
  // other four targets, all on one channel. Part way into the first page's
  // tPROG, PARAM_PAGEs and READ_IDs go to LUN 1 of the four chain targets.
  // A chain's next page stages while its target-wide command waits for the
  // page in the array, and seq then holds it, so two held pages fill all
  // eight channel units while each PARAM_PAGE also needs one for its data.
  // Every command must complete, with its data, in every round.
  task automatic test_tw_param_staged();
    localparam int ROUNDS = 4;
    int program_targets[2] = '{1, 2};
    int read_targets[2] = '{3, 4};
    int fill_targets[4] = '{0, 5, 6, 7};
    int ch;
    int reached;
    nfc_cmd written[$];
    mnf_nand_pkg::mnf_nand_cfg cfg;
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_prog = TW_T_PROG;
    fw.ltim[1] = 32'(TW_T_PROG);
    fw.sched_ctrl = 32'h3;
    ch = $urandom % 8;
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;
    bound_watch_ar();
    reached = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      nfc_cmd programs[$];
      nfc_cmd reads[$];
      nfc_cmd others[4];
      tw_kind_e kinds[4];
      int delay;
      longint posted;

      // Chains and fill programs under one doorbell
      foreach (program_targets[t])
        for (int page = 0; page < TW_CHAIN; page++)
          programs.push_back(make_program(ch, program_targets[t], 0, 20'h05000 + 16 * round + page));
      foreach (fill_targets[t])
        for (int lunsel = 0; lunsel < 2; lunsel++)
          programs.push_back(make_program(ch, fill_targets[t], lunsel, 20'h05000 + 16 * round));
      foreach (read_targets[t])
        for (int i = 0; i < TW_CHAIN; i++) begin
          void'(model.preload(ch, read_targets[t], 0, 20'h05800 + 16 * round + i));
          reads.push_back(make_read(ch, read_targets[t], 0, 20'h05800 + 16 * round + i, 4'hf));
        end
      foreach (programs[i]) fw.post(programs[i]);
      foreach (reads[i]) fw.post(reads[i]);
      ring_all();

      // Even rounds send two PARAM_PAGEs to the program chains
      delay = 2_000 + int'($urandom % 12_001);
      fw.wait_cycles(delay);
      kinds[0] = TW_PARAM_PAGE;
      kinds[1] = round[0] ? TW_READ_ID : TW_PARAM_PAGE;
      kinds[2] = round[0] ? TW_READ_ID : TW_PARAM_PAGE;
      kinds[3] = round[0] ? TW_PARAM_PAGE : TW_READ_ID;
      tw_post(kinds[0], ch, program_targets[0], 1, others[0]);
      tw_post(kinds[1], ch, program_targets[1], 1, others[1]);
      tw_post(kinds[2], ch, read_targets[0], 1, others[2]);
      tw_post(kinds[3], ch, read_targets[1], 1, others[3]);
      ring_all();
      posted = longint'(cycle);
      fw.wait_idle(TW_ROUND_LIMIT);
      sb.check_trace();

      // Completions, and how full the units were when each PARAM_PAGE polled
      foreach (others[i]) begin
        longint at;
        int held;
        tw_check(kinds[i], others[i], 32'd0);
        if (kinds[i] != TW_PARAM_PAGE) continue;
        at = tw_die_cycle(kinds[i], ch, others[i].tgt, posted - 1);
        held = at < 0 ? -1 : tw_staged_at(programs, at + longint'(cfg.t_param));
        $display("tw: round %0d, delay %0d, %s of target %0d on the die at %0d, %0d programs held units at its RDY",
                 round, delay, tw_kind_name(kinds[i]), others[i].tgt, at, held);
        if (held >= 2) reached++;
      end
      foreach (programs[i])
        sb.check(programs[i].got_status == ST_OK, $sformatf("%s: status %02h", programs[i].describe(),
                                                           programs[i].got_status));
      foreach (reads[i])
        sb.check(reads[i].got_status == ST_OK, $sformatf("%s: status %02h", reads[i].describe(),
                                                        reads[i].got_status));
      foreach (programs[i]) written.push_back(programs[i]);
      if (sb.pending.num() != 0) begin
        sb.error($sformatf("round %0d: %0d commands left without completion", round, sb.pending.num()));
        return;
      end
    end

    // Programmed pages read back through the model
    begin
      nfc_cmd checks[$];
      foreach (written[i]) begin
        checks.push_back(make_read(ch, written[i].tgt, written[i].lunsel, written[i].row, 4'hf));
        fw.post(checks[$]);
      end
      ring_all();
      fw.wait_idle(TW_ROUND_LIMIT);
      foreach (checks[i])
        sb.check(checks[i].got_status == ST_OK, $sformatf("%s: read-back status %02h", checks[i].describe(),
                                                         checks[i].got_status));
    end
    $display("tw: channel %0d, %0d PARAM_PAGE polls found two staged programs in the units", ch, reached);
    sb.check(reached > 0, "no PARAM_PAGE polled while two staged programs held the channel's units");
  endtask

  // Bound of a target-wide command posted beside an open cache read chain,
  // in cycles from its doorbell to its completion. A codeword takes 1,152
  // cycles on the NV-DDR3 bus, and a poll may land LTIM_POLL after the die
  // turns ready. The fetch, the completion write and the bus phases around
  // each step are given 2,000 cycles, which the channel document leaves out.
  function automatic longint tw_chain_bound(tw_kind_e kind, int codewords);
    mnf_nand_pkg::mnf_nand_cfg cfg;
    longint poll;
    longint page;
    longint rest;
    longint waiting;
    longint own;
    cfg = mnf_nand_pkg::nand_cfg();
    poll = longint'(fw.ltim[6]);
    page = 1_152 * longint'(codewords);

    // Two pages and one tR, with the 3Fh busy time, then one waiting read
    rest = 2 * page + longint'(fw.ltim[0]) + longint'(cfg.t_rcbsy) + 3 * poll;
    waiting = longint'(fw.ltim[0]) + poll + page;
    case (kind)
      TW_READ_ID: own = 0;
      TW_GET_FEAT: own = longint'(fw.ltim[3]) + poll;
      default: own = (longint'(cfg.t_param) > longint'(fw.ltim[0]) ? longint'(cfg.t_param) : longint'(fw.ltim[0])) +
                     poll + 768 / 4;
    endcase
    return 2_000 + rest + waiting + own;
  endfunction

  // A chain of TW_LONG reads on LUN 0, and a target-wide command of LUN 1
  // posted at a random point after its second 31h. The command must finish
  // within its bound, and the chain must be cut for it.
  localparam int TW_LONG = 12;

  task automatic tw_bound_round(tw_kind_e kind, int ch, int tgt, int row, int delay, bit [31:0] feature_value);
    nfc_cmd reads[$];
    nfc_cmd cmd;
    int first;
    int waited;
    longint first_cache;
    longint second_cache;
    longint posted;
    longint die_at;
    longint last_read;
    longint waited_total;
    longint bound;
    first = sb.kept_trace.size();
    for (int i = 0; i < TW_LONG; i++) begin
      void'(model.preload(ch, tgt, 0, row + i));
      reads.push_back(make_read(ch, tgt, 0, row + i, 4'h3));
      fw.post(reads[i]);
    end
    fw.doorbell(0);

    // Wait for the chain's second 31h
    second_cache = -1;
    for (waited = 0; second_cache < 0 && waited < 100_000; waited++) begin
      @(posedge clk);
      sb.check_trace();
      first_cache = fix_lun0_after(mnf_nand_pkg::TR_CACHE_READ, ch, tgt, first, -1);
      second_cache = fix_lun0_after(mnf_nand_pkg::TR_CACHE_READ, ch, tgt, first, first_cache);
    end
    sb.check(second_cache >= 0, $sformatf("rows %05h to %05h did not form a cache read chain", row,
                                          row + TW_LONG - 1));
    if (second_cache < 0) return;

    fw.wait_cycles(delay);
    tw_post(kind, ch, tgt, 1, cmd);
    ring_all();
    posted = longint'(cmd.submit_cycle);
    bound = tw_chain_bound(kind, 2);
    fw.wait_idle(TW_ROUND_LIMIT);
    sb.check_trace();

    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK, $sformatf("%s: chain read %0d status %02h", reads[i].describe(), i,
                                                      reads[i].got_status));
    tw_check(kind, cmd, feature_value);
    die_at = tw_die_cycle(kind, ch, tgt, posted - 1);
    last_read = fix2_lun0_row(ch, tgt, first, 20'(row + TW_LONG - 1));
    waited_total = cmd.done_cycle == 0 ? -1 : longint'(cmd.done_cycle) - posted;
    $display("tw: %s posted %0d cycles after the second 31h at %0d, on the die at %0d, done after %0d cycles, bound %0d",
             tw_kind_name(kind), delay, second_cache, die_at, waited_total, bound);
    sb.check(cmd.done_cycle != 0 && waited_total <= bound,
             $sformatf("%s took %0d cycles beside the chain, bound %0d", tw_kind_name(kind), waited_total, bound));
    sb.check(die_at >= 0 && last_read > die_at,
             $sformatf("%s at %0d waited for the whole chain, whose last read started at %0d", tw_kind_name(kind),
                       die_at, last_read));
  endtask

  // Each kind twice, at delays across the chain's first pages
  task automatic test_tw_chain_bound();
    int ch;
    int tgt;
    bit [31:0] feature_value;
    nfc_cmd cmd;
    ch = $urandom % 8;
    tgt = $urandom % 8;
    feature_value = $urandom;
    fw.sched_ctrl = 32'h1;
    bring_up();
    post_feature(OP_SET_FEAT, ch, tgt, 0, 8'h82, feature_value, cmd);
    fw.doorbell(3);
    fw.wait_idle(200_000);
    sb.check_trace();
    sb.keep_trace = 1;
    $display("tw: channel %0d target %0d", ch, tgt);

    for (int round = 0; round < 6; round++) begin
      tw_bound_round(tw_kind_e'(round % 3), ch, tgt, 20'h03c00 + 16 * round, int'($urandom % 6_000), feature_value);
      if (sb.pending.num() != 0) begin
        sb.error($sformatf("round %0d: %0d commands left without completion", round, sb.pending.num()));
        break;
      end
    end
  endtask

  function automatic bit tw_defaults(string name);
    case (name)
      "tw_param_staged": max_cycles = 3_000_000;
      "tw_chain_bound": max_cycles = 1_500_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic tw_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "tw_param_staged": test_tw_param_staged();
      "tw_chain_bound": test_tw_chain_bound();
      default: found = 1'b0;
    endcase
  endtask
