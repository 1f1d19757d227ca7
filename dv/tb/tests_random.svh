// Constrained-random traffic and read latency tests, included into tb_top

  // Blocks 4g to 4g+3 form plane group g. Random writes use groups 16 to 18 of
  // every LUN and preloaded pages sit in group 8, which is never written.
  localparam int RANDOM_FIRST_GROUP = 16;
  localparam int RANDOM_GROUPS = 3;
  localparam int RANDOM_PRELOAD_GROUP = 8;
  localparam int RANDOM_PRELOAD_PAGES = 2;

  nfc_cmd random_live[$];
  int random_next_page[int];
  int random_written[int][$];
  int random_mask_next;
  int random_reads;
  int random_programs;
  int random_erases;
  int random_group_posts;
  int random_same_ring_reads;
  int random_ring_posts[4];
  bit random_lun_seen[128];
  bit random_mask_seen[16];
  int random_die_groups[3];

  function automatic int random_block_key(int lun, int block);
    return (lun << 12) | block;
  endfunction

  function automatic void random_lun_address(int lun, output int ch, output int tgt, output int lunsel);
    ch = lun / 16;
    tgt = (lun / 2) % 8;
    lunsel = lun % 2;
  endfunction

  // Drops commands that have completed
  function automatic void random_prune();
    nfc_cmd kept[$];
    foreach (random_live[i]) if (sb.pending.exists(random_live[i].cid)) kept.push_back(random_live[i]);
    random_live = kept;
  endfunction

  // Commands whose outcome would depend on the fetch order are never posted.
  // A write waits for every read of its block, because a read fetched first
  // may see either data, and for writes of its block in other rings. A read
  // waits only for writes of its block in other rings.
  function automatic bit random_conflict(int lun, int block, bit write, int ring);
    foreach (random_live[i]) begin
      nfc_cmd other;
      bit other_write;
      other = random_live[i];
      if (!sb.pending.exists(other.cid)) continue;
      if (other.lun() != lun || (other.row >> 8) != block) continue;
      other_write = other.opcode != OP_READ;
      if (write && !other_write) return 1;
      if ((write || other_write) && other.ring != ring) return 1;
    end
    return 0;
  endfunction

  function automatic bit [3:0] random_mask();
    bit [3:0] mask;
    if ($urandom % 2) mask = 4'(random_mask_next++ % 15 + 1);
    else mask = 4'($urandom % 15 + 1);
    random_mask_seen[mask] = 1;
    return mask;
  endfunction

  task automatic random_post(nfc_cmd cmd, int ring);
    cmd.ring = ring;
    fw.post(cmd);
    random_live.push_back(cmd);
    random_ring_posts[ring]++;
    random_lun_seen[cmd.lun()] = 1;
    case (cmd.opcode)
      OP_READ: random_reads++;
      OP_PROGRAM: random_programs++;
      OP_ERASE: random_erases++;
      default: ;
    endcase
  endtask

  // Row of a read on a LUN: a page written earlier, a preloaded page or a
  // page that was never written
  function automatic int random_read_row(int lun);
    int pick;
    pick = $urandom % 100;
    if (pick < 50 && random_written.exists(lun) && random_written[lun].size() != 0)
      return random_written[lun][$urandom % random_written[lun].size()];
    if (pick < 85)
      return ((4 * RANDOM_PRELOAD_GROUP + $urandom % 4) << 8) | ($urandom % RANDOM_PRELOAD_PAGES);
    return ((4 * (RANDOM_FIRST_GROUP + $urandom % RANDOM_GROUPS) + $urandom % 4) << 8) | (200 + $urandom % 56);
  endfunction

  // One read, ring 0 or 2
  task automatic random_single_read(int lun);
    int ch;
    int tgt;
    int lunsel;
    int row;
    int ring;
    random_lun_address(lun, ch, tgt, lunsel);
    row = random_read_row(lun);
    ring = ($urandom % 5 == 0) ? 2 : 0;
    if (random_conflict(lun, row >> 8, 0, ring)) return;
    random_post(make_read(ch, tgt, lunsel, row, random_mask()), ring);
    fw.doorbell(ring);
  endtask

  // Reads of one page on two to four planes, posted back to back so that
  // they can go to the die as one group
  task automatic random_group_read(int lun);
    int ch;
    int tgt;
    int lunsel;
    int group;
    int page;
    int count;
    int ring;
    int first_plane;
    random_lun_address(lun, ch, tgt, lunsel);
    if ($urandom % 2) begin
      group = RANDOM_PRELOAD_GROUP;
      page = $urandom % RANDOM_PRELOAD_PAGES;
    end else begin
      group = RANDOM_FIRST_GROUP + $urandom % RANDOM_GROUPS;
      page = $urandom % 4;
    end
    count = 2 + $urandom % 3;
    ring = ($urandom % 4 == 0) ? 2 : 0;
    first_plane = $urandom % 4;
    for (int p = 0; p < count; p++)
      if (random_conflict(lun, 4 * group + (first_plane + p) % 4, 0, ring)) return;
    for (int p = 0; p < count; p++)
      random_post(make_read(ch, tgt, lunsel, ((4 * group + (first_plane + p) % 4) << 8) | page,
                            random_mask()), ring);
    random_group_posts++;
    fw.doorbell(ring);
  endtask

  // Programs of one page on one to four planes of a group, ring 1 or 3. With
  // read_back a read of the first page follows in the same ring.
  task automatic random_program(int lun, int planes, bit read_back);
    int ch;
    int tgt;
    int lunsel;
    int group;
    int ring;
    int page;
    int blocks[$];
    int first_plane;
    nfc_cmd first;
    random_lun_address(lun, ch, tgt, lunsel);
    group = RANDOM_FIRST_GROUP + $urandom % RANDOM_GROUPS;
    ring = ($urandom % 4 == 0) ? 3 : 1;
    first_plane = $urandom % 4;
    for (int p = 0; p < planes; p++) blocks.push_back(4 * group + (first_plane + p) % 4);
    page = 0;
    foreach (blocks[i]) begin
      int key;
      if (random_conflict(lun, blocks[i], 1, ring)) return;
      key = random_block_key(lun, blocks[i]);
      if (random_next_page.exists(key) && random_next_page[key] > page) page = random_next_page[key];
    end
    // Pages from 200 up are kept for reads of never-written pages
    if (page >= 200) return;
    foreach (blocks[i]) begin
      nfc_cmd cmd;
      cmd = make_program(ch, tgt, lunsel, (blocks[i] << 8) | page);
      random_post(cmd, ring);
      random_next_page[random_block_key(lun, blocks[i])] = page + 1;
      random_written[lun].push_back(cmd.row);
      if (i == 0) first = cmd;
    end
    if (planes > 1) random_group_posts++;
    if (read_back) begin
      random_post(make_read(ch, tgt, lunsel, first.row, random_mask()), ring);
      random_same_ring_reads++;
    end
    fw.doorbell(ring);
  endtask

  // Erase of one block, or of every plane of a group as one group
  task automatic random_erase(int lun);
    int ch;
    int tgt;
    int lunsel;
    int group;
    int ring;
    int blocks[$];
    random_lun_address(lun, ch, tgt, lunsel);
    group = RANDOM_FIRST_GROUP + $urandom % RANDOM_GROUPS;
    ring = ($urandom % 4 == 0) ? 3 : 1;
    if ($urandom % 2) blocks = '{4 * group, 4 * group + 1, 4 * group + 2, 4 * group + 3};
    else blocks.push_back(4 * group + $urandom % 4);
    foreach (blocks[i]) if (random_conflict(lun, blocks[i], 1, ring)) return;
    foreach (blocks[i]) begin
      random_post(fw.new_cmd(OP_ERASE, ch, tgt, lunsel, (blocks[i] << 8) | ($urandom % 256), 4'h0),
                  ring);
      random_next_page[random_block_key(lun, blocks[i])] = 0;
    end
    if (blocks.size() > 1) random_group_posts++;
    fw.doorbell(ring);
  endtask

  function automatic void random_stress();
    case ($urandom % 4)
      0: axi_config::set_stress(100, 8, 40);
      1: axi_config::set_stress(70, 16, 120);
      2: axi_config::set_stress(40 + $urandom % 40, 8, 300);
      default: axi_config::set_stress(85, 40 + $urandom % 100, 200 + $urandom % 200);
    endcase
  endfunction

  // Mixed reads, programs, erases and plane groups over every LUN and ring,
  // with AXI back-pressure and latency changing during the run
  task automatic test_random_mix();
    int steps;
    int window;
    random_stress();
    sb.keep_trace = 1;
    if ($test$plusargs("hang_trace")) begin
      fork
        hang_watch();
      join_none
    end
    bring_up();
    for (int lun = 0; lun < 128; lun++) begin
      int ch;
      int tgt;
      int lunsel;
      random_lun_address(lun, ch, tgt, lunsel);
      for (int plane = 0; plane < 4; plane++)
        for (int page = 0; page < RANDOM_PRELOAD_PAGES; page++)
          void'(model.preload(ch, tgt, lunsel, ((4 * RANDOM_PRELOAD_GROUP + plane) << 8) | page));
    end
    random_mask_next = $urandom % 15;
    steps = 200 * scale;
    window = 24 + $urandom % 40;

    for (int step = 0; step < steps; step++) begin
      int lun;
      int kind;
      // The first 128 steps visit every LUN once, in a shuffled order
      lun = (step < 128) ? (step * 37 + 11) % 128 : $urandom % 128;
      kind = $urandom % 100;
      if (kind < 34) random_single_read(lun);
      else if (kind < 46) random_group_read(lun);
      else if (kind < 64) random_program(lun, 1, 0);
      else if (kind < 80) random_program(lun, 2 + $urandom % 3, 0);
      else if (kind < 88) random_program(lun, 1, 1);
      else random_erase(lun);

      if (step % 50 == 49) random_stress();
      random_prune();
      while (random_live.size() >= window) begin
        fw.wait_cycles(100);
        random_prune();
      end
      if ($urandom % 4 == 0) fw.wait_cycles($urandom % 300);
    end
    fw.wait_idle(max_cycles);
    sb.check_trace();
    foreach (sb.kept_trace[i]) begin
      case (sb.kept_trace[i].kind)
        mnf_nand_pkg::TR_READ_MP: random_die_groups[0]++;
        mnf_nand_pkg::TR_PROGRAM_MP: random_die_groups[1]++;
        mnf_nand_pkg::TR_ERASE_MP: random_die_groups[2]++;
        default: ;
      endcase
    end

    $display("random_mix: die saw %0d queued plane reads, %0d queued plane programs, %0d queued plane erases",
             random_die_groups[0], random_die_groups[1], random_die_groups[2]);
    $display("random_mix: %0d reads (%0d behind a program in its ring), %0d programs, %0d erases, %0d plane groups, rings %0d %0d %0d %0d",
             random_reads, random_same_ring_reads, random_programs, random_erases, random_group_posts,
             random_ring_posts[0], random_ring_posts[1], random_ring_posts[2], random_ring_posts[3]);
    foreach (random_ring_posts[r]) sb.check(random_ring_posts[r] > 0, $sformatf("ring %0d carried no command", r));
    for (int m = 1; m < 16; m++) sb.check(random_mask_seen[m], $sformatf("no read with mask %h", m));
    for (int lun = 0; lun < 128; lun++) sb.check(random_lun_seen[lun], $sformatf("LUN %0d saw no command", lun));
    sb.check(random_group_posts > 0 && random_erases > 0 && random_same_ring_reads > 0,
             "a command kind of the mix was never posted");
    sb.check(random_die_groups[0] > 0 && random_die_groups[1] > 0,
             "no multi-plane read or program reached the dies");
  endtask

  // Read latency behind a stream of programs on one LUN.
  //
  // Reads may wait only for the programs and erases of their LUN fetched
  // before them. The bound of one read, in cycles, is therefore
  //
  //   FIXED + programs_before * PROGRAM + (reads_before + 1) * READ
  //
  // where programs_before and reads_before count the commands of the LUN that
  // were posted earlier and had not completed when the read was posted. At
  // four bytes a cycle in NV-DDR3, and with the die times of this testbench:
  //
  //   PROGRAM = staging 2,000 (528 AXI beats of data and metadata, latency
  //             and the encoder) + data input 18,432 / 4 = 4,608 + commands
  //             and tADL 400 + tPROG 6,000 + one poll interval 200 + status
  //             100, rounded up to 13,500
  //   READ    = commands 200 + tR 2,000 + poll 200 + status 100 + one
  //             codeword out 4,608 / 4 = 1,152 + decode 1,000 + 144 AXI
  //             beats and the B response 350, rounded up to 5,000
  //   FIXED   = doorbell and fetch 200 + completion write 100 + COAL_TIMER
  //             400 + the firmware's interrupt service 300 = 1,000
  //
  // Every program goes to a new block, so after eight of them the LUN has
  // more writes than hazard entries. The stream keeps twelve programs
  // outstanding, so a read that also waits for programs fetched after it
  // waits for the rest of the stream and breaks the bound.
  localparam int LATENCY_PROGRAM = 13_500;
  localparam int LATENCY_READ = 5_000;
  localparam int LATENCY_FIXED = 1_000;

  task automatic test_read_latency();
    int ch;
    int tgt;
    int lunsel;
    int total;
    int window;
    nfc_cmd programs[$];
    nfc_cmd reads[$];
    int bound[$];
    int worst;
    int over;
    ch = 5;
    tgt = 3;
    lunsel = 1;
    bring_up();
    for (int page = 0; page < 8; page++) void'(model.preload(ch, tgt, lunsel, 20'h02000 | page));
    total = 36 * scale;
    window = 12;

    for (int i = 0; i < total; i++) begin
      int outstanding;
      do begin
        outstanding = 0;
        foreach (programs[k]) if (sb.pending.exists(programs[k].cid)) outstanding++;
        if (outstanding >= window) fw.wait_cycles(50);
      end while (outstanding >= window);

      // Block 0x100 + 4i keeps plane 0 and differs in row bits 19:10, so the
      // programs never group
      programs.push_back(make_program(ch, tgt, lunsel, ((20'h100 + 4 * i) << 8)));
      fw.submit(programs[$]);

      if (i >= window / 2 && i % 3 == 0 && i < total - 2) begin
        int programs_before;
        int reads_before;
        nfc_cmd read;
        programs_before = 0;
        reads_before = 0;
        foreach (programs[k]) if (sb.pending.exists(programs[k].cid)) programs_before++;
        foreach (reads[k]) if (sb.pending.exists(reads[k].cid)) reads_before++;
        read = make_read(ch, tgt, lunsel, 20'h02000 | (i % 8), 4'(1 << (i % 4)));
        fw.submit(read);
        reads.push_back(read);
        bound.push_back(LATENCY_FIXED + programs_before * LATENCY_PROGRAM +
                        (reads_before + 1) * LATENCY_READ);
      end
    end
    fw.wait_idle(max_cycles);

    worst = 0;
    over = 0;
    foreach (reads[k]) begin
      int latency;
      if (reads[k].done_cycle == 0) continue;
      latency = int'(reads[k].done_cycle - reads[k].submit_cycle);
      if (latency > worst) worst = latency;
      if (latency > bound[k]) over++;
      sb.check(latency <= bound[k], $sformatf("%s: completed %0d cycles after its post, bound %0d",
                                              reads[k].describe(), latency, bound[k]));
    end
    $display("read_latency: %0d reads behind %0d programs, longest wait %0d cycles, %0d over their bound",
             reads.size(), programs.size(), worst, over);
  endtask

  function automatic bit random_defaults(string name);
    case (name)
      "random_mix": begin
        // Every erased page read takes the single soft region for three
        // reads and a min-sum decode, about 14,000 cycles each, so the
        // recoveries alone can outlast 1.5 M cycles
        max_cycles = 3_000_000;
        use_ddr = 1;
      end
      "read_latency": begin
        max_cycles = 1_500_000;
        use_ddr = 1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic random_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "random_mix": test_random_mix();
      "read_latency": test_read_latency();
      default: found = 1'b0;
    endcase
  endtask
