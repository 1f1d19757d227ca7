// DMA out of codewords to AXI writes
//
// A job takes a free write ID of 2 to 31, looks up its descriptor and plans up
// to four bursts (data split at 4 KiB, metadata split at 4 KiB), which go out
// as AWs while a plan of each burst goes to the buffer reader. The reader
// fetches the words into the W FIFO, with reads issued only while the FIFO has
// room for every word in flight, and marks the final beat of the codeword so
// that its unit frees when AXI accepts it. The ID's tracker counts the bursts
// awaiting B and sends the part to q when all are in. Jobs pass the lookup one
// at a time, while their W data and B responses overlap across all 30 IDs.
`include "mnf_defs.vh"

module mnf_buf_dmo (
    input  wire                    clk,
    input  wire                    rst_n,
    // Jobs from rr
    input  wire                    dmo_valid,
    output wire                    dmo_ready,
    input  wire [  `MNF_DMO_W-1:0] dmo_data,
    // Only the pointers of the descriptor and bit 1 of bresp are used
    /* verilator lint_off UNUSEDSIGNAL */
    // Descriptor lookup
    output wire                    lkp_valid,
    input  wire                    lkp_ready,
    output wire [  `MNF_TAG_W-1:0] lkp_tag,
    input  wire                    lkr_valid,
    input  wire [  `MNF_DSC_W-1:0] lkr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // Unit free of a dropped codeword
    output reg                     drop_free_valid,
    output reg  [`MNF_BADDR_W-1:0] drop_free_addr,
    // AXI write side
    output wire                    aw_valid,
    input  wire                    aw_ready,
    output wire [            63:0] aw_addr,
    output wire [             7:0] aw_len,
    output wire [             4:0] aw_id,
    output wire                    w_valid,
    input  wire                    w_ready,
    output wire [ `MNF_WORD_W-1:0] w_data,
    output wire [ `MNF_STRB_W-1:0] w_strb,
    output wire                    w_last,
    output wire                    w_free,
    output wire [`MNF_BADDR_W-1:0] w_unit,
    input  wire                    b_valid,
    input  wire [             4:0] b_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             1:0] b_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Parts to q
    output wire                    prt_valid,
    input  wire                    prt_ready,
    output wire [  `MNF_PRT_W-1:0] prt_data,
    // DMA-out buffer port
    output wire                    dout_req_valid,
    input  wire                    dout_req_ready,
    output wire [`MNF_BADDR_W-1:0] dout_req_addr,
    input  wire                    dout_rsp_valid,
    input  wire [ `MNF_WORD_W-1:0] dout_rsp_data
);

  localparam WORD_W = `MNF_WORD_W;
  localparam STRB_W = `MNF_STRB_W;
  localparam ADDR_W = `MNF_BADDR_W;
  localparam IDS = 32;
  localparam BURSTS = 4;
  localparam JOB_DEPTH = 4;
  localparam PLAN_W = ADDR_W + 8 + STRB_W + 1 + ADDR_W;
  localparam PLAN_DEPTH = 8;
  localparam W_W = 1 + ADDR_W + 1 + STRB_W + WORD_W;
  localparam W_DEPTH = 8;
  localparam [7:0] CW_BEATS = 8'd128;
  localparam [7:0] META_BEATS = 8'd4;
  localparam [ADDR_W-1:0] META_WORD = `MNF_CW_META_WORD0;

  // Job sequencer states
  localparam [2:0] J_IDLE = 3'd0;
  localparam [2:0] J_LOOKUP = 3'd1;
  localparam [2:0] J_WAIT = 3'd2;
  localparam [2:0] J_PLAN = 3'd3;
  localparam [2:0] J_BURST = 3'd4;
  localparam [2:0] J_SOURCE = 3'd5;

  // Job queue
  wire                  job_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MNF_DMO_W-1:0] job;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  job_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           2:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(`MNF_DMO_W),
      .DEPTH(JOB_DEPTH),
      .CNT_W(3)
  ) u_jobs (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dmo_valid),
      .s_ready(dmo_ready),
      .s_data (dmo_data),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data (job),
      .count  (job_count)
  );

  wire                  job_drop = job[`MNF_DMO_DROP];
  wire                  job_raw = job[`MNF_DMO_RAW];
  wire [           1:0] job_cw = job[`MNF_DMO_CWIDX];
  wire [          11:0] job_len = job[`MNF_DMO_LEN];
  wire [    ADDR_W-1:0] job_addr = job[`MNF_DMO_ADDR];

  // Write ID trackers
  reg  [       IDS-1:0] id_busy_reg;
  reg  [       IDS-1:0] id_issued_reg;
  reg  [       IDS-1:0] id_err_reg;
  reg  [       IDS-1:0] id_unc_reg;
  reg  [           2:0] id_pend_reg                   [0:IDS-1];
  reg  [           1:0] id_cw_reg                     [0:IDS-1];
  reg  [`MNF_TAG_W-1:0] id_tag_reg                    [0:IDS-1];
  reg  [           6:0] id_iter_reg                   [0:IDS-1];
  reg  [           4:0] free_id;
  reg                   free_found;
  reg  [       IDS-1:0] id_done;
  reg  [           4:0] done_id;

  always @(*) begin : id_scan
    integer id_index;
    free_id    = 5'd0;
    free_found = 1'b0;
    done_id    = 5'd0;
    for (id_index = IDS - 1; id_index >= 2; id_index = id_index - 1) begin
      id_done[id_index] = id_busy_reg[id_index] && id_issued_reg[id_index] &&
          (id_pend_reg[id_index] == 3'd0);
      if (!id_busy_reg[id_index]) begin
        free_id    = id_index[4:0];
        free_found = 1'b1;
      end
      if (id_done[id_index]) done_id = id_index[4:0];
    end
    id_done[1:0] = 2'b00;
  end

  // Sequencer
  reg [2:0] state_reg;
  reg [4:0] cur_id_reg;
  reg [63:0] sg_reg;
  reg [63:0] meta_reg;
  reg [3:0] burst_valid_reg;
  reg [63:0] burst_addr_reg[0:BURSTS-1];
  reg [7:0] burst_len_reg[0:BURSTS-1];
  reg [ADDR_W-1:0] burst_src_reg[0:BURSTS-1];
  reg [1:0] burst_index_reg;
  reg [STRB_W-1:0] strb_last_reg;
  reg [7:0] d1_reg;
  reg [7:0] m1_reg;

  wire plan_ready;
  wire start_job = (state_reg == J_IDLE) && job_valid && !job_drop && free_found;
  wire drop_job = (state_reg == J_IDLE) && job_valid && job_drop;
  wire [3:0] burst_after = burst_valid_reg & ~((4'd2 << burst_index_reg) - 4'd1);
  wire burst_final = burst_after == 4'd0;
  wire burst_here = burst_valid_reg[burst_index_reg];
  wire aw_take = aw_valid && aw_ready;

  assign job_pop   = drop_job || (aw_take && burst_final);
  assign lkp_valid = state_reg == J_LOOKUP;
  assign lkp_tag   = job[`MNF_DMO_TAG];

  // A raw length of 0 stands for 4,096 bytes
  wire [12:0] raw_bytes = (job_len == 12'd0) ? 13'd4096 : {1'b0, job_len};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] raw_round = raw_bytes + 13'd31;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 7:0] data_beats = job_raw ? raw_round[12:5] : CW_BEATS;

  // Burst plan from the descriptor
  wire [ 6:0] sg_off = sg_reg[11:5];
  wire [ 7:0] sg_room = 8'd128 - {1'b0, sg_off};
  wire [ 7:0] d1 = (data_beats <= sg_room) ? data_beats : sg_room;
  wire [ 7:0] d2 = data_beats - d1;
  wire [ 6:0] meta_off = meta_reg[11:5];
  wire [ 7:0] meta_room = 8'd128 - {1'b0, meta_off};
  wire [ 7:0] m1 = (meta_room >= META_BEATS) ? META_BEATS : meta_room;
  wire [ 7:0] m2 = META_BEATS - m1;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= J_IDLE;
    end else begin
      case (state_reg)
        J_IDLE:   if (start_job) state_reg <= J_LOOKUP;
        J_LOOKUP: if (lkp_ready) state_reg <= J_WAIT;
        J_WAIT:   if (lkr_valid) state_reg <= J_PLAN;
        J_PLAN:   state_reg <= J_SOURCE;
        J_SOURCE: state_reg <= J_BURST;
        J_BURST:  if (aw_take && burst_final) state_reg <= J_IDLE;
        default:  state_reg <= J_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start_job) cur_id_reg <= free_id;
    if ((state_reg == J_WAIT) && lkr_valid) begin
      sg_reg <= job_raw ? lkr_data[`MNF_DSC_SG0] :
          (job_cw == 2'd0) ? lkr_data[`MNF_DSC_SG0] :
          (job_cw == 2'd1) ? lkr_data[`MNF_DSC_SG1] :
          (job_cw == 2'd2) ? lkr_data[`MNF_DSC_SG2] : lkr_data[`MNF_DSC_SG3];
      meta_reg <= lkr_data[`MNF_DSC_META] + {55'd0, job_cw, 7'd0};
    end
    if (state_reg == J_PLAN) begin
      burst_valid_reg <= {!job_raw && (m2 != 8'd0), !job_raw, d2 != 8'd0, 1'b1};
      burst_index_reg <= 2'd0;
      burst_addr_reg[0] <= sg_reg;
      burst_len_reg[0] <= d1 - 8'd1;
      d1_reg <= d1;
      m1_reg <= m1;
      burst_addr_reg[1] <= {sg_reg[63:12] + 52'd1, 12'd0};
      burst_len_reg[1] <= d2 - 8'd1;
      burst_addr_reg[2] <= meta_reg;
      burst_len_reg[2] <= m1 - 8'd1;
      burst_addr_reg[3] <= {meta_reg[63:12] + 52'd1, 12'd0};
      burst_len_reg[3] <= m2 - 8'd1;
      strb_last_reg <= (!job_raw || (job_len[4:0] == 5'd0)) ? {STRB_W{1'b1}} :
          ((32'd1 << job_len[4:0]) - 32'd1);
    end
    if (state_reg == J_SOURCE) begin
      burst_src_reg[0] <= job_addr;
      burst_src_reg[1] <= job_addr + {6'd0, d1_reg};
      burst_src_reg[2] <= job_addr + META_WORD;
      burst_src_reg[3] <= job_addr + META_WORD + {6'd0, m1_reg};
    end
    if (aw_take) begin
      burst_index_reg <= burst_index_reg + 2'd1;
      if (!burst_final) begin
        if (!burst_after[burst_index_reg+2'd1]) burst_index_reg <= burst_index_reg + 2'd2;
      end
    end
  end

  // Drop frees the unit at once
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_free_valid <= 1'b0;
    end else begin
      drop_free_valid <= drop_job;
    end
  end

  always @(posedge clk) begin
    drop_free_addr <= job_addr;
  end

  // AW and plan out together
  assign aw_valid = (state_reg == J_BURST) && burst_here && plan_ready;
  assign aw_addr  = burst_addr_reg[burst_index_reg];
  assign aw_len   = burst_len_reg[burst_index_reg];
  assign aw_id    = cur_id_reg;

  wire [PLAN_W-1:0] plan_in = {
    burst_src_reg[burst_index_reg],
    burst_len_reg[burst_index_reg],
    burst_final ? strb_last_reg : {STRB_W{1'b1}},
    burst_final,
    job_addr
  };
  wire [PLAN_W-1:0] plan_head;
  wire plan_valid;
  wire plan_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] plan_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(PLAN_W),
      .DEPTH(PLAN_DEPTH),
      .CNT_W(4)
  ) u_plan (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_take),
      .s_ready(plan_ready),
      .s_data (plan_in),
      .m_valid(plan_valid),
      .m_ready(plan_pop),
      .m_data (plan_head),
      .count  (plan_count)
  );

  // Tracker updates
  wire prt_slice_ready;
  wire prt_take = (|id_done) && prt_slice_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      id_busy_reg <= {IDS{1'b0}};
    end else begin
      if (start_job) id_busy_reg[free_id] <= 1'b1;
      if (prt_take) id_busy_reg[done_id] <= 1'b0;
    end
  end

  always @(posedge clk) begin : id_update
    integer id_index;
    for (id_index = 2; id_index < IDS; id_index = id_index + 1) begin
      if (start_job && (free_id == id_index[4:0])) begin
        id_pend_reg[id_index]   <= 3'd0;
        id_issued_reg[id_index] <= 1'b0;
        id_err_reg[id_index]    <= 1'b0;
        id_unc_reg[id_index]    <= job[`MNF_DMO_UNC];
        id_cw_reg[id_index]     <= job_cw;
        id_tag_reg[id_index]    <= job[`MNF_DMO_TAG];
        id_iter_reg[id_index]   <= job[`MNF_DMO_ITER];
      end else begin
        if ((aw_take && (cur_id_reg == id_index[4:0])) &&
            !(b_valid && (b_id == id_index[4:0]))) begin
          id_pend_reg[id_index] <= id_pend_reg[id_index] + 3'd1;
        end else if (!(aw_take && (cur_id_reg == id_index[4:0])) &&
                     (b_valid && (b_id == id_index[4:0]))) begin
          id_pend_reg[id_index] <= id_pend_reg[id_index] - 3'd1;
        end
        if (aw_take && burst_final && (cur_id_reg == id_index[4:0])) begin
          id_issued_reg[id_index] <= 1'b1;
        end
        if (b_valid && (b_id == id_index[4:0]) && b_resp[1]) id_err_reg[id_index] <= 1'b1;
      end
    end
  end

  // Part of a finished codeword
  reg [`MNF_PRT_W-1:0] prt_pick;

  always @(*) begin
    prt_pick = {`MNF_PRT_W{1'b0}};
    prt_pick[`MNF_PRT_TAG] = id_tag_reg[done_id];
    prt_pick[`MNF_PRT_COUNT] = 3'd1;
    prt_pick[`MNF_PRT_STATUS] = id_err_reg[done_id] ? `MNF_ST_HOST_BUS :
        id_unc_reg[done_id] ? `MNF_ST_UNCORR : `MNF_ST_OK;
    prt_pick[`MNF_PRT_UNC] = id_unc_reg[done_id] ? (4'd1 << id_cw_reg[done_id]) : 4'd0;
    prt_pick[`MNF_PRT_ITER] = id_iter_reg[done_id];
  end

  mnf_skid #(
      .WIDTH(`MNF_PRT_W)
  ) u_prt_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(|id_done),
      .s_ready(prt_slice_ready),
      .s_data (prt_pick),
      .m_valid(prt_valid),
      .m_ready(prt_ready),
      .m_data (prt_data)
  );

  // Buffer reader
  wire [ADDR_W-1:0] plan_src = plan_head[PLAN_W-1-:ADDR_W];
  wire [       7:0] plan_len = plan_head[PLAN_W-ADDR_W-1-:8];
  wire [STRB_W-1:0] plan_strb = plan_head[ADDR_W+1+:STRB_W];
  wire              plan_free = plan_head[ADDR_W];
  wire [ADDR_W-1:0] plan_unit = plan_head[ADDR_W-1:0];
  reg  [       7:0] beat_reg;
  reg  [       3:0] flight_reg;
  wire [       3:0] w_count;
  wire              room = ({1'b0, w_count} + {1'b0, flight_reg}) < W_DEPTH;
  wire              read_take = dout_req_valid && dout_req_ready;
  wire              read_last = beat_reg == plan_len;

  assign dout_req_valid = plan_valid && room;
  assign dout_req_addr  = plan_src + {6'd0, beat_reg};
  assign plan_pop       = read_take && read_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg   <= 8'd0;
      flight_reg <= 4'd0;
    end else begin
      if (read_take) beat_reg <= read_last ? 8'd0 : beat_reg + 8'd1;
      if (read_take && !dout_rsp_valid) flight_reg <= flight_reg + 4'd1;
      else if (!read_take && dout_rsp_valid) flight_reg <= flight_reg - 4'd1;
    end
  end

  // Beat marks travel beside the read latency
  localparam MARK_W = 1 + ADDR_W + 1 + STRB_W;
  reg [MARK_W-1:0] mark_reg[0:`MNF_BUF_RD_LAT-1];
  integer stage;

  always @(posedge clk) begin
    mark_reg[0] <= {
      plan_free && read_last, plan_unit, read_last, read_last ? plan_strb : {STRB_W{1'b1}}
    };
    for (stage = 1; stage < `MNF_BUF_RD_LAT; stage = stage + 1) begin
      mark_reg[stage] <= mark_reg[stage-1];
    end
  end

  wire [W_W-1:0] w_head;
  // The read credit keeps room for every word in flight
  /* verilator lint_off UNUSEDSIGNAL */
  wire           w_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(W_W),
      .DEPTH(W_DEPTH),
      .CNT_W(4)
  ) u_wfifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dout_rsp_valid),
      .s_ready(w_in_ready),
      .s_data ({mark_reg[`MNF_BUF_RD_LAT-1], dout_rsp_data}),
      .m_valid(w_valid),
      .m_ready(w_ready),
      .m_data (w_head),
      .count  (w_count)
  );

  assign w_free = w_head[W_W-1];
  assign w_unit = w_head[W_W-2-:ADDR_W];
  assign w_last = w_head[WORD_W+STRB_W];
  assign w_strb = w_head[WORD_W+:STRB_W];
  assign w_data = w_head[WORD_W-1:0];

endmodule
