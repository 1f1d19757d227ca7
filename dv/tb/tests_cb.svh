// Copy-back tests, included into tb_top

  typedef mnf_nand_pkg::mnf_nand_trace cb_entry_t;

  function automatic bit cb_on_lun(cb_entry_t entry, move_lun_t lun);
    return entry.channel == lun.ch && entry.target == lun.tgt && entry.lun == lun.lunsel;
  endfunction

  // Kept trace entries of one kind on a LUN at a row
  function automatic int cb_count(mnf_nand_pkg::trace_kind_e kind, move_lun_t lun, int row);
    int count;
    count = 0;
    foreach (sb.kept_trace[i])
      if (sb.kept_trace[i].kind == kind && cb_on_lun(sb.kept_trace[i], lun) && sb.kept_trace[i].row == 20'(row))
        count++;
    return count;
  endfunction

  // Between the 35h and the 85h the LUN may only see its own data output,
  // column changes, status polls and the data input of the 85h itself, which
  // the die logs before the 10h
  function automatic int cb_intruders(move_lun_t lun, int source_row, int dest_row);
    bit open;
    int intruders;
    open = 0;
    intruders = 0;
    foreach (sb.kept_trace[i]) begin
      cb_entry_t entry;
      entry = sb.kept_trace[i];
      if (!cb_on_lun(entry, lun)) continue;
      if (entry.kind == mnf_nand_pkg::TR_COPYBACK_READ && entry.row == 20'(source_row)) begin
        open = 1;
        continue;
      end
      if (entry.kind == mnf_nand_pkg::TR_COPYBACK_PROGRAM && entry.row == 20'(dest_row)) open = 0;
      if (!open) continue;
      if (entry.kind inside {mnf_nand_pkg::TR_DATA_OUT, mnf_nand_pkg::TR_DATA_IN, mnf_nand_pkg::TR_CHANGE_COL,
                             mnf_nand_pkg::TR_STATUS,
                             mnf_nand_pkg::TR_STATUS_EN, mnf_nand_pkg::TR_DONE, mnf_nand_pkg::TR_BUS})
        continue;
      $display("CB intruder at %0d: %s", entry.cycle, entry.sprint());
      intruders++;
    end
    return intruders;
  endfunction

  // A move within one LUN and plane whose source has correctable errors goes
  // as 00h-35h and 85h-10h with no AXI data beat, and the destination reads
  // back as the model predicts. A move to another plane of the same LUN must
  // use the ordinary read and program.
  task automatic test_cb_move();
    move_lun_t lun;
    nfc_cmd moves[$];
    int unsigned errors[$];
    int same_source;
    int same_dest;
    int cross_source;
    int cross_dest;
    lun = move_lun(2, 3, 0);
    same_source = 20'h04a10;
    same_dest = 20'h04e05;
    cross_source = 20'h04a11;
    cross_dest = 20'h04d05;
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    void'(model.preload(lun.ch, lun.tgt, lun.lunsel, same_source));
    void'(model.preload(lun.ch, lun.tgt, lun.lunsel, cross_source));
    mnf_nand_pkg::error_positions(lun.ch, lun.tgt, lun.lunsel, 20'(same_source), 8'h00, errors);
    $display("CB source row %05h reads with %0d bit errors", same_source, errors.size());
    sb.check(errors.size() > 0, "the copy-back source reads without bit errors, so no correction is exercised");
    sb.check_trace();
    sb.keep_trace = 1;

    // Same plane: copy-back
    moves.push_back(make_move(lun, same_source, lun, same_dest));
    move_batch(moves);
    sb.check_trace();
    sb.check(cb_count(mnf_nand_pkg::TR_COPYBACK_READ, lun, same_source) == 1,
             $sformatf("%0d copy-back reads (35h) of the source, expected 1",
                       cb_count(mnf_nand_pkg::TR_COPYBACK_READ, lun, same_source)));
    sb.check(cb_count(mnf_nand_pkg::TR_COPYBACK_PROGRAM, lun, same_dest) == 1,
             $sformatf("%0d copy-back programs (85h-10h) of the destination, expected 1",
                       cb_count(mnf_nand_pkg::TR_COPYBACK_PROGRAM, lun, same_dest)));
    sb.check(cb_count(mnf_nand_pkg::TR_READ, lun, same_source) == 0, "the source was read with 30h");
    sb.check(cb_count(mnf_nand_pkg::TR_PROGRAM, lun, same_dest) == 0, "the destination was programmed with 80h");
    sb.check(cb_intruders(lun, same_source, same_dest) == 0, "other commands reached the LUN inside the copy-back");

    // Other plane: ordinary read and program
    moves.delete();
    moves.push_back(make_move(lun, cross_source, lun, cross_dest));
    move_batch(moves);
    sb.check_trace();
    sb.check(cb_count(mnf_nand_pkg::TR_COPYBACK_READ, lun, cross_source) == 0,
             "a move to another plane used a copy-back read");
    sb.check(cb_count(mnf_nand_pkg::TR_COPYBACK_PROGRAM, lun, cross_dest) == 0,
             "a move to another plane used a copy-back program");
    sb.check(cb_count(mnf_nand_pkg::TR_READ, lun, cross_source) == 1 &&
             cb_count(mnf_nand_pkg::TR_PROGRAM, lun, cross_dest) == 1,
             "a move to another plane did not go as 00h-30h and 80h-10h");
    sb.check(mnf_nand_pkg::error_count("copyback") == 0 && mnf_nand_pkg::error_count("copyback_plane") == 0,
             "the die flagged a copy-back sequence");
  endtask

  function automatic bit cb_defaults(string name);
    case (name)
      "cb_move": max_cycles = 400_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic cb_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "cb_move": test_cb_move();
      default: found = 1'b0;
    endcase
  endtask
