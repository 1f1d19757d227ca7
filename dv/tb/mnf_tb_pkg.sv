// Testbench classes: host memory, firmware, reference model and scoreboard
package mnf_tb_pkg;

  localparam int CW_BYTES = 4608;
  localparam int INFO_BYTES = 4224;
  localparam int DATA_BYTES = 4096;
  localparam int META_BYTES = 128;

  // Opcodes and status codes
  localparam byte unsigned OP_READ = 8'h01;
  localparam byte unsigned OP_PROGRAM = 8'h02;
  localparam byte unsigned OP_ERASE = 8'h03;
  localparam byte unsigned OP_MOVE = 8'h04;
  localparam byte unsigned OP_PROG_PARITY = 8'h05;
  localparam byte unsigned OP_REGEN_PARITY = 8'h06;
  localparam byte unsigned OP_RESET = 8'h10;
  localparam byte unsigned OP_SET_FEAT = 8'h11;
  localparam byte unsigned OP_GET_FEAT = 8'h12;
  localparam byte unsigned OP_READ_ID = 8'h16;
  localparam byte unsigned OP_MODE_SWITCH = 8'h17;
  localparam byte unsigned OP_TRAIN = 8'h18;

  localparam byte unsigned ST_OK = 8'h00;
  localparam byte unsigned ST_PROG_FAIL = 8'h01;
  localparam byte unsigned ST_ERASE_FAIL = 8'h02;
  localparam byte unsigned ST_UNCORR = 8'h03;
  localparam byte unsigned ST_TIMEOUT = 8'h04;
  localparam byte unsigned ST_HOST_BUS = 8'h05;
  localparam byte unsigned ST_ABORTED = 8'h06;
  localparam byte unsigned ST_INVALID = 8'h07;
  localparam byte unsigned ST_INV_CTX = 8'h08;

  localparam int FLAG_XOR = 0;
  localparam int FLAG_NO_CRC = 1;
  localparam int FLAG_IRQ_NOW = 2;
  localparam int FLAG_NO_RCV = 3;

  // Register offsets
  localparam bit [15:0] R_ID = 16'h0000;
  localparam bit [15:0] R_VERSION = 16'h0004;
  localparam bit [15:0] R_CTRL = 16'h0008;
  localparam bit [15:0] R_STATUS = 16'h000c;
  localparam bit [15:0] R_IRQ_STATUS = 16'h0010;
  localparam bit [15:0] R_IRQ_ENABLE = 16'h0014;
  localparam bit [15:0] R_ERR_STATUS = 16'h0018;
  localparam bit [15:0] R_COAL_COUNT = 16'h0020;
  localparam bit [15:0] R_COAL_TIMER = 16'h0024;
  localparam bit [15:0] R_TAGS_FREE = 16'h0028;
  localparam bit [15:0] R_XOR_CTX_FREE = 16'h002c;
  localparam bit [15:0] R_CMD_DONE_COUNT = 16'h0030;
  localparam bit [15:0] R_SQ0 = 16'h0100;
  localparam bit [15:0] R_CQ_BASE_LO = 16'h0180;
  localparam bit [15:0] R_CQ_BASE_HI = 16'h0184;
  localparam bit [15:0] R_CQ_SIZE = 16'h0188;
  localparam bit [15:0] R_CQ_HEAD = 16'h0190;
  localparam bit [15:0] R_CQ_TAIL = 16'h0194;
  localparam bit [15:0] R_CQ_CTRL = 16'h0198;
  localparam bit [15:0] R_SUSP_MIN_TIME = 16'h0200;
  localparam bit [15:0] R_SUSP_MAX_COUNT = 16'h0204;
  localparam bit [15:0] R_SUSP_READS = 16'h0208;
  localparam bit [15:0] R_AGING_LIMIT = 16'h020c;
  localparam bit [15:0] R_SCHED_CTRL = 16'h0210;
  localparam bit [15:0] R_CH0 = 16'h0300;
  localparam bit [15:0] R_TIM_SDR = 16'h0400;
  localparam bit [15:0] R_TIM_DDR = 16'h0480;
  localparam bit [15:0] R_LTIM = 16'h0500;
  localparam bit [15:0] R_RR_CTRL = 16'h0600;

  localparam bit [31:0] ID_VALUE = 32'h4d4e4643;
  localparam bit [31:0] VERSION_VALUE = 32'h00010000;

  function automatic bit [15:0] sq_reg(int ring, int offset);
    return R_SQ0 + 16'(32 * ring + offset);
  endfunction

  // C reference over DPI
  import "DPI-C" function int mnf_dv_init();
  import "DPI-C" function void mnf_dv_encode(
    input byte unsigned info[4608],
    output byte unsigned cw[4608]
  );
  import "DPI-C" function int mnf_dv_syndrome_weight(input byte unsigned cw[4608]);
  import "DPI-C" function void mnf_dv_scramble(
    input int row,
    input int cw_index,
    input byte unsigned in_bytes[4608],
    output byte unsigned out_bytes[4608]
  );
  import "DPI-C" function int mnf_dv_sector_crc(
    input byte unsigned cw[4608],
    input int sector
  );
  import "DPI-C" function void mnf_dv_fill_crc(inout byte unsigned cw[4608]);
  import "DPI-C" function int mnf_dv_crc_errors(input byte unsigned cw[4608]);
  import "DPI-C" function void mnf_dv_build_codeword(
    input byte unsigned info[4608],
    input int fill_crc,
    input int scramble,
    input int row,
    input int cw_index,
    output byte unsigned out_cw[4608]
  );

  // Sparse host memory, one entry per 32-byte line
  class host_memory;
    static bit [255:0] lines[longint unsigned];

    // Lines never written read as a hash of their address, so stale data shows
    static function bit [255:0] background(longint unsigned line);
      bit [255:0] value;
      bit [31:0] seed;
      seed = line[31:0] ^ {line[47:32], 16'h5a3c};
      for (int i = 0; i < 8; i++) begin
        seed = seed * 32'h0019660d + 32'h3c6ef35f;
        value[32*i+:32] = seed;
      end
      return value;
    endfunction

    static function bit [255:0] read_line(longint unsigned line);
      if (lines.exists(line)) return lines[line];
      return background(line);
    endfunction

    static function void write_line(longint unsigned line, bit [255:0] data, bit [31:0] strobe);
      bit [255:0] value;
      value = read_line(line);
      for (int b = 0; b < 32; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
      lines[line] = value;
    endfunction

    static function byte unsigned read_byte(longint unsigned address);
      bit [255:0] value;
      value = read_line(address >> 5);
      return value[8*int'(address&31)+:8];
    endfunction

    static function void write_byte(longint unsigned address, byte unsigned data);
      bit [255:0] value;
      value = read_line(address >> 5);
      value[8*int'(address&31)+:8] = data;
      lines[address>>5] = value;
    endfunction

    static function bit [31:0] read_dword(longint unsigned address);
      bit [31:0] value;
      for (int b = 0; b < 4; b++) value[8*b+:8] = read_byte(address + b);
      return value;
    endfunction

    static function void write_dword(longint unsigned address, bit [31:0] data);
      for (int b = 0; b < 4; b++) write_byte(address + b, data[8*b+:8]);
    endfunction

    static function void release_range(longint unsigned address, int length);
      for (longint unsigned line = address >> 5; line <= (address + length - 1) >> 5; line++)
        lines.delete(line);
    endfunction
  endclass

  // AXI memory model settings, changed by tests at any time
  class axi_config;
    static int ar_ready_pct = 100;
    static int aw_ready_pct = 100;
    static int w_ready_pct = 100;
    static int r_valid_pct = 100;
    static int b_valid_pct = 100;
    static int rd_lat_min = 8;
    static int rd_lat_max = 40;
    static int wr_lat_min = 8;
    static int wr_lat_max = 40;
    static int err_count = 0;
    static longint unsigned err_lo[16];
    static longint unsigned err_hi[16];
    static bit [1:0] err_resp[16];
    static int injected_rd = 0;
    static int injected_wr = 0;

    static function void add_error(longint unsigned lo, int length, bit [1:0] resp);
      if (err_count == 16) $fatal(1, "axi_config: too many error ranges");
      err_lo[err_count] = lo;
      err_hi[err_count] = lo + length - 1;
      err_resp[err_count] = resp;
      err_count++;
    endfunction

    static function void clear_errors();
      err_count = 0;
    endfunction

    static function bit [1:0] response(longint unsigned address);
      for (int i = 0; i < err_count; i++)
        if (address >= err_lo[i] && address <= err_hi[i]) return err_resp[i];
      return 2'b00;
    endfunction

    static function bit overlaps(longint unsigned address, int length);
      for (int i = 0; i < err_count; i++)
        if (address <= err_hi[i] && address + length - 1 >= err_lo[i]) return 1;
      return 0;
    endfunction

    static function void set_stress(int ready_pct, int lat_min, int lat_max);
      ar_ready_pct = ready_pct;
      aw_ready_pct = ready_pct;
      w_ready_pct = ready_pct;
      r_valid_pct = ready_pct;
      b_valid_pct = ready_pct;
      rd_lat_min = lat_min;
      rd_lat_max = lat_max;
      wr_lat_min = lat_min;
      wr_lat_max = lat_max;
    endfunction
  endclass

  // One codeword's information part (data, metadata with CRCs), 4608 bytes
  class cw_image;
    byte unsigned bytes[CW_BYTES];

    function void randomize_info();
      for (int i = 0; i < INFO_BYTES; i++) bytes[i] = 8'($urandom);
      for (int i = INFO_BYTES; i < CW_BYTES; i++) bytes[i] = 0;
      mnf_dv_fill_crc(bytes);
    endfunction

    function void fill_pattern(int seed);
      bit [31:0] state;
      state = 32'(seed) ^ 32'h2545f491;
      for (int i = 0; i < INFO_BYTES; i += 4) begin
        state = state * 32'h0019660d + 32'h3c6ef35f;
        for (int b = 0; b < 4; b++) bytes[i+b] = state[8*b+:8];
      end
      for (int i = INFO_BYTES; i < CW_BYTES; i++) bytes[i] = 0;
      mnf_dv_fill_crc(bytes);
    endfunction

    // NAND image: encoded and, if asked, scrambled
    function void nand_image(bit scramble, int row, int k, output byte unsigned raw[CW_BYTES]);
      mnf_dv_build_codeword(bytes, 0, int'(scramble), row, k, raw);
    endfunction
  endclass

  typedef enum int {
    PAGE_ERASED,
    PAGE_DATA,
    PAGE_UNKNOWN
  } page_kind_e;

  class page_state;
    page_kind_e kind;
    cw_image cw[4];
    bit scrambled;
  endclass

  // Command as posted, with what the reference model expects of it
  class nfc_cmd;
    int cid;
    int ring;
    byte unsigned opcode;
    byte unsigned flags;
    int ch;
    int tgt;
    int lunsel;
    bit [3:0] mask;
    int xctx;
    byte unsigned faddr;
    int row;
    int dch;
    int dtgt;
    int dlunsel;
    int drow;
    bit [31:0] fdata;
    longint unsigned meta_ptr;
    longint unsigned sg[4];

    bit [15:0] status_set;
    bit [3:0] unc_must;
    bit [3:0] unc_may;
    bit data_known[4];
    bit lenient[4];
    bit [3:0] lost_mask;
    byte unsigned lost_status;
    cw_image expect_cw[4];
    bit scramble;
    bit check_inpar;
    bit exp_inpar;
    bit nand_expect_erased;
    int erased_rows[$];
    longint unsigned submit_cycle;
    longint unsigned done_cycle;
    bit [7:0] got_status;
    bit [3:0] got_unc;
    bit got_inpar;
    int got_tag;
    bit lost;
    int xor_generation;

    function int lun();
      return ch * 16 + tgt * 2 + lunsel;
    endfunction

    function string describe();
      return $sformatf("cid %0d op %02h ring %0d ch %0d tgt %0d lun %0d row %05h mask %h",
                       cid, opcode, ring, ch, tgt, lunsel, row, mask);
    endfunction
  endclass

  `include "mnf_tb_ref.svh"

  `include "mnf_tb_fw.svh"

endpackage
