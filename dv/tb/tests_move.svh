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

  // Copy-back opcodes latched by each channel's targets, counted from the pins
  int move_copy_reads[8][8];
  int move_copy_programs[8][8];
  logic [7:0] move_we_last;
  logic [7:0] move_cle_last;
  logic [7:0] move_dq_last[8];

  always @(posedge clk) begin
    for (int c = 0; c < 8; c++) begin
      int target;
      target = -1;
      for (int t = 0; t < 8; t++) if (!phy_ce_n[8*c+t]) target = t;
      for (int b = 0; b < 4; b++) begin
        logic we_before;
        logic cle_before;
        logic [7:0] dq_before;
        we_before = (b == 0) ? move_we_last[c] : phy_we_n[4*c+b-1];
        cle_before = (b == 0) ? move_cle_last[c] : phy_cle[4*c+b-1];
        dq_before = (b == 0) ? move_dq_last[c] : phy_dq_out[32*c+8*(b-1)+:8];
        // the die latches on the rise of WE_n, so the byte is the one before it
        if (rst_n && target >= 0 && we_before === 1'b0 && phy_we_n[4*c+b] && cle_before) begin
          if (dq_before == 8'h35) move_copy_reads[c][target]++;
          if (dq_before == 8'h85) move_copy_programs[c][target]++;
        end
      end
      move_we_last[c] = phy_we_n[4*c+3];
      move_cle_last[c] = phy_cle[4*c+3];
      move_dq_last[c] = phy_dq_out[32*c+24+:8];
    end
  end

  // Two moves on one LUN with correctable errors in both sources. The first
  // stays in its plane and must use copy-back, the second changes plane and
  // must use the ordinary read and program. Between the 35h and the 85h the
  // LUN must see no other array command.
  task automatic test_move_copyback();
    localparam int CH = 2;
    localparam int TGT = 3;
    localparam int LUNSEL = 0;
    move_lun_t lun;
    nfc_cmd moves[$];
    int copy_read;
    int copy_program;
    int plain_read;
    int plain_program;
    lun = move_lun(CH, TGT, LUNSEL);
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;
    foreach (move_copy_reads[c, t]) begin
      move_copy_reads[c][t] = 0;
      move_copy_programs[c][t] = 0;
    end

    void'(model.preload(CH, TGT, LUNSEL, 20'h04a10));
    void'(model.preload(CH, TGT, LUNSEL, 20'h04a11));
    // blocks 0x4a and 0x4e are both in plane 2, block 0x4f in plane 3
    moves.push_back(make_move(lun, 20'h04a10, lun, 20'h04e05));
    moves.push_back(make_move(lun, 20'h04a11, lun, 20'h04f06));
    move_batch(moves);
    sb.check_trace();

    sb.check(move_copy_reads[CH][TGT] == 1 && move_copy_programs[CH][TGT] == 1,
             $sformatf("target %0d of channel %0d latched %0d 35h and %0d 85h, expected one each", TGT, CH,
                       move_copy_reads[CH][TGT], move_copy_programs[CH][TGT]));

    copy_read = -1;
    copy_program = -1;
    plain_read = -1;
    plain_program = -1;
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.channel != CH || entry.target != TGT || entry.lun != LUNSEL) continue;
      case (entry.kind)
        mnf_nand_pkg::TR_COPYBACK_READ: if (entry.row == 20'h04a10 && copy_read < 0) copy_read = i;
        mnf_nand_pkg::TR_READ: if (entry.row == 20'h04a11 && plain_read < 0) plain_read = i;
        mnf_nand_pkg::TR_COPYBACK_PROGRAM: if (entry.row == 20'h04e05) copy_program = i;
        mnf_nand_pkg::TR_PROGRAM: if (entry.row == 20'h04f06) plain_program = i;
        default: ;
      endcase
    end
    sb.check(copy_read >= 0 && copy_program > copy_read,
             $sformatf("copy-back read of 04a10 at trace entry %0d, program of 04e05 at %0d", copy_read,
                       copy_program));
    sb.check(plain_read >= 0 && plain_program > plain_read,
             $sformatf("plain read of 04a11 at trace entry %0d, program of 04f06 at %0d", plain_read,
                       plain_program));
    if (copy_read >= 0 && copy_program > copy_read) begin
      for (int i = copy_read + 1; i < copy_program; i++) begin
        mnf_nand_pkg::mnf_nand_trace entry;
        entry = sb.kept_trace[i];
        if (entry.channel != CH || entry.target != TGT || entry.lun != LUNSEL) continue;
        sb.check(!(entry.kind inside {mnf_nand_pkg::TR_READ, mnf_nand_pkg::TR_READ_MP,
                                      mnf_nand_pkg::TR_COPYBACK_READ, mnf_nand_pkg::TR_CACHE_READ,
                                      mnf_nand_pkg::TR_CACHE_END, mnf_nand_pkg::TR_PROGRAM,
                                      mnf_nand_pkg::TR_PROGRAM_MP, mnf_nand_pkg::TR_CACHE_PROGRAM,
                                      mnf_nand_pkg::TR_ERASE, mnf_nand_pkg::TR_ERASE_MP,
                                      mnf_nand_pkg::TR_LUN_SET_FEAT}),
                 $sformatf("%s of row %05h between the copy-back read and program", entry.kind.name(), entry.row));
      end
    end
  endtask

  // Source pages whose best read level sits 6 above the default, so every
  // failing codeword fails at ladder level 0 and passes at level 1
  localparam int MOVE_DRIFT = 6;

  // A weak source fixed by the ladder. The first move stays in its plane and
  // would use copy-back, but its recovery reads reach the LUN between the
  // source read and the program, so it must program with 80h-10h.
  task automatic test_move_rcv_ladder();
    move_lun_t lun;
    move_lun_t far_source;
    nfc_cmd moves[$];
    bit [3:0] weak_same;
    bit [3:0] weak_far;
    int failing;
    rec_model rec;
    rec = rec_model::get();
    lun = move_lun(2, 3, 0);
    far_source = move_lun(1, 4, 1);
    mnf_nand_pkg::set_rber(1e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h1, '{-MOVE_DRIFT, MOVE_DRIFT}, 8'h89);
    weak_same = rr_weak_page(lun.ch, lun.tgt, lun.lunsel, 20'h04a10, MOVE_DRIFT, 1.0, 2);
    weak_far = rr_weak_page(far_source.ch, far_source.tgt, far_source.lunsel, 20'h04b22, MOVE_DRIFT, 1.0, 2);
    sb.check(weak_same != 4'h0 && weak_far != 4'h0, "no weak source page found");
    failing = $countones(weak_same) + $countones(weak_far);

    moves.push_back(make_move(lun, 20'h04a10, lun, 20'h04e05));
    moves.push_back(make_move(far_source, 20'h04b22, move_lun(5, 6, 1), 20'h05c01));
    move_batch(moves);
    sb.check_trace();
    sb.check(rec.fixed[2] == failing, $sformatf("the model saw %0d codewords fixed at level 1, %0d failed first",
                                                rec.fixed[2], failing));
    sb.check(rec_feature_count(rec.level[1]) == failing,
             $sformatf("%0d reads at level 1 for %0d failing codewords", rec_feature_count(rec.level[1]), failing));
    sb.check(cb_count(mnf_nand_pkg::TR_COPYBACK_PROGRAM, lun, 20'h04e05) == 0,
             "a move whose source needed recovery was programmed with 85h");
    sb.check(cb_count(mnf_nand_pkg::TR_PROGRAM, lun, 20'h04e05) == 1,
             "the recovered same-plane move was not programmed once with 80h-10h");
    sb.check(mnf_nand_pkg::error_count("copyback") == 0, "the die flagged a copy-back program");
    rec_check_restored();
  endtask

  // Noisy sources that no hard read decodes and the soft read does. The
  // corrected codeword is copied from the soft region into the slot.
  task automatic test_move_rcv_soft();
    nfc_cmd moves[$];
    int failing;
    rec_model rec;
    rec = rec_model::get();
    mnf_nand_pkg::set_rber(1e-3);
    sb.keep_trace = 1;
    bring_up();
    rec_configure(32'h3, '{-MOVE_DRIFT}, 8'h89);
    failing = 0;
    for (int i = 0; i < 2; i++) begin
      bit [3:0] weak_mask;
      move_lun_t source;
      source = move_lun(3 + 2 * i, 1 + i, i);
      weak_mask = rr_weak_page(source.ch, source.tgt, source.lunsel, 20'h05610 + i, 0, 4.0, rec_model::STEP_SOFT);
      sb.check(weak_mask != 4'h0, $sformatf("no noisy source page found on ch%0d", source.ch));
      failing += $countones(weak_mask);
      moves.push_back(make_move(source, 20'h05610 + i, move_lun(6 - i, 2, 1 - i), 20'h05710 + i));
    end
    move_batch(moves);
    sb.check(rec.fixed[rec_model::STEP_SOFT] == failing,
             $sformatf("the model saw %0d codewords fixed by the soft read, %0d failed first",
                       rec.fixed[rec_model::STEP_SOFT], failing));
    sb.check_trace();
    for (int n = 0; n < 3; n++)
      sb.check(rec_feature_count(rec.soft_offset[n]) == failing,
               $sformatf("%0d soft reads %0d for %0d failing codewords", rec_feature_count(rec.soft_offset[n]), n,
                         failing));
    rec_check_restored();
  endtask

  // The source read outlasts LTIM_TIMEOUT. The move completes TIMEOUT and
  // the destination stays erased, then a RESET of the target clears the
  // failed LUN and a move from it works again.
  task automatic test_move_src_timeout();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    move_lun_t source;
    move_lun_t dest;
    nfc_cmd bad;
    nfc_cmd moves[$];
    bit [31:0] value;
    source = move_lun(4, 5, 1);
    dest = move_lun(7, 2, 0);
    fw.ltim[7] = 40_000;
    mnf_nand_pkg::set_rber(1e-3);
    bring_up();
    cfg = mnf_nand_pkg::nand_cfg();
    void'(model.preload(source.ch, source.tgt, source.lunsel, 20'h06a20));
    bad = make_move(source, 20'h06a20, dest, 20'h06b20);
    fw.post(bad);
    // The outcome is the specification's, not the page model's
    model.plans.delete(bad.cid);
    bad.status_set = 0;
    bad.status_set[ST_TIMEOUT] = 1;
    cfg.t_r = 100_000;
    move_beats_start();
    fw.doorbell(2);
    fw.wait_idle(600_000);
    void'(move_data_beats(1));
    sb.check(bad.got_status == ST_TIMEOUT, $sformatf("%s: status %02h, expected TIMEOUT", bad.describe(),
                                                     bad.got_status));
    sb.check(!mnf_nand_pkg::page_programmed(dest.ch, dest.tgt, dest.lunsel, 20'h06b20),
             "the destination of a move whose source read timed out was programmed");

    cfg.t_r = 2000;
    fw.submit(fw.new_cmd(OP_RESET, source.ch, source.tgt, 0, 0, 4'h0));
    fw.wait_idle(300_000);
    fw.read_reg(R_CH0 + 16'(16 * source.ch + 4), value);
    sb.check(value[15:0] == 16'h0, $sformatf("CH_STATUS of channel %0d reads %04h after the reset", source.ch,
                                             value[15:0]));
    void'(model.preload(source.ch, source.tgt, source.lunsel, 20'h06a21));
    moves.push_back(make_move(source, 20'h06a21, dest, 20'h06b21));
    move_batch(moves);
  endtask

  // A move of a page fetched after a program of that page must read what
  // the program wrote. The program's own data beats fall in the window, so
  // the beats are not counted here.
  task automatic test_move_src_after_program();
    nfc_cmd write_cmd;
    nfc_cmd move;
    move_lun_t source;
    move_lun_t dest;
    source = move_lun(5, 2, 0);
    dest = move_lun(0, 3, 1);
    mnf_nand_pkg::set_rber(1e-3);
    bring_up();
    write_cmd = make_program(source.ch, source.tgt, source.lunsel, 20'h07c04);
    move_post_fetched(write_cmd);
    move = make_move(source, 20'h07c04, dest, 20'h07d04);
    fw.post(move);
    fw.doorbell(2);
    fw.wait_idle(2_000_000);
    sb.check(write_cmd.got_status == ST_OK, $sformatf("%s: status %02h", write_cmd.describe(), write_cmd.got_status));
    sb.check(move.got_status == ST_OK, $sformatf("%s: status %02h", move.describe(), move.got_status));
    fw.post(make_read(dest.ch, dest.tgt, dest.lunsel, 20'h07d04, 4'hf));
    fw.doorbell(0);
    fw.wait_idle(2_000_000);
  endtask

  // A channel reset with reads, programs and an erase queued in sched on four
  // LUNs of channel 3 behind their running programs. Each command still
  // queued must end ABORTED exactly once through sched's own part and never
  // reach seq, the other channels must finish as usual, and the channel must
  // carry traffic on the freed tags once it is back in NV-DDR3.
  int reset_drops[int];
  int reset_drop_count;
  int reset_programs;
  bit reset_watching;
  longint unsigned reset_left[int][$];
  longint unsigned reset_taken[int][$];
  longint unsigned reset_staged[int][$];

  // Programs that seq takes on the channel, commands that leave sched's
  // lists as a staging job or LUN operation, and the parts that sched sends
  // for the commands it drops
  task automatic watch_drops(int ch);
    while (reset_watching) begin
      logic [`MNF_LOP_W-1:0] lop;
      logic [`MNF_LOP_W-1:0] pushed;
      @(posedge clk);
      lop = u_dut.u_sched.lop_data[ch*`MNF_LOP_W+:`MNF_LOP_W];
      pushed = u_dut.u_sched.lop_push_data;
      if (u_dut.u_sched.lop_valid[ch] && u_dut.u_sched.lop_ready[ch])
        reset_taken[int'(lop[`MNF_LOP_TAG])].push_back(cycle);
      // first programs only, on rows 0x05000 + 0x100 * target
      if (u_dut.u_sched.lop_valid[ch] && u_dut.u_sched.lop_ready[ch] && lop[`MNF_LOP_OP] == `MNF_LOPC_PROGRAM &&
          lop[`MNF_LOP_ROW] >= 20'h05000 && lop[`MNF_LOP_ROW] < 20'h05400 && (lop[`MNF_LOP_ROW] & 20'hff) == 20'h0)
        reset_programs++;
      if (u_dut.u_sched.lop_push && int'(u_dut.u_sched.lop_push_ch) == ch)
        reset_left[int'(pushed[`MNF_LOP_TAG])].push_back(cycle);
      if (u_dut.u_sched.stg_push)
        reset_left[int'(u_dut.u_sched.stg_push_data[`MNF_STG_TAG])].push_back(cycle);
      if (u_dut.std_valid && u_dut.std_ready && !u_dut.std_data[`MNF_STD_ERR])
        reset_staged[int'(u_dut.std_data[`MNF_STD_TAG])].push_back(cycle);
      if (u_dut.u_sched.prt_valid && u_dut.u_sched.prt_ready) begin
        int tag;
        tag = int'(u_dut.u_sched.prt_data[`MNF_PRT_TAG]);
        if (reset_drops.exists(tag)) reset_drops[tag] = reset_drops[tag] + 1;
        else reset_drops[tag] = 1;
        reset_drop_count++;
      end
    end
  endtask

  task automatic test_reset_queued();
    localparam int CH = 3;
    nfc_cmd running[$];
    nfc_cmd queued[$];
    nfc_cmd others[$];
    nfc_cmd after[$];
    int waited;
    int still_queued;
    longint unsigned reset_at;
    bit [31:0] value;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    bring_up();

    // A long tPROG keeps every first program on its die until the reset
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_prog = 100_000;
    reset_drop_count = 0;
    reset_programs = 0;
    still_queued = 0;
    reset_left.delete();
    reset_taken.delete();
    reset_watching = 1;
    fork
      watch_drops(CH);
    join_none

    // Per LUN: P1 goes to the die, R1 waits for P1's page, P2 and the erase
    // queue behind P1, and R2 waits for P2's page. Reads and writes sit on
    // different rings, whose fetch order is free, so the reads are posted
    // only once the writes have been fetched.
    for (int t = 0; t < 4; t++) begin
      int row = 20'h05000 + (t << 8);
      nfc_cmd cmd;
      cmd = make_program(CH, t, 0, row);
      running.push_back(cmd);
      fw.post(cmd);
      queued.push_back(make_program(CH, t, 0, row + 1));
      fw.post(queued[$]);
      queued.push_back(fw.new_cmd(OP_ERASE, CH, t, 0, 20'h07000 + (t << 8), 4'h0));
      fw.post(queued[$]);
    end
    ring_all();
    fw.wait_cycles(5000);
    for (int t = 0; t < 4; t++) begin
      int row = 20'h05000 + (t << 8);
      queued.push_back(make_read(CH, t, 0, row, 4'hf));
      fw.post(queued[$]);
      queued.push_back(make_read(CH, t, 0, row + 1, 4'hf));
      fw.post(queued[$]);
    end
    foreach (running[i]) begin
      running[i].status_set[ST_ABORTED] = 1;
      for (int k = 0; k < 4; k++) running[i].lenient[k] = 1;
    end
    foreach (queued[i]) begin
      queued[i].status_set[ST_ABORTED] = 1;
      for (int k = 0; k < 4; k++) queued[i].lenient[k] = 1;
    end

    // Traffic on two other channels
    for (int c = 0; c < 8; c += 6)
      for (int t = 0; t < 4; t++) begin
        void'(model.preload(c, t, 0, 20'h05200 + t));
        others.push_back(make_read(c, t, 0, 20'h05200 + t, 4'hf));
        fw.post(others[$]);
        others.push_back(make_program(c, t, 1, 20'h05300 + t));
        fw.post(others[$]);
      end
    ring_all();

    // Every P1 is with seq
    waited = 0;
    while (reset_programs < 4 && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    sb.check(reset_programs == 4, $sformatf("%0d first programs reached seq", reset_programs));
    fw.wait_cycles(200);

    reset_at = cycle;
    $display("[%0d] reset of channel %0d with %0d commands posted behind the first programs", cycle, CH,
             queued.size());
    fw.write_reg(R_CH0 + 16'(16 * CH), 32'h1);
    seq_wait_reset_done(CH);
    cfg.t_prog = 6000;
    fw.wait_idle(1_000_000);
    reset_watching = 0;

    // With CACHE_PROG set, a second program can leave sched before the
    // reset as the next cache page behind its LUN's first one. It is then no
    // longer queued in sched, and it ends as the interface says for a program
    // past sched: ABORTED when seq had taken it or its staging never got all
    // its units, and otherwise programmed after the reset and OK.
    foreach (queued[i]) begin
      nfc_cmd cmd;
      longint unsigned left_at;
      longint unsigned taken_at;
      longint unsigned staged_at;
      int tag;
      cmd = queued[i];
      tag = cmd.got_tag;
      left_at = 0;
      taken_at = 0;
      staged_at = 0;
      if (reset_staged.exists(tag))
        foreach (reset_staged[tag][k])
          if (staged_at == 0 && reset_staged[tag][k] >= cmd.submit_cycle && reset_staged[tag][k] <= cmd.done_cycle)
            staged_at = reset_staged[tag][k];
      if (reset_left.exists(tag))
        foreach (reset_left[tag][k])
          if (left_at == 0 && reset_left[tag][k] >= cmd.submit_cycle && reset_left[tag][k] <= reset_at)
            left_at = reset_left[tag][k];
      if (reset_taken.exists(tag))
        foreach (reset_taken[tag][k])
          if (taken_at == 0 && reset_taken[tag][k] >= cmd.submit_cycle && reset_taken[tag][k] <= cmd.done_cycle)
            taken_at = reset_taken[tag][k];
      sb.check(!sb.pending.exists(cmd.cid), $sformatf("%s never completed", cmd.describe()));
      if (left_at == 0) begin
        still_queued++;
        sb.check(cmd.got_status == ST_ABORTED,
                 $sformatf("%s: queued in sched at the reset, ended %02h", cmd.describe(), cmd.got_status));
        sb.check(reset_drops.exists(tag) && reset_drops[tag] == 1,
                 $sformatf("%s: queued in sched at the reset but not dropped once", cmd.describe()));
        sb.check(taken_at == 0, $sformatf("%s: queued in sched at the reset, taken by seq at cycle %0d",
                                          cmd.describe(), taken_at));
      end else begin
        $display("%s left sched at cycle %0d, std at cycle %0d, seq took it at cycle %0d, ended %02h",
                 cmd.describe(), left_at, staged_at, taken_at, cmd.got_status);
        sb.check(cmd.opcode == OP_PROGRAM && cmd.row[7:0] == 8'h01,
                 $sformatf("%s left sched before the reset, only a second program may", cmd.describe()));
        sb.check(!reset_drops.exists(tag), $sformatf("%s left sched before the reset and was also dropped",
                                                     cmd.describe()));
        if ((taken_at != 0 && taken_at < reset_at) || staged_at == 0)
          sb.check(cmd.got_status == ST_ABORTED,
                   $sformatf("%s: with seq at the reset or never staged, ended %02h", cmd.describe(),
                             cmd.got_status));
        else
          sb.check(cmd.got_status == ST_OK && taken_at > reset_at,
                   $sformatf("%s: staged but not with seq at the reset, ended %02h", cmd.describe(),
                             cmd.got_status));
      end
    end
    $display("%0d of the %0d commands were still queued in sched at the reset", still_queued, queued.size());
    // The reads and the erases wait behind the first programs whatever the
    // cache rules do, so they are always there to drop.
    sb.check(still_queued >= 12, $sformatf("only %0d commands were queued in sched at the reset", still_queued));
    sb.check(reset_drop_count == still_queued,
             $sformatf("sched dropped %0d commands, %0d were queued", reset_drop_count, still_queued));
    foreach (reset_drops[tag]) begin
      bit known;
      known = 0;
      foreach (queued[i]) if (queued[i].got_tag == tag) known = 1;
      sb.check(known && reset_drops[tag] == 1, $sformatf("tag %0d dropped %0d times", tag, reset_drops[tag]));
    end
    foreach (others[i])
      sb.check(others[i].got_status == ST_OK,
               $sformatf("%s on another channel ended %02h", others[i].describe(), others[i].got_status));

    // Back to NV-DDR3, then new work on the same LUNs
    fw.submit(fw.new_cmd(OP_MODE_SWITCH, CH, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.read_reg(R_CH0 + 16'(16 * CH), value);
    sb.check(value[1], "channel not in NV-DDR3 after the mode switch");
    fw.submit(fw.new_cmd(OP_TRAIN, CH, 0, 0, 0, 4'h0));
    fw.wait_idle(400_000);
    fw.read_reg(R_CH0 + 16'(16 * CH + 12), value);
    sb.check(value[7:0] == 8'hff, $sformatf("trained bits %02h", value[7:0]));
    for (int t = 0; t < 4; t++) begin
      after.push_back(make_program(CH, t, 0, 20'h06000 + (t << 8)));
      fw.post(after[$]);
    end
    ring_all();
    fw.wait_cycles(5000);
    for (int t = 0; t < 4; t++) begin
      after.push_back(make_read(CH, t, 0, 20'h06000 + (t << 8), 4'hf));
      fw.post(after[$]);
    end
    ring_all();
    fw.wait_idle(1_000_000);
    foreach (after[i])
      sb.check(after[i].got_status == ST_OK,
               $sformatf("%s after the reset ended %02h", after[i].describe(), after[i].got_status));
  endtask

  function automatic bit move_defaults(string name);
    case (name)
      "move_channels", "move_within_channel", "move_crossed_luns", "move_crossed_channels",
      "move_host_writes", "move_uncorrectable", "move_copyback", "move_rcv_ladder", "move_rcv_soft",
      "move_src_timeout", "move_src_after_program", "reset_queued": begin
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
      "move_copyback": test_move_copyback();
      "move_rcv_ladder": test_move_rcv_ladder();
      "move_rcv_soft": test_move_rcv_soft();
      "move_src_timeout": test_move_src_timeout();
      "move_src_after_program": test_move_src_after_program();
      "reset_queued": test_reset_queued();
      default: found = 1'b0;
    endcase
  endtask
