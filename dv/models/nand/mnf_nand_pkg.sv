// NAND model configuration, page store, error model and command trace
`timescale 1ns / 1ps
package mnf_nand_pkg;

  localparam int NCH = 8;
  localparam int NTGT = 8;
  localparam int NLUN_TGT = 2;
  localparam int MAX_PLANES = 4;
  localparam int PAGE_BYTES = 18432;
  localparam int PAGE_BITS = PAGE_BYTES * 8;
  localparam int PAGES_PER_BLOCK = 256;
  localparam int PARAM_BYTES = 256;

  // Timing parameters, in timing register order
  typedef enum int {
    T_CS   = 0,
    T_WP   = 1,
    T_WH   = 2,
    T_RP   = 3,
    T_REH  = 4,
    T_WHR  = 5,
    T_ADL  = 6,
    T_CCS  = 7,
    T_RR   = 8,
    T_WB   = 9,
    T_RHW  = 10,
    T_CH   = 11,
    T_RPRE = 12,
    T_RPST = 13,
    T_WPRE = 14,
    T_WPST = 15
  } tparam_e;
  localparam int NTPARAM = 16;

  function automatic string tparam_name(int index);
    string names[NTPARAM] = '{"tCS", "tWP", "tWH", "tRP", "tREH", "tWHR", "tADL", "tCCS",
                              "tRR", "tWB", "tRHW", "tCH", "tRPRE", "tRPST", "tWPRE", "tWPST"};
    return names[index];
  endfunction

  // Pin levels of one beat as the die sees them
  typedef struct packed {
    logic [7:0] ce_n;
    logic       cle;
    logic       ale;
    logic       we_n;
    logic       re_n;
    logic [7:0] dq;
    logic       dq_oe;
    logic       dqs;
    logic       dqs_oe;
    logic       ddr;
    logic       quiet;
  } pins_t;

  // Trace
  typedef enum int {
    TR_READ,
    TR_READ_MP,
    TR_COPYBACK_READ,
    TR_CACHE_READ,
    TR_CACHE_END,
    TR_CHANGE_COL,
    TR_PROGRAM,
    TR_PROGRAM_MP,
    TR_CACHE_PROGRAM,
    TR_COPYBACK_PROGRAM,
    TR_ERASE,
    TR_ERASE_MP,
    TR_STATUS,
    TR_STATUS_EN,
    TR_RESET,
    TR_SET_FEAT,
    TR_GET_FEAT,
    TR_LUN_SET_FEAT,
    TR_LUN_GET_FEAT,
    TR_PARAM,
    TR_READ_ID,
    TR_TRAIN,
    TR_SUSPEND,
    TR_RESUME,
    TR_DATA_OUT,
    TR_DATA_IN,
    TR_DONE,
    TR_ERROR,
    TR_BUS
  } trace_kind_e;

  class mnf_nand_trace;
    trace_kind_e kind;
    longint      cycle;
    realtime     stamp;
    int          channel;
    int          target;
    int          lun;
    bit [7:0]    opcode;
    bit [19:0]   row;
    bit [15:0]   column;
    bit [3:0]    plane_mask;
    int          bytes;
    longint      start_cycle;
    bit [7:0]    status;
    longint      busy_cycles;
    longint      since_prev;
    bit [7:0]    feature_addr;
    bit [31:0]   feature_data;
    bit          ddr;
    bit [31:0]   data_hash;
    string       text;

    function new(trace_kind_e kind, longint cycle, int channel, int target, int lun);
      this.kind = kind;
      this.cycle = cycle;
      this.stamp = $realtime;
      this.channel = channel;
      this.target = target;
      this.lun = lun;
      this.since_prev = -1;
      this.start_cycle = cycle;
    endfunction

    function string sprint();
      return $sformatf("%0d ch%0d t%0d l%0d %s op=%02h row=%05h col=%0d planes=%b bytes=%0d hash=%08h st=%02h busy=%0d since=%0d %s",
                       cycle, channel, target, lun, kind.name(), opcode, row, column, plane_mask,
                       bytes, data_hash, status, busy_cycles, since_prev, text);
    endfunction
  endclass

  // Configuration
  class mnf_nand_cfg;
    // [0] SDR, [1] NV-DDR3, in clock cycles
    bit [7:0]  tim[2][NTPARAM];
    bit [7:0]  tmin[2][NTPARAM];

    // Array times in clock cycles
    longint    t_r = 20000;
    longint    t_prog = 120000;
    longint    t_bers = 800000;
    longint    t_sus = 4000;
    longint    t_feat = 400;
    longint    t_rst = 2000;
    longint    t_itc = 400;
    longint    t_param = 4000;
    longint    t_cbsy = 400;
    longint    t_rcbsy = 400;
    longint    t_dbsy = 200;

    bit [7:0]  suspend_op = 8'h61;
    bit [7:0]  resume_op = 8'hd2;
    int        planes = 4;
    bit [7:0]  mode_faddr = 8'h01;
    bit [1:0]  ddr_if_code = 2'b10;
    bit [7:0]  offset_faddr = 8'h89;
    bit [7:0]  id_bytes[8] = '{8'h4d, 8'h4e, 8'h46, 8'h44, 8'h10, 8'h02, 8'h34, 8'h00};

    // Bit errors
    real       rber = 0.0;
    real       p_cap = 0.02;
    real       offset_step = 2.0;
    int        drift_max = 0;
    longint unsigned seed = 64'h5eed_0f_4e414e44;

    // PHY
    bit        skew_enable = 1;
    int        capture_delay_max = 16;
    int        power_up_cycles = 16;
    bit        ddr_odd_bursts = 0;

    bit        check_erased = 1;
    bit        quiet_errors = 0;
    bit        trace_enable = 1;
    bit        trace_status = 0;
    bit        trace_bus = 0;
    bit        verbose = 0;

    function new();
      bit [7:0] sdr_reset[NTPARAM] = '{28, 20, 12, 20, 12, 48, 80, 200, 16, 80, 80, 8, 0, 0, 0, 0};
      bit [7:0] ddr_reset[NTPARAM] = '{8, 4, 4, 4, 4, 32, 60, 120, 8, 40, 40, 4, 6, 4, 6, 4};
      for (int i = 0; i < NTPARAM; i++) begin
        tim[0][i] = sdr_reset[i];
        tim[1][i] = ddr_reset[i];
        tmin[0][i] = sdr_reset[i];
        tmin[1][i] = ddr_reset[i];
      end
      if ($test$plusargs("nand_trace")) verbose = 1;
    endfunction

    function void set_timing(bit ddr, bit [127:0] fields);
      for (int i = 0; i < NTPARAM; i++) tim[ddr][i] = fields[8*i +: 8];
    endfunction

    function void set_mode_min(bit ddr, bit [127:0] fields);
      for (int i = 0; i < NTPARAM; i++) tmin[ddr][i] = fields[8*i +: 8];
    endfunction

    // Array times in one call
    function void set_array_times(longint t_read, longint t_program, longint t_erase);
      t_r = t_read;
      t_prog = t_program;
      t_bers = t_erase;
    endfunction
  endclass

  mnf_nand_cfg cfg_handle;

  function automatic mnf_nand_cfg nand_cfg();
    if (cfg_handle == null) cfg_handle = new();
    return cfg_handle;
  endfunction

  // Check results
  int unsigned err_count[string];
  int unsigned err_total;
  mailbox #(mnf_nand_trace) trace_mb;
  mnf_nand_trace print_q[$];

  // Entries are printed at the end of the cycle, once their fields are filled
  function automatic void trace_put(mnf_nand_trace entry);
    if (!nand_cfg().trace_enable) return;
    if (trace_mb == null) trace_mb = new();
    void'(trace_mb.try_put(entry));
    if (nand_cfg().verbose) print_q.push_back(entry);
  endfunction

  function automatic void trace_print();
    foreach (print_q[i]) $display("[nand] %s", print_q[i].sprint());
    print_q.delete();
  endfunction

  function automatic void report(string check, longint cycle, int channel, int target, int lun, string msg);
    mnf_nand_trace entry;
    string text;
    if (err_count.exists(check)) err_count[check]++;
    else err_count[check] = 1;
    err_total++;
    text = $sformatf("nand %s at cycle %0d ch%0d t%0d l%0d: %s", check, cycle, channel, target, lun, msg);
    entry = new(TR_ERROR, cycle, channel, target, lun);
    entry.text = text;
    trace_put(entry);
    if (nand_cfg().quiet_errors) $display("%t [nand check] %s", $realtime, text);
    else $error("%s", text);
  endfunction

  function automatic int unsigned error_count(string check);
    return err_count.exists(check) ? err_count[check] : 0;
  endfunction

  function automatic int unsigned error_total();
    return err_total;
  endfunction

  function automatic void clear_errors();
    err_count.delete();
    err_total = 0;
  endfunction

  // Drain every trace entry logged so far
  function automatic void get_trace(output mnf_nand_trace entries[$]);
    mnf_nand_trace entry;
    if (trace_mb == null) return;
    while (trace_mb.try_get(entry) > 0) entries.push_back(entry);
  endfunction

  // Page store, keyed by channel, target, LUN and row
  class mnf_nand_page;
    byte unsigned data[];
    int unsigned  epoch;
  endclass

  mnf_nand_page store[int];
  int unsigned  epoch_next[int];
  real          page_scale[int];
  int           page_drift[int];
  int unsigned  prog_fail[int];
  int unsigned  erase_fail[int];

  function automatic int page_key(int channel, int target, int lun, bit [19:0] row);
    return (channel << 24) | (target << 21) | (lun << 20) | int'(row);
  endfunction

  function automatic void store_page(int key, input byte unsigned data[]);
    mnf_nand_page page;
    page = new();
    page.data = new[PAGE_BYTES];
    for (int i = 0; i < PAGE_BYTES; i++) page.data[i] = (i < data.size()) ? data[i] : 8'hff;
    if (!epoch_next.exists(key)) epoch_next[key] = 0;
    epoch_next[key]++;
    page.epoch = epoch_next[key];
    store[key] = page;
  endfunction

  function automatic void erase_block(int channel, int target, int lun, bit [19:0] row);
    for (int p = 0; p < PAGES_PER_BLOCK; p++) begin
      int key;
      key = page_key(channel, target, lun, {row[19:8], 8'(p)});
      if (store.exists(key)) store.delete(key);
    end
  endfunction

  function automatic bit page_programmed(int channel, int target, int lun, bit [19:0] row);
    return store.exists(page_key(channel, target, lun, row));
  endfunction

  function automatic void preload_page(int channel, int target, int lun, bit [19:0] row,
                                       byte unsigned data[]);
    store_page(page_key(channel, target, lun, row), data);
  endfunction

  function automatic bit peek_page(int channel, int target, int lun, bit [19:0] row,
                                   output byte unsigned data[]);
    int key;
    key = page_key(channel, target, lun, row);
    data = new[PAGE_BYTES];
    if (!store.exists(key)) begin
      foreach (data[i]) data[i] = 8'hff;
      return 0;
    end
    data = store[key].data;
    return 1;
  endfunction

  function automatic void inject_program_fail(int channel, int target, int lun, bit [19:0] row);
    int key;
    key = page_key(channel, target, lun, row);
    prog_fail[key] = prog_fail.exists(key) ? prog_fail[key] + 1 : 1;
  endfunction

  function automatic void inject_erase_fail(int channel, int target, int lun, bit [19:0] row);
    int key;
    key = page_key(channel, target, lun, {row[19:8], 8'h00});
    erase_fail[key] = erase_fail.exists(key) ? erase_fail[key] + 1 : 1;
  endfunction

  function automatic bit take_program_fail(int key);
    if (!prog_fail.exists(key) || prog_fail[key] == 0) return 0;
    prog_fail[key]--;
    return 1;
  endfunction

  function automatic bit take_erase_fail(int key);
    if (!erase_fail.exists(key) || erase_fail[key] == 0) return 0;
    erase_fail[key]--;
    return 1;
  endfunction

  // Error model
  function automatic void set_rber(real rber);
    nand_cfg().rber = rber;
  endfunction

  function automatic void set_page_rber_scale(int channel, int target, int lun, bit [19:0] row, real scale);
    page_scale[page_key(channel, target, lun, row)] = scale;
  endfunction

  // Read offset (signed P1) at which the page has its fewest errors
  function automatic void set_page_drift(int channel, int target, int lun, bit [19:0] row, int drift);
    page_drift[page_key(channel, target, lun, row)] = drift;
  endfunction

  function automatic longint unsigned mix64(longint unsigned z);
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned next64(ref longint unsigned state);
    state += 64'h9e3779b97f4a7c15;
    return mix64(state);
  endfunction

  // Uniform in (0, 1]
  function automatic real uniform_open(ref longint unsigned state);
    longint unsigned r;
    r = next64(state) >> 11;
    return (real'(r) + 1.0) / 9007199254740992.0;
  endfunction

  function automatic int drift_of(int key);
    longint unsigned state;
    int span;
    if (page_drift.exists(key)) return page_drift[key];
    span = nand_cfg().drift_max;
    if (span <= 0) return 0;
    state = mix64(nand_cfg().seed ^ 64'hd21f_7000_0000 ^ (longint'(key) << 8) ^
                  longint'(store.exists(key) ? store[key].epoch : 0));
    return int'(next64(state) % longint'(2 * span + 1)) - span;
  endfunction

  // Threshold-voltage tails. An erased cell (bit 1) sits low and reads 0 when
  // its voltage is above the read level; a programmed cell (bit 0) reads 1
  // below it. Raising the level by offset_step halves the first tail and
  // doubles the second, and both equal rber * scale at the page's drift.
  function automatic real tail_rate(int key, bit [7:0] p1, bit stored);
    real p;
    real x;
    p = nand_cfg().rber;
    if (page_scale.exists(key)) p = p * page_scale[key];
    x = real'($signed(p1) - drift_of(key)) / nand_cfg().offset_step;
    if (x > 40.0) x = 40.0;
    if (x < -40.0) x = -40.0;
    p = p * $pow(2.0, stored ? -x : x);
    if (p > nand_cfg().p_cap) p = nand_cfg().p_cap;
    if (p < 0.0) p = 0.0;
    return p;
  endfunction

  // Mean of the two tails, the page's RBER at P1 for balanced data
  function automatic real rber_at(int key, bit [7:0] p1);
    return 0.5 * (tail_rate(key, p1, 1'b0) + tail_rate(key, p1, 1'b1));
  endfunction

  // Each bit of a programmed page is weak with probability p_cap and gets a
  // weakness uniform in [0, p_cap). We draw the gaps from the geometric
  // distribution, so the cost is the number of weak cells, not the page size.
  function automatic void weak_cells(int key, int unsigned epoch, output int unsigned pos[$], output real weakness[$]);
    longint unsigned state;
    real log_keep;
    real p_cap;
    longint bit_pos;
    pos.delete();
    weakness.delete();
    p_cap = nand_cfg().p_cap;
    if (p_cap <= 0.0) return;
    state = mix64(nand_cfg().seed ^ (longint'(key) << 24) ^ longint'(epoch));
    log_keep = $ln(1.0 - p_cap);
    bit_pos = -1;
    forever begin
      real gap;
      gap = $floor($ln(uniform_open(state)) / log_keep);
      if (gap > real'(PAGE_BITS)) break;
      bit_pos = bit_pos + longint'(gap) + 1;
      if (bit_pos >= PAGE_BITS) break;
      pos.push_back(32'(bit_pos));
      weakness.push_back((1.0 - uniform_open(state)) * p_cap);
    end
  endfunction

  // Bit positions (byte * 8 + bit) that a read at read-offset P1 returns
  // flipped. A weak cell's weakness is its place in its state's tail, so it
  // flips exactly when the tail at this level is wider than that.
  function automatic void error_positions(int channel, int target, int lun, bit [19:0] row,
                                          bit [7:0] p1, output int unsigned pos[$]);
    int key;
    real rate[2];
    int unsigned cells[$];
    real weakness[$];
    pos.delete();
    key = page_key(channel, target, lun, row);
    if (!store.exists(key)) return;
    rate[0] = tail_rate(key, p1, 1'b0);
    rate[1] = tail_rate(key, p1, 1'b1);
    if (rate[0] <= 0.0 && rate[1] <= 0.0) return;
    weak_cells(key, store[key].epoch, cells, weakness);
    foreach (cells[i]) begin
      bit stored;
      stored = store[key].data[cells[i] >> 3][cells[i] & 7];
      if (weakness[i] < rate[stored]) pos.push_back(cells[i]);
    end
  endfunction

  // The bytes a read at offset P1 will put in the page register
  function automatic void predict_read(int channel, int target, int lun, bit [19:0] row,
                                       bit [7:0] p1, output byte unsigned data[]);
    int unsigned pos[$];
    void'(peek_page(channel, target, lun, row, data));
    error_positions(channel, target, lun, row, p1, pos);
    foreach (pos[i]) data[pos[i] >> 3] ^= 8'(1 << (pos[i] & 7));
  endfunction

  // Read delay-line window of each DQ bit in NV-DDR3, taps lo to hi pass
  function automatic void skew_window(int channel, int dq_bit, output int lo, output int hi);
    longint unsigned state;
    int center;
    int half;
    state = mix64(nand_cfg().seed ^ 64'h51de_0000 ^ (longint'(channel) << 8) ^ longint'(dq_bit));
    center = 4 + int'(next64(state) % 8);
    half = 2 + int'(next64(state) % 3);
    lo = center - half;
    hi = center + half;
    if (lo < 0) lo = 0;
    if (hi > 15) hi = 15;
  endfunction

  // Parameter page
  function automatic bit [15:0] onfi_crc16(const ref byte unsigned data[], input int count);
    bit [15:0] crc;
    crc = 16'h4f4e;
    for (int i = 0; i < count; i++) begin
      crc ^= {data[i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h8005) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic void put_le(ref byte unsigned page[], input int offset, int count, longint value);
    for (int i = 0; i < count; i++) page[offset + i] = 8'(value >> (8 * i));
  endfunction

  function automatic void put_text(ref byte unsigned page[], input int offset, int count, string text);
    for (int i = 0; i < count; i++) page[offset + i] = (i < text.len()) ? text[i] : 8'h20;
  endfunction

  function automatic void param_page(output byte unsigned page[]);
    bit [15:0] crc;
    mnf_nand_cfg cfg;
    cfg = nand_cfg();
    page = new[PARAM_BYTES];
    foreach (page[i]) page[i] = 8'h00;
    put_text(page, 0, 4, "ONFI");
    put_le(page, 4, 2, 16'h0400);
    put_le(page, 6, 2, 16'h001a);
    put_le(page, 8, 2, 16'h03ff);
    put_text(page, 32, 12, "MNF MODEL");
    put_text(page, 44, 20, "MNF NAND DIE MODEL");
    put_le(page, 80, 4, 16384);
    put_le(page, 84, 2, 2048);
    put_le(page, 92, 4, PAGES_PER_BLOCK);
    put_le(page, 96, 4, 4096);
    page[100] = NLUN_TGT;
    page[101] = 8'h23;
    page[102] = 3;
    page[110] = 2;
    put_le(page, 129, 2, 16'h0001);
    put_le(page, 133, 2, cfg.t_prog / 400);
    put_le(page, 135, 2, cfg.t_bers / 400);
    put_le(page, 137, 2, cfg.t_r / 400);
    put_le(page, 139, 2, cfg.tmin[0][T_CCS] * 5 / 2);
    crc = onfi_crc16(page, 254);
    page[254] = crc[7:0];
    page[255] = crc[15:8];
  endfunction

endpackage
