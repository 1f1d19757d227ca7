// Garbage collection with weak sources, host traffic and resets, included into tb_top

  localparam int GC_DRIFT = 4;
  localparam int GC_FEAT_ADDR = 8'h89;

  // A clean source read that went this many cycles before a reset of its
  // channel has ended there, tR and the page's data output included
  localparam int GC_READ_ENDED = 12_000;

  localparam byte unsigned GC_ST_RBLD_ABORT = 8'h0a;

  typedef enum int {
    GC_CLEAN,
    GC_LADDER,
    GC_SOFT,
    GC_DEAD
  } gc_kind_e;

  typedef enum int {
    GC_SAME_PLANE,
    GC_OTHER_PLANE,
    GC_OTHER_CHANNEL
  } gc_dest_e;

  // A block to collect: its written rows, what each one becomes, and the
  // commands that collect it
  class gc_block;
    move_lun_t lun;
    int block;
    int rows[$];
    gc_kind_e kinds[$];
    gc_dest_e dests[$];
    bit valid[$];
    page_state pages[$];
    nfc_cmd erase;
    int erase_ring;
    nfc_cmd behind[$];
  endclass

  // One valid page on its way to a new home
  class gc_page;
    gc_block victim;
    int index;
    gc_kind_e kind;
    bit [3:0] weak_mask;
    page_state data;
    nfc_cmd move;
  endclass

  bit gc_used[int];
  int gc_fill_block[int];
  int gc_fill_page[int];
  gc_block gc_victims[$];
  gc_page gc_pages[$];
  move_lun_t gc_known_lun[$];
  int gc_known_row[$];
  nfc_cmd gc_host_writes[$];
  nfc_cmd gc_reads[$];
  rec_stripe gc_stripe;
  int gc_planned[int];
  longint gc_from;
  longint unsigned gc_touched[int];
  bit gc_member_touched[int];
  bit [7:0] gc_reset_channels;

  function automatic int gc_lun_number(move_lun_t lun);
    return lun.ch * 16 + lun.tgt * 2 + lun.lunsel;
  endfunction

  function automatic int gc_key(move_lun_t lun, int block);
    return gc_lun_number(lun) * 4096 + block;
  endfunction

  function automatic move_lun_t gc_die_lun(int die, int lunsel);
    return move_lun(die / 8, die % 8, lunsel);
  endfunction

  // A block of the LUN that nothing else in the test uses, in a given plane or any
  function automatic int gc_new_block(move_lun_t lun, int plane = -1);
    int block;
    do begin
      block = 12'h100 + int'($urandom % 12'h600);
      if (plane >= 0) block = (block & ~3) | plane;
    end while (gc_used.exists(gc_key(lun, block)));
    gc_used[gc_key(lun, block)] = 1'b1;
    return block;
  endfunction

  function automatic move_lun_t gc_any_lun(bit [7:0] channels);
    move_lun_t lun;
    do lun = move_lun(int'($urandom % 8), int'($urandom % 8), int'($urandom % 2)); while (!channels[lun.ch]);
    return lun;
  endfunction

  // Next free page of a block that takes moved pages (host 0) or host programs (host 1)
  function automatic int gc_next_row(move_lun_t lun, int plane, bit host);
    int slot;
    int block;
    int row;
    slot = gc_lun_number(lun) * 8 + 4 * host + plane;
    if (!gc_fill_block.exists(slot)) gc_fill_block[slot] = gc_new_block(lun, plane);
    block = gc_fill_block[slot];
    if (!gc_fill_page.exists(slot)) gc_fill_page[slot] = 0;
    row = (block << 8) | gc_fill_page[slot];
    gc_fill_page[slot] = gc_fill_page[slot] + 1;
    return row;
  endfunction

  function automatic string gc_kind_name(gc_kind_e kind);
    case (kind)
      GC_LADDER: return "ladder";
      GC_SOFT: return "soft";
      GC_DEAD: return "rebuild";
      default: return "clean";
    endcase
  endfunction

  // Setup

  task automatic gc_setup();
    mnf_nand_pkg::mnf_nand_cfg cfg;
    cfg = mnf_nand_pkg::nand_cfg();
    cfg.t_r = 1000;
    cfg.t_prog = 3000;
    cfg.t_bers = 2000;
    fw.ltim[0] = 32'd1000;
    fw.ltim[1] = 32'd3000;
    fw.ltim[2] = 32'd2000;
    mnf_nand_pkg::set_rber(1.0e-3);
    bring_up();
    rec_configure(32'h7, '{GC_DRIFT}, GC_FEAT_ADDR);
    sb.check_trace();
    sb.keep_trace = 1;
    gc_used.delete();
    gc_fill_block.delete();
    gc_fill_page.delete();
    gc_victims.delete();
    gc_pages.delete();
    gc_known_lun.delete();
    gc_known_row.delete();
    gc_host_writes.delete();
    gc_reads.delete();
    gc_planned.delete();
    gc_touched.delete();
    gc_member_touched.delete();
    gc_reset_channels = 8'h0;
    gc_stripe = null;
  endtask

  function automatic gc_block gc_new_victim(move_lun_t lun, int plane = -1);
    gc_block victim;
    victim = new();
    victim.lun = lun;
    victim.block = gc_new_block(lun, plane);
    victim.erase_ring = -1;
    gc_victims.push_back(victim);
    return victim;
  endfunction

  function automatic void gc_add_row(gc_block victim, int page, gc_kind_e kind, gc_dest_e dest, bit valid = 1);
    victim.rows.push_back((victim.block << 8) | page);
    victim.kinds.push_back(kind);
    victim.dests.push_back(dest);
    victim.valid.push_back(valid);
  endfunction

  // Random contents of a victim: pages 0 up, most of them valid, with a mix
  // of weak kinds and destinations
  function automatic void gc_fill_victim(gc_block victim, int count, int valid_pct);
    for (int p = 0; p < count; p++) begin
      int pick;
      gc_kind_e kind;
      pick = int'($urandom % 10);
      kind = pick < 4 ? GC_CLEAN : pick < 7 ? GC_LADDER : GC_SOFT;
      gc_add_row(victim, p, kind, gc_dest_e'($urandom % 4 == 0 ? $urandom % 2 : 2),
                 int'($urandom % 100) < valid_pct);
    end
  endfunction

  // Write phase

  // Every victim row is programmed on ring 1. Some rows go with the same page
  // of blocks in the other planes of the group, so that sched can send them
  // as one multi-plane program. Those pages stay valid and the host reads
  // them later.
  task automatic gc_write(int group_pct);
    foreach (gc_victims[v]) begin
      gc_block victim;
      int partners[$];
      victim = gc_victims[v];
      for (int plane = 0; plane < 4; plane++) begin
        int block;
        block = (victim.block & ~3) | plane;
        if (plane == (victim.block & 3) || gc_used.exists(gc_key(victim.lun, block))) continue;
        gc_used[gc_key(victim.lun, block)] = 1'b1;
        partners.push_back(block);
      end
      foreach (victim.rows[i]) begin
        fw.post(make_program(victim.lun.ch, victim.lun.tgt, victim.lun.lunsel, victim.rows[i]));
        if (int'($urandom % 100) >= group_pct) continue;
        foreach (partners[b]) begin
          if (b != 0 && $urandom % 2 == 0) break;
          fw.post(make_program(victim.lun.ch, victim.lun.tgt, victim.lun.lunsel,
                               (partners[b] << 8) | (victim.rows[i] & 8'hff)));
          gc_known_lun.push_back(victim.lun);
          gc_known_row.push_back((partners[b] << 8) | (victim.rows[i] & 8'hff));
        end
      end
    end
    fw.doorbell(1);
    fw.wait_idle(600_000);
    foreach (gc_victims[v])
      foreach (gc_victims[v].rows[i])
        gc_victims[v].pages.push_back(model.lookup(gc_lun_number(gc_victims[v].lun), gc_victims[v].rows[i]));
  endtask

  // A stripe through one page of the first victim and three dies of other
  // channels, with its parity page on a fifth die. The victim's page joins
  // the victim, dead when the rebuild is wanted. A dead page costs a ladder
  // step, the soft read and four member reads for each codeword.
  task automatic gc_write_stripe(gc_block victim, int page, bit dead);
    bit [7:0] channels;
    int dies[$];
    int parity_die;
    int row;
    row = (victim.block << 8) | page;
    channels = 8'h1 << victim.lun.ch;
    dies.push_back(victim.lun.ch * 8 + victim.lun.tgt);
    while (dies.size() < 5) begin
      int die;
      move_lun_t lun;
      die = int'($urandom % 64);
      lun = gc_die_lun(die, victim.lun.lunsel);
      if (channels[die / 8] || gc_used.exists(gc_key(lun, victim.block))) continue;
      gc_used[gc_key(lun, victim.block)] = 1'b1;
      channels[die / 8] = 1'b1;
      dies.push_back(die);
    end
    parity_die = dies.pop_back();
    gc_stripe = rec_make_stripe(0, 0, parity_die, victim.lun.lunsel, row, 0);
    foreach (dies[i]) gc_stripe.dies.push_back(dies[i]);
    rec_program_members(gc_stripe);
    fw.post(rec_parity_cmd(gc_stripe));
    fw.doorbell(1);
    fw.wait_idle(600_000);
    model.release_ctx(gc_stripe.ctx);
    sb.check(gc_stripe.parity.got_status == ST_OK,
             $sformatf("%s: parity page status %02h", gc_stripe.parity.describe(), gc_stripe.parity.got_status));
    for (int i = 1; i < dies.size(); i++) begin
      gc_known_lun.push_back(gc_die_lun(dies[i], victim.lun.lunsel));
      gc_known_row.push_back(row);
    end
    gc_add_row(victim, page, dead ? GC_DEAD : GC_CLEAN, GC_OTHER_CHANNEL);
    victim.pages.push_back(model.lookup(gc_lun_number(victim.lun), row));
    $display("gc: stripe at row %05h on dies %p, parity on die %0d", row, dies, parity_die);
  endtask

  // Weak sources

  // Raises the error scale of a written page until a codeword fails its first
  // decode, and keeps it where every failing codeword ends at the step of its
  // kind. Few failing codewords keep the recovery reads, and the run, short.
  // A page that fits no scale goes back to clean and returns 0.
  function automatic bit [3:0] gc_weaken(nfc_cmd move, gc_kind_e kind);
    int wanted;
    int drift;
    real first_scale;
    case (kind)
      GC_LADDER: begin
        wanted = 1;
        drift = GC_DRIFT;
        first_scale = 0.5;
      end
      GC_SOFT: begin
        wanted = rec_model::STEP_SOFT;
        drift = 0;
        first_scale = 2.0;
      end
      default: begin
        wanted = rec_model::STEP_REBUILD;
        drift = 0;
        first_scale = 16.0;
      end
    endcase
    mnf_nand_pkg::set_page_drift(move.ch, move.tgt, move.lunsel, 20'(move.row), drift);
    for (int step = 0; step < 40; step++) begin
      bit [3:0] failing;
      bit fits;
      mnf_nand_pkg::set_page_rber_scale(move.ch, move.tgt, move.lunsel, 20'(move.row),
                                        first_scale + 0.25 * real'(step));
      failing = 4'h0;
      fits = 1'b1;
      for (int k = 0; k < 4; k++) begin
        int iter;
        int outcome;
        outcome = rec_model::get().classify(move, model.scramble, model.bf_max_iter, k, iter);
        if (outcome == rec_model::STEP_FIRST) continue;
        failing[k] = 1'b1;
        if (outcome != wanted) fits = 1'b0;
      end
      if (fits && failing != 4'h0) return failing;
    end
    mnf_nand_pkg::set_page_drift(move.ch, move.tgt, move.lunsel, 20'(move.row), 0);
    mnf_nand_pkg::set_page_rber_scale(move.ch, move.tgt, move.lunsel, 20'(move.row), 1.0);
    return 4'h0;
  endfunction

  // Codewords of a source that fail their first decode as the die holds it now
  function automatic bit [3:0] gc_first_fails(nfc_cmd move);
    bit [3:0] fails;
    fails = 4'h0;
    for (int k = 0; k < 4; k++) begin
      int iter;
      if (rec_model::get().classify(move, model.scramble, model.bf_max_iter, k, iter) != rec_model::STEP_FIRST)
        fails[k] = 1'b1;
    end
    return fails;
  endfunction

  // Moves

  function automatic void gc_name_stripe(nfc_cmd move);
    move.flags[FLAG_XOR] = 1'b1;
    move.fdata = 32'(gc_stripe.parity_die);
    move.meta_ptr = gc_stripe.die_mask();
  endfunction

  // One MOVE per valid page, its source made weak as planned. A quarter of
  // the moves that need no rebuild also name the stripe, which then changes
  // nothing.
  task automatic gc_plan_moves();
    foreach (gc_victims[v]) begin
      gc_block victim;
      victim = gc_victims[v];
      foreach (victim.rows[i]) begin
        gc_page page;
        move_lun_t dest;
        int plane;
        if (!victim.valid[i]) continue;
        page = new();
        page.victim = victim;
        page.index = i;
        page.kind = victim.kinds[i];
        page.data = victim.pages[i];
        plane = (victim.rows[i] >> 8) & 3;
        case (victim.dests[i])
          GC_SAME_PLANE: dest = victim.lun;
          GC_OTHER_PLANE: begin
            dest = victim.lun;
            plane = (plane + 1 + int'($urandom % 3)) % 4;
          end
          default: begin
            dest = gc_any_lun(~(8'h1 << victim.lun.ch));
            plane = int'($urandom % 4);
          end
        endcase
        page.move = make_move(victim.lun, victim.rows[i], dest, gc_next_row(dest, plane, 0));
        if (page.kind == GC_DEAD || (gc_stripe != null && $urandom % 4 == 0)) gc_name_stripe(page.move);
        if (page.kind != GC_CLEAN) begin
          page.weak_mask = gc_weaken(page.move, page.kind);
          sb.check(page.weak_mask != 4'h0, $sformatf("no scale makes row %05h of ch%0d t%0d l%0d a %s source",
                                                page.move.row, page.move.ch, page.move.tgt, page.move.lunsel,
                                                gc_kind_name(page.kind)));
          if (page.weak_mask == 4'h0) page.kind = GC_CLEAN;
        end
        if (page.kind == GC_CLEAN) page.weak_mask = gc_first_fails(page.move);
        gc_planned[page.kind] = gc_planned.exists(page.kind) ? gc_planned[page.kind] + 1 : 1;
        gc_pages.push_back(page);
      end
    end
    $display("gc: %0d valid pages to move, %0d clean, %0d for the ladder, %0d for the soft read, %0d for the rebuild",
             gc_pages.size(), gc_planned.exists(GC_CLEAN) ? gc_planned[GC_CLEAN] : 0,
             gc_planned.exists(GC_LADDER) ? gc_planned[GC_LADDER] : 0,
             gc_planned.exists(GC_SOFT) ? gc_planned[GC_SOFT] : 0,
             gc_planned.exists(GC_DEAD) ? gc_planned[GC_DEAD] : 0);
  endtask

  // Host traffic

  // Reads of pages that nothing in the test rewrites, and programs of fresh
  // blocks on any LUN, the victims' LUNs included
  task automatic gc_host(int reads, int programs);
    for (int i = 0; i < reads && gc_known_row.size() != 0; i++) begin
      int pick;
      nfc_cmd cmd;
      pick = int'($urandom % gc_known_row.size());
      cmd = make_read(gc_known_lun[pick].ch, gc_known_lun[pick].tgt, gc_known_lun[pick].lunsel,
                      gc_known_row[pick], 4'hf);
      gc_reads.push_back(cmd);
      fw.post(cmd);
    end
    for (int i = 0; i < programs; i++) begin
      move_lun_t lun;
      nfc_cmd cmd;
      if (gc_victims.size() != 0 && $urandom % 2 == 0) lun = gc_victims[$urandom % gc_victims.size()].lun;
      else lun = gc_any_lun(8'hff);
      cmd = make_program(lun.ch, lun.tgt, lun.lunsel, gc_next_row(lun, int'($urandom % 4), 1));
      gc_host_writes.push_back(cmd);
      fw.post(cmd);
    end
    fw.doorbell(0);
    fw.doorbell(1);
  endtask

  // Collection

  // Each victim's MOVEs go to ring 2. Its ERASE follows on ring 2, or on
  // ring 1 or 3 once ring 2 has been fetched past the MOVEs, because the
  // fetch order between rings is otherwise free. Writes behind the moves
  // follow their victim's erase on ring 2.
  task automatic gc_post_collection(int other_ring_pct, int host_reads, int host_programs);
    bit late_erases;
    gc_from = longint'(cycle);
    gc_host(host_reads, host_programs);
    late_erases = 0;
    foreach (gc_victims[v]) begin
      gc_block victim;
      victim = gc_victims[v];
      foreach (gc_pages[i]) if (gc_pages[i].victim == victim) fw.post(gc_pages[i].move);
      if (victim.erase_ring < 0)
        victim.erase_ring = int'($urandom % 100) < other_ring_pct ? 1 + 2 * int'($urandom % 2) : 2;
      if (victim.erase_ring != 0) begin
        victim.erase = ord2_erase(victim.lun, victim.block << 8);
        victim.erase.ring = victim.erase_ring;
        if (victim.erase_ring == 2) fw.post(victim.erase);
        else late_erases = 1;
      end
      foreach (victim.behind[i]) fw.post(victim.behind[i]);
      if (v % 2 == 1) gc_host(host_reads / 2, 0);
    end
    fw.doorbell(2);
    if (late_erases) begin
      ord2_wait_fetched(2);
      foreach (gc_victims[v])
        if (gc_victims[v].erase != null && gc_victims[v].erase_ring != 2) fw.post(gc_victims[v].erase);
      fw.doorbell(1);
      fw.doorbell(3);
    end
    gc_host(host_reads, host_programs);
  endtask

  // Judgement

  function automatic longint gc_recovery_after(nfc_cmd move, longint from);
    if (from < 0) return -1;
    return ord2_first('{mnf_nand_pkg::TR_READ}, ord2_source(move), move.row, 0, from + 1);
  endfunction

  function automatic int gc_dest_programs(nfc_cmd move);
    move_lun_t dest;
    int count;
    dest = move_lun(move.dch, move.dtgt, move.dlunsel);
    count = 0;
    foreach (sb.kept_trace[i]) begin
      mnf_nand_pkg::mnf_nand_trace entry;
      entry = sb.kept_trace[i];
      if (entry.cycle < gc_from || !cb_on_lun(entry, dest) || entry.row != 20'(move.drow)) continue;
      if (entry.kind inside {mnf_nand_pkg::TR_PROGRAM, mnf_nand_pkg::TR_PROGRAM_MP, mnf_nand_pkg::TR_CACHE_PROGRAM,
                             mnf_nand_pkg::TR_COPYBACK_PROGRAM})
        count++;
    end
    return count;
  endfunction

  // End of the destination program on the die, or -1
  function automatic longint gc_dest_done(nfc_cmd move);
    return ord2_first('{mnf_nand_pkg::TR_DONE}, move_lun(move.dch, move.dtgt, move.dlunsel), move.drow, 0, gc_from);
  endfunction

  // Every page and erase against the rules. A move that a channel reset
  // caught may end ABORTED, and must when its source read had not reached
  // the die before the reset. Pages lost to such an abort are counted on
  // their own, because the ordering rules let an erase go once the move's
  // source read was cut.
  task automatic gc_judge(output int lost, output int lost_to_reset);
    int misordered;
    int dest_errors;
    int reset_errors;
    int dropped;
    sb.check_trace();
    lost = 0;
    lost_to_reset = 0;
    misordered = 0;
    dest_errors = 0;
    reset_errors = 0;
    dropped = 0;

    foreach (gc_pages[i]) begin
      gc_page page;
      nfc_cmd move;
      nfc_cmd erase;
      longint read_cycle;
      longint erase_cycle;
      longint after_erase;
      longint unsigned reset_at;
      bit touched;
      string note;
      page = gc_pages[i];
      move = page.move;
      erase = page.victim.erase;
      read_cycle = ord2_source_read(move, gc_from);
      erase_cycle = erase == null ? -1 : ord2_write_seen(erase, gc_from);
      after_erase = gc_recovery_after(move, erase_cycle);
      touched = gc_touched.exists(move.cid);
      reset_at = touched ? gc_touched[move.cid] : 0;
      note = "";
      if (move.lost) note = ", dropped by the global reset";
      else if (touched) note = $sformatf(", reset at %0d", reset_at);
      $display("gc: %s %s weak %b to ch%0d t%0d l%0d row %05h: status %02h unc %h tag %0d, source read %0d, erase %0d, read of the row after the erase %0d, done %0d%s",
               move.describe(), gc_kind_name(page.kind), page.weak_mask, move.dch, move.dtgt, move.dlunsel, move.drow,
               move.got_status, move.got_unc, move.got_tag, read_cycle, erase_cycle, after_erase, move.done_cycle,
               note);
      if (move.lost) begin
        dropped++;
        continue;
      end
      if (sb.pending.exists(move.cid)) continue;

      if (move.got_status == ST_OK) begin
        if (move.got_unc != 0 || !fix_die_holds(move.dch, move.dtgt, move.dlunsel, move.drow, page.data) ||
            gc_dest_programs(move) != 1) begin
          dest_errors++;
          $display("gc: ERROR %s: unc %h, destination %s the source page, programmed %0d times", move.describe(),
                   move.got_unc, fix_die_holds(move.dch, move.dtgt, move.dlunsel, move.drow, page.data) ?
                   "holds" : "does not hold", gc_dest_programs(move));
        end
        if (read_cycle < 0 || (erase_cycle >= 0 && erase_cycle < read_cycle)) misordered++;
      end else if ((touched && move.got_status == ST_ABORTED) ||
                   (gc_member_touched.exists(move.cid) && move.got_status == GC_ST_RBLD_ABORT)) begin
        if (mnf_nand_pkg::page_programmed(move.dch, move.dtgt, move.dlunsel, 20'(move.drow))) begin
          reset_errors++;
          $display("gc: ERROR %s: aborted by the reset at %0d, but its destination is programmed", move.describe(),
                   reset_at);
        end
        model.forget_page(ver_dest_lun(move), move.drow);
        if (erase != null && erase.got_status == ST_OK) begin
          lost_to_reset++;
          $display("gc: %s aborted by the reset at %0d, then its block was erased", move.describe(), reset_at);
        end
      end else begin
        lost++;
        $display("gc: LOST %s %s, weak codewords %b: status %02h unc %h, source read at %0d, erase at %0d, first read of the row after the erase at %0d",
                 move.describe(), gc_kind_name(page.kind), page.weak_mask, move.got_status, move.got_unc, read_cycle,
                 erase_cycle, after_erase);
      end

      // What a reset decides
      if (touched) begin
        longint done;
        done = gc_dest_done(move);
        if ((read_cycle < 0 || read_cycle >= longint'(reset_at)) && move.got_status != ST_ABORTED) begin
          reset_errors++;
          $display("gc: ERROR %s: no source read before the reset at %0d, completed %02h", move.describe(), reset_at,
                   move.got_status);
        end
        if (done >= 0 && done < longint'(reset_at) && move.got_status != ST_OK) begin
          reset_errors++;
          $display("gc: ERROR %s: its program ended at %0d before the reset at %0d, completed %02h",
                   move.describe(), done, reset_at, move.got_status);
        end
        if (!gc_reset_channels[move.dch] && page.weak_mask == 4'h0 && read_cycle >= 0 &&
            read_cycle + GC_READ_ENDED < longint'(reset_at) && move.got_status != ST_OK) begin
          reset_errors++;
          $display("gc: ERROR %s: clean source read at %0d, long before the reset of its source channel at %0d, completed %02h",
                   move.describe(), read_cycle, reset_at, move.got_status);
        end
      end
    end

    // Erases, and what an aborted one leaves on the die
    foreach (gc_victims[v]) begin
      gc_block victim;
      nfc_cmd erase;
      int count;
      victim = gc_victims[v];
      erase = victim.erase;
      if (erase == null || erase.lost || sb.pending.exists(erase.cid)) continue;
      count = 0;
      foreach (sb.kept_trace[i])
        if (sb.kept_trace[i].cycle >= gc_from && sb.kept_trace[i].kind inside {mnf_nand_pkg::TR_ERASE,
            mnf_nand_pkg::TR_ERASE_MP} && cb_on_lun(sb.kept_trace[i], victim.lun) &&
            (int'(sb.kept_trace[i].row) >> 8) == victim.block)
          count++;
      if (erase.got_status == ST_OK) begin
        sb.check(count == 1, $sformatf("%s: the die erased the block %0d times", erase.describe(), count));
      end else if (gc_touched.exists(erase.cid) && erase.got_status == ST_ABORTED) begin
        foreach (victim.rows[i]) begin
          if (victim.pages[i] == null) continue;
          sb.check(fix_die_holds(victim.lun.ch, victim.lun.tgt, victim.lun.lunsel, victim.rows[i], victim.pages[i]),
                   $sformatf("%s: aborted, but row %05h is gone from the die", erase.describe(), victim.rows[i]));
          model.set_page(gc_lun_number(victim.lun), victim.rows[i], victim.pages[i]);
        end
      end else begin
        sb.error($sformatf("%s: erase of a collected block completed %02h", erase.describe(), erase.got_status));
      end
      foreach (victim.behind[i])
        if (!victim.behind[i].lost && !sb.pending.exists(victim.behind[i].cid) &&
            !(gc_touched.exists(victim.behind[i].cid) && victim.behind[i].got_status == ST_ABORTED))
          sb.check(victim.behind[i].got_status == ST_OK,
                   $sformatf("%s: write behind the moves completed %02h", victim.behind[i].describe(),
                             victim.behind[i].got_status));
    end

    $display("gc: %0d moves, %0d lost, %0d lost to a reset, %0d dropped by a global reset, %0d with the erase before the source read, %0d destination errors, %0d reset errors",
             gc_pages.size(), lost, lost_to_reset, dropped, misordered, dest_errors, reset_errors);
    $display("gc: %s", rec_model::get().summary());
    sb.check(lost == 0, $sformatf("%0d of %0d moved pages lost", lost, gc_pages.size()));
    sb.check(misordered == 0, $sformatf("%0d moves saw the erase of their block before their source read",
                                        misordered));
    sb.check(dest_errors == 0, $sformatf("%0d moves left a wrong destination", dest_errors));
    sb.check(reset_errors == 0, $sformatf("%0d moves against the channel reset rules", reset_errors));
    rec_check_restored();
  endtask

  // Destinations of good moves, host programs and known pages read back
  task automatic gc_read_back();
    nfc_cmd reads[$];
    int inexact;
    inexact = model.inexact_reads;
    foreach (gc_pages[i]) begin
      nfc_cmd move;
      move = gc_pages[i].move;
      if (move.lost || sb.pending.exists(move.cid) || move.got_status != ST_OK) continue;
      model.set_page(ver_dest_lun(move), move.drow, gc_pages[i].data);
      reads.push_back(make_read(move.dch, move.dtgt, move.dlunsel, move.drow, 4'hf));
    end
    foreach (gc_host_writes[i]) begin
      nfc_cmd write_cmd;
      write_cmd = gc_host_writes[i];
      if (write_cmd.lost || sb.pending.exists(write_cmd.cid)) continue;
      if (write_cmd.got_status != ST_OK) begin
        model.forget_page(write_cmd.lun(), write_cmd.row);
        continue;
      end
      reads.push_back(make_read(write_cmd.ch, write_cmd.tgt, write_cmd.lunsel, write_cmd.row, 4'hf));
    end
    foreach (gc_known_row[i])
      if (i < 8) reads.push_back(make_read(gc_known_lun[i].ch, gc_known_lun[i].tgt, gc_known_lun[i].lunsel,
                                           gc_known_row[i], 4'hf));
    foreach (reads[i]) fw.post(reads[i]);
    fw.doorbell(0);
    fw.wait_idle(600_000);
    foreach (reads[i])
      sb.check(reads[i].got_status == ST_OK && reads[i].got_unc == 0,
               $sformatf("%s: read back with status %02h unc %h", reads[i].describe(), reads[i].got_status,
                         reads[i].got_unc));
    sb.check(model.inexact_reads == inexact,
             $sformatf("%0d reads back found a page the model did not expect", model.inexact_reads - inexact));
    $display("gc: %0d pages read back", reads.size());
  endtask

  // Random collection

  // Victims on three or four channels, collected with host traffic beside
  task automatic gc_random_victims(int victims, int pages_min, int pages_extra, bit dead);
    bit [7:0] channels;
    channels = 8'h0;
    for (int v = 0; v < victims; v++) begin
      move_lun_t lun;
      gc_block victim;
      lun = gc_any_lun(~channels);
      channels[lun.ch] = 1'b1;
      victim = gc_new_victim(lun);
      gc_fill_victim(victim, pages_min + int'($urandom % (pages_extra + 1)), 75);
    end
    gc_write(35);
    gc_write_stripe(gc_victims[0], gc_victims[0].rows.size(), dead);
    gc_plan_moves();
  endtask

  task automatic test_gc_random();
    int lost;
    int lost_to_reset;
    gc_setup();
    gc_random_victims(3, 2, 2, seed[1:0] == 2'd3);
    gc_post_collection(50, 3, 2);
    fw.wait_idle(1_000_000);
    gc_judge(lost, lost_to_reset);
    sb.check(lost_to_reset == 0, "a page was lost to a reset in a test without one");
    gc_read_back();
  endtask

  // Resets

  // A channel soft reset. Every pending command of the channel, and every
  // move that has it as source or destination, may now end ABORTED.
  task automatic gc_soft_reset(int ch);
    foreach (sb.pending[cid]) begin
      nfc_cmd cmd;
      cmd = sb.pending[cid];
      if (cmd.ch != ch && !(cmd.opcode == OP_MOVE && cmd.dch == ch)) continue;
      cmd.status_set[ST_ABORTED] = 1'b1;
      if (!gc_touched.exists(cid)) gc_touched[cid] = cycle;
    end

    // A rebuild of a move's source reads every die of its stripe
    foreach (sb.pending[cid]) begin
      nfc_cmd cmd;
      bit [63:0] dies;
      cmd = sb.pending[cid];
      if (cmd.opcode != OP_MOVE || !cmd.flags[FLAG_XOR]) continue;
      dies = 64'(cmd.meta_ptr);
      if (dies[8*ch+:8] == 8'h0) continue;
      cmd.status_set[GC_ST_RBLD_ABORT] = 1'b1;
      gc_member_touched[cid] = 1'b1;
    end
    gc_reset_channels[ch] = 1'b1;
    $display("[%0d] gc: soft reset of channel %0d with %0d commands in flight", cycle, ch, sb.pending.num());
    fw.write_reg(R_CH0 + 16'(16 * ch), 32'h1);
  endtask

  // A fresh page that the model knows on each channel of the mask, read
  // back, must come back with its data
  task automatic gc_known_read(bit [7:0] channels, string when);
    nfc_cmd reads[$];
    bit waiting;
    for (int ch = 0; ch < 8; ch++) begin
      int row;
      move_lun_t lun;
      if (!channels[ch]) continue;
      lun = gc_any_lun(8'h1 << ch);
      row = gc_next_row(lun, int'($urandom % 4), 1);
      void'(model.preload(lun.ch, lun.tgt, lun.lunsel, row));
      reads.push_back(make_read(lun.ch, lun.tgt, lun.lunsel, row, 4'hf));
      fw.post(reads[$]);
    end
    fw.doorbell(0);
    waiting = 1;
    for (int waited = 0; waited < 200_000 && waiting; waited += 100) begin
      fw.wait_cycles(100);
      waiting = 0;
      foreach (reads[i]) if (sb.pending.exists(reads[i].cid)) waiting = 1;
    end
    foreach (reads[i])
      sb.check(!sb.pending.exists(reads[i].cid) && reads[i].got_status == ST_OK && reads[i].got_unc == 0,
               $sformatf("%s: read of known data %s: status %02h unc %h", reads[i].describe(), when,
                         reads[i].got_status, reads[i].got_unc));
  endtask

  // The channel back in NV-DDR3 and trained while the collection runs on
  task automatic gc_channel_back(int ch);
    nfc_cmd mode;
    nfc_cmd train;
    bit [31:0] value;
    holes_wait_channel_reset(ch);
    fw.read_reg(R_CH0 + 16'(16 * ch), value);
    sb.check(value[1:0] == 2'b00, $sformatf("CH_CTRL of channel %0d reads %h after its reset", ch, value));
    mode = fw.new_cmd(OP_MODE_SWITCH, ch, 0, 0, 0, 4'h0);
    train = fw.new_cmd(OP_TRAIN, ch, 0, 0, 0, 4'h0);
    fw.submit(mode);
    fw.submit(train);
    for (int waited = 0; waited < 600_000 && sb.pending.exists(train.cid); waited += 100) fw.wait_cycles(100);
    fw.read_reg(R_CH0 + 16'(16 * ch), value);
    sb.check(value[1], $sformatf("channel %0d not back in NV-DDR3", ch));
    fw.read_reg(R_CH0 + 16'(16 * ch + 12), value);
    sb.check(value[7:0] == 8'hff, $sformatf("channel %0d trained bits %02h after its reset", ch, value[7:0]));
    gc_known_read(8'h1 << ch, "after the reset of its channel");
  endtask

  // Global reset with the dies power cycled, then bring-up again. Commands
  // in flight are gone without a completion.
  task automatic gc_global_reset();
    int pending;
    fw.service_on = 0;
    @(negedge clk);
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;

    // The dies see the pins PHY_PIPE + 2 cycles late, and the block's
    // outputs hold their state for the first reset cycle. The dies are
    // power cycled at the end of the reset, because a die already in SDR
    // would meet the tail of an NV-DDR3 data output.
    repeat (6) @(negedge clk);
    mnf_nand_die_pkg::power_cycle_dies();
    pending = sb.pending.num();
    $display("[%0d] gc: global reset with %0d commands in flight", cycle, pending);
    sb.drop_pending(model);
    fw.forget_rings();
    rst_n = 1'b1;
    sb.completed_at_reset = sb.completed;
    fw.setup();
    fw.service_on = 1;
    rec_configure(32'h7, '{GC_DRIFT}, GC_FEAT_ADDR);
    switch_to_ddr();
    gc_known_read(8'hff, "after the global reset");
  endtask

  // The collection of test_gc_random with one or two channel resets at
  // random points, and on odd seeds a global reset after them
  task automatic test_gc_reset_random();
    int channels[$];
    int lost;
    int lost_to_reset;
    gc_setup();
    gc_random_victims(3, 2, 2, 1'b0);
    gc_post_collection(50, 3, 2);

    // Source or destination channels of the collection
    channels.push_back(gc_pages[$urandom % gc_pages.size()].move.ch);
    if ($urandom % 2) begin
      int other;
      nfc_cmd move;
      move = gc_pages[$urandom % gc_pages.size()].move;
      other = move.dch != channels[0] ? move.dch : move.ch;
      if (other != channels[0]) channels.push_back(other);
    end
    foreach (channels[c]) begin
      fw.wait_cycles(int'($urandom % 30_000));
      gc_soft_reset(channels[c]);
    end
    foreach (channels[c]) gc_channel_back(channels[c]);

    if (seed[0]) begin
      fw.wait_cycles(int'($urandom % 40_000));
      gc_global_reset();
    end
    fw.wait_idle(1_500_000);
    gc_judge(lost, lost_to_reset);
    $display("gc: channels %p reset%s, %0d pages lost to a reset", channels, seed[0] ? ", then a global reset" : "",
             lost_to_reset);
    gc_read_back();
  endtask

  // Directed corners

  // The ERASE of the source block right behind MOVEs whose sources need the
  // soft read, one clean and one noisy page on each of three channels
  task automatic test_gc_soft_erase();
    int channels[$];
    int lost;
    int lost_to_reset;
    gc_setup();
    for (int c = 0; c < 8; c++) channels.push_back(c);
    channels.shuffle();
    for (int i = 0; i < 3; i++) begin
      gc_block victim;
      victim = gc_new_victim(gc_any_lun(8'h1 << channels[i]));
      victim.erase_ring = 2;
      gc_add_row(victim, 0, GC_CLEAN, GC_OTHER_CHANNEL);
      gc_add_row(victim, 1, GC_SOFT, GC_OTHER_CHANNEL);
    end
    gc_write(0);
    gc_plan_moves();
    gc_post_collection(0, 0, 0);
    fw.wait_idle(800_000);
    gc_judge(lost, lost_to_reset);
    gc_read_back();
  endtask

  // A MOVE whose source needs the ladder, then a MOVE within the same LUN
  // and plane whose program heads the LUN's write list, then the ERASE of the
  // second move's block. The second move arrives while the first is still
  // undecided, so it must not use copy-back, because its hold would keep the
  // first move's ladder reads off the LUN. It goes with 00h-30h and 80h-10h.
  task automatic test_gc_copyback_behind();
    move_lun_t lun;
    gc_block weak_victim;
    gc_block clean;
    int lost;
    int lost_to_reset;
    gc_setup();
    lun = gc_any_lun(8'hff);
    weak_victim = gc_new_victim(lun);
    weak_victim.erase_ring = 0;
    gc_add_row(weak_victim, 3, GC_LADDER, GC_OTHER_CHANNEL);
    clean = gc_new_victim(lun);
    clean.erase_ring = 2;
    gc_add_row(clean, 5, GC_CLEAN, GC_SAME_PLANE);
    gc_write(0);
    gc_plan_moves();
    gc_post_collection(0, 0, 0);
    fw.wait_idle(800_000);
    gc_judge(lost, lost_to_reset);

    foreach (gc_pages[i]) begin
      nfc_cmd move;
      longint copy_read;
      longint first_level;
      move = gc_pages[i].move;
      if (gc_pages[i].kind != GC_CLEAN) continue;
      copy_read = ord2_first('{mnf_nand_pkg::TR_COPYBACK_READ}, ord2_source(move), move.row, 0, gc_from);
      first_level = -1;
      foreach (sb.kept_trace[t]) begin
        mnf_nand_pkg::mnf_nand_trace entry;
        entry = sb.kept_trace[t];
        if (entry.cycle >= gc_from && entry.kind == mnf_nand_pkg::TR_LUN_SET_FEAT && cb_on_lun(entry, ord2_source(move))
            && entry.feature_addr == GC_FEAT_ADDR && entry.feature_data != rec_model::get().default_offset &&
            first_level < 0)
          first_level = entry.cycle;
      end
      $display("gc: ch%0d copy-back read at %0d, first ladder Set Features of the LUN at %0d", move.ch, copy_read,
               first_level);
      sb.check(first_level >= 0, $sformatf("ch%0d: the first move took no ladder step, so the case was not reached",
                                           move.ch));
      sb.check(copy_read < 0, $sformatf("%s: copy-back read at %0d behind an undecided move of its LUN",
                                        move.describe(), copy_read));
      sb.check(cb_count(mnf_nand_pkg::TR_COPYBACK_PROGRAM, move_lun(move.dch, move.dtgt, move.dlunsel), move.drow) == 0,
               $sformatf("%s: programmed with 85h behind an undecided move of its LUN", move.describe()));
    end
    sb.check(mnf_nand_pkg::error_count("copyback") == 0 && mnf_nand_pkg::error_count("copyback_plane") == 0,
             "the die refused a copy-back program");
    gc_read_back();
  endtask

  // MOVEs whose destination is their own LUN, on three channels: a weak
  // source to another plane, a weak source to its own plane, which falls
  // back from copy-back to 80h-10h, and a clean source to another plane.
  // Each is followed on ring 2 by a PROGRAM of another block of the LUN, and
  // the clean one also by the ERASE of its block.
  task automatic test_gc_dest_source_lun();
    int channels[$];
    int lost;
    int lost_to_reset;
    gc_setup();
    for (int c = 0; c < 8; c++) channels.push_back(c);
    channels.shuffle();
    for (int i = 0; i < 3; i++) begin
      gc_block victim;
      victim = gc_new_victim(gc_any_lun(8'h1 << channels[i]));
      victim.erase_ring = i == 2 ? 2 : 0;
      gc_add_row(victim, 2 + i, i == 2 ? GC_CLEAN : GC_LADDER, i == 1 ? GC_SAME_PLANE : GC_OTHER_PLANE);
    end
    gc_write(0);
    gc_plan_moves();
    foreach (gc_victims[v]) begin
      nfc_cmd write_cmd;
      write_cmd = ord2_program(gc_victims[v].lun, gc_next_row(gc_victims[v].lun, int'($urandom % 4), 1));
      gc_victims[v].behind.push_back(write_cmd);
      gc_host_writes.push_back(write_cmd);
    end
    gc_post_collection(0, 0, 0);
    fw.wait_idle(800_000);
    gc_judge(lost, lost_to_reset);

    foreach (gc_pages[i]) begin
      nfc_cmd move;
      move = gc_pages[i].move;
      foreach (gc_pages[i].victim.behind[b]) ord2_check_order(move, gc_pages[i].victim.behind[b], gc_from);
      if (gc_pages[i].victim.dests[gc_pages[i].index] == GC_SAME_PLANE)
        sb.check(cb_count(mnf_nand_pkg::TR_COPYBACK_PROGRAM, ord2_source(move), move.drow) == 0,
                 $sformatf("%s: a move whose source needed recovery was programmed with 85h", move.describe()));
    end
    sb.check(mnf_nand_pkg::error_count("copyback") == 0, "the die flagged a copy-back program");
    gc_read_back();
  endtask

  function automatic bit gc_defaults(string name);
    case (name)
      "gc_random": max_cycles = 2_000_000;
      "gc_reset_random": max_cycles = 3_000_000;
      "gc_soft_erase", "gc_copyback_behind", "gc_dest_source_lun": max_cycles = 1_200_000;
      default: return 1'b0;
    endcase
    use_ddr = 1;
    return 1'b1;
  endfunction

  task automatic gc_run(string name, output bit found);
    found = 1'b1;
    case (name)
      "gc_random": test_gc_random();
      "gc_reset_random": test_gc_reset_random();
      "gc_soft_erase": test_gc_soft_erase();
      "gc_copyback_behind": test_gc_copyback_behind();
      "gc_dest_source_lun": test_gc_dest_source_lun();
      default: found = 1'b0;
    endcase
  endtask
