// Relocation tests, included into tb_top

  typedef struct {
    int ch;
    int tgt;
    int lunsel;
  } move_lun_t;

  function automatic nfc_cmd make_move(move_lun_t source, int row, move_lun_t dest, int drow);
    nfc_cmd cmd;
    cmd = fw.new_cmd(OP_MOVE, source.ch, source.tgt, source.lunsel, row, 4'hf);
    cmd.dch = dest.ch;
    cmd.dtgt = dest.tgt;
    cmd.dlunsel = dest.lunsel;
    cmd.drow = drow;
    return cmd;
  endfunction

  function automatic move_lun_t move_lun(int ch, int tgt, int lunsel);
    move_lun_t lun;
    lun.ch = ch;
    lun.tgt = tgt;
    lun.lunsel = lunsel;
    return lun;
  endfunction

  // AXI beats of a window in which only the given commands ran. Each
  // descriptor is two read beats and each completion entry one write beat,
  // so anything beyond that is data.
  int move_r_beats;
  int move_w_beats;

  function automatic void move_beats_start();
    move_r_beats = u_axi.r_beats;
    move_w_beats = u_axi.w_beats;
  endfunction

  function automatic int move_data_beats(int commands);
    int reads;
    int writes;
    reads = u_axi.r_beats - move_r_beats - 2 * commands;
    writes = u_axi.w_beats - move_w_beats - commands;
    sb.check(reads == 0 && writes == 0,
             $sformatf("%0d moves: %0d read and %0d write beats beside descriptors and completions",
                       commands, reads, writes));
    return reads + writes;
  endfunction

  // Moves posted together, then every destination read back
  task automatic move_batch(nfc_cmd moves[$]);
    foreach (moves[i]) fw.post(moves[i]);
    move_beats_start();
    fw.doorbell(2);
    fw.wait_idle(2_000_000);
    void'(move_data_beats(moves.size()));
    foreach (moves[i]) begin
      sb.check(moves[i].got_status == ST_OK, $sformatf("%s: move status %02h", moves[i].describe(),
                                                      moves[i].got_status));
      fw.post(make_read(moves[i].dch, moves[i].dtgt, moves[i].dlunsel, moves[i].drow, 4'hf));
    end
    fw.doorbell(0);
    fw.wait_idle(2_000_000);
  endtask

  // Posts one command and waits until it has been fetched, so that commands
  // of different rings are fetched in posting order
  task automatic move_post_fetched(nfc_cmd cmd);
    bit [31:0] head;
    int waited;
    fw.submit(cmd);
    waited = 0;
    do begin
      fw.read_reg(sq_reg(cmd.ring, 'h14), head);
      waited++;
    end while (int'(head[11:0]) != fw.sq_tail[cmd.ring] && waited < 1000);
    sb.check(int'(head[11:0]) == fw.sq_tail[cmd.ring], $sformatf("%s: not fetched", cmd.describe()));
  endtask

  // One move across channels and one within a channel
  task automatic test_move_channels();
    nfc_cmd moves[$];
    bring_up();
    void'(model.preload(1, 2, 0, 20'h04a11));
    void'(model.preload(6, 0, 1, 20'h04b27));
    moves.push_back(make_move(move_lun(1, 2, 0), 20'h04a11, move_lun(5, 3, 1), 20'h05a00));
    moves.push_back(make_move(move_lun(6, 0, 1), 20'h04b27, move_lun(2, 7, 0), 20'h05b01));
    move_batch(moves);
  endtask

  task automatic test_move_within_channel();
    nfc_cmd moves[$];
    bring_up();
    void'(model.preload(3, 1, 0, 20'h06a10));
    void'(model.preload(3, 5, 0, 20'h06b20));
    moves.push_back(make_move(move_lun(3, 1, 0), 20'h06a10, move_lun(3, 4, 1), 20'h07a00));
    // the other LUN of the same target
    moves.push_back(make_move(move_lun(3, 5, 0), 20'h06b20, move_lun(3, 5, 1), 20'h07b00));
    move_batch(moves);
  endtask

  // Moves in both directions between two LUNs, more than there are
  // relocation slots, so later moves wait for a slot while the destination
  // programs of earlier ones sit at the head of both write lists
  task automatic move_crossed(move_lun_t x, move_lun_t y, int row_base);
    nfc_cmd moves[$];
    bring_up();
    for (int i = 0; i < 6; i++) begin
      move_lun_t source;
      move_lun_t dest;
      source = (i % 2 == 0) ? x : y;
      dest = (i % 2 == 0) ? y : x;
      void'(model.preload(source.ch, source.tgt, source.lunsel, row_base + i));
      moves.push_back(make_move(source, row_base + i, dest, row_base + 16 + i));
    end
    move_batch(moves);
  endtask

  // Moves and host programs into one block of one LUN, fetched alternately.
  // The die must see the block's programs in fetch order.
  task automatic test_move_host_writes();
    move_lun_t dest;
    move_lun_t source;
    nfc_cmd posted[$];
    int block_row;
    int rows[$];
    dest = move_lun(2, 3, 0);
    source = move_lun(6, 2, 1);
    block_row = 20'h1a300;
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;
    for (int page = 0; page < 8; page++) begin
      nfc_cmd cmd;
      if (page % 3 == 1) begin
        void'(model.preload(source.ch, source.tgt, source.lunsel, 20'h09000 + page));
        cmd = make_move(source, 20'h09000 + page, dest, block_row + page);
      end else begin
        cmd = make_program(dest.ch, dest.tgt, dest.lunsel, block_row + page);
      end
      move_post_fetched(cmd);
      posted.push_back(cmd);
    end
    fw.wait_idle(2_000_000);
    sb.check_trace();

    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.channel != dest.ch || entry.target != dest.tgt || entry.lun != dest.lunsel) continue;
      if (entry.kind != mnf_nand_pkg::TR_PROGRAM && entry.kind != mnf_nand_pkg::TR_PROGRAM_MP &&
          entry.kind != mnf_nand_pkg::TR_CACHE_PROGRAM)
        continue;
      if ((entry.row & 20'hfff00) == block_row) rows.push_back(int'(entry.row));
    end
    sb.check(rows.size() == posted.size(), $sformatf("die programmed %0d pages of the block, %0d posted",
                                                     rows.size(), posted.size()));
    foreach (rows[i]) begin
      sb.check(rows[i] == block_row + i, $sformatf("program %0d of the block went to row %05h, fetch order gives %05h",
                                                   i, rows[i], block_row + i));
    end

    foreach (posted[i]) begin
      sb.check(posted[i].got_status == ST_OK, $sformatf("%s: status %02h", posted[i].describe(),
                                                       posted[i].got_status));
      fw.post(make_read(dest.ch, dest.tgt, dest.lunsel, block_row + i, 4'hf));
    end
    fw.doorbell(0);
    fw.wait_idle(2_000_000);
  endtask

  // A source that fails every recovery step completes UNCORR and programs
  // nothing, and a good move then takes the same destination page
  task automatic test_move_uncorrectable();
    nfc_cmd bad;
    nfc_cmd good;
    nfc_cmd moves[$];
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    void'(model.preload(4, 1, 1, 20'h0c010));
    mnf_nand_pkg::set_page_rber_scale(4, 1, 1, 20'h0c010, 40.0);
    bad = make_move(move_lun(4, 1, 1), 20'h0c010, move_lun(0, 6, 0), 20'h0d000);
    fw.post(bad);
    move_beats_start();
    fw.doorbell(2);
    fw.wait_idle(2_000_000);
    void'(move_data_beats(1));
    sb.check(bad.got_status == ST_UNCORR, $sformatf("%s: status %02h, expected UNCORR", bad.describe(),
                                                    bad.got_status));

    void'(model.preload(4, 1, 1, 20'h0c011));
    good = make_move(move_lun(4, 1, 1), 20'h0c011, move_lun(0, 6, 0), 20'h0d000);
    moves.push_back(good);
    move_batch(moves);
  endtask

  function automatic bit move_defaults(string name);
    case (name)
      "move_channels", "move_within_channel", "move_crossed_luns", "move_crossed_channels",
      "move_host_writes", "move_uncorrectable": begin
        use_ddr = 1;
        max_cycles = 1_500_000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic move_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "move_channels": test_move_channels();
      "move_within_channel": test_move_within_channel();
      "move_crossed_luns": move_crossed(move_lun(4, 2, 0), move_lun(4, 6, 1), 20'h08a00);
      "move_crossed_channels": move_crossed(move_lun(0, 1, 0), move_lun(7, 3, 1), 20'h08b00);
      "move_host_writes": test_move_host_writes();
      "move_uncorrectable": test_move_uncorrectable();
      default: found = 1'b0;
    endcase
  endtask
