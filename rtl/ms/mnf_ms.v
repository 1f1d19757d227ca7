`include "mnf_defs.vh"

// Layered normalized min-sum decoder for the soft read of recovery
//
// A job names the soft staging copy of a codeword: three reads of 144 words
// each. The decoder loads them, maps every bit's 3-bit read index through the
// LLR table into an 8-bit posterior, runs up to cfg_max_iter layered
// iterations and writes the 132 corrected information words over read 0.
// One job is held at a time, because the decoder serves recovery only. The
// load fetches columns in the order the first iteration reads them, and
// decoding runs behind it. When the last iteration is known in advance, the
// write-back starts with it and takes each column as soon as it is final.
module mnf_ms (
    input wire clk,
    input wire rst_n,

    // Decode job and result
    input  wire                 dj_valid,
    output wire                 dj_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MNF_DJ_W-1:0] dj_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 dr_valid,
    input  wire                 dr_ready,
    output wire [`MNF_DR_W-1:0] dr_data,

    // Buffer port
    output wire                    req_valid,
    input  wire                    req_ready,
    output wire                    req_we,
    output wire [`MNF_BADDR_W-1:0] req_addr,
    output wire [ `MNF_WORD_W-1:0] req_wdata,
    input  wire                    rsp_valid,
    input  wire [ `MNF_WORD_W-1:0] rsp_data,

    // Registers
    input wire [ 4:0] cfg_max_iter,
    input wire [ 3:0] cfg_norm,
    input wire [23:0] cfg_llr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mnf_ms_order.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = `MNF_CIRC;
  localparam COLS = `MNF_BASE_COLS;
  localparam WORD_W = LANES * 8;
  localparam INDEX_W = LANES * 3;
  localparam [4:0] ITER_LIMIT = 5'd20;
  localparam [7:0] LAST_STEP = COLS - 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DECODE = 2'd1;
  localparam [1:0] ST_WB = 2'd2;

  reg [1:0] state_reg;
  reg [`MNF_BADDR_W-1:0] base_reg;
  reg crc_reg;
  reg [3:0] id_reg;
  reg [4:0] max_iter_reg;
  reg [3:0] norm_reg;
  reg [63:0] posterior_table_reg;
  reg start_reg;
  reg dec_finished_reg;

  // Load engine
  reg request_active_reg;
  reg [7:0] request_step_reg;
  reg [7:0] request_column_reg;
  reg [1:0] request_plane_reg;
  reg [1:0] response_plane_reg;
  reg [7:0] response_step_reg;
  reg [LANES-1:0] read0_reg;
  reg [LANES-1:0] read1_reg;
  reg map_valid_reg;
  reg [7:0] map_column_reg;
  reg [INDEX_W-1:0] map_index_reg;
  reg map_last_reg;
  reg load_done_reg;
  reg [COLS-1:0] loaded_reg;

  wire dec_busy;
  wire dec_done;
  wire [4:0] dec_iter;
  wire dec_last_iter;
  wire [COLS-1:0] dec_final;
  wire wb_idle;

  wire job_fire = dj_valid && dj_ready;
  wire loading = (state_reg == ST_DECODE) && !load_done_reg;
  wire load_request = request_active_reg;
  wire load_fire = load_request && req_ready;
  wire wb_start = (state_reg == ST_DECODE) && load_done_reg &&
      (dec_finished_reg || dec_done || dec_last_iter);

  assign dj_ready = (state_reg == ST_IDLE) && wb_idle && rst_n;

  // Job control. Decoding starts with the load and waits for columns.
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      start_reg        <= 1'b0;
      dec_finished_reg <= 1'b0;
    end else begin
      start_reg <= job_fire;
      if (job_fire) dec_finished_reg <= 1'b0;
      else if (dec_done) dec_finished_reg <= 1'b1;
      case (state_reg)
        ST_IDLE:   if (job_fire) state_reg <= ST_DECODE;
        ST_DECODE: if (wb_start) state_reg <= ST_WB;
        default:   if (wb_idle && !dec_busy) state_reg <= ST_IDLE;
      endcase
    end
  end

  // Registers are sampled with the job, and iterations past 20 are not run.
  // Table entry e maps to the posterior +-(8m + 4), m = e[1:0], minus for e[2].
  // The factor two over the table's natural +-(4m + 2) gives the messages one
  // fraction bit, which the floor of the normalization needs at RBER 1.1e-2.
  integer code;
  reg [2:0] llr_entry;
  reg [7:0] llr_magnitude;
  reg [63:0] posterior_table;

  always @(*) begin
    posterior_table = 64'd0;
    for (code = 0; code < 8; code = code + 1) begin
      llr_entry = cfg_llr[3*code+:3];
      llr_magnitude = {3'd0, llr_entry[1:0], 3'b100};
      posterior_table[8*code+:8] = llr_entry[2] ? -llr_magnitude : llr_magnitude;
    end
  end

  always @(posedge clk) begin
    if (job_fire) begin
      base_reg            <= dj_data[`MNF_DJ_ADDR];
      crc_reg             <= dj_data[`MNF_DJ_CRC];
      id_reg              <= dj_data[`MNF_DJ_ID];
      max_iter_reg        <= (cfg_max_iter > ITER_LIMIT) ? ITER_LIMIT : cfg_max_iter;
      norm_reg            <= cfg_norm;
      posterior_table_reg <= posterior_table;
    end
  end

  // Load requests in the order of first use, reads 0 to 2 of each column
  wire [7:0] request_step_next = request_step_reg + 8'd1;
  wire [7:0] request_lookup;
  wire [7:0] response_column;
  wire [`MNF_BADDR_W-1:0] plane_offset = (request_plane_reg == 2'd0) ? 14'd0 :
      (request_plane_reg == 2'd1) ? 14'd144 : 14'd288;

  mnf_const_table #(
      .ENTRIES(COLS),
      .WIDTH  (8),
      .INDEX_W(8),
      .TABLE  (MS_LOAD_ORDER)
  ) u_request_order (
      .index(request_step_next),
      .entry(request_lookup)
  );

  mnf_const_table #(
      .ENTRIES(COLS),
      .WIDTH  (8),
      .INDEX_W(8),
      .TABLE  (MS_LOAD_ORDER)
  ) u_response_order (
      .index(response_step_reg),
      .entry(response_column)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      request_active_reg <= 1'b0;
    end else if (job_fire) begin
      request_active_reg <= 1'b1;
    end else if (load_fire && request_plane_reg == 2'd2 && request_step_reg == LAST_STEP) begin
      request_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_fire) begin
      request_step_reg   <= 8'd0;
      request_column_reg <= MS_LOAD_ORDER[7:0];
      request_plane_reg  <= 2'd0;
    end else if (load_fire) begin
      if (request_plane_reg == 2'd2) begin
        request_plane_reg  <= 2'd0;
        request_step_reg   <= request_step_next;
        request_column_reg <= request_lookup;
      end else begin
        request_plane_reg <= request_plane_reg + 2'd1;
      end
    end
  end

  // Load responses
  wire response = loading && rsp_valid;
  wire column_complete = response && (response_plane_reg == 2'd2);

  always @(posedge clk) begin
    if (!rst_n || job_fire) begin
      response_plane_reg <= 2'd0;
      response_step_reg  <= 8'd0;
      map_valid_reg      <= 1'b0;
      map_last_reg       <= 1'b0;
      load_done_reg      <= 1'b0;
      loaded_reg         <= {COLS{1'b0}};
    end else begin
      map_valid_reg <= column_complete;
      map_last_reg  <= column_complete && (response_step_reg == LAST_STEP);
      if (map_valid_reg) loaded_reg[map_column_reg] <= 1'b1;
      if (map_last_reg) load_done_reg <= 1'b1;
      if (response) begin
        if (response_plane_reg == 2'd2) begin
          response_plane_reg <= 2'd0;
          response_step_reg  <= response_step_reg + 8'd1;
        end else begin
          response_plane_reg <= response_plane_reg + 2'd1;
        end
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_index
      always @(posedge clk) begin
        if (response && response_plane_reg == 2'd0) read0_reg[lane] <= rsp_data[lane];
        if (response && response_plane_reg == 2'd1) read1_reg[lane] <= rsp_data[lane];
        if (column_complete)
          map_index_reg[3*lane+:3] <= {rsp_data[lane], read1_reg[lane], read0_reg[lane]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (column_complete) map_column_reg <= response_column;
  end

  // Channel memory of read indices. The load writes it while the decoder
  // reads it, so the decoder holds a channel read in a load write cycle.
  wire dec_ch_re;
  wire [7:0] dec_p_raddr;
  wire wb_re;
  wire [7:0] wb_addr;
  wire [INDEX_W-1:0] ch_rdata;

  mnf_ram_sp #(
      .DEPTH (COLS),
      .WIDTH (INDEX_W),
      .MACRO (0),
      .ADDR_W(8)
  ) u_ch_ram (
      .clk  (clk),
      .en   (map_valid_reg || dec_ch_re || wb_re),
      .we   (map_valid_reg),
      .addr (map_valid_reg ? map_column_reg : wb_re ? wb_addr : dec_p_raddr),
      .wdata(map_index_reg),
      .rdata(ch_rdata)
  );

  // Starting posteriors and decisions of the channel
  wire [WORD_W-1:0] ch_posterior;
  wire [ LANES-1:0] ch_sign;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_map
      wire [2:0] index = ch_rdata[3*lane+:3];
      wire [7:0] posterior = posterior_table_reg[8*index+:8];

      assign ch_posterior[lane*8+:8] = posterior;
      assign ch_sign[lane] = posterior[7];
    end
  endgenerate

  // Posterior memory. dec_p_re is the exact read for the bound checker, the
  // memory itself reads ahead on every decode cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dec_p_re;
  /* verilator lint_on UNUSEDSIGNAL */
  wire dec_p_read_ahead;
  wire [7:0] dec_p_raddr_ahead;
  wire dec_p_we;
  wire [7:0] dec_p_waddr;
  wire [WORD_W-1:0] dec_p_wdata;
  wire [WORD_W-1:0] p_rdata;

  mnf_ram_1r1w #(
      .DEPTH     (COLS),
      .WIDTH     (WORD_W),
      .ADDR_W    (8),
      .EARLY_READ(1)
  ) u_p_ram (
      .clk  (clk),
      .re   (dec_p_read_ahead),
      .raddr(dec_p_raddr_ahead),
      .rdata(p_rdata),
      .we   (dec_p_we),
      .waddr(dec_p_waddr),
      .wdata(dec_p_wdata)
  );

  // Decision memory, the sign bits of every posterior write. The write-back
  // reads it here because the read engine still owns the posterior memory
  // during the last iteration.
  wire [LANES-1:0] dec_sign;
  wire [LANES-1:0] d_rdata;
  wire [LANES-1:0] p_sign;

  // With no iteration run the decisions are those of the channel
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sign
      assign dec_sign[lane] = dec_p_wdata[lane*8+7];
      assign p_sign[lane]   = (dec_iter == 5'd0) ? ch_sign[lane] : d_rdata[lane];
    end
  endgenerate

  mnf_ram_1r1w #(
      .DEPTH (COLS),
      .WIDTH (LANES),
      .ADDR_W(8)
  ) u_d_ram (
      .clk  (clk),
      .re   (wb_re),
      .raddr(wb_addr),
      .rdata(d_rdata),
      .we   (dec_p_we),
      .waddr(dec_p_waddr),
      .wdata(dec_sign)
  );

  // Iterations
  mnf_ms_dec u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start_reg),
      .start_max_iter(max_iter_reg),
      .start_norm    (norm_reg),
      .busy          (dec_busy),
      .done          (dec_done),
      .done_iter     (dec_iter),
      .last_iter     (dec_last_iter),
      .final_cols    (dec_final),
      .loaded        (loaded_reg),
      .ch_blocked    (map_valid_reg),
      .ch_re         (dec_ch_re),
      .ch_posterior  (ch_posterior),
      .p_re          (dec_p_re),
      .p_raddr       (dec_p_raddr),
      .p_read_ahead  (dec_p_read_ahead),
      .p_raddr_ahead (dec_p_raddr_ahead),
      .p_rdata       (p_rdata),
      .p_we          (dec_p_we),
      .p_waddr       (dec_p_waddr),
      .p_wdata       (dec_p_wdata)
  );

  // Write-back
  wire wb_req_valid;
  wire wb_dr_valid;
  wire [`MNF_BADDR_W-1:0] wb_req_addr;
  wire [`MNF_WORD_W-1:0] wb_req_wdata;

  mnf_ms_wb u_wb (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (wb_start),
      .start_addr  (base_reg),
      .start_crc   (crc_reg),
      .start_id    (id_reg),
      .start_iter  (dec_iter),
      .idle        (wb_idle),
      .mem_re      (wb_re),
      .mem_addr    (wb_addr),
      .final_cols  (dec_final),
      .p_sign      (p_sign),
      .hd_rdata    (ch_sign),
      .wr_req_valid(wb_req_valid),
      .wr_req_ready(req_ready),
      .wr_req_addr (wb_req_addr),
      .wr_req_wdata(wb_req_wdata),
      .dr_valid    (wb_dr_valid),
      .dr_ready    (dr_ready),
      .dr_data     (dr_data)
  );

  assign dr_valid = wb_dr_valid && rst_n;

  // Buffer port, reads while loading and writes while writing back
  assign req_valid = (load_request || wb_req_valid) && rst_n;
  assign req_we = wb_req_valid;
  assign req_addr = wb_req_valid ? wb_req_addr : base_reg + {6'd0, request_column_reg} + plane_offset;
  assign req_wdata = wb_req_wdata;

endmodule
