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

  // Every test runs in NV-DDR3
  function automatic bit fix_defaults(string name);
    use_ddr = 1;
    case (name)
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
      default: found = 1'b0;
    endcase
  endtask
