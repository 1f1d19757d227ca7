// Directed tests of ordering, descriptor, cache-read, register and reset faults, included into tb_top

  // Whether the die holds the page's information bytes at a row, as die_matches sees a read
  function automatic bit fix_die_holds(int ch, int tgt, int lunsel, int row, page_state page);
    nfc_cmd probe;
    read_plan plan;
    probe = new();
    probe.ch = ch;
    probe.tgt = tgt;
    probe.lunsel = lunsel;
    probe.row = row;
    probe.mask = 4'hf;
    plan = new();
    plan.page = page;
    plan.scramble = model.scramble;
    return model.die_matches(probe, plan);
  endfunction

  // Reads a move's destination against the source page it must hold
  task automatic fix_read_destination(nfc_cmd move, page_state source, output nfc_cmd read);
    int inexact;
    model.set_page(move.dch * 16 + move.dtgt * 2 + move.dlunsel, move.drow, source);
    read = make_read(move.dch, move.dtgt, move.dlunsel, move.drow, 4'hf);
    inexact = model.inexact_reads;
    fw.submit(read);
    fw.wait_idle(400_000);
    sb.check(read.got_status == ST_OK && model.inexact_reads == inexact,
             $sformatf("%s: destination read status %02h, %0s", read.describe(), read.got_status,
                       model.inexact_reads == inexact ? "die holds the source page" :
                       "die does not hold the source page"));
  endtask

  // READ_ID completion data, ID byte 0 in bits 7:0
  function automatic bit [63:0] fix_id_value();
    bit [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = mnf_nand_pkg::nand_cfg().id_bytes[i];
    return value;
  endfunction

  // First die trace entry of a kind on a LUN, at a row or block
  function automatic longint fix_trace_cycle(mnf_nand_pkg::trace_kind_e kind, int ch, int tgt, int lunsel,
                                             int row, bit whole_block);
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.kind != kind || entry.channel != ch || entry.target != tgt || entry.lun != lunsel) continue;
      if (whole_block ? (int'(entry.row) & 32'hfff00) == (row & 32'hfff00) : int'(entry.row) == row)
        return entry.cycle;
    end
    return -1;
  endfunction

  // MOVE then ERASE of its source block

  task automatic test_fix_move_erase();
    localparam int SOURCE_ROW = 20'h107c2;
    localparam int BLOCK_ROW = 20'h10700;
    localparam int DEST_ROW = 20'h10805;
    mnf_nand_pkg::mnf_nand_cfg cfg;
    nfc_cmd moves[$];
    nfc_cmd erases[$];
    page_state sources[$];
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_bers = 4000;
    fw.ltim[2] = 32'd4000;
    fw.rr_ctrl = 32'h0;
    bring_up();
    sb.check_trace();
    sb.keep_trace = 1;

    // Both commands of each channel go to ring 2 under one doorbell
    for (int i = 0; i < 4; i++) begin
      nfc_cmd erase;
      sources.push_back(model.preload(2 * i, 3, 1, SOURCE_ROW));
      moves.push_back(make_move(move_lun(2 * i, 3, 1), SOURCE_ROW, move_lun(2 * i + 1, 3, 1), DEST_ROW));
      erase = fw.new_cmd(OP_ERASE, 2 * i, 3, 1, BLOCK_ROW, 4'hf);
      erase.ring = 2;
      erases.push_back(erase);
      fw.post(moves[i]);
      fw.post(erase);
    end
    fw.doorbell(2);
    fw.wait_idle(1_000_000);
    sb.check_trace();

    foreach (moves[i]) begin
      longint read_cycle;
      longint erase_cycle;
      sb.check(moves[i].got_status == ST_OK && moves[i].got_unc == 0,
               $sformatf("%s: move status %02h unc %h, expected OK", moves[i].describe(), moves[i].got_status,
                         moves[i].got_unc));
      sb.check(erases[i].got_status == ST_OK,
               $sformatf("%s: erase status %02h", erases[i].describe(), erases[i].got_status));
      sb.check(fix_die_holds(moves[i].dch, moves[i].dtgt, moves[i].dlunsel, moves[i].drow, sources[i]),
               $sformatf("%s: destination row %05h does not hold the source data", moves[i].describe(),
                         moves[i].drow));
      read_cycle = fix_trace_cycle(mnf_nand_pkg::TR_READ, moves[i].ch, 3, 1, SOURCE_ROW, 0);
      erase_cycle = fix_trace_cycle(mnf_nand_pkg::TR_ERASE, moves[i].ch, 3, 1, BLOCK_ROW, 1);
      $display("fix: channel %0d source read at %0d, erase at %0d", moves[i].ch, read_cycle, erase_cycle);
      sb.check(read_cycle >= 0 && erase_cycle >= 0 && read_cycle < erase_cycle,
               $sformatf("channel %0d: the die saw the erase at %0d and the move's source read at %0d",
                         moves[i].ch, erase_cycle, read_cycle));
    end

    foreach (moves[i]) begin
      nfc_cmd read;
      fix_read_destination(moves[i], sources[i], read);
    end
  endtask

  // Every test runs in NV-DDR3
  function automatic bit fix_defaults(string name);
    use_ddr = 1;
    case (name)
      "fix_move_erase": max_cycles = 2_000_000;
      default: begin
        use_ddr = 0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  task automatic fix_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "fix_move_erase": test_fix_move_erase();
      default: found = 1'b0;
    endcase
  endtask
