// Self-test of the NAND die and PHY models
`timescale 1ns / 1ps
module mnf_nand_selftest;
  import mnf_nand_pkg::*;

  localparam int CH = 0;

  logic        clk = 0;
  logic        rst_n;
  logic [7:0]  phy_ce_n;
  logic [3:0]  phy_cle;
  logic [3:0]  phy_ale;
  logic [3:0]  phy_we_n;
  logic [3:0]  phy_re_n;
  logic        phy_dq_oe;
  logic [31:0] phy_dq_out;
  logic        phy_dqs_oe;
  logic [3:0]  phy_dqs;
  logic        phy_ddr;
  logic [31:0] phy_dly_tap;
  logic [7:0]  phy_rb_n;
  logic [31:0] phy_dq_in;
  logic [3:0]  phy_dq_in_valid;

  always #1.25 clk = ~clk;

  mnf_nand_bus_drv drv (
    .clk            (clk),
    .phy_ce_n       (phy_ce_n),
    .phy_cle        (phy_cle),
    .phy_ale        (phy_ale),
    .phy_we_n       (phy_we_n),
    .phy_re_n       (phy_re_n),
    .phy_dq_oe      (phy_dq_oe),
    .phy_dq_out     (phy_dq_out),
    .phy_dqs_oe     (phy_dqs_oe),
    .phy_dqs        (phy_dqs),
    .phy_ddr        (phy_ddr),
    .phy_dly_tap    (phy_dly_tap),
    .phy_rb_n       (phy_rb_n),
    .phy_dq_in      (phy_dq_in),
    .phy_dq_in_valid(phy_dq_in_valid)
  );

  mnf_nand_chan_model #(
    .CHANNEL(CH)
  ) dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .phy_ce_n       (phy_ce_n),
    .phy_cle        (phy_cle),
    .phy_ale        (phy_ale),
    .phy_we_n       (phy_we_n),
    .phy_re_n       (phy_re_n),
    .phy_dq_oe      (phy_dq_oe),
    .phy_dq_out     (phy_dq_out),
    .phy_dqs_oe     (phy_dqs_oe),
    .phy_dqs        (phy_dqs),
    .phy_ddr        (phy_ddr),
    .phy_dly_tap    (phy_dly_tap),
    .phy_rb_n       (phy_rb_n),
    .phy_dq_in      (phy_dq_in),
    .phy_dq_in_valid(phy_dq_in_valid)
  );

  mnf_nand_cfg cfg;
  bit [7:0]    sdr_fast[NTPARAM] = '{4, 2, 2, 2, 2, 8, 8, 16, 4, 8, 8, 2, 0, 0, 0, 0};
  bit          target_in_ddr[NTGT];
  int          asserts_run;
  int          asserts_failed;
  bit [31:0]   center_taps;

  function automatic bit [127:0] pack(bit [7:0] fields[NTPARAM]);
    bit [127:0] packed_fields;
    for (int i = 0; i < NTPARAM; i++) packed_fields[8*i +: 8] = fields[i];
    return packed_fields;
  endfunction

  function automatic void check(bit ok, string what);
    asserts_run++;
    a_check: assert (ok) else begin
      asserts_failed++;
      $error("selftest: %s", what);
    end
  endfunction

  function automatic bit [23:0] lun_row(bit lun, bit [19:0] row);
    return {3'b000, lun, row};
  endfunction

  function automatic void random_page(output byte unsigned data[]);
    data = new[PAGE_BYTES];
    foreach (data[i]) data[i] = 8'($urandom);
  endfunction

  // Independent CRC-16 of the parameter page, one message bit at a time
  function automatic bit [15:0] crc16_bitwise(byte unsigned data[], int count);
    bit [15:0] remainder;
    remainder = 16'h4f4e;
    for (int i = 0; i < count; i++) begin
      for (int b = 7; b >= 0; b--) begin
        bit feedback;
        feedback = remainder[15] ^ data[i][b];
        remainder = {remainder[14:0], 1'b0};
        if (feedback) remainder = remainder ^ 16'h8005;
      end
    end
    return remainder;
  endfunction

  // Driver setup for one target
  task automatic use_target(int target);
    drv.drain();
    drv.ddr = target_in_ddr[target];
    drv.use_timing(cfg.tim[target_in_ddr[target]]);
    drv.taps = target_in_ddr[target] ? center_taps : 32'h0;
    drv.gap(T_CH);
  endtask

  task automatic confirm(bit [7:0] op);
    drv.cmd(op);
    drv.gap(T_WB);
  endtask

  task automatic read_status(int target, bit lun, bit enhanced, output bit [7:0] status);
    byte unsigned bytes[];
    use_target(target);
    drv.select(target);
    if (enhanced) begin
      drv.cmd(8'h78);
      drv.addr3(lun_row(lun, 20'h0));
    end else begin
      drv.cmd(8'h70);
    end
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    status = bytes[0];
  endtask

  task automatic wait_ready(int target, bit lun, output bit [7:0] status);
    for (int i = 0; i < 2000; i++) begin
      read_status(target, lun, 1, status);
      if (status[6]) return;
      drv.wait_cycles(20);
    end
    check(0, $sformatf("target %0d LUN %0d never became ready", target, lun));
  endtask

  task automatic wait_target(int target, output bit [7:0] status);
    for (int i = 0; i < 2000; i++) begin
      read_status(target, 0, 0, status);
      if (status[6]) return;
      drv.wait_cycles(20);
    end
    check(0, $sformatf("target %0d never became ready", target));
  endtask

  // Output of the selected LUN after the status polls
  task automatic read_out(int target, int count, output byte unsigned bytes[]);
    use_target(target);
    drv.select(target);
    drv.cmd(8'h00);
    drv.gap(T_WHR);
    drv.data_out(count, bytes);
    drv.gap(T_RHW);
    drv.deselect();
  endtask

  task automatic page_read(int target, bit lun, bit [19:0] row, bit [15:0] col, int count,
                           output byte unsigned bytes[]);
    bit [7:0] status;
    use_target(target);
    drv.select(target);
    drv.cmd(8'h00);
    drv.addr5(col, lun_row(lun, row));
    confirm(8'h30);
    drv.deselect();
    wait_ready(target, lun, status);
    read_out(target, count, bytes);
  endtask

  task automatic program_start(int target, bit lun, bit [19:0] row, byte unsigned data[], bit [7:0] op);
    use_target(target);
    drv.select(target);
    drv.cmd(8'h80);
    drv.addr5(16'h0, lun_row(lun, row));
    drv.gap(T_ADL);
    drv.data_in(data);
    confirm(op);
    drv.deselect();
  endtask

  task automatic page_program(int target, bit lun, bit [19:0] row, byte unsigned data[],
                              output bit [7:0] status);
    program_start(target, lun, row, data, 8'h10);
    wait_ready(target, lun, status);
  endtask

  task automatic block_erase(int target, bit lun, bit [19:0] row, bit [7:0] op, output bit [7:0] status);
    use_target(target);
    drv.select(target);
    drv.cmd(8'h60);
    drv.addr3(lun_row(lun, row));
    confirm(op);
    drv.deselect();
    wait_ready(target, lun, status);
  endtask

  task automatic set_features(int target, bit lun_level, bit lun, bit [7:0] faddr, bit [31:0] value);
    byte unsigned bytes[];
    use_target(target);
    bytes = new[4];
    for (int i = 0; i < 4; i++) bytes[i] = value[8*i +: 8];
    drv.select(target);
    if (lun_level) begin
      drv.cmd(8'hd5);
      drv.addr({7'h0, lun});
    end else begin
      drv.cmd(8'hef);
    end
    drv.addr(faddr);
    drv.gap(T_ADL);
    drv.data_in(bytes);
    drv.gap(T_WB);
    drv.deselect();
  endtask

  task automatic get_features(int target, bit lun_level, bit lun, bit [7:0] faddr, output bit [31:0] value);
    byte unsigned bytes[];
    bit [7:0] status;
    use_target(target);
    drv.select(target);
    if (lun_level) begin
      drv.cmd(8'hd4);
      drv.addr({7'h0, lun});
    end else begin
      drv.cmd(8'hee);
    end
    drv.addr(faddr);
    drv.gap(T_WB);
    drv.deselect();
    if (lun_level) wait_ready(target, lun, status);
    else wait_target(target, status);
    read_out(target, 4, bytes);
    value = {bytes[3], bytes[2], bytes[1], bytes[0]};
  endtask

  task automatic select_lun(int target, bit lun);
    bit [7:0] status;
    read_status(target, lun, 1, status);
  endtask

  // Bring-up in SDR, then NV-DDR3 on target 0
  task automatic test_bring_up();
    bit [7:0] status;
    byte unsigned bytes[];
    byte unsigned copy[];
    byte unsigned data[];
    bit [31:0] value;
    bit [15:0] crc;

    for (int t = 0; t < 2; t++) begin
      use_target(t);
      drv.select(t);
      confirm(8'hff);
      drv.deselect();
      wait_target(t, status);
      check(status == 8'he0, $sformatf("status after reset %02h", status));
    end

    use_target(0);
    drv.select(0);
    drv.cmd(8'hec);
    drv.addr(8'h00);
    drv.gap(T_WB);
    drv.deselect();
    wait_target(0, status);
    read_out(0, 768, bytes);
    copy = new[256];
    for (int i = 0; i < 256; i++) copy[i] = bytes[i];
    check(copy[0] == "O" && copy[1] == "N" && copy[2] == "F" && copy[3] == "I", "parameter page signature");
    crc = crc16_bitwise(copy, 254);
    check(crc == {copy[255], copy[254]}, $sformatf("parameter page CRC %04h, page holds %02h%02h",
                                                   crc, copy[255], copy[254]));
    check({copy[83], copy[82], copy[81], copy[80]} == 32'd16384, "parameter page data bytes per page");
    check({copy[85], copy[84]} == 16'd2048, "parameter page spare bytes");
    check(copy[100] == 2, "parameter page LUN count");
    for (int i = 256; i < 768; i++) check(bytes[i] == copy[i % 256], $sformatf("parameter page copy byte %0d", i));

    use_target(0);
    drv.select(0);
    drv.cmd(8'h90);
    drv.addr(8'h00);
    drv.gap(T_WHR);
    drv.data_out(8, bytes);
    drv.gap(T_RHW);
    drv.cmd(8'h90);
    drv.addr(8'h20);
    drv.gap(T_WHR);
    drv.data_out(4, copy);
    drv.gap(T_RHW);
    drv.deselect();
    for (int i = 0; i < 8; i++) check(bytes[i] == cfg.id_bytes[i], $sformatf("Read ID byte %0d", i));
    check(copy[0] == "O" && copy[3] == "I", "Read ID 20h signature");

    // SDR program and read on target 1
    data = new[64];
    foreach (data[i]) data[i] = 8'($urandom);
    page_program(1, 1, 20'h00302, data, status);
    check(status[0] == 0, "SDR program status");
    page_read(1, 1, 20'h00302, 16'h0, 80, bytes);
    for (int i = 0; i < 80; i++)
      check(bytes[i] == (i < 64 ? data[i] : 8'hff), $sformatf("SDR read byte %0d", i));

    // Mode switch on target 0
    set_features(0, 0, 0, 8'h01, 32'h0000_0020);
    drv.wait_cycles(int'(cfg.t_itc) + 10);
    target_in_ddr[0] = 1;
    check(mnf_nand_die_pkg::target_ddr(CH, 0), "target 0 in NV-DDR3 after tITC");
    wait_target(0, status);
    get_features(0, 0, 0, 8'h01, value);
    check(value == 32'h20, $sformatf("timing mode feature reads %08h", value));
  endtask

  task automatic test_ddr_paths();
    bit [7:0] status;
    byte unsigned bytes[];
    byte unsigned data[];
    byte unsigned other[];
    byte unsigned stored[];
    bit [31:0] value;
    bit [19:0] row;

    // Page program and read
    random_page(data);
    page_program(0, 0, 20'h01000, data, status);
    check(status[0] == 0, "program status");
    check(peek_page(CH, 0, 0, 20'h01000, stored) && stored == data, "programmed page in the store");
    page_read(0, 0, 20'h01000, 16'h0, PAGE_BYTES, bytes);
    check(bytes == data, "NV-DDR3 page read returns the programmed page");

    // Change read column to codeword 1
    use_target(0);
    drv.select(0);
    drv.cmd(8'h06);
    drv.addr5(16'd4608, lun_row(0, 20'h01000));
    drv.cmd(8'he0);
    drv.gap(T_CCS);
    drv.data_out(64, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    for (int i = 0; i < 64; i++) check(bytes[i] == data[4608 + i], $sformatf("change column byte %0d", i));

    // Multi-plane program and erase of blocks 4 and 5 (planes 0 and 1)
    random_page(data);
    random_page(other);
    program_start(0, 0, 20'h00400, data, 8'h11);
    wait_ready(0, 0, status);
    page_program(0, 0, 20'h00500, other, status);
    check(status[0] == 0, "multi-plane program status");
    check(peek_page(CH, 0, 0, 20'h00400, stored) && stored == data, "multi-plane page, plane 0");
    check(peek_page(CH, 0, 0, 20'h00500, stored) && stored == other, "multi-plane page, plane 1");
    block_erase(0, 0, 20'h00400, 8'hd1, status);
    block_erase(0, 0, 20'h00500, 8'hd0, status);
    check(status[0] == 0, "multi-plane erase status");
    check(!page_programmed(CH, 0, 0, 20'h00400) && !page_programmed(CH, 0, 0, 20'h00500),
          "multi-plane erase cleared both blocks");

    // Cache program of two pages, then cache read of both
    random_page(data);
    random_page(other);
    program_start(0, 1, 20'h00800, data, 8'h15);
    wait_ready(0, 1, status);
    program_start(0, 1, 20'h00801, other, 8'h10);
    wait_ready(0, 1, status);
    check(status[5] && status[0] == 0, "cache program finished");
    check(peek_page(CH, 0, 1, 20'h00800, stored) && stored == data, "cache program page 0");
    check(peek_page(CH, 0, 1, 20'h00801, stored) && stored == other, "cache program page 1");

    use_target(0);
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(1, 20'h00800));
    confirm(8'h30);
    drv.deselect();
    wait_ready(0, 1, status);
    use_target(0);
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(1, 20'h00801));
    confirm(8'h31);
    drv.deselect();
    wait_ready(0, 1, status);
    read_out(0, PAGE_BYTES, bytes);
    check(bytes == data, "cache read returns the first page after 31h");
    use_target(0);
    drv.select(0);
    confirm(8'h3f);
    drv.deselect();
    wait_ready(0, 1, status);
    read_out(0, PAGE_BYTES, bytes);
    check(bytes == other, "cache read returns the second page after 3Fh");

    // LUN features
    set_features(0, 1, 1, cfg.offset_faddr, 32'h0000_0003);
    wait_ready(0, 1, status);
    get_features(0, 1, 1, cfg.offset_faddr, value);
    check(value == 32'h3, $sformatf("read offset feature reads %08h", value));
    set_features(0, 1, 1, cfg.offset_faddr, 32'h0);
    wait_ready(0, 1, status);

    // Read DQ training pattern
    use_target(0);
    drv.select(0);
    drv.cmd(8'h62);
    drv.addr(8'h00);
    drv.addr(8'h00);
    drv.addr(8'h5a);
    drv.addr(8'hc3);
    drv.gap(T_WHR);
    drv.data_out(32, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    for (int i = 0; i < 32; i++) check(bytes[i] == (i % 2 ? 8'hc3 : 8'h5a), $sformatf("training byte %0d", i));

    // Injected failures leave the array as it was
    random_page(data);
    inject_program_fail(CH, 0, 0, 20'h02000);
    page_program(0, 0, 20'h02000, data, status);
    check(status[0] == 1, "injected program failure reports FAIL");
    check(!page_programmed(CH, 0, 0, 20'h02000), "failed program leaves the page erased");
    preload_page(CH, 0, 0, 20'h02100, data);
    inject_erase_fail(CH, 0, 0, 20'h02100);
    block_erase(0, 0, 20'h02100, 8'hd0, status);
    check(status[0] == 1, "injected erase failure reports FAIL");
    check(page_programmed(CH, 0, 0, 20'h02100), "failed erase leaves the block as it was");
    block_erase(0, 0, 20'h02100, 8'hd0, status);
    check(status[0] == 0 && !page_programmed(CH, 0, 0, 20'h02100), "second erase passes");

    // Suspend a program, read another page, resume
    cfg.t_prog = 6000;
    random_page(data);
    random_page(other);
    preload_page(CH, 0, 0, 20'h03000, other);
    program_start(0, 0, 20'h03100, data, 8'h10);
    use_target(0);
    drv.select(0);
    drv.cmd(cfg.suspend_op);
    drv.addr3(lun_row(0, 20'h0));
    drv.gap(T_WB);
    drv.deselect();
    wait_ready(0, 0, status);
    check(status[2] == 1 && status[6] == 1, $sformatf("suspended status %02h", status));
    check(!page_programmed(CH, 0, 0, 20'h03100), "suspended program has not landed");
    page_read(0, 0, 20'h03000, 16'h0, PAGE_BYTES, bytes);
    check(bytes == other, "read during suspend");
    use_target(0);
    drv.select(0);
    drv.cmd(cfg.resume_op);
    drv.addr3(lun_row(0, 20'h0));
    drv.gap(T_WB);
    drv.deselect();
    read_status(0, 0, 1, status);
    check(status[2] == 0 && status[6] == 0, $sformatf("resumed status %02h", status));
    wait_ready(0, 0, status);
    check(status[0] == 0, "resumed program passes");
    check(peek_page(CH, 0, 0, 20'h03100, stored) && stored == data, "resumed program landed");
    cfg.t_prog = 400;

    // Suspend and resume of an idle LUN are ignored
    use_target(0);
    drv.select(0);
    drv.cmd(cfg.suspend_op);
    drv.addr3(lun_row(1, 20'h0));
    drv.gap(T_WB);
    drv.cmd(cfg.resume_op);
    drv.addr3(lun_row(1, 20'h0));
    drv.gap(T_WB);
    drv.deselect();
    read_status(0, 1, 1, status);
    check(status == 8'he0, $sformatf("idle LUN after suspend and resume reads %02h", status));
  endtask

  task automatic test_trace();
    mnf_nand_trace entries[$];
    int programs;
    int done;
    int page_out;
    longint last_cycle;
    bit ordered;
    get_trace(entries);
    ordered = 1;
    last_cycle = 0;
    foreach (entries[i]) begin
      if (entries[i].kind == TR_PROGRAM || entries[i].kind == TR_CACHE_PROGRAM) programs++;
      if (entries[i].kind == TR_DONE && (entries[i].opcode == 8'h10 || entries[i].opcode == 8'h15)) done++;
      if (entries[i].kind == TR_DATA_OUT && entries[i].bytes == PAGE_BYTES) page_out++;
      if (entries[i].kind != TR_DONE && entries[i].cycle < last_cycle) ordered = 0;
      if (entries[i].kind != TR_DONE) last_cycle = entries[i].cycle;
    end
    check(programs == 7, $sformatf("trace holds %0d program commands, 7 were issued", programs));
    check(done == 7, $sformatf("trace holds %0d program completions", done));
    check(page_out == 4, $sformatf("trace holds %0d full-page data bursts, 4 were read", page_out));
    check(ordered, "command trace timestamps in order");

    // The first full-page burst is the read of row 01000h
    begin
      byte unsigned stored[];
      bit [31:0] hash;
      bit found;
      found = 0;
      void'(peek_page(CH, 0, 0, 20'h01000, stored));
      hash = 32'h811c9dc5;
      foreach (stored[i]) hash = (hash ^ {24'h0, stored[i]}) * 32'h01000193;
      foreach (entries[i]) if (!found && entries[i].kind == TR_DATA_OUT && entries[i].bytes == PAGE_BYTES) begin
        found = 1;
        check(entries[i].data_hash == hash && entries[i].row == 20'h0 && entries[i].column == 0,
              $sformatf("data burst hash %08h, page hash %08h", entries[i].data_hash, hash));
      end
      check(found, "no full-page data burst in the trace");
    end
  endtask

  // Two LUNs of one target busy together, read out after Read Status Enhanced
  task automatic test_interleave();
    byte unsigned written[int][];
    byte unsigned data[];
    byte unsigned bytes[];
    bit [7:0] status;
    int targets[3] = '{0, 2, 3};
    int reads_checked;

    for (int i = 0; i < 24; i++) begin
      int target;
      bit lun;
      bit [19:0] row;
      bit [19:0] old_row;
      int key;
      target = targets[i % 3];
      lun = i[1];
      row = 20'h06000 + 20'(i);
      data = new[512];
      foreach (data[j]) data[j] = 8'($urandom);
      program_start(target, lun, row, data, 8'h10);
      old_row = 20'h06000 + 20'(i - 3);
      key = page_key(CH, target, !lun, old_row);
      if (i >= 3 && written.exists(key)) begin
        use_target(target);
        drv.select(target);
        drv.cmd(8'h00);
        drv.addr5(16'h0, lun_row(!lun, old_row));
        confirm(8'h30);
        drv.deselect();
        wait_ready(target, !lun, status);
        read_out(target, 512, bytes);
        check(bytes == written[key], $sformatf("interleaved read of target %0d LUN %0d row %05h",
                                              target, !lun, old_row));
        reads_checked++;
      end
      wait_ready(target, lun, status);
      check(status[0] == 0, "interleaved program status");
      written[page_key(CH, target, lun, row)] = data;
    end
    check(reads_checked > 0, "interleaving read nothing back");
  endtask

  // FAIL holds the page now in the array, FAILC the one before it
  task automatic cache_chain(bit [19:0] first_row, int failing, output bit [7:0] middle,
                             output bit [7:0] last);
    byte unsigned data[];
    bit [7:0] status;
    inject_program_fail(CH, 0, 0, first_row + 20'(failing));
    for (int page = 0; page < 3; page++) begin
      random_page(data);
      program_start(0, 0, first_row + 20'(page), data, page == 2 ? 8'h10 : 8'h15);
      wait_ready(0, 0, status);
      if (page == 1) middle = status;
    end
    last = status;
  endtask

  task automatic test_cache_status();
    bit [7:0] middle;
    bit [7:0] last;

    // The array time outlasts a page of data input, so each 15h waits for the page before it
    cfg.t_prog = 8000;
    cache_chain(20'h08000, 0, middle, last);
    check(middle[1] == 1 && middle[0] == 0 && middle[5] == 0,
          $sformatf("status %02h at RDY after the second 15h, first page failed", middle));
    check(last[1:0] == 2'b00 && last[5] == 1, $sformatf("status %02h after the 10h", last));
    check(!page_programmed(CH, 0, 0, 20'h08000) && page_programmed(CH, 0, 0, 20'h08001) &&
          page_programmed(CH, 0, 0, 20'h08002), "only the failed cache page is left erased");

    cache_chain(20'h08100, 1, middle, last);
    check(middle[1:0] == 2'b00, $sformatf("status %02h at RDY after the second 15h, second page failing", middle));
    check(last[1] == 1 && last[0] == 0 && last[5] == 1,
          $sformatf("status %02h after the 10h, second page failed", last));
    cfg.t_prog = 400;
  endtask

  // Copy-back within one plane, with new bytes at a changed column
  task automatic test_copyback();
    mnf_nand_trace entries[$];
    byte unsigned data[];
    byte unsigned patch[];
    byte unsigned bytes[];
    byte unsigned stored[];
    bit [7:0] status;
    int copyback_reads;
    int copyback_programs;
    copyback_reads = 0;
    copyback_programs = 0;
    random_page(data);
    preload_page(CH, 0, 1, 20'h09000, data);
    get_trace(entries);

    use_target(0);
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(1, 20'h09000));
    confirm(8'h35);
    drv.deselect();
    wait_ready(0, 1, status);
    read_out(0, 64, bytes);
    for (int i = 0; i < 64; i++) check(bytes[i] == data[i], $sformatf("copy-back read byte %0d", i));

    patch = '{8'h11, 8'h22, 8'h33, 8'h44};
    use_target(0);
    drv.select(0);
    drv.cmd(8'h85);
    drv.addr5(16'h0, lun_row(1, 20'h09400));
    drv.cmd(8'h85);
    drv.addr(8'd100);
    drv.addr(8'd0);
    drv.gap(T_CCS);
    drv.data_in(patch);
    confirm(8'h10);
    drv.deselect();
    wait_ready(0, 1, status);
    check(status[0] == 0, "copy-back program status");
    for (int i = 0; i < 4; i++) data[100 + i] = patch[i];
    check(peek_page(CH, 0, 1, 20'h09400, stored) && stored == data, "copy-back page with the changed column");

    get_trace(entries);
    foreach (entries[i]) begin
      if (entries[i].kind == TR_COPYBACK_READ && entries[i].row == 20'h09000) copyback_reads++;
      if (entries[i].kind == TR_COPYBACK_PROGRAM && entries[i].row == 20'h09400) copyback_programs++;
    end
    check(copyback_reads == 1 && copyback_programs == 1,
          $sformatf("trace holds %0d copy-back reads and %0d copy-back programs", copyback_reads, copyback_programs));
  endtask

  // Status of both LUNs of target 0, one entry per change, to time RDY and ARDY exactly
  longint      status_cycle[2][$];
  bit [7:0]    status_value[2][$];

  always @(negedge clk) begin
    for (int l = 0; l < 2; l++) begin
      bit [7:0] value;
      value = mnf_nand_die_pkg::lun_status(CH, 0, l);
      if (status_value[l].size() == 0 || status_value[l][$] != value) begin
        status_cycle[l].push_back(dut.cycle_count - 1);
        status_value[l].push_back(value);
      end
    end
  end

  // First cycle from `from` on whose status matches value under mask, or -1
  function automatic longint status_match(bit lun, longint from, bit [7:0] mask, bit [7:0] value);
    longint at;
    bit [7:0] current;
    at = -1;
    foreach (status_cycle[lun][i]) begin
      if (status_cycle[lun][i] <= from) begin
        current = status_value[lun][i];
        at = from;
      end else begin
        if (at >= 0 && (current & mask) == value) return at;
        current = status_value[lun][i];
        at = status_cycle[lun][i];
      end
    end
    if (at >= 0 && (current & mask) == value) return at;
    return -1;
  endfunction

  function automatic bit [7:0] status_at(bit lun, longint cycle);
    bit [7:0] current;
    current = 8'h00;
    foreach (status_cycle[lun][i]) if (status_cycle[lun][i] <= cycle) current = status_value[lun][i];
    return current;
  endfunction

  // Multi-plane groups: page `page` of blocks C0h to C3h, one block per plane
  localparam int GROUP_BYTES = 1024;
  byte unsigned group_data[int][];

  function automatic bit [19:0] group_row(int plane, int page);
    return 20'h0c000 | 20'(plane << 8) | 20'(page);
  endfunction

  task automatic group_program(bit lun, int page, bit [7:0] last_op);
    bit [7:0] status;
    wait_ready(0, lun, status);
    for (int plane = 0; plane < 4; plane++) begin
      byte unsigned data[];
      byte unsigned full[];
      data = new[GROUP_BYTES];
      foreach (data[i]) data[i] = 8'($urandom);
      full = new[PAGE_BYTES];
      foreach (full[i]) full[i] = (i < GROUP_BYTES) ? data[i] : 8'hff;
      group_data[page_key(CH, 0, lun, group_row(plane, page))] = full;
      program_start(0, lun, group_row(plane, page), data, plane == 3 ? last_op : 8'h11);
      if (plane < 3) wait_ready(0, lun, status);
    end
  endtask

  task automatic wait_idle(int target, bit lun, output bit [7:0] status);
    for (int i = 0; i < 4000; i++) begin
      read_status(target, lun, 1, status);
      if (status[6] && status[5]) return;
      drv.wait_cycles(20);
    end
    check(0, $sformatf("target %0d LUN %0d never became idle", target, lun));
  endtask

  // Every plane of the group holds its data, or is still erased
  function automatic void check_group(bit lun, int page, bit programmed);
    for (int plane = 0; plane < 4; plane++) begin
      byte unsigned stored[];
      bit present;
      present = peek_page(CH, 0, lun, group_row(plane, page), stored);
      if (programmed)
        check(present && stored == group_data[page_key(CH, 0, lun, group_row(plane, page))],
              $sformatf("LUN %0d page %0d plane %0d holds its data", lun, page, plane));
      else
        check(!present, $sformatf("LUN %0d page %0d plane %0d left erased", lun, page, plane));
    end
  endfunction

  // Confirm cycle of a group (its last plane) and the cycle its program ended
  function automatic longint group_confirm(mnf_nand_trace entries[$], bit lun, int page);
    foreach (entries[i])
      if ((entries[i].kind == TR_CACHE_PROGRAM || entries[i].kind == TR_PROGRAM) && entries[i].lun == lun &&
          entries[i].row == group_row(3, page))
        return entries[i].cycle;
    check(0, $sformatf("no confirm of LUN %0d page %0d in the trace", lun, page));
    return -1;
  endfunction

  function automatic mnf_nand_trace group_done(mnf_nand_trace entries[$], bit lun, int page);
    foreach (entries[i])
      if (entries[i].kind == TR_DONE && entries[i].lun == lun && entries[i].row == group_row(0, page))
        return entries[i];
    check(0, $sformatf("no program end of LUN %0d page %0d in the trace", lun, page));
    return null;
  endfunction

  // Each group enters the array at its confirm or at the end of the group
  // before it, whichever is later, and a 15h gives RDY back t_cbsy after that.
  function automatic void check_chain_times(mnf_nand_trace entries[$], bit lun, int first, int count,
                                            output longint enter[$], output longint done[$]);
    enter.delete();
    done.delete();
    for (int g = 0; g < count; g++) begin
      longint confirm_cycle;
      longint rdy;
      mnf_nand_trace entry;
      confirm_cycle = group_confirm(entries, lun, first + g);
      entry = group_done(entries, lun, first + g);
      enter.push_back((g == 0 || confirm_cycle > done[g - 1]) ? confirm_cycle : done[g - 1]);
      done.push_back(enter[g] + cfg.t_prog);
      if (entry == null) continue;
      check(entry.cycle == done[g] && entry.plane_mask == 4'hf,
            $sformatf("LUN %0d page %0d ended at %0d with planes %b, expected %0d", lun, first + g, entry.cycle,
                      entry.plane_mask, done[g]));
      rdy = status_match(lun, confirm_cycle, 8'h40, 8'h40);
      if (g < count - 1)
        check(rdy == enter[g] + cfg.t_cbsy && status_at(lun, rdy)[5] == 0,
              $sformatf("LUN %0d page %0d: RDY after 15h at %0d, expected %0d with ARDY clear", lun, first + g,
                        rdy, enter[g] + cfg.t_cbsy));
      else
        check(rdy == done[g] && status_at(lun, rdy)[5] == 1,
              $sformatf("LUN %0d page %0d: RDY after 10h at %0d, expected %0d with ARDY set", lun, first + g,
                        rdy, done[g]));
    end
  endfunction

  task automatic test_group_chain();
    mnf_nand_trace entries[$];
    longint enter[$];
    longint done[$];
    longint rdy;
    longint plane_confirm;
    bit [7:0] status;
    byte unsigned old[];
    byte unsigned bytes[];

    get_trace(entries);
    entries.delete();
    cfg.t_prog = 8000;

    // 15h group on an idle LUN, 15h group behind it, final 10h group
    group_program(0, 0, 8'h15);
    group_program(0, 1, 8'h15);
    wait_ready(0, 0, status);
    check(status[6:5] == 2'b10 && status[1:0] == 2'b00, $sformatf("status %02h at RDY after the second 15h", status));
    group_program(0, 2, 8'h10);
    wait_ready(0, 0, status);
    check(status[6:5] == 2'b11 && status[1:0] == 2'b00, $sformatf("status %02h after the 10h group", status));
    get_trace(entries);
    check_chain_times(entries, 0, 0, 3, enter, done);
    check(group_confirm(entries, 0, 1) < done[0] && group_confirm(entries, 0, 2) < done[1],
          "each later group was confirmed while the one before it programmed");
    for (int page = 0; page < 3; page++) check_group(0, page, 1);

    // An 11h behind a running group is busy for t_dbsy with ARDY clear
    plane_confirm = -1;
    foreach (entries[i])
      if (entries[i].kind == TR_PROGRAM_MP && entries[i].lun == 0 && entries[i].row == group_row(0, 1))
        plane_confirm = entries[i].cycle;
    rdy = status_match(0, plane_confirm, 8'h40, 8'h40);
    check(plane_confirm > enter[0] && rdy == plane_confirm + cfg.t_dbsy && status_at(0, rdy)[5] == 0,
          $sformatf("11h behind a running group at %0d gave RDY at %0d", plane_confirm, rdy));

    // A failing plane fails its whole group, reported in FAILC at the next group's RDY
    for (int failing = 0; failing < 2; failing++) begin
      int first;
      bit [7:0] middle;
      first = 3 + 3 * failing;
      inject_program_fail(CH, 0, 1, group_row(failing ? 2 : 0, first + failing));
      group_program(1, first, 8'h15);
      group_program(1, first + 1, 8'h15);
      wait_ready(0, 1, middle);
      group_program(1, first + 2, 8'h10);
      wait_ready(0, 1, status);
      check(middle[6:5] == 2'b10 && middle[1:0] == (failing ? 2'b00 : 2'b10),
            $sformatf("status %02h at RDY after the second 15h, group %0d failing", middle, failing));
      check(status[6:5] == 2'b11 && status[1:0] == (failing ? 2'b10 : 2'b00),
            $sformatf("status %02h after the 10h group, group %0d failing", status, failing));
      get_trace(entries);
      check_chain_times(entries, 1, first, 3, enter, done);
      for (int g = 0; g < 3; g++) check_group(1, first + g, g != failing);
    end

    // Chains on both LUNs of the target, the groups alternating between them
    cfg.t_prog = 16000;
    for (int g = 0; g < 3; g++)
      for (int lun = 0; lun < 2; lun++) group_program(lun, 9 + g, g == 2 ? 8'h10 : 8'h15);
    wait_idle(0, 0, status);
    check(status[1:0] == 2'b00, $sformatf("LUN 0 status %02h after its chain", status));
    wait_idle(0, 1, status);
    check(status[1:0] == 2'b00, $sformatf("LUN 1 status %02h after its chain", status));
    get_trace(entries);
    for (int lun = 0; lun < 2; lun++) begin
      check_chain_times(entries, lun, 9, 3, enter, done);
      check(enter[1] == done[0] && enter[2] == done[1], $sformatf("LUN %0d groups waited behind each other", lun));
      for (int g = 0; g < 3; g++) check_group(lun, 9 + g, 1);
    end

    // Suspend of a chained group with empty cache registers, a read, resume
    cfg.t_prog = 8000;
    old = new[PAGE_BYTES];
    foreach (old[i]) old[i] = 8'($urandom);
    preload_page(CH, 0, 0, 20'h0c1f0, old);
    inject_program_fail(CH, 0, 0, group_row(1, 12));
    group_program(0, 12, 8'h15);
    group_program(0, 13, 8'h15);
    wait_ready(0, 0, status);
    check(status[6:5] == 2'b10 && status[1:0] == 2'b10, $sformatf("status %02h with page 13 in the array", status));
    drv.wait_cycles(500);
    use_target(0);
    drv.select(0);
    drv.cmd(cfg.suspend_op);
    drv.addr3(lun_row(0, 20'h0));
    drv.gap(T_WB);
    drv.deselect();
    wait_ready(0, 0, status);
    check(status[6:5] == 2'b11 && status[2] == 1 && status[1] == 1,
          $sformatf("suspended chained group, status %02h", status));
    page_read(0, 0, 20'h0c1f0, 16'h0, PAGE_BYTES, bytes);
    check(bytes == old, "read while the chained group is suspended");
    page_read(0, 0, group_row(2, 13), 16'h0, 64, bytes);
    foreach (bytes[i]) check(bytes[i] == 8'hff, $sformatf("suspended group's plane 2 byte %0d reads %02h", i, bytes[i]));
    read_status(0, 0, 1, status);
    check(status[6:5] == 2'b11 && status[2] == 1, $sformatf("status %02h after the read", status));
    use_target(0);
    drv.select(0);
    drv.cmd(cfg.resume_op);
    drv.addr3(lun_row(0, 20'h0));
    drv.gap(T_WB);
    drv.deselect();
    read_status(0, 0, 1, status);
    check(status[6:5] == 2'b00 && status[2] == 0, $sformatf("resumed status %02h", status));
    wait_idle(0, 0, status);
    check(status[1:0] == 2'b10, $sformatf("status %02h at the end of the resumed group", status));
    group_program(0, 14, 8'h10);
    wait_idle(0, 0, status);
    check(status[1:0] == 2'b00, $sformatf("status %02h after the last group", status));
    get_trace(entries);
    begin
      longint suspended;
      longint resumed;
      longint read_confirm;
      mnf_nand_trace entry;
      suspended = -1;
      resumed = -1;
      read_confirm = -1;
      foreach (entries[i]) begin
        if (entries[i].kind == TR_SUSPEND && entries[i].lun == 0) suspended = entries[i].cycle;
        if (entries[i].kind == TR_RESUME && entries[i].lun == 0) resumed = entries[i].cycle;
        if (entries[i].kind == TR_READ && entries[i].lun == 0 && entries[i].row == 20'h0c1f0)
          read_confirm = entries[i].cycle;
      end
      check(suspended >= 0 && status_match(0, suspended, 8'h64, 8'h64) == suspended + cfg.t_sus,
            $sformatf("suspend at %0d: RDY, ARDY and SUSP at %0d", suspended, status_match(0, suspended, 8'h64, 8'h64)));
      check(read_confirm >= 0 && status_match(0, read_confirm, 8'h40, 8'h40) == read_confirm + cfg.t_r,
            "read while suspended took t_r");
      entry = group_done(entries, 0, 12);
      check(entry != null && entry.cycle == group_confirm(entries, 0, 12) + cfg.t_prog,
            "page 12 ended t_prog after its confirm");
      entry = group_done(entries, 0, 13);
      // Cycles are whole, the die's beats are not, so the sum may be off by one
      if (entry != null) begin
        longint expected;
        expected = group_done(entries, 0, 12).cycle + cfg.t_prog + resumed - (suspended + cfg.t_sus);
        check(entry.cycle >= expected - 1 && entry.cycle <= expected + 1,
              $sformatf("suspended group ended at %0d, expected %0d", entry.cycle, expected));
      end
    end
    check_group(0, 12, 0);
    check_group(0, 13, 1);
    check_group(0, 14, 1);
    cfg.t_prog = 400;
  endtask

  // Illegal group sequences, each raising its own check
  task automatic test_group_violations();
    bit [7:0] status;
    byte unsigned data[];
    int unsigned count_before;

    cfg.t_prog = 8000;
    data = new[GROUP_BYTES];
    foreach (data[i]) data[i] = 8'($urandom);

    // A group mixing pages, then a plane twice in one group
    count_before = error_count("multi_plane");
    program_start(0, 0, 20'h0e000, data, 8'h11);
    wait_ready(0, 0, status);
    program_start(0, 0, 20'h0e101, data, 8'h15);
    wait_idle(0, 0, status);
    expect_fire("multi_plane", count_before);
    count_before = error_count("multi_plane");
    program_start(0, 0, 20'h0e002, data, 8'h11);
    wait_ready(0, 0, status);
    program_start(0, 0, 20'h0e002, data, 8'h10);
    wait_idle(0, 0, status);
    expect_fire("multi_plane", count_before);

    // 80h of the other LUN of the target inside a group
    count_before = error_count("multi_lun");
    program_start(0, 0, 20'h0e003, data, 8'h11);
    wait_ready(0, 0, status);
    program_start(0, 1, 20'h0e103, data, 8'h10);
    wait_idle(0, 1, status);
    program_start(0, 0, 20'h0e103, data, 8'h10);
    wait_idle(0, 0, status);
    expect_fire("multi_lun", count_before);

    // Page read inside a group, after its first 11h
    count_before = error_count("cache_hazard");
    program_start(0, 0, 20'h0e004, data, 8'h11);
    wait_ready(0, 0, status);
    use_target(0);
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(0, 20'h0e1f0));
    confirm(8'h30);
    drv.deselect();
    wait_ready(0, 0, status);
    program_start(0, 0, 20'h0e104, data, 8'h10);
    wait_idle(0, 0, status);
    expect_fire("cache_hazard", count_before);

    // 80h over a 15h group that waits for the array, then a read over it
    group_program(0, 20, 8'h15);
    group_program(0, 21, 8'h15);
    count_before = error_count("cache_hazard");
    program_start(0, 0, group_row(1, 22), data, 8'h11);
    drv.drain();
    expect_fire("cache_hazard", count_before);
    count_before = error_count("cache_hazard");
    use_target(0);
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(0, 20'h01000));
    confirm(8'h30);
    drv.deselect();
    drv.drain();
    expect_fire("cache_hazard", count_before);
    use_target(0);
    drv.select(0);
    confirm(8'hff);
    drv.deselect();
    wait_idle(0, 0, status);

    // Suspend while a 15h group waits for the array, and with a group partly loaded
    count_before = error_count("cache_hazard");
    group_program(0, 23, 8'h15);
    group_program(0, 24, 8'h15);
    use_target(0);
    drv.select(0);
    drv.cmd(cfg.suspend_op);
    drv.addr3(lun_row(0, 20'h0));
    drv.gap(T_WB);
    drv.deselect();
    drv.drain();
    expect_fire("cache_hazard", count_before);
    use_target(0);
    drv.select(0);
    confirm(8'hff);
    drv.deselect();
    wait_idle(0, 0, status);
    count_before = error_count("cache_hazard");
    group_program(0, 25, 8'h15);
    wait_ready(0, 0, status);
    program_start(0, 0, group_row(0, 26), data, 8'h11);
    wait_ready(0, 0, status);
    use_target(0);
    drv.select(0);
    drv.cmd(cfg.suspend_op);
    drv.addr3(lun_row(0, 20'h0));
    drv.gap(T_WB);
    drv.deselect();
    drv.drain();
    expect_fire("cache_hazard", count_before);
    use_target(0);
    drv.select(0);
    confirm(8'hff);
    drv.deselect();
    wait_idle(0, 0, status);
    cfg.t_prog = 400;
  endtask

  // Each violation must raise its own check
  task automatic expect_fire(string name, int unsigned count_before);
    check(error_count(name) > count_before, $sformatf("check %s did not fire", name));
  endtask

  task automatic expect_quiet(string name, int unsigned count_before);
    check(error_count(name) == count_before, $sformatf("check %s fired on a legal gap", name));
  endtask

  task automatic test_violations();
    bit [7:0] target_ops[4] = '{8'h90, 8'hec, 8'hee, 8'hef};
    bit [7:0] status;
    byte unsigned bytes[];
    byte unsigned data[];
    int unsigned count_before;
    int unsigned count_min;

    // tWP above the mode minimum but below the programmed value, then below both
    cfg.tim[1][T_WP] = 6;
    use_target(0);
    count_before = error_count("tWP");
    count_min = error_count("tWP_min");
    drv.tim[T_WP] = 5;
    drv.select(0);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
    expect_fire("tWP", count_before);
    expect_quiet("tWP_min", count_min);
    drv.tim[T_WP] = 3;
    drv.select(0);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
    expect_fire("tWP_min", count_min);
    cfg.tim[1][T_WP] = 4;

    // tWH between two cycles
    use_target(0);
    count_before = error_count("tWH");
    drv.tim[T_WH] = 2;
    drv.select(0);
    drv.cmd(8'h78);
    drv.addr3(lun_row(0, 20'h0));
    drv.tim[T_WH] = 4;
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
    expect_fire("tWH", count_before);

    // tCS
    use_target(0);
    count_before = error_count("tCS");
    drv.tim[T_CS] = 3;
    read_status_raw(0);
    expect_fire("tCS", count_before);

    // tCH between two targets
    use_target(0);
    count_before = error_count("tCH");
    drv.select(0);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.gap(T_RHW);
    drv.cur.ce_n = 8'hff;
    drv.push(2);
    drv.use_timing(cfg.tim[0]);
    drv.ddr = 0;
    drv.taps = 0;
    read_status_raw(1);
    expect_fire("tCH", count_before);

    // tWHR
    use_target(0);
    count_before = error_count("tWHR");
    drv.tim[T_WHR] = 20;
    read_status_raw(0);
    expect_fire("tWHR", count_before);

    // tRHW
    use_target(0);
    count_before = error_count("tRHW");
    drv.select(0);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
    expect_fire("tRHW", count_before);

    // tADL on a program, then a legal confirm
    use_target(0);
    count_before = error_count("tADL");
    data = new[16];
    foreach (data[i]) data[i] = 8'($urandom);
    drv.select(0);
    drv.cmd(8'h80);
    drv.addr5(16'h0, lun_row(0, 20'h04000));
    drv.data_in(data);
    confirm(8'h10);
    drv.deselect();
    wait_ready(0, 0, status);
    expect_fire("tADL", count_before);

    // tCCS
    use_target(0);
    count_before = error_count("tCCS");
    drv.select(0);
    drv.cmd(8'h06);
    drv.addr5(16'h0, lun_row(0, 20'h04000));
    drv.cmd(8'he0);
    drv.gap(T_WHR);
    drv.data_out(4, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
    expect_fire("tCCS", count_before);

    // tWB with a poll straight after the confirm
    use_target(0);
    count_before = error_count("tWB");
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(0, 20'h04000));
    drv.cmd(8'h30);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    wait_ready(0, 0, status);
    expect_fire("tWB", count_before);

    // tRR with data output four cycles after the LUN turns ready
    use_target(0);
    count_before = error_count("tRR");
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(0, 20'h04000));
    drv.cmd(8'h30);
    drv.push(4 * int'(cfg.t_r) + 16 - 4 * (2 * int'(drv.tim[T_WH]) + int'(drv.tim[T_WP]) + int'(drv.tim[T_WHR])));
    drv.cmd(8'h00);
    drv.gap(T_WHR);
    drv.data_out(4, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
    expect_fire("tRR", count_before);

    // NV-DDR3 read preamble and postamble
    use_target(0);
    count_before = error_count("tRPRE");
    drv.tim[T_RPRE] = 2;
    read_status_raw(0);
    expect_fire("tRPRE", count_before);
    use_target(0);
    count_before = error_count("tRPST");
    drv.select(0);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.cur.re_n = 0;
    drv.gap(T_RPRE);
    drv.cur.re_n = 1;
    drv.push_strobe();
    drv.push(4);
    drv.cur.ce_n = 8'hff;
    drv.push(200);
    drv.drain();
    drv.rx_q.delete();
    expect_fire("tRPST", count_before);

    // NV-DDR3 write preamble and postamble on a LUN Set Features
    use_target(0);
    count_before = error_count("tWPRE");
    drv.tim[T_WPRE] = 2;
    set_features_raw(0);
    wait_ready(0, 0, status);
    expect_fire("tWPRE", count_before);
    use_target(0);
    count_before = error_count("tWPST");
    drv.tim[T_WPST] = 1;
    set_features_raw(0);
    wait_ready(0, 0, status);
    expect_fire("tWPST", count_before);

    // SDR RE_n pulse widths on target 1
    use_target(1);
    count_before = error_count("tRP");
    drv.tim[T_RP] = 1;
    read_status_raw(1);
    expect_fire("tRP", count_before);
    use_target(1);
    count_before = error_count("tREH");
    drv.tim[T_REH] = 1;
    drv.select(1);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.data_out(3, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
    expect_fire("tREH", count_before);

    // Command to a busy LUN
    use_target(0);
    count_before = error_count("busy_lun");
    random_page(data);
    program_start(0, 0, 20'h04100, data, 8'h10);
    use_target(0);
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(0, 20'h04000));
    confirm(8'h30);
    drv.deselect();
    wait_ready(0, 0, status);
    expect_fire("busy_lun", count_before);

    // Target-level commands while LUN 1 reads, then with the target idle
    foreach (target_ops[i]) begin
      count_before = error_count("busy_lun");
      use_target(3);
      drv.select(3);
      drv.cmd(8'h00);
      drv.addr5(16'h0, lun_row(1, 20'h0a000));
      confirm(8'h30);
      drv.deselect();
      target_command(3, target_ops[i]);
      wait_ready(3, 1, status);
      wait_target(3, status);
      expect_fire("busy_lun", count_before);
      count_before = error_count("busy_lun");
      target_command(3, target_ops[i]);
      wait_target(3, status);
      expect_quiet("busy_lun", count_before);
    end

    // Read ID while a cache read senses (RDY set, ARDY clear)
    cfg.t_r = 4000;
    count_before = error_count("busy_lun");
    use_target(3);
    drv.select(3);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(0, 20'h0a100));
    confirm(8'h30);
    drv.deselect();
    wait_ready(3, 0, status);
    use_target(3);
    drv.select(3);
    confirm(8'h31);
    drv.deselect();
    wait_ready(3, 0, status);
    check(status[5] == 0, $sformatf("status %02h after 31h, the array should still sense", status));
    target_command(3, 8'h90);
    expect_fire("busy_lun", count_before);
    select_lun(3, 0);
    use_target(3);
    drv.select(3);
    confirm(8'h3f);
    drv.deselect();
    wait_ready(3, 0, status);
    cfg.t_r = 200;

    // Other LUN addressed inside a multi-plane program group
    count_before = error_count("multi_lun");
    random_page(data);
    program_start(0, 0, 20'h04200, data, 8'h11);
    wait_ready(0, 0, status);
    read_status(0, 1, 1, status);
    program_start(0, 0, 20'h04300, data, 8'h10);
    wait_ready(0, 0, status);
    expect_fire("multi_lun", count_before);

    // Read while the cache register holds a program page
    count_before = error_count("cache_hazard");
    use_target(0);
    drv.select(0);
    drv.cmd(8'h80);
    drv.addr5(16'h0, lun_row(0, 20'h04400));
    drv.gap(T_ADL);
    drv.data_in(data);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(0, 20'h04000));
    confirm(8'h30);
    drv.deselect();
    wait_ready(0, 0, status);
    use_target(0);
    drv.select(0);
    confirm(8'h10);
    drv.deselect();
    wait_ready(0, 0, status);
    expect_fire("cache_hazard", count_before);

    // Copy-back to another plane, and with no 35h read
    count_before = error_count("copyback_plane");
    random_page(data);
    preload_page(CH, 0, 1, 20'h09800, data);
    use_target(0);
    drv.select(0);
    drv.cmd(8'h00);
    drv.addr5(16'h0, lun_row(1, 20'h09800));
    confirm(8'h35);
    drv.deselect();
    wait_ready(0, 1, status);
    use_target(0);
    drv.select(0);
    drv.cmd(8'h85);
    drv.addr5(16'h0, lun_row(1, 20'h09900));
    confirm(8'h10);
    drv.deselect();
    wait_ready(0, 1, status);
    expect_fire("copyback_plane", count_before);
    count_before = error_count("copyback");
    use_target(0);
    drv.select(0);
    drv.cmd(8'h85);
    drv.addr5(16'h0, lun_row(0, 20'h09a00));
    confirm(8'h10);
    drv.deselect();
    wait_ready(0, 0, status);
    expect_fire("copyback", count_before);

    // Confirm without a setup, unknown opcode, page programmed twice
    count_before = error_count("sequence");
    use_target(0);
    drv.select(0);
    drv.cmd(8'hd0);
    drv.deselect();
    drv.drain();
    expect_fire("sequence", count_before);
    count_before = error_count("opcode");
    drv.select(0);
    drv.cmd(8'h99);
    drv.deselect();
    drv.drain();
    expect_fire("opcode", count_before);
    count_before = error_count("program_over");
    random_page(data);
    page_program(0, 0, 20'h04000, data, status);
    expect_fire("program_over", count_before);

    // Two chip enables low
    count_before = error_count("ce_multi");
    use_target(0);
    drv.cur.ce_n = 8'hfc;
    drv.push(8);
    drv.deselect();
    drv.drain();
    expect_fire("ce_multi", count_before);

    // DQ changes inside a command cycle
    count_before = error_count("cycle_hold");
    use_target(0);
    drv.select(0);
    drv.cur.cle = 1;
    drv.cur.dq_oe = 1;
    drv.cur.dq = 8'h70;
    drv.cur.we_n = 0;
    drv.push(8);
    drv.cur.dq = 8'h71;
    drv.push(8);
    drv.cur.we_n = 1;
    drv.push(16);
    drv.cur.cle = 0;
    drv.cur.dq_oe = 0;
    drv.deselect();
    drv.drain();
    expect_fire("cycle_hold", count_before);

    // Activity inside tITC
    count_before = error_count("tITC");
    cfg.t_itc = 400;
    set_features(0, 0, 0, 8'h01, 32'h0000_0020);
    read_status_raw(0);
    drv.wait_cycles(int'(cfg.t_itc) + 10);
    expect_fire("tITC", count_before);
    cfg.t_itc = 40;
  endtask

  task automatic read_status_raw(int target);
    byte unsigned bytes[];
    drv.select(target);
    drv.cmd(8'h70);
    drv.gap(T_WHR);
    drv.data_out(1, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
  endtask

  task automatic set_features_raw(int target);
    byte unsigned bytes[];
    bytes = '{8'h00, 8'h00, 8'h00, 8'h00};
    drv.select(target);
    drv.cmd(8'hd5);
    drv.addr(8'h00);
    drv.addr(cfg.offset_faddr);
    drv.gap(T_ADL);
    drv.data_in(bytes);
    drv.gap(T_WB);
    drv.deselect();
    drv.drain();
  endtask

  // Target-level command without its data output
  task automatic target_command(int target, bit [7:0] op);
    byte unsigned bytes[];
    use_target(target);
    drv.select(target);
    drv.cmd(op);
    if (op == 8'hef) begin
      drv.addr(cfg.offset_faddr);
      drv.gap(T_ADL);
      bytes = '{8'h00, 8'h00, 8'h00, 8'h00};
      drv.data_in(bytes);
    end else begin
      drv.addr(op == 8'hee ? cfg.offset_faddr : 8'h00);
    end
    drv.gap(T_WB);
    drv.deselect();
    drv.drain();
  endtask

  // RBER, offset curve, nesting and reproducibility
  task automatic test_error_model();
    int unsigned pos[$];
    int unsigned pos_low[$];
    int unsigned again[$];
    byte unsigned data[];
    byte unsigned bytes[];
    byte unsigned expect_bytes[];
    byte unsigned reads[3][];
    bit [7:0] offsets[3] = '{8'hfe, 8'h00, 8'h02};
    bit [7:0] status;
    longint total;
    longint total_low;
    longint total_high;
    real bits;
    real expected;
    real sigma;
    int pages;
    int diff_bits;
    bit nested;
    bit [7:0] wrong[3];
    bit soft_nested;
    int soft_index[8];

    // Five model seeds of 40 pages each
    set_rber(1.0e-3);
    begin
      longint unsigned seed_saved;
      longint seed_total;
      seed_saved = cfg.seed;
      seed_total = 0;
      for (int s = 1; s <= 5; s++) begin
        longint count;
        cfg.seed = seed_saved ^ longint'(s * 7919);
        count = 0;
        for (int p = 0; p < 40; p++) begin
          random_page(data);
          preload_page(CH, 3, 0, 20'h20000 + 20'(p), data);
          error_positions(CH, 3, 0, 20'h20000 + 20'(p), 8'h00, pos);
          count += pos.size();
        end
        expected = 40.0 * real'(PAGE_BITS) * 1.0e-3;
        sigma = $sqrt(expected);
        $display("selftest: seed %0d gives %0d errors, expected %0.1f +- %0.1f", s, count, expected, sigma);
        check(real'(count) > expected - 5.0 * sigma && real'(count) < expected + 5.0 * sigma,
              $sformatf("seed %0d error count %0d outside 5 sigma", s, count));
        seed_total += count;
      end
      expected = 200.0 * real'(PAGE_BITS) * 1.0e-3;
      sigma = $sqrt(expected);
      check(real'(seed_total) > expected - 4.0 * sigma && real'(seed_total) < expected + 4.0 * sigma,
            $sformatf("five seeds give %0d errors, outside 4 sigma of %0.1f", seed_total, expected));
      cfg.seed = seed_saved;
    end

    pages = 40;
    for (int p = 0; p < pages; p++) begin
      random_page(data);
      preload_page(CH, 2, p % 2, 20'h10000 + 20'(p), data);
    end
    // Raising the read level by one offset_step halves the erased tail and
    // doubles the programmed one, and each tail's errors nest
    nested = 1;
    for (int p = 0; p < pages; p++) begin
      byte unsigned stored[];
      bit seen[int unsigned];
      bit seen_high[int unsigned];
      void'(peek_page(CH, 2, p % 2, 20'h10000 + 20'(p), stored));
      error_positions(CH, 2, p % 2, 20'h10000 + 20'(p), 8'h00, pos);
      error_positions(CH, 2, p % 2, 20'h10000 + 20'(p), 8'h02, pos_low);
      total += pos.size();
      foreach (pos[i]) seen[pos[i]] = 1;
      foreach (pos_low[i]) begin
        seen_high[pos_low[i]] = 1;
        if (stored[pos_low[i] >> 3][pos_low[i] & 7]) begin
          total_low++;
          if (!seen.exists(pos_low[i])) nested = 0;
        end else begin
          total_high++;
        end
      end
      foreach (pos[i]) if (!stored[pos[i] >> 3][pos[i] & 7] && !seen_high.exists(pos[i])) nested = 0;
    end
    bits = real'(pages) * real'(PAGE_BITS);
    expected = bits * 1.0e-3;
    sigma = $sqrt(expected * (1.0 - 1.0e-3));
    $display("selftest: RBER 1e-3 gives %0d errors in %0.0f bits, expected %0.1f +- %0.1f",
             total, bits, expected, sigma);
    check(real'(total) > expected - 5.0 * sigma && real'(total) < expected + 5.0 * sigma,
          $sformatf("error count %0d outside 5 sigma of %0.1f", total, expected));
    expected = bits * 0.5 * 0.5e-3;
    sigma = $sqrt(expected);
    check(real'(total_low) > expected - 5.0 * sigma && real'(total_low) < expected + 5.0 * sigma,
          $sformatf("erased-cell errors at offset 02h %0d outside 5 sigma of %0.1f", total_low, expected));
    expected = bits * 0.5 * 2.0e-3;
    sigma = $sqrt(expected);
    check(real'(total_high) > expected - 5.0 * sigma && real'(total_high) < expected + 5.0 * sigma,
          $sformatf("programmed-cell errors at offset 02h %0d outside 5 sigma of %0.1f", total_high, expected));
    check(nested, "the errors of each cell state are nested across read levels");

    error_positions(CH, 2, 0, 20'h10000, 8'h00, pos);
    error_positions(CH, 2, 0, 20'h10000, 8'h00, again);
    check(pos == again, "error positions are reproducible");
    set_page_rber_scale(CH, 2, 0, 20'h10000, 4.0);
    error_positions(CH, 2, 0, 20'h10000, 8'h00, pos);
    expected = real'(PAGE_BITS) * 4.0e-3;
    sigma = $sqrt(expected);
    check(real'(pos.size()) > expected - 5.0 * sigma && real'(pos.size()) < expected + 5.0 * sigma,
          $sformatf("scaled page has %0d errors, expected %0.1f", pos.size(), expected));
    set_page_rber_scale(CH, 2, 0, 20'h10000, 1.0);

    // A bus read carries exactly the predicted errors
    set_rber(2.0e-3);
    random_page(data);
    preload_page(CH, 0, 1, 20'h05000, data);
    for (int r = 0; r < 3; r++) begin
      set_features(0, 1, 1, cfg.offset_faddr, {24'h0, offsets[r]});
      wait_ready(0, 1, status);
      page_read(0, 1, 20'h05000, 16'h0, PAGE_BYTES, bytes);
      predict_read(CH, 0, 1, 20'h05000, offsets[r], expect_bytes);
      check(bytes == expect_bytes, $sformatf("bus read at offset %02h differs from the prediction", offsets[r]));
      error_positions(CH, 0, 1, 20'h05000, offsets[r], pos);
      diff_bits = 0;
      foreach (bytes[i]) diff_bits += $countones(bytes[i] ^ data[i]);
      check(diff_bits == pos.size() && diff_bits > 0,
            $sformatf("read at offset %02h has %0d flipped bits, %0d predicted", offsets[r], diff_bits, pos.size()));
      reads[r] = bytes;
    end
    set_features(0, 1, 1, cfg.offset_faddr, 32'h0);
    wait_ready(0, 1, status);

    // Reads at the default, lower and upper level give only the indices
    // {upper, lower, default} of a threshold model: 0, 4, 5 and 7
    soft_nested = 1;
    foreach (data[i]) begin
      for (int b = 0; b < 8; b++) begin
        int index;
        index = 4 * int'(reads[2][i][b]) + 2 * int'(reads[0][i][b]) + int'(reads[1][i][b]);
        if (index != 0 && index != 4 && index != 5 && index != 7) soft_nested = 0;
        soft_index[index]++;
      end
    end
    check(soft_nested, "three offset reads give an index outside 0, 4, 5 and 7");
    check(soft_index[4] > 0 && soft_index[5] > 0 && soft_index[0] > 0 && soft_index[7] > 0,
          $sformatf("soft indices 0, 4, 5, 7 seen %0d, %0d, %0d, %0d times", soft_index[0], soft_index[4],
                    soft_index[5], soft_index[7]));
    set_rber(0.0);
  endtask

  // Delay-line windows and the capture delay
  task automatic test_phy();
    byte unsigned bytes[];
    bit [31:0] taps;
    int lo;
    int hi;

    use_target(0);
    for (int i = 0; i < 8; i++) begin
      skew_window(CH, i, lo, hi);
      taps[4*i +: 4] = (hi < 15) ? 4'(hi + 1) : 4'(lo - 1);
    end
    train_read(taps, bytes);
    for (int i = 0; i < 16; i++) check(bytes[i] == ((i % 2 ? 8'hc3 : 8'h5a) ^ 8'hff),
                                       $sformatf("taps outside every window, byte %0d is %02h", i, bytes[i]));
    taps = center_taps;
    skew_window(CH, 3, lo, hi);
    taps[12 +: 4] = (hi < 15) ? 4'(hi + 1) : 4'(lo - 1);
    train_read(taps, bytes);
    for (int i = 0; i < 16; i++) check(bytes[i] == ((i % 2 ? 8'hc3 : 8'h5a) ^ 8'h08),
                                       $sformatf("tap of DQ3 outside its window, byte %0d is %02h", i, bytes[i]));
    train_read(center_taps, bytes);
    for (int i = 0; i < 16; i++) check(bytes[i] == (i % 2 ? 8'hc3 : 8'h5a),
                                       $sformatf("taps at window centres, byte %0d is %02h", i, bytes[i]));

    // Both ways of ending an even burst, and an odd burst where allowed
    drv.hold_before_postamble = 1;
    train_read(center_taps, bytes);
    drv.hold_before_postamble = 0;
    for (int i = 0; i < 16; i++) check(bytes[i] == (i % 2 ? 8'hc3 : 8'h5a),
                                       $sformatf("even burst with a low beat before the postamble, byte %0d", i));
    cfg.ddr_odd_bursts = 1;
    train_read_count(center_taps, 3, bytes);
    cfg.ddr_odd_bursts = 0;
    check(bytes.size() == 3 && bytes[0] == 8'h5a && bytes[1] == 8'hc3 && bytes[2] == 8'h5a, "odd burst of three");

    $display("selftest: capture delay from strobe to byte %0d to %0d cycles", drv.latency_min, drv.latency_max);
    check(drv.latency_max <= 16, $sformatf("capture delay reached %0d cycles", drv.latency_max));
    check(drv.latency_min < drv.latency_max, "capture delay never varied");
  endtask

  task automatic train_read(bit [31:0] taps, output byte unsigned bytes[]);
    train_read_count(taps, 16, bytes);
  endtask

  task automatic train_read_count(bit [31:0] taps, int count, output byte unsigned bytes[]);
    use_target(0);
    drv.taps = taps;
    drv.select(0);
    drv.cmd(8'h62);
    drv.addr(8'h00);
    drv.addr(8'h00);
    drv.addr(8'h5a);
    drv.addr(8'hc3);
    drv.gap(T_WHR);
    drv.data_out(count, bytes);
    drv.gap(T_RHW);
    drv.deselect();
    drv.drain();
  endtask

  initial begin
    bit [7:0] status;
    byte unsigned bytes[];
    int unsigned errors_before;
    int lo;
    int hi;

    cfg = nand_cfg();
    cfg.quiet_errors = 1;
    cfg.set_mode_min(0, pack(sdr_fast));
    cfg.set_timing(0, pack(sdr_fast));
    cfg.t_r = 200;
    cfg.t_prog = 400;
    cfg.t_bers = 600;
    cfg.t_sus = 50;
    cfg.t_feat = 40;
    cfg.t_rst = 100;
    cfg.t_itc = 40;
    cfg.t_param = 100;
    cfg.t_cbsy = 20;
    cfg.t_rcbsy = 20;
    cfg.t_dbsy = 10;
    for (int i = 0; i < 8; i++) begin
      skew_window(CH, i, lo, hi);
      center_taps[4*i +: 4] = 4'((lo + hi) / 2);
    end

    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (5) @(posedge clk);

    test_bring_up();
    test_ddr_paths();
    test_trace();
    test_interleave();
    test_cache_status();
    test_copyback();
    test_group_chain();
    drv.drain();
    check(error_total() == 0, $sformatf("legal sequences raised %0d model checks", error_total()));

    test_violations();
    test_group_violations();

    // Quiet again after the violations
    errors_before = error_total();
    page_read(0, 0, 20'h01000, 16'h0, 256, bytes);
    read_status(1, 0, 0, status);
    drv.drain();
    check(error_total() == errors_before, "legal sequence after the violations raised a check");

    test_error_model();
    test_phy();

    $display("selftest: %0d assertions, %0d failed, %0d model checks raised on purpose",
             asserts_run, asserts_failed, error_total());
    if (asserts_failed == 0) $display("selftest: PASS");
    else $display("selftest: FAIL");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $error("selftest: watchdog expired");
    $finish;
  end

endmodule
