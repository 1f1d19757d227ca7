// NAND LUN, target and channel behaviour with protocol and timing checks
`timescale 1ns / 1ps
package mnf_nand_die_pkg;
  import mnf_nand_pkg::*;

  class mnf_nand_reg;
    byte unsigned b[];

    function new();
      b = new[PAGE_BYTES];
      foreach (b[i]) b[i] = 8'hff;
    endfunction

    function void fill(byte unsigned value);
      foreach (b[i]) b[i] = value;
    endfunction
  endclass

  typedef enum int {
    A_IDLE,
    A_READ,
    A_CACHE_READ,
    A_PROG,
    A_ERASE
  } array_op_e;

  // LUN registers, array operation, suspend state and features
  class mnf_nand_lun;
    int          channel;
    int          target;
    int          lun;
    mnf_nand_cfg cfg;

    mnf_nand_reg cache_reg[MAX_PLANES];
    mnf_nand_reg data_reg[MAX_PLANES];
    bit          cache_prog[MAX_PLANES];
    bit [15:0]   data_col[MAX_PLANES];
    bit          data_valid[MAX_PLANES];

    // Multi-plane queues
    bit [3:0]    prog_queued;
    bit [3:0]    erase_queued;
    bit [3:0]    read_queued;
    bit [19:0]   queued_row[MAX_PLANES];
    bit [15:0]   queued_col[MAX_PLANES];

    // Status
    bit          rdy = 1;
    bit          ardy = 1;
    bit          fail;
    bit          failc;
    bit          susp;
    longint      rdy_at = -1;
    longint      t_ready = -1;

    // Array operation
    array_op_e   aop = A_IDLE;
    longint      aop_start;
    longint      aop_end;
    bit [3:0]    aop_planes;
    bit [19:0]   aop_row[MAX_PLANES];
    bit [15:0]   aop_col[MAX_PLANES];
    bit [7:0]    aop_offset;
    bit          aop_cache;
    mnf_nand_reg prog_data[MAX_PLANES];

    // Cache program page waiting for the array
    bit          cp_pending;
    bit          cp_final;
    bit [3:0]    cp_planes;
    bit [19:0]   cp_row[MAX_PLANES];

    // Cache read transfer waiting for the array
    bit          cr_pending;
    bit          cr_end;
    bit [19:0]   cr_row;
    bit [15:0]   cr_col;
    bit          cache_read_open;
    bit [19:0]   cache_read_row;
    int          cache_read_plane;

    // Planes whose page register holds a copy-back read
    bit [3:0]    copyback_planes;

    // Suspend
    longint      sus_at = -1;
    array_op_e   s_aop;
    longint      s_remaining;
    longint      s_start;
    bit [3:0]    s_planes;
    bit [19:0]   s_row[MAX_PLANES];
    mnf_nand_reg s_data[MAX_PLANES];

    bit [31:0]   features[bit [7:0]];
    int          out_plane;
    int          out_col;
    longint      last_cmd_t = -1;

    function new(int channel, int target, int lun);
      this.channel = channel;
      this.target = target;
      this.lun = lun;
      cfg = nand_cfg();
      for (int p = 0; p < MAX_PLANES; p++) begin
        cache_reg[p] = new();
        data_reg[p] = new();
      end
    endfunction

    function bit [7:0] status();
      return {1'b1, rdy, ardy, 2'b00, susp, failc, fail};
    endfunction

    function bit [7:0] read_offset();
      return features.exists(cfg.offset_faddr) ? features[cfg.offset_faddr][7:0] : 8'h00;
    endfunction

    function bit cache_holds_program();
      for (int p = 0; p < MAX_PLANES; p++) if (cache_prog[p]) return 1;
      return 0;
    endfunction

    function void busy_for(longint t, longint beats);
      if (rdy || rdy_at < 0 && aop == A_IDLE) begin
        rdy = 0;
        rdy_at = t + beats;
      end else if (rdy_at >= 0 && rdy_at < t + beats) begin
        rdy_at = t + beats;
      end
    endfunction

    function void set_ready(longint t);
      if (!rdy) begin
        rdy = 1;
        t_ready = t;
      end
      rdy_at = -1;
    endfunction

    function void log_done(longint t, bit [7:0] opcode);
      mnf_nand_trace entry;
      entry = new(TR_DONE, t / 4, channel, target, lun);
      entry.opcode = opcode;
      entry.row = aop_row[0];
      for (int p = 0; p < MAX_PLANES; p++) if (aop_planes[p]) begin
        entry.row = aop_row[p];
        break;
      end
      entry.plane_mask = aop_planes;
      entry.status = status();
      entry.busy_cycles = (t - aop_start) / 4;
      trace_put(entry);
    endfunction

    // Earliest pending event, or -1
    function longint next_event();
      longint e;
      e = -1;
      if (aop != A_IDLE) e = aop_end;
      if (sus_at >= 0 && (e < 0 || sus_at < e)) e = sus_at;
      if (!rdy && rdy_at >= 0 && (e < 0 || rdy_at < e)) e = rdy_at;
      return e;
    endfunction

    function void update(longint t);
      forever begin
        longint e;
        e = next_event();
        if (e < 0 || e > t) break;
        if (aop != A_IDLE && aop_end == e) finish_array(e);
        else if (sus_at == e) finish_suspend(e);
        else set_ready(e);
      end
    endfunction

    function void sense(int plane, bit [19:0] row, bit [7:0] offset);
      byte unsigned bytes[];
      predict_read(channel, target, lun, row, offset, bytes);
      data_reg[plane].b = bytes;
      data_valid[plane] = 1;
    endfunction

    function void copy_to_cache(int plane);
      cache_reg[plane].b = data_reg[plane].b;
      out_plane = plane;
      out_col = data_col[plane];
    endfunction

    // A program or erase that ends inside tSUS leaves nothing to suspend, so
    // the pending suspend is dropped and cannot raise RDY over a later read.
    function void finish_array(longint t);
      array_op_e op;
      op = aop;
      aop = A_IDLE;
      ardy = 1;
      case (op)
        A_READ: begin
          for (int p = 0; p < MAX_PLANES; p++) if (aop_planes[p]) begin
            sense(p, aop_row[p], aop_offset);
            data_col[p] = aop_col[p];
            cache_reg[p].b = data_reg[p].b;
          end
          log_done(t, 8'h30);
          set_ready(t);
        end
        A_CACHE_READ: begin
          sense(cache_read_plane, aop_row[cache_read_plane], aop_offset);
          data_col[cache_read_plane] = aop_col[cache_read_plane];
          log_done(t, 8'h31);
          if (cr_pending) begin
            cr_pending = 0;
            cache_transfer(t, cr_end, cr_row, cr_col);
          end
        end
        A_PROG: begin
          bit failed;
          failed = 0;
          for (int p = 0; p < MAX_PLANES; p++) if (aop_planes[p]) begin
            int key;
            key = page_key(channel, target, lun, aop_row[p]);
            if (take_program_fail(key)) failed = 1;
          end
          // A failed program leaves every plane of the group as it was
          if (!failed) begin
            for (int p = 0; p < MAX_PLANES; p++) if (aop_planes[p])
              store_page(page_key(channel, target, lun, aop_row[p]), prog_data[p].b);
          end
          fail = failed;
          log_done(t, aop_cache ? 8'h15 : 8'h10);
          if (cp_pending) begin
            // The suspend was meant for the page that has just ended, not for the one behind it
            sus_at = -1;
            cp_pending = 0;
            start_program(t, cp_planes, cp_row, !cp_final);
            rdy = 0;
            rdy_at = cp_final ? -1 : t + 4 * cfg.t_cbsy;
          end else begin
            sus_at = -1;
            if (!rdy && rdy_at < 0) set_ready(t);
          end
        end
        A_ERASE: begin
          bit failed;
          failed = 0;
          for (int p = 0; p < MAX_PLANES; p++) if (aop_planes[p]) begin
            if (take_erase_fail(page_key(channel, target, lun, {aop_row[p][19:8], 8'h00}))) failed = 1;
          end
          if (!failed) begin
            for (int p = 0; p < MAX_PLANES; p++) if (aop_planes[p]) erase_block(channel, target, lun, aop_row[p]);
          end
          fail = failed;
          log_done(t, 8'hd0);
          sus_at = -1;
          if (!rdy && rdy_at < 0) set_ready(t);
        end
        default: ;
      endcase
    endfunction

    function void start_read(longint t, bit [3:0] planes, bit [19:0] rows[MAX_PLANES], bit [15:0] cols[MAX_PLANES]);
      aop = A_READ;
      aop_start = t;
      aop_end = t + 4 * cfg.t_r;
      aop_planes = planes;
      aop_row = rows;
      aop_col = cols;
      aop_offset = read_offset();
      aop_cache = 0;
      ardy = 0;
      rdy = 0;
      rdy_at = -1;
      read_queued = 0;
      cache_read_open = 0;
      for (int p = 0; p < MAX_PLANES; p++) if (planes[p]) begin
        cache_read_row = rows[p];
        cache_read_plane = p;
      end
    endfunction

    // Move the previous page to the cache register and, unless ending, sense the next
    function void cache_transfer(longint t, bit ending, bit [19:0] row, bit [15:0] col);
      copy_to_cache(cache_read_plane);
      if (ending) begin
        cache_read_open = 0;
        busy_for(t, 4 * cfg.t_rcbsy);
        return;
      end
      aop = A_CACHE_READ;
      aop_start = t;
      aop_end = t + 4 * cfg.t_r;
      cache_read_plane = row[9:8];
      aop_planes = 4'b1 << row[9:8];
      aop_row[row[9:8]] = row;
      aop_col[row[9:8]] = col;
      aop_offset = read_offset();
      aop_cache = 1;
      ardy = 0;
      cache_read_row = row;
      cache_read_open = 1;
      rdy = 0;
      rdy_at = t + 4 * cfg.t_rcbsy;
    endfunction

    function void cache_read(longint t, bit [19:0] row, bit [15:0] col);
      if (aop == A_CACHE_READ) begin
        cr_pending = 1;
        cr_end = 0;
        cr_row = row;
        cr_col = col;
        rdy = 0;
        rdy_at = -1;
      end else begin
        cache_transfer(t, 0, row, col);
      end
    endfunction

    function void cache_end(longint t);
      if (aop == A_CACHE_READ) begin
        cr_pending = 1;
        cr_end = 1;
        rdy = 0;
        rdy_at = -1;
      end else begin
        cache_transfer(t, 1, 0, 0);
      end
    endfunction

    // FAIL belongs to the operation now started and FAILC to the one before,
    // so a cache page's result moves to FAILC when the next page enters the array.
    function void start_status();
      failc = fail;
      fail = 0;
    endfunction

    function void start_program(longint t, bit [3:0] planes, bit [19:0] rows[MAX_PLANES], bit cache);
      start_status();
      aop = A_PROG;
      aop_start = t;
      aop_end = t + 4 * cfg.t_prog;
      aop_planes = planes;
      aop_row = rows;
      aop_cache = cache;
      ardy = 0;
      for (int p = 0; p < MAX_PLANES; p++) if (planes[p]) begin
        prog_data[p] = new();
        prog_data[p].b = cache_reg[p].b;
        cache_prog[p] = 0;
      end
    endfunction

    // 10h or 15h. A page confirmed while the array is busy waits in the cache register.
    function void program_page(longint t, bit [3:0] planes, bit [19:0] rows[MAX_PLANES], bit cache);
      prog_queued = 0;
      if (aop == A_PROG) begin
        cp_pending = 1;
        cp_final = !cache;
        cp_planes = planes;
        cp_row = rows;
        rdy = 0;
        rdy_at = -1;
        return;
      end
      start_program(t, planes, rows, cache);
      rdy = 0;
      rdy_at = cache ? t + 4 * cfg.t_cbsy : -1;
    endfunction

    function void erase(longint t, bit [3:0] planes, bit [19:0] rows[MAX_PLANES]);
      start_status();
      erase_queued = 0;
      aop = A_ERASE;
      aop_start = t;
      aop_end = t + 4 * cfg.t_bers;
      aop_planes = planes;
      aop_row = rows;
      aop_cache = 0;
      ardy = 0;
      rdy = 0;
      rdy_at = -1;
    endfunction

    function void suspend(longint t);
      sus_at = t + 4 * cfg.t_sus;
      rdy = 0;
      rdy_at = -1;
    endfunction

    function void finish_suspend(longint t);
      sus_at = -1;
      if (aop == A_PROG || aop == A_ERASE) begin
        s_aop = aop;
        s_remaining = aop_end - t;
        s_start = aop_start;
        s_planes = aop_planes;
        s_row = aop_row;
        s_data = prog_data;
        aop = A_IDLE;
        susp = 1;
        ardy = 1;
      end
      set_ready(t);
    endfunction

    function void resume(longint t);
      aop = s_aop;
      aop_end = t + s_remaining;
      aop_start = s_start;
      aop_planes = s_planes;
      aop_row = s_row;
      prog_data = s_data;
      aop_cache = 0;
      susp = 0;
      ardy = 0;
      rdy = 0;
      rdy_at = -1;
    endfunction

    // Reset aborts the array operation, and a page under program keeps its old content
    function void reset(longint t);
      aop = A_IDLE;
      cp_pending = 0;
      cr_pending = 0;
      cache_read_open = 0;
      copyback_planes = 0;
      susp = 0;
      sus_at = -1;
      prog_queued = 0;
      erase_queued = 0;
      read_queued = 0;
      fail = 0;
      failc = 0;
      ardy = 1;
      for (int p = 0; p < MAX_PLANES; p++) cache_prog[p] = 0;
      rdy = 0;
      rdy_at = t + 4 * cfg.t_rst;
    endfunction
  endclass

  typedef enum int {
    IN_NONE,
    IN_PROG,
    IN_FEAT
  } input_e;

  typedef enum int {
    OUT_NONE,
    OUT_STATUS,
    OUT_DATA,
    OUT_BYTES,
    OUT_TRAIN
  } output_e;

  typedef enum int {
    RUN_IDLE,
    RUN_PRE,
    RUN_ON,
    RUN_POST
  } run_e;

  // Target command decoder, data paths and timing checks for its LUNs
  class mnf_nand_target;
    int           channel;
    int           target;
    mnf_nand_cfg  cfg;
    mnf_nand_lun  luns[NLUN_TGT];
    longint       now;

    bit           ddr;
    bit           mode_next;
    longint       mode_at = -1;
    longint       itc_until = -1;
    int           sel_lun;

    // Edge times in beats
    longint       t_ce_fall = -1;
    longint       t_we_fall = -1;
    longint       t_we_rise = -1;
    longint       t_re_fall = -1;
    longint       t_re_rise = -1;
    longint       t_cmd_rise = -1;
    longint       t_addr_rise = -1;
    longint       t_ccs_out = -1;
    longint       t_ccs_in = -1;
    longint       t_wb_ref = -1;
    bit           strobe_seen;
    bit           we_cle;
    bit           we_ale;
    bit [7:0]     we_dq;
    bit           we_unstable;

    // Command sequence
    bit [7:0]     cmd;
    bit           cmd_open;
    bit [7:0]     addr[$];
    int           addr_need;
    bit           pend00;
    bit           pend_susp;
    bit           pend_res;
    bit           pend_train;
    int           mp_lun = -1;

    // Data input
    input_e       in_kind;
    int           in_lun;
    int           in_plane;
    int           in_col;
    bit [19:0]    in_row;
    bit           in_first;
    bit           in_lun_level;
    bit           in_copyback;
    bit [7:0]     in_faddr;
    bit [7:0]     in_feat[$];
    bit           prog_open;

    // Data output
    output_e      out_kind;
    output_e      out_return;
    int           out_lun;
    byte unsigned out_bytes[$];
    int           out_idx;
    bit           out_needs_ready;
    bit [7:0]     train_a;
    bit [7:0]     train_b;
    bit [7:0]     train_mask;

    // Pins driven by the die
    bit [7:0]     die_dq;
    bit           die_drive;
    bit           sdr_burst;
    run_e         rd_state;
    run_e         wr_state;
    bit           pend_edge;
    bit           pend_rise;
    longint       pend_t;
    int           run_bytes;
    longint       t_rd_pre = -1;
    longint       t_rd_post = -1;
    longint       t_wr_pre = -1;
    longint       t_wr_low = -1;
    longint       t_last_edge = -1;
    bit           mode_reported;
    bit           contention_reported;

    // Burst record for the trace
    int           burst_bytes;
    longint       burst_start;
    bit           burst_out;
    int           burst_lun;
    int           burst_col;
    bit [31:0]    burst_hash;

    // Chip-enable phase record for the trace
    int           phase_bytes;
    bit [7:0]     phase_op;
    bit           phase_op_seen;

    function new(int channel, int target);
      this.channel = channel;
      this.target = target;
      cfg = nand_cfg();
      for (int l = 0; l < NLUN_TGT; l++) luns[l] = new(channel, target, l);
    endfunction

    function void fail(string check, string msg);
      report(check, now / 4, channel, target, sel_lun, msg);
    endfunction

    // Compare a gap with the mode minimum and with the programmed value
    function void chk(tparam_e param, longint from, longint t);
      longint gap;
      longint need_min;
      longint need_prog;
      if (from < 0) return;
      gap = t - from;
      need_min = 4 * longint'(cfg.tmin[ddr][param]);
      need_prog = 4 * longint'(cfg.tim[ddr][param]);
      if (gap < need_min) begin
        string mode;
        mode = ddr ? "NV-DDR3" : "SDR";
        fail({tparam_name(param), "_min"}, $sformatf("%0d beats, %s minimum is %0d cycles",
             gap, mode, cfg.tmin[ddr][param]));
      end
      if (gap < need_prog)
        fail(tparam_name(param), $sformatf("%0d beats, programmed %0d cycles", gap, cfg.tim[ddr][param]));
    endfunction

    function void update(longint t);
      if (mode_at >= 0 && t >= mode_at) begin
        ddr = mode_next;
        mode_at = -1;
      end
      foreach (luns[l]) luns[l].update(t);
    endfunction

    // Earliest mode or LUN event, or -1. The channel clears it to 0 whenever
    // it calls into the target, because a command can schedule a new event.
    longint       wake_at = 0;

    function void plan_wake();
      wake_at = mode_at;
      foreach (luns[l]) begin
        longint e;
        e = luns[l].next_event();
        if (e >= 0 && (wake_at < 0 || e < wake_at)) wake_at = e;
      end
    endfunction

    function bit ready();
      return luns[0].rdy && luns[1].rdy;
    endfunction

    // Target-level commands (ONFI, section 5.1 Command Set, command set
    // table) are not acceptable while any LUN of the target is busy, and a
    // LUN counts as busy here while either RDY or ARDY is clear.
    function void check_target_command(bit [7:0] op, longint t);
      string name;
      case (op)
        8'h90: name = "Read ID (90h)";
        8'hec: name = "Read Parameter Page (ECh)";
        8'hee: name = "Get Features (EEh)";
        default: name = "Set Features (EFh)";
      endcase
      foreach (luns[l]) begin
        luns[l].update(t);
        if (!luns[l].rdy || !luns[l].ardy)
          report("busy_lun", t / 4, channel, target, l,
                 $sformatf("%s while LUN %0d of the target is busy (RDY %0d, ARDY %0d)",
                           name, l, luns[l].rdy, luns[l].ardy));
      end
    endfunction

    function bit needs_beat();
      return rd_state == RUN_ON || pend_edge || wr_state == RUN_ON;
    endfunction

    function mnf_nand_trace log_cmd(trace_kind_e kind, int lun, bit [7:0] opcode);
      mnf_nand_trace entry;
      entry = new(kind, now / 4, channel, target, lun);
      entry.opcode = opcode;
      entry.ddr = ddr;
      if (lun >= 0) begin
        if (luns[lun].last_cmd_t >= 0) entry.since_prev = (now - luns[lun].last_cmd_t) / 4;
        luns[lun].last_cmd_t = now;
      end
      trace_put(entry);
      return entry;
    endfunction

    function void end_burst();
      mnf_nand_trace entry;
      if (burst_bytes == 0) return;
      entry = new(burst_out ? TR_DATA_OUT : TR_DATA_IN, now / 4, channel, target, burst_lun);
      entry.bytes = burst_bytes;
      entry.start_cycle = burst_start / 4;
      entry.column = 16'(burst_col);
      entry.data_hash = burst_hash;
      entry.ddr = ddr;
      trace_put(entry);
      burst_bytes = 0;
    endfunction

    function void count_byte(bit out, int lun, int col, bit [7:0] value);
      if (burst_bytes != 0 && burst_out != out) end_burst();
      if (burst_bytes == 0) begin
        burst_start = now;
        burst_out = out;
        burst_lun = lun;
        burst_col = col;
        burst_hash = 32'h811c9dc5;
      end
      burst_hash = (burst_hash ^ {24'h0, value}) * 32'h01000193;
      burst_bytes++;
      phase_bytes++;
      if (mp_lun >= 0 && lun != mp_lun)
        fail("multi_lun", $sformatf("data of LUN %0d inside the program group of LUN %0d", lun, mp_lun));
    endfunction

    // Address helpers
    function bit [23:0] row_at(int first);
      return {addr[first + 2], addr[first + 1], addr[first]};
    endfunction

    function void guard(int lun);
      if (mp_lun >= 0 && lun != mp_lun)
        fail("multi_lun", $sformatf("LUN %0d addressed inside the program group of LUN %0d", lun, mp_lun));
    endfunction

    function bit lun_ready(int lun, string what);
      if (!luns[lun].rdy) begin
        fail("busy_lun", {what, " to a busy LUN"});
        return 0;
      end
      return 1;
    endfunction

    // Chip enable
    function void ce_fall(longint t);
      now = t;
      t_ce_fall = t;
      strobe_seen = 0;
      phase_bytes = 0;
      phase_op_seen = 0;
    endfunction

    function void ce_rise(longint t, pins_t p, output bit cap_valid, output bit [7:0] cap_byte);
      now = t;
      cap_valid = 0;
      cap_byte = 8'hff;
      if (pend_edge) begin
        pend_edge = 0;
        if (pend_rise && run_bytes >= 2 && run_bytes % 2 == 0 && !cfg.ddr_odd_bursts) begin
          t_rd_post = pend_t;
        end else begin
          t_last_edge = pend_t;
          die_dq = next_out_byte();
          run_bytes++;
          t_rd_post = pend_rise ? pend_t : -1;
          cap_valid = p.ddr;
          cap_byte = die_dq;
        end
        rd_state = RUN_POST;
      end
      end_read_run(p);
      if (wr_state != RUN_IDLE) end_write_run(t);
      if (!p.we_n) fail("we_at_ce_rise", "CE_n rose with WE_n low");
      if (t_we_rise > t_ce_fall) chk(T_WH, t_we_rise, t);
      resolve_deferred(t);
      end_burst();
      if (cfg.trace_bus) log_phase();
    endfunction

    // One entry per CE_n low phase, charged to the LUN selected at its end
    function void log_phase();
      mnf_nand_trace entry;
      entry = new(TR_BUS, now / 4, channel, target, sel_lun);
      entry.start_cycle = t_ce_fall / 4;
      entry.bytes = phase_bytes;
      entry.opcode = phase_op_seen ? phase_op : 8'h00;
      entry.ddr = ddr;
      trace_put(entry);
    endfunction

    // One beat while this target's CE_n is low, with the captured byte if any
    function void beat(longint t, pins_t p, pins_t q, output bit cap_valid, output bit [7:0] cap_byte);
      bit we_fall;
      bit we_rise;
      bit re_fall;
      bit re_rise;
      bit dqs_edge;
      bit die_edge;
      bit moved;
      now = t;
      cap_valid = 0;
      cap_byte = 8'hff;
      die_edge = 0;
      we_fall = q.we_n && !p.we_n;
      we_rise = !q.we_n && p.we_n;
      re_fall = q.re_n && !p.re_n;
      re_rise = !q.re_n && p.re_n;
      dqs_edge = p.dqs_oe && q.dqs_oe && (p.dqs != q.dqs);

      if ((we_fall || re_fall || dqs_edge) && t < itc_until)
        fail("tITC", "bus activity before the interface change time has passed");
      if ((we_fall || re_fall) && !strobe_seen) begin
        chk(T_CS, t_ce_fall, t);
        strobe_seen = 1;
      end
      if ((we_fall && !p.re_n) || (re_fall && !p.we_n)) fail("we_re_low", "WE_n and RE_n low together");

      // Read strobes
      if (!ddr) begin
        if (re_fall) begin
          if (!sdr_burst) begin
            first_output(t);
            sdr_burst = 1;
          end else begin
            chk(T_REH, t_re_rise, t);
          end
          t_re_fall = t;
          if (p.ddr && !mode_reported) begin
            fail("phy_mode", "PHY in NV-DDR3 capture mode while the die is in SDR");
            mode_reported = 1;
          end
          die_dq = next_out_byte();
          die_drive = 1;
        end
        if (re_rise) begin
          chk(T_RP, t_re_fall, t);
          t_re_rise = t;
          if (!p.ddr && die_drive) begin
            cap_valid = 1;
            cap_byte = die_dq;
          end
          die_drive = 0;
        end
      end else begin
        // Each data edge is classified one beat late, when we know whether the
        // run goes on, so that the postamble rise of an even burst carries no byte.
        moved = re_fall || re_rise;
        if (pend_edge) begin
          pend_edge = 0;
          if (!moved && pend_rise && run_bytes >= 2 && run_bytes % 2 == 0 && !cfg.ddr_odd_bursts) begin
            rd_state = RUN_POST;
            t_rd_post = pend_t;
          end else begin
            die_edge = 1;
            if (!moved) begin
              rd_state = RUN_POST;
              t_rd_post = pend_rise ? pend_t : -1;
            end
          end
        end
        if (die_edge) begin
          t_last_edge = pend_t;
          die_dq = next_out_byte();
          run_bytes++;
          if (!p.ddr && !mode_reported) begin
            fail("phy_mode", "PHY in SDR capture mode while the die is in NV-DDR3");
            mode_reported = 1;
          end
          if (p.ddr) begin
            cap_valid = 1;
            cap_byte = die_dq;
          end
        end
        case (rd_state)
          RUN_IDLE: if (re_fall) begin
            first_output(t);
            rd_state = RUN_PRE;
            t_rd_pre = t;
            die_drive = 1;
            run_bytes = 0;
          end
          RUN_PRE: if (re_rise) begin
            chk(T_RPRE, t_rd_pre, t);
            rd_state = RUN_ON;
            pend_edge = 1;
            pend_rise = 1;
            pend_t = t;
          end
          RUN_ON: if (moved) begin
            pend_edge = 1;
            pend_rise = re_rise;
            pend_t = t;
          end
          RUN_POST: begin
            if (re_rise) t_rd_post = t;
            if (re_fall) begin
              chk(T_RPST, t_rd_post, t);
              rd_state = RUN_PRE;
              t_rd_pre = t;
              run_bytes = 0;
            end
          end
          default: ;
        endcase
        if (re_rise) t_re_rise = t;
        if (!p.ddr && re_rise && die_drive) begin
          cap_valid = 1;
          cap_byte = die_dq;
        end
      end
      if (p.dq_oe && !contention_reported &&
          (ddr ? (rd_state == RUN_PRE || rd_state == RUN_ON) : (sdr_burst && !p.re_n))) begin
        fail("dq_contention", "controller drives DQ while the die outputs data");
        contention_reported = 1;
      end

      // Data input strobes
      ddr_write(t, p, q);

      // Command, address and SDR data input cycles
      if (we_fall) begin
        end_read_run(p);
        chk(T_WH, t_we_rise, t);
        chk(T_RHW, t_re_rise, t);
        t_we_fall = t;
        we_cle = p.cle;
        we_ale = p.ale;
        we_dq = p.dq;
        we_unstable = 0;
      end else if (!p.we_n && (p.cle != we_cle || p.ale != we_ale || p.dq != we_dq)) begin
        we_unstable = 1;
      end
      if (we_rise) begin
        chk(T_WP, t_we_fall, t);
        t_we_rise = t;
        if (we_unstable) fail("cycle_hold", "CLE, ALE or DQ changed while WE_n was low");
        if (!p.dq_oe) fail("dq_oe", "DQ not driven at the WE_n rising edge");
        if (p.cle && !p.ale) latch_command(p.dq, t);
        else if (p.ale && !p.cle) latch_address(p.dq, t);
        else if (!p.cle && !p.ale) begin
          if (ddr) fail("mode", "SDR data input cycle while the die is in NV-DDR3");
          data_in(p.dq, t);
        end else fail("cle_ale", "CLE and ALE high together");
      end
    endfunction

    function void abort_bus(longint t);
      now = t;
      end_burst();
      rd_state = RUN_IDLE;
      wr_state = RUN_IDLE;
      pend_edge = 0;
      die_drive = 0;
      sdr_burst = 0;
      t_ce_fall = -1;
      t_wb_ref = -1;
    endfunction

    function void end_read_run(pins_t p);
      if (ddr && rd_state != RUN_IDLE) begin
        if (rd_state == RUN_PRE) fail("tRPRE", "read burst ended inside its preamble");
        else if (!p.re_n || t_rd_post < 0) fail("tRPST", "RE_n not returned high after the read burst");
        else chk(T_RPST, t_rd_post, now);
        rd_state = RUN_IDLE;
      end
      die_drive = 0;
      sdr_burst = 0;
      contention_reported = 0;
      mode_reported = 0;
    endfunction

    function void ddr_write(longint t, pins_t p, pins_t q);
      bit strobe;
      strobe = p.dqs_oe && q.dqs_oe && (p.dqs != q.dqs);
      if (p.dqs_oe && !q.dqs_oe) begin
        wr_state = RUN_PRE;
        t_wr_pre = t;
        if (p.dqs) fail("tWPRE", "DQS high at the start of the write preamble");
      end
      if (!p.dqs_oe && q.dqs_oe && wr_state != RUN_IDLE) begin
        end_write_run(t);
        return;
      end
      if (!strobe) begin
        if (wr_state == RUN_ON) begin
          wr_state = RUN_POST;
          t_wr_low = p.dqs ? -1 : t_last_edge;
        end
        return;
      end
      if (!ddr) begin
        fail("mode", "DQS toggled while the die is in SDR");
        return;
      end
      case (wr_state)
        RUN_PRE: begin
          if (p.dqs) begin
            chk(T_WPRE, t_wr_pre, t);
            wr_state = RUN_ON;
            t_last_edge = t;
            data_in(p.dq, t);
          end else begin
            fail("tWPRE", "DQS fell inside the write preamble");
          end
        end
        RUN_ON: begin
          t_last_edge = t;
          if (!p.dq_oe) fail("dq_oe", "DQ not driven at a DQS edge");
          data_in(p.dq, t);
        end
        RUN_POST: begin
          if (!p.dqs) begin
            t_wr_low = t;
          end else begin
            chk(T_WPRE, t_wr_low, t);
            wr_state = RUN_ON;
            t_last_edge = t;
            data_in(p.dq, t);
          end
        end
        default: ;
      endcase
    endfunction

    function void end_write_run(longint t);
      if (wr_state == RUN_ON || wr_state == RUN_POST) begin
        if (wr_state == RUN_ON && t_last_edge == t - 1) t_wr_low = t_last_edge;
        if (t_wr_low < 0) fail("tWPST", "DQS high at the end of the write burst");
        else chk(T_WPST, t_wr_low, t);
      end
      wr_state = RUN_IDLE;
    endfunction

    // First read strobe after a command
    function void first_output(longint t);
      // 00h after a status read returns to the data output that was open
      if (pend00) begin
        pend00 = 0;
        cmd_open = 0;
        if (out_kind == OUT_STATUS) out_kind = out_return;
        if (out_kind == OUT_DATA) out_lun = sel_lun;
      end
      if (pend_train) resolve_train();
      if (out_kind == OUT_NONE) fail("no_output", "read strobe with no data output selected");
      chk(T_WHR, t_cmd_rise, t);
      if (t_ccs_out >= 0) begin
        chk(T_CCS, t_ccs_out, t);
        t_ccs_out = -1;
      end
      if (out_kind == OUT_DATA) begin
        if (lun_ready(out_lun, "data output")) chk(T_RR, luns[out_lun].t_ready, t);
      end else if (out_kind == OUT_BYTES && out_needs_ready) begin
        if (!luns[out_lun].rdy) fail("busy_lun", "data output before the LUN is ready");
      end
    endfunction

    function bit [7:0] next_out_byte();
      bit [7:0] value;
      value = 8'hff;
      case (out_kind)
        OUT_STATUS: begin
          luns[out_lun].update(now);
          value = luns[out_lun].status();
        end
        OUT_DATA: begin
          mnf_nand_lun lun;
          lun = luns[out_lun];
          if (lun.out_col < PAGE_BYTES) value = lun.cache_reg[lun.out_plane].b[lun.out_col];
          else if (lun.out_col == PAGE_BYTES) fail("column", "data output past the end of the page");
          count_byte(1, out_lun, lun.out_col, value);
          lun.out_col++;
        end
        OUT_BYTES: begin
          value = (out_idx < out_bytes.size()) ? out_bytes[out_idx] : 8'h00;
          count_byte(1, out_lun, out_idx, value);
          out_idx++;
        end
        OUT_TRAIN: begin
          value = (out_idx[0] ? train_b : train_a) ^ train_mask;
          count_byte(1, out_lun, out_idx, value);
          out_idx++;
        end
        default: ;
      endcase
      return value;
    endfunction

    function void data_in(bit [7:0] value, longint t);
      if (cmd_open && cmd == 8'h85 && addr.size() == 2) resolve_change_write_column();
      if (in_first) begin
        in_first = 0;
        if (t_ccs_in >= 0) chk(T_CCS, t_ccs_in, t);
        else chk(T_ADL, t_addr_rise, t);
        t_ccs_in = -1;
      end
      case (in_kind)
        IN_PROG: begin
          mnf_nand_lun lun;
          lun = luns[in_lun];
          if (in_col < PAGE_BYTES) lun.cache_reg[in_plane].b[in_col] = value;
          else if (in_col == PAGE_BYTES) fail("column", "data input past the end of the page");
          count_byte(0, in_lun, in_col, value);
          in_col++;
        end
        IN_FEAT: begin
          in_feat.push_back(value);
          count_byte(0, in_lun, in_feat.size() - 1, value);
          if (in_feat.size() == 4) apply_features(t);
        end
        default: fail("data_in", "data input with no program or Set Features open");
      endcase
    endfunction

    // Commands
    function void open_cmd(bit [7:0] op, int need);
      cmd = op;
      cmd_open = 1;
      addr.delete();
      addr_need = need;
    endfunction

    function void latch_command(bit [7:0] op, longint t);
      if ((op == 8'h70 || op == 8'h78) && t_wb_ref >= 0) begin
        chk(T_WB, t_wb_ref, t_we_fall);
        t_wb_ref = -1;
      end
      t_cmd_rise = t;
      if (!phase_op_seen) begin
        phase_op = op;
        phase_op_seen = 1;
      end
      end_burst();
      resolve_deferred(t);
      if (cmd_open && cmd == 8'h85 && addr.size() == 2) resolve_change_write_column();
      // Reset is taken at any time, so FFh may cut an address sequence short
      // (the block's own reset stops the bus in the middle of one)
      if (op != 8'hff && cmd_open && addr.size() < addr_need && !(cmd == 8'h85 && prog_open) &&
          !(cmd == 8'h00 && addr.size() == 0))
        fail("address", $sformatf("%02hh followed by %0d of %0d address cycles", cmd, addr.size(), addr_need));
      pend00 = 0;
      pend_train = 0;
      if (op == cfg.suspend_op) begin
        open_cmd(op, 3);
        pend_susp = 1;
        return;
      end
      if (op == cfg.resume_op) begin
        open_cmd(op, 3);
        pend_res = 1;
        return;
      end
      case (op)
        8'h00: begin
          open_cmd(op, 5);
          pend00 = 1;
        end
        8'h05: open_cmd(op, 2);
        8'h06: open_cmd(op, 5);
        8'h30, 8'h31, 8'h32, 8'h35: confirm_read(op, t);
        8'h3f: confirm_cache_end(t);
        8'he0: confirm_change_column(t);
        8'h80: open_cmd(op, 5);
        8'h85: open_cmd(op, 5);
        8'h10, 8'h11, 8'h15: confirm_program(op, t);
        8'h60: open_cmd(op, 3);
        8'hd0, 8'hd1: confirm_erase(op, t);
        8'h70: begin
          cmd_open = 0;
          if (out_kind != OUT_STATUS) out_return = out_kind;
          out_kind = OUT_STATUS;
          out_lun = sel_lun;
          if (cfg.trace_status) void'(log_cmd(TR_STATUS, sel_lun, op));
        end
        8'h78: open_cmd(op, 3);
        8'hff: target_reset(t);
        8'hef, 8'hee, 8'hec, 8'h90: begin
          check_target_command(op, t);
          open_cmd(op, 1);
        end
        8'hd5, 8'hd4: open_cmd(op, 2);
        8'h62: begin
          open_cmd(op, 4);
          pend_train = 1;
        end
        default: begin
          cmd_open = 0;
          fail("opcode", $sformatf("unsupported opcode %02hh", op));
        end
      endcase
    endfunction

    function void latch_address(bit [7:0] value, longint t);
      t_cmd_rise = t;
      t_addr_rise = t;
      end_burst();
      if (!cmd_open || addr.size() >= addr_need) begin
        fail("address", $sformatf("unexpected address cycle %02hh", value));
        return;
      end
      addr.push_back(value);
      if (cmd == 8'h00) pend00 = 0;
      if (addr.size() == addr_need) address_complete(t);
    endfunction

    function void address_complete(longint t);
      bit [23:0] row;
      int lun;
      case (cmd)
        8'h80, 8'h85: open_program(t);
        8'h78: begin
          row = row_at(0);
          lun = row[20];
          guard(lun);
          sel_lun = lun;
          if (out_kind != OUT_STATUS) out_return = out_kind;
          out_kind = OUT_STATUS;
          out_lun = lun;
          cmd_open = 0;
          if (cfg.trace_status) void'(log_cmd(TR_STATUS_EN, lun, cmd));
        end
        8'hef: begin
          cmd_open = 0;
          in_kind = IN_FEAT;
          in_lun_level = 0;
          in_lun = sel_lun;
          in_faddr = addr[0];
          in_feat.delete();
          in_first = 1;
          t_ccs_in = -1;
        end
        8'hd5: begin
          cmd_open = 0;
          lun = addr[0][0];
          guard(lun);
          void'(lun_ready(lun, "LUN Set Features"));
          sel_lun = lun;
          in_kind = IN_FEAT;
          in_lun_level = 1;
          in_lun = lun;
          in_faddr = addr[1];
          in_feat.delete();
          in_first = 1;
          t_ccs_in = -1;
        end
        8'hee, 8'hd4: begin
          bit [31:0] value;
          mnf_nand_trace entry;
          cmd_open = 0;
          lun = (cmd == 8'hd4) ? int'(addr[0][0]) : sel_lun;
          if (cmd == 8'hd4) guard(lun);
          if (cmd == 8'hd4) void'(lun_ready(lun, "LUN Get Features"));
          sel_lun = lun;
          in_faddr = (cmd == 8'hd4) ? addr[1] : addr[0];
          value = luns[lun].features.exists(in_faddr) ? luns[lun].features[in_faddr] : 32'h0;
          out_bytes.delete();
          for (int i = 0; i < 4; i++) out_bytes.push_back(value[8*i +: 8]);
          out_idx = 0;
          out_kind = OUT_BYTES;
          out_lun = lun;
          out_needs_ready = 1;
          if (cmd == 8'hee) foreach (luns[l]) luns[l].busy_for(t, 4 * cfg.t_feat);
          else luns[lun].busy_for(t, 4 * cfg.t_feat);
          t_wb_ref = t;
          entry = log_cmd(cmd == 8'hd4 ? TR_LUN_GET_FEAT : TR_GET_FEAT, lun, cmd);
          entry.feature_addr = in_faddr;
          entry.feature_data = value;
        end
        8'hec: begin
          byte unsigned page[];
          cmd_open = 0;
          if (addr[0] != 8'h00) fail("address", "parameter page address other than 00h");
          param_page(page);
          out_bytes.delete();
          for (int copy = 0; copy < 3; copy++) foreach (page[i]) out_bytes.push_back(page[i]);
          out_idx = 0;
          out_kind = OUT_BYTES;
          out_lun = sel_lun;
          out_needs_ready = 1;
          luns[sel_lun].busy_for(t, 4 * cfg.t_param);
          t_wb_ref = t;
          void'(log_cmd(TR_PARAM, sel_lun, cmd));
        end
        8'h90: begin
          cmd_open = 0;
          out_bytes.delete();
          if (addr[0] == 8'h00) begin
            foreach (cfg.id_bytes[i]) out_bytes.push_back(cfg.id_bytes[i]);
          end else if (addr[0] == 8'h20) begin
            out_bytes = '{8'h4f, 8'h4e, 8'h46, 8'h49};
          end else begin
            fail("address", $sformatf("Read ID address %02hh", addr[0]));
          end
          out_idx = 0;
          out_kind = OUT_BYTES;
          out_lun = sel_lun;
          out_needs_ready = 0;
          void'(log_cmd(TR_READ_ID, -1, cmd));
        end
        8'h62: resolve_train();
        default: begin
          if (pend_susp || pend_res) resolve_deferred(t);
        end
      endcase
    endfunction

    function void resolve_train();
      int lun;
      pend_train = 0;
      cmd_open = 0;
      lun = (addr.size() > 0) ? int'(addr[0][0]) : sel_lun;
      guard(lun);
      void'(lun_ready(lun, "read DQ training"));
      sel_lun = lun;
      train_mask = (addr.size() > 1) ? addr[1] : 8'h00;
      train_a = (addr.size() > 2) ? addr[2] : 8'h55;
      train_b = (addr.size() > 3) ? addr[3] : 8'haa;
      out_kind = OUT_TRAIN;
      out_lun = lun;
      out_idx = 0;
      void'(log_cmd(TR_TRAIN, lun, 8'h62));
    endfunction

    // Deferred commands that take an optional address
    function void resolve_deferred(longint t);
      int lun;
      if (pend_susp || pend_res) begin
        lun = sel_lun;
        if (addr.size() == 3) begin
          bit [23:0] row;
          row = row_at(0);
          lun = row[20];
          guard(lun);
        end else if (addr.size() != 0) begin
          fail("address", "suspend or resume with a partial row address");
        end
        sel_lun = lun;
        if (pend_susp) do_suspend(lun, t);
        else do_resume(lun, t);
        pend_susp = 0;
        pend_res = 0;
        cmd_open = 0;
      end
    endfunction

    // A program or erase may end just before its suspend arrives, so a suspend
    // with nothing to suspend, and the resume after it, are ignored.
    function void do_suspend(int lun, longint t);
      mnf_nand_lun target_lun;
      mnf_nand_trace entry;
      target_lun = luns[lun];
      target_lun.update(t);
      entry = log_cmd(TR_SUSPEND, lun, cfg.suspend_op);
      if (target_lun.susp || target_lun.sus_at >= 0) begin
        fail("suspend", "suspend of a LUN that is already suspended");
        return;
      end
      if (!(target_lun.aop == A_PROG || target_lun.aop == A_ERASE)) begin
        entry.text = "nothing to suspend";
        return;
      end
      // The reads of the suspension go through the cache registers, so a
      // cache program is suspended only once its cache registers are empty
      if (target_lun.cache_holds_program())
        fail("cache_hazard", "suspend while a cache register holds a program page not yet in the array");
      target_lun.suspend(t);
      t_wb_ref = t;
    endfunction

    function void do_resume(int lun, longint t);
      mnf_nand_lun target_lun;
      mnf_nand_trace entry;
      target_lun = luns[lun];
      target_lun.update(t);
      entry = log_cmd(TR_RESUME, lun, cfg.resume_op);
      if (target_lun.sus_at >= 0) begin
        fail("busy_lun", "resume while the suspend is still in progress");
        return;
      end
      if (!target_lun.susp) begin
        entry.text = "nothing to resume";
        return;
      end
      target_lun.resume(t);
      t_wb_ref = t;
    endfunction

    function void confirm_read(bit [7:0] op, longint t);
      bit [23:0] row;
      bit [15:0] col;
      int lun;
      int plane;
      mnf_nand_lun target_lun;
      mnf_nand_trace entry;
      pend00 = 0;
      if (cmd_open && cmd == 8'h00 && addr.size() == 5) begin
        col = {addr[1], addr[0]};
        row = row_at(2);
        lun = row[20];
      end else if (op == 8'h31) begin
        lun = sel_lun;
        row = {4'h0, luns[lun].cache_read_row + 20'd1};
        col = 0;
        if (row[7:0] == 8'h00) fail("sequence", "sequential cache read past the end of the block");
      end else begin
        fail("sequence", $sformatf("%02hh without 00h and five address cycles", op));
        cmd_open = 0;
        return;
      end
      cmd_open = 0;
      guard(lun);
      sel_lun = lun;
      target_lun = luns[lun];
      target_lun.update(t);
      plane = row[9:8];
      if (plane >= cfg.planes) fail("plane", $sformatf("plane %0d on a LUN with %0d planes", plane, cfg.planes));
      if (target_lun.cache_holds_program())
        fail("cache_hazard", "read would overwrite a cache register holding a program page");
      if (!lun_ready(lun, "read")) return;
      t_wb_ref = t;
      out_kind = OUT_DATA;
      out_lun = lun;
      target_lun.copyback_planes = 0;
      case (op)
        8'h30, 8'h35, 8'h32: begin
          if (target_lun.aop != A_IDLE) begin
            fail("busy_lun", "page read while the array is busy");
            return;
          end
          if (target_lun.cache_read_open) fail("sequence", "page read while a cache read is open");
          if (target_lun.read_queued[plane]) fail("multi_plane", "plane read queued twice");
          if (target_lun.read_queued != 0 && row[7:0] != mp_page(target_lun.read_queued, target_lun.queued_row))
            fail("multi_plane", "multi-plane read of different pages");
          target_lun.read_queued[plane] = 1;
          target_lun.queued_row[plane] = row[19:0];
          target_lun.queued_col[plane] = col;
          if (op == 8'h32) begin
            target_lun.busy_for(t, 4 * cfg.t_dbsy);
            entry = log_cmd(TR_READ_MP, lun, op);
          end else begin
            entry = log_cmd(op == 8'h35 ? TR_COPYBACK_READ : TR_READ, lun, op);
            entry.plane_mask = target_lun.read_queued;
            if (op == 8'h35) target_lun.copyback_planes = target_lun.read_queued;
            target_lun.start_read(t, target_lun.read_queued, target_lun.queued_row, target_lun.queued_col);
            target_lun.out_plane = plane;
            target_lun.out_col = col;
            target_lun.cache_read_plane = plane;
            target_lun.cache_read_row = row[19:0];
          end
        end
        8'h31: begin
          if (target_lun.susp) fail("suspended", "cache read while suspended");
          if (!target_lun.cache_read_open && !target_lun.data_valid[target_lun.cache_read_plane])
            fail("sequence", "cache read with no page read before it");
          if (target_lun.aop != A_IDLE && target_lun.aop != A_CACHE_READ) begin
            fail("busy_lun", "cache read while the array is busy");
            return;
          end
          entry = log_cmd(TR_CACHE_READ, lun, op);
          entry.plane_mask = 4'b1 << plane;
          target_lun.cache_read(t, row[19:0], col);
        end
        default: ;
      endcase
      entry.row = row[19:0];
      entry.column = col;
    endfunction

    function bit [7:0] mp_page(bit [3:0] mask, bit [19:0] rows[MAX_PLANES]);
      for (int p = 0; p < MAX_PLANES; p++) if (mask[p]) return rows[p][7:0];
      return 8'h00;
    endfunction

    function void confirm_cache_end(longint t);
      mnf_nand_lun target_lun;
      target_lun = luns[sel_lun];
      target_lun.update(t);
      cmd_open = 0;
      guard(sel_lun);
      void'(log_cmd(TR_CACHE_END, sel_lun, 8'h3f));
      if (!target_lun.cache_read_open) begin
        fail("sequence", "3Fh with no cache read open");
        return;
      end
      if (!lun_ready(sel_lun, "3Fh")) return;
      target_lun.copyback_planes = 0;
      target_lun.cache_end(t);
      out_kind = OUT_DATA;
      out_lun = sel_lun;
      t_wb_ref = t;
    endfunction

    function void confirm_change_column(longint t);
      bit [23:0] row;
      bit [15:0] col;
      int lun;
      mnf_nand_trace entry;
      if (cmd_open && cmd == 8'h06 && addr.size() == 5) begin
        col = {addr[1], addr[0]};
        row = row_at(2);
        lun = row[20];
        guard(lun);
        if (row[9:8] >= cfg.planes) fail("plane", "change read column to a missing plane");
        luns[lun].out_plane = row[9:8];
      end else if (cmd_open && cmd == 8'h05 && addr.size() == 2) begin
        col = {addr[1], addr[0]};
        lun = sel_lun;
        row = {4'h0, luns[lun].aop_row[luns[lun].out_plane]};
      end else begin
        fail("sequence", "E0h without 05h or 06h and its address cycles");
        cmd_open = 0;
        return;
      end
      cmd_open = 0;
      sel_lun = lun;
      luns[lun].update(t);
      void'(lun_ready(lun, "change read column"));
      luns[lun].out_col = col;
      out_kind = OUT_DATA;
      out_lun = lun;
      t_ccs_out = t;
      entry = log_cmd(TR_CHANGE_COL, lun, 8'he0);
      entry.row = row[19:0];
      entry.column = col;
    endfunction

    function void open_program(longint t);
      bit [23:0] row;
      bit [15:0] col;
      int lun;
      int plane;
      bit copyback;
      mnf_nand_lun target_lun;
      col = {addr[1], addr[0]};
      row = row_at(2);
      lun = row[20];
      plane = row[9:8];
      cmd_open = 0;
      guard(lun);
      target_lun = luns[lun];
      target_lun.update(t);
      copyback = cmd == 8'h85 && !prog_open;
      // Copy-back stays within the LUN and plane of its 35h read. A program to
      // another plane is flagged and then takes whatever that plane's register holds.
      if (copyback) begin
        if (target_lun.copyback_planes == 0)
          fail("copyback", $sformatf("85h copy-back program of row %05h with no 35h read on the LUN", row[19:0]));
        else if (!target_lun.copyback_planes[plane])
          fail("copyback_plane", $sformatf("85h copy-back program to plane %0d, 35h read planes %b", plane,
                                           target_lun.copyback_planes));
        in_copyback = 1;
      end else if (cmd == 8'h80) begin
        in_copyback = 0;
        target_lun.copyback_planes[plane] = 0;
      end
      if (lun_ready(lun, "program")) begin
        if (target_lun.susp) fail("suspended", "program while suspended");
        else if (target_lun.aop != A_IDLE && target_lun.aop != A_PROG) fail("busy_lun", "program while the array is busy");
      end
      if (plane >= cfg.planes) fail("plane", $sformatf("plane %0d on a LUN with %0d planes", plane, cfg.planes));
      if (target_lun.cp_pending && target_lun.cp_planes[plane])
        fail("cache_hazard", $sformatf("%02hh overwrites the cache register of plane %0d before its page is in the array",
                                       cmd, plane));
      if (cmd == 8'h80) target_lun.cache_reg[plane].fill(8'hff);
      target_lun.cache_prog[plane] = 1;
      if (mp_lun < 0) mp_lun = lun;
      sel_lun = lun;
      in_kind = IN_PROG;
      in_lun = lun;
      in_plane = plane;
      in_col = col;
      in_row = row[19:0];
      in_first = 1;
      t_ccs_in = -1;
      prog_open = 1;
    endfunction

    function void resolve_change_write_column();
      cmd_open = 0;
      if (!prog_open) begin
        fail("sequence", "85h change write column with no program open");
        return;
      end
      in_col = {addr[1], addr[0]};
      in_first = 1;
      t_ccs_in = t_addr_rise;
    endfunction

    function void confirm_program(bit [7:0] op, longint t);
      mnf_nand_lun target_lun;
      mnf_nand_trace entry;
      bit [3:0] planes;
      bit [19:0] rows[MAX_PLANES];
      cmd_open = 0;
      if (!prog_open || in_kind != IN_PROG) begin
        fail("sequence", $sformatf("%02hh without 80h and its address cycles", op));
        return;
      end
      target_lun = luns[in_lun];
      target_lun.update(t);
      if (!lun_ready(in_lun, "program confirm")) return;
      if (target_lun.aop != A_IDLE && target_lun.aop != A_PROG) begin
        fail("busy_lun", "program confirm while the array is busy");
        return;
      end
      if (target_lun.prog_queued[in_plane]) fail("multi_plane", "plane programmed twice in one group");
      if (target_lun.prog_queued != 0 && in_row[7:0] != mp_page(target_lun.prog_queued, target_lun.queued_row))
        fail("multi_plane", "multi-plane program of different pages");
      prog_open = 0;
      in_kind = IN_NONE;
      t_wb_ref = t;
      if (op == 8'h11) begin
        target_lun.prog_queued[in_plane] = 1;
        target_lun.queued_row[in_plane] = in_row;
        target_lun.busy_for(t, 4 * cfg.t_dbsy);
        entry = log_cmd(TR_PROGRAM_MP, in_lun, op);
        entry.row = in_row;
        entry.plane_mask = 4'b1 << in_plane;
        return;
      end
      planes = target_lun.prog_queued;
      rows = target_lun.queued_row;
      planes[in_plane] = 1;
      rows[in_plane] = in_row;
      for (int p = 0; p < MAX_PLANES; p++) if (planes[p]) begin
        if (cfg.check_erased && page_programmed(channel, target, in_lun, rows[p]))
          fail("program_over", $sformatf("row %05h programmed again without an erase", rows[p]));
      end
      mp_lun = -1;
      if (in_copyback) entry = log_cmd(TR_COPYBACK_PROGRAM, in_lun, op);
      else entry = log_cmd(op == 8'h15 ? TR_CACHE_PROGRAM : TR_PROGRAM, in_lun, op);
      in_copyback = 0;
      target_lun.copyback_planes &= ~planes;
      entry.row = in_row;
      entry.plane_mask = planes;
      target_lun.program_page(t, planes, rows, op == 8'h15);
    endfunction

    function void confirm_erase(bit [7:0] op, longint t);
      bit [23:0] row;
      int lun;
      int plane;
      mnf_nand_lun target_lun;
      mnf_nand_trace entry;
      bit [3:0] planes;
      bit [19:0] rows[MAX_PLANES];
      if (!(cmd_open && cmd == 8'h60 && addr.size() == 3)) begin
        fail("sequence", $sformatf("%02hh without 60h and three address cycles", op));
        cmd_open = 0;
        return;
      end
      cmd_open = 0;
      row = row_at(0);
      lun = row[20];
      plane = row[9:8];
      guard(lun);
      sel_lun = lun;
      target_lun = luns[lun];
      target_lun.update(t);
      if (plane >= cfg.planes) fail("plane", $sformatf("plane %0d on a LUN with %0d planes", plane, cfg.planes));
      if (!lun_ready(lun, "erase")) return;
      if (target_lun.susp) begin
        fail("suspended", "erase while suspended");
        return;
      end
      if (target_lun.aop != A_IDLE) begin
        fail("busy_lun", "erase while the array is busy");
        return;
      end
      if (target_lun.erase_queued[plane]) fail("multi_plane", "plane erased twice in one group");
      t_wb_ref = t;
      if (op == 8'hd1) begin
        target_lun.erase_queued[plane] = 1;
        target_lun.queued_row[plane] = row[19:0];
        target_lun.busy_for(t, 4 * cfg.t_dbsy);
        entry = log_cmd(TR_ERASE_MP, lun, op);
        entry.row = row[19:0];
        return;
      end
      planes = target_lun.erase_queued;
      rows = target_lun.queued_row;
      planes[plane] = 1;
      rows[plane] = row[19:0];
      entry = log_cmd(TR_ERASE, lun, op);
      entry.row = row[19:0];
      entry.plane_mask = planes;
      target_lun.erase(t, planes, rows);
    endfunction

    function void apply_features(longint t);
      bit [31:0] value;
      mnf_nand_trace entry;
      value = {in_feat[3], in_feat[2], in_feat[1], in_feat[0]};
      in_kind = IN_NONE;
      t_wb_ref = t;
      if (in_lun_level) begin
        luns[in_lun].features[in_faddr] = value;
        luns[in_lun].busy_for(t, 4 * cfg.t_feat);
      end else begin
        foreach (luns[l]) begin
          luns[l].features[in_faddr] = value;
          luns[l].busy_for(t, 4 * cfg.t_feat);
        end
        if (in_faddr == cfg.mode_faddr) begin
          if (value[5:4] == cfg.ddr_if_code) mode_next = 1;
          else if (value[5:4] == 2'b00) mode_next = 0;
          else begin
            fail("feature", $sformatf("unsupported data interface %b", value[5:4]));
            mode_next = ddr;
          end
          mode_at = t + 4 * cfg.t_itc;
          itc_until = mode_at;
          foreach (luns[l]) luns[l].busy_for(t, 4 * cfg.t_itc);
        end
      end
      entry = log_cmd(in_lun_level ? TR_LUN_SET_FEAT : TR_SET_FEAT, in_lun_level ? in_lun : -1,
                      in_lun_level ? 8'hd5 : 8'hef);
      entry.feature_addr = in_faddr;
      entry.feature_data = value;
    endfunction

    function void target_reset(longint t);
      cmd_open = 0;
      pend00 = 0;
      pend_susp = 0;
      pend_res = 0;
      pend_train = 0;
      prog_open = 0;
      in_copyback = 0;
      in_kind = IN_NONE;
      out_kind = OUT_STATUS;
      mp_lun = -1;
      // Reset (FFh) leaves a target in NV-DDR3 in NV-DDR3 with its timing mode,
      // and puts a target in SDR back to timing mode 0
      foreach (luns[l]) begin
        luns[l].update(t);
        luns[l].reset(t);
        if (!ddr) luns[l].features[cfg.mode_faddr] = 32'h0;
      end
      mode_at = -1;
      itc_until = -1;
      t_wb_ref = t;
      void'(log_cmd(TR_RESET, -1, 8'hff));
    endfunction

    // Power cycle: the target comes back in SDR timing mode 0 with every feature
    // at its default, and with its pages kept
    function void power_cycle(longint t);
      target_reset(t);
      foreach (luns[l]) luns[l].features.delete();
      ddr = 0;
      mode_next = 0;
      itc_until = -1;
    endfunction
  endclass

  // Eight targets on a shared channel bus
  class mnf_nand_channel;
    int             channel;
    mnf_nand_target tgts[NTGT];
    pins_t          prev;
    longint         t_ce_rise[NTGT];
    bit             multi_reported;
    longint         last_cycle = 0;

    function new(int channel);
      this.channel = channel;
      for (int i = 0; i < NTGT; i++) begin
        tgts[i] = new(channel, i);
        t_ce_rise[i] = -1;
      end
      prev = '0;
      prev.ce_n = 8'hff;
      prev.we_n = 1'b1;
      prev.re_n = 1'b1;
    endfunction

    function void cycle(longint cyc, pins_t [3:0] beats, output bit [3:0] cap_valid,
                        output bit [31:0] cap_byte, output bit [7:0] rb_n);
      int lanes;
      last_cycle = cyc;
      cap_valid = 0;
      cap_byte = 0;
      lanes = 0;
      for (int b = 0; b < 4; b++) begin
        pins_t p;
        longint t;
        int sel;
        bit valid;
        bit [7:0] value;
        p = beats[b];
        t = cyc * 4 + b;
        valid = 0;
        value = 8'hff;

        // Idle pins in reset end open bursts without checks
        if (p.quiet) begin
          if (!prev.quiet) for (int i = 0; i < NTGT; i++) begin
            tgts[i].abort_bus(t);
            tgts[i].wake_at = 0;
          end
          prev = p;
          continue;
        end

        // Chip enables
        if (p.ce_n != prev.ce_n) begin
          for (int i = 0; i < NTGT; i++) if (p.ce_n[i] && !prev.ce_n[i]) begin
            bit last_valid;
            bit [7:0] last_byte;
            tgts[i].update(t);
            tgts[i].ce_rise(t, p, last_valid, last_byte);
            tgts[i].wake_at = 0;
            t_ce_rise[i] = t;
            if (last_valid && lanes < 4) begin
              cap_valid[lanes] = 1;
              cap_byte[8*lanes +: 8] = last_byte;
              lanes++;
            end
          end
          for (int i = 0; i < NTGT; i++) if (!p.ce_n[i] && prev.ce_n[i]) begin
            longint last_other;
            last_other = -1;
            for (int j = 0; j < NTGT; j++) if (j != i && t_ce_rise[j] > last_other) last_other = t_ce_rise[j];
            tgts[i].now = t;
            tgts[i].chk(T_CH, last_other, t);
            tgts[i].ce_fall(t);
            tgts[i].wake_at = 0;
          end
          if ($countones(~p.ce_n) > 1) begin
            if (!multi_reported) report("ce_multi", t / 4, channel, -1, -1, $sformatf("CE_n %b", p.ce_n));
            multi_reported = 1;
          end else begin
            multi_reported = 0;
          end
        end

        // Selected target
        sel = -1;
        for (int i = NTGT - 1; i >= 0; i--) if (!p.ce_n[i]) sel = i;
        if (sel >= 0) begin
          if (p != prev || tgts[sel].needs_beat()) begin
            tgts[sel].update(t);
            tgts[sel].beat(t, p, prev, valid, value);
            tgts[sel].wake_at = 0;
          end
        end else if (!p.ddr && !prev.re_n && p.re_n) begin
          report("re_no_target", t / 4, channel, -1, -1, "RE_n strobe with no CE_n low");
          valid = 1;
        end
        if (valid && lanes < 4) begin
          cap_valid[lanes] = 1;
          cap_byte[8*lanes +: 8] = value;
          lanes++;
        end
        prev = p;
      end

      // Idle targets with nothing due are skipped
      for (int i = 0; i < NTGT; i++) begin
        if (tgts[i].wake_at >= 0 && tgts[i].wake_at <= cyc * 4 + 3) begin
          tgts[i].update(cyc * 4 + 3);
          tgts[i].plan_wake();
        end
        rb_n[i] = tgts[i].ready();
      end
      if (print_q.size() > 0) trace_print();
    endfunction
  endclass

  mnf_nand_channel channels[NCH];

  function automatic mnf_nand_channel channel_model(int channel);
    if (channels[channel] == null) channels[channel] = new(channel);
    return channels[channel];
  endfunction

  // Power cycle of every die, for a testbench that resets the dies with the block
  // The power-on busy time runs from the channel's current cycle, not from
  // the target's last bus activity, which can lie far back on an idle target
  function automatic void power_cycle_dies();
    foreach (channels[c])
      if (channels[c] != null)
        for (int i = 0; i < NTGT; i++) begin
          longint t;
          t = channels[c].last_cycle * 4 + 3;
          channels[c].tgts[i].now = t;
          channels[c].tgts[i].power_cycle(t);
          channels[c].tgts[i].wake_at = 0;
        end
  endfunction

  // Interface mode of a target, for tests
  function automatic bit target_ddr(int channel, int target);
    return channel_model(channel).tgts[target].ddr;
  endfunction

  function automatic bit [7:0] lun_status(int channel, int target, int lun);
    return channel_model(channel).tgts[target].luns[lun].status();
  endfunction

endpackage
