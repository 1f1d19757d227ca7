// Channel bus engine
//
// mnf_if turns the bus items of mnf_seq into per-beat PHY levels. Each item is
// a chip select, a command or address cycle, a wait, a data input burst or a
// data output burst, timed from the SDR or NV-DDR3 register set of the current
// mode. Read bursts are paced by credits so that the capture queue never
// overflows, and the captured bytes go back to mnf_seq through mnf_if_cap.
`include "mnf_defs.vh"
`include "mnf_if_item.vh"

module mnf_if (
    input  wire                    clk,
    input  wire                    rst_n,
    // items from mnf_seq
    input  wire                    item_valid,
    output wire                    item_ready,
    input  wire [ `MNF_ITEM_W-1:0] item_data,
    output wire                    done_valid,
    output wire [             4:0] done_id,
    output wire                    ufree_valid,
    output wire [`MNF_BADDR_W-1:0] ufree_addr,
    // program data from the buffer
    input  wire                    nrd_valid,
    output wire                    nrd_ready,
    input  wire [            31:0] nrd_data,
    // captured bytes to mnf_seq
    output wire                    rd_valid,
    input  wire                    rd_ready,
    output wire [            31:0] rd_data,
    // configuration
    input  wire [  `MNF_TIM_W-1:0] cfg_tim_sdr,
    input  wire [  `MNF_TIM_W-1:0] cfg_tim_ddr,
    input  wire [            31:0] cfg_dly_tap,
    // PHY
    output wire [             7:0] phy_ce_n,
    output wire [             3:0] phy_cle,
    output wire [             3:0] phy_ale,
    output wire [             3:0] phy_we_n,
    output wire [             3:0] phy_re_n,
    output wire                    phy_dq_oe,
    output wire [            31:0] phy_dq_out,
    output wire                    phy_dqs_oe,
    output wire [             3:0] phy_dqs,
    output wire                    phy_ddr,
    output wire [            31:0] phy_dly_tap,
    input  wire [            31:0] phy_dq_in,
    input  wire [             3:0] phy_dq_in_valid,
    // status
    output wire                    ddr,
    output wire                    idle
);

  localparam CAP_DEPTH = 32;
  localparam CAP_CNT_W = 6;
  localparam [8:0] CAP_BYTES = 9'd128;
  // Gap between two read bursts, longer than the PHY's worst capture delay,
  // so late bytes of one burst are never taken for the next
  localparam [4:0] READ_GUARD = 5'd24;
  localparam [14:0] CW_BYTES = 15'd4608;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_START = 4'd1;
  localparam [3:0] S_CH = 4'd2;
  localparam [3:0] S_CS = 4'd3;
  localparam [3:0] S_WE_LO = 4'd4;
  localparam [3:0] S_WE_HI = 4'd5;
  localparam [3:0] S_WAIT = 4'd6;
  localparam [3:0] S_WNEXT = 4'd7;
  localparam [3:0] S_WPRE = 4'd8;
  localparam [3:0] S_WDATA = 4'd9;
  localparam [3:0] S_WPST = 4'd10;
  localparam [3:0] S_RNEXT = 4'd11;
  localparam [3:0] S_RLO = 4'd12;
  localparam [3:0] S_RHI = 4'd13;
  localparam [3:0] S_RDATA = 4'd14;
  localparam [3:0] S_RPST = 4'd15;

  // Item queue
  wire                   queue_valid;
  wire                   queue_pop;
  wire [`MNF_ITEM_W-1:0] queue_data;
  wire [            2:0] queue_count;

  mnf_fifo #(
      .WIDTH(`MNF_ITEM_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_item_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(item_valid),
      .s_ready(item_ready),
      .s_data (item_data),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count)
  );

  // Program data queue
  wire        data_valid;
  wire        data_pop;
  wire [31:0] data_word;
  wire [ 4:0] data_count;

  mnf_fifo #(
      .WIDTH(32),
      .DEPTH(16),
      .CNT_W(5)
  ) u_data_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(nrd_valid),
      .s_ready(nrd_ready),
      .s_data (nrd_data),
      .m_valid(data_valid),
      .m_ready(data_pop),
      .m_data (data_word),
      .count  (data_count)
  );

  reg [3:0] state_reg;
  reg [`MNF_ITEM_W-1:0] cur_reg;
  reg [7:0] count_reg;
  reg [14:0] bytes_reg;
  reg [1:0] byte_index_reg;
  reg [31:0] key_reg;
  reg select_valid_reg;
  reg [2:0] select_target_reg;
  reg ddr_reg;
  reg [63:0] rhw_left_reg;
  reg [4:0] guard_left_reg;
  reg [7:0] ch_left_reg;
  reg [8:0] flight_reg;
  reg din_open_reg;
  reg rd_run_reg;

  wire [`MNF_TIM_W-1:0] tim = ddr_reg ? cfg_tim_ddr : cfg_tim_sdr;
  wire [7:0] t_cs = tim[`MNF_TIM_TCS];
  wire [7:0] t_wp = tim[`MNF_TIM_TWP];
  wire [7:0] t_wh = tim[`MNF_TIM_TWH];
  wire [7:0] t_rp = tim[`MNF_TIM_TRP];
  wire [7:0] t_reh = tim[`MNF_TIM_TREH];
  wire [7:0] t_rhw = tim[`MNF_TIM_TRHW];
  wire [7:0] t_wb = tim[`MNF_TIM_TWB];
  wire [7:0] t_ch = tim[`MNF_TIM_TCH];
  wire [7:0] t_rpre = tim[`MNF_TIM_TRPRE];
  wire [7:0] t_rpst = tim[`MNF_TIM_TRPST];
  wire [7:0] t_wpre = tim[`MNF_TIM_TWPRE];
  wire [7:0] t_wpst = tim[`MNF_TIM_TWPST];

  // An item is decoded straight from the queue in the idle cycle
  wire [`MNF_ITEM_W-1:0] item = (state_reg == S_IDLE) ? queue_data : cur_reg;
  wire [3:0] kind = item[`MNF_ITEM_KIND];
  wire [2:0] item_target = item[`MNF_ITEM_TGT];
  // The CE_n gap that a mode item opens runs in the new mode
  wire [7:0] mode_t_ch = item[`MNF_ITEM_DDR] ? cfg_tim_ddr[`MNF_TIM_TCH] : cfg_tim_sdr[`MNF_TIM_TCH];
  wire din_first = (kind == `MNF_IK_DINF) || item[`MNF_ITEM_FIRST];
  wire din_last = (kind == `MNF_IK_DINF) || item[`MNF_ITEM_LAST];
  wire dispatch = (state_reg == S_START) || ((state_reg == S_IDLE) && queue_valid);
  wire is_din = (kind == `MNF_IK_DINF) || (kind == `MNF_IK_DINC);
  wire count_done = (count_reg == 8'd0);

  // A field value of n gives n cycles, and zero is taken as one
  function [7:0] span;
    input [7:0] value;
    begin
      span = (value == 8'd0) ? 8'd0 : value - 8'd1;
    end
  endfunction

  // Beat pattern of n strobe transitions starting low
  function [3:0] toggles;
    input [2:0] n;
    begin
      case (n)
        3'd1: toggles = 4'b1111;
        3'd2: toggles = 4'b0001;
        3'd3: toggles = 4'b1101;
        default: toggles = 4'b0101;
      endcase
    end
  endfunction

  // Capture side
  wire                 desc_ready;
  wire                 desc_valid;
  wire [CAP_CNT_W-1:0] cap_count;
  wire [          1:0] cap_hold;
  wire [          2:0] cap_taken;
  wire                 cap_busy;

  mnf_if_cap #(
      .OUT_DEPTH(CAP_DEPTH),
      .OUT_CNT_W(CAP_CNT_W)
  ) u_cap (
      .clk          (clk),
      .rst_n        (rst_n),
      .dq_in        (phy_dq_in),
      .dq_in_valid  (phy_dq_in_valid),
      .desc_valid   (desc_valid),
      .desc_ready   (desc_ready),
      .desc_bytes   (item[`MNF_ITEM_BYTES]),
      .desc_scramble(item[`MNF_ITEM_SCR]),
      .desc_row     (item[`MNF_ITEM_ROW]),
      .desc_codeword(item[`MNF_ITEM_CW]),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .out_count    (cap_count),
      .hold_count   (cap_hold),
      .taken        (cap_taken),
      .busy         (cap_busy)
  );

  // Room for read bytes still to be strobed
  wire [ 8:0] cap_used = {1'b0, cap_count, 2'b00} + {7'd0, cap_hold} + flight_reg;
  wire        room = (cap_used + 9'd4) <= CAP_BYTES;

  // Key stream of program data
  wire [31:0] key_next;
  wire [31:0] seed;

  mnf_if_scr u_scr (
      .state     (key_reg),
      .row       (item[`MNF_ITEM_ROW]),
      .codeword  (item[`MNF_ITEM_CW]),
      .state_next(key_next),
      .seed      (seed)
  );

  wire [31:0] din_beat = data_word ^ (item[`MNF_ITEM_SCR] ? key_reg : 32'd0);
  wire [31:0] din_word = (kind == `MNF_IK_DINF) ? item[`MNF_ITEM_FDATA] : din_beat;
  wire [7:0] din_byte = din_word[8*byte_index_reg+:8];

  // Burst decisions for this cycle
  wire start_ok;
  wire read_issue = (state_reg == S_RDATA) && room;
  // The die takes RE_n that stops toggling as the end of a burst, so a pause
  // for capture room closes the burst with a postamble and reopens it with a
  // preamble. The column goes on where it stopped.
  wire read_pause = (state_reg == S_RDATA) && !room && rd_run_reg;
  wire [2:0] read_beats = (bytes_reg < 15'd4) ? bytes_reg[2:0] : 3'd4;
  wire write_source = (kind == `MNF_IK_DINF) || data_valid;
  // DQS that has paused inside a burst stays low for a whole write preamble
  // before it toggles again, because the die takes the next rise as a new
  // burst start
  reg  [7:0] dqs_gap_reg;
  wire       gap_ok = (dqs_gap_reg == 8'd0) || (dqs_gap_reg >= t_wpre);
  wire write_issue = (state_reg == S_WDATA) && write_source && gap_ok;
  wire [2:0] write_beats = 3'd4;
  wire sdr_read_issue = (state_reg == S_RLO) && count_done;
  wire din_byte_done = (state_reg == S_WE_HI) && count_done && is_din;
  wire       din_item_done = ((write_issue && (bytes_reg == 15'd4)) ||
                             (din_byte_done && (bytes_reg == 15'd1)));

  assign queue_pop = (state_reg == S_IDLE) && queue_valid;
  assign desc_valid = dispatch && (kind == `MNF_IK_DOUT) && start_ok;
  assign data_pop = (kind == `MNF_IK_DINC) &&
                    (write_issue || (din_byte_done && (byte_index_reg == 2'd3)));

  // Item preconditions
  // tRHW is counted per target, because a die sees WE_n only while selected
  wire rhw_clear = (rhw_left_reg[8*select_target_reg+:8] == 8'd0);

  // tWB is kept per target from the end of every write cycle to the next
  // status command, which covers a confirm to either LUN of the target
  reg  [63:0] wb_left_reg;
  wire        is_status = (kind == `MNF_IK_CMD) &&
                          ((item[`MNF_ITEM_BYTE] == `MNF_ONFI_STATUS) ||
                           (item[`MNF_ITEM_BYTE] == `MNF_ONFI_STATUS_EN));
  wire        wb_clear = !is_status || (wb_left_reg[8*select_target_reg+:8] == 8'd0);

  assign start_ok = (kind == `MNF_IK_CMD) ? (rhw_clear && wb_clear) :
                    ((kind == `MNF_IK_ADDR) || is_din) ? rhw_clear :
                    (kind == `MNF_IK_DOUT) ? ((guard_left_reg == 5'd0) && desc_ready) : 1'b1;

  wire [2:0] issued = read_issue ? read_beats : sdr_read_issue ? 3'd1 : 3'd0;

  // Engine
  integer target;
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= S_IDLE;
      cur_reg           <= {`MNF_ITEM_W{1'b0}};
      count_reg         <= 8'd0;
      bytes_reg         <= 15'd0;
      byte_index_reg    <= 2'd0;
      key_reg           <= 32'd0;
      select_valid_reg  <= 1'b0;
      select_target_reg <= 3'd0;
      ddr_reg           <= 1'b0;
      rhw_left_reg      <= 64'd0;
      wb_left_reg       <= 64'd0;
      guard_left_reg    <= 5'd0;
      ch_left_reg       <= 8'd0;
      flight_reg        <= 9'd0;
      din_open_reg      <= 1'b0;
      rd_run_reg        <= 1'b0;
      dqs_gap_reg       <= 8'd0;
    end else begin
      if (read_issue) rd_run_reg <= 1'b1;
      else if (state_reg != S_RDATA) rd_run_reg <= 1'b0;

      if (write_issue || !din_open_reg) dqs_gap_reg <= 8'd0;
      else if (dqs_gap_reg != 8'hff) dqs_gap_reg <= dqs_gap_reg + 8'd1;

      for (target = 0; target < 8; target = target + 1) begin
        if (rhw_left_reg[8*target+:8] != 8'd0)
          rhw_left_reg[8*target+:8] <= rhw_left_reg[8*target+:8] - 8'd1;
        if (wb_left_reg[8*target+:8] != 8'd0)
          wb_left_reg[8*target+:8] <= wb_left_reg[8*target+:8] - 8'd1;
      end
      if (guard_left_reg != 5'd0) guard_left_reg <= guard_left_reg - 5'd1;
      if (ch_left_reg != 8'd0) ch_left_reg <= ch_left_reg - 8'd1;
      flight_reg <= flight_reg + {6'd0, issued} - {6'd0, cap_taken};
      if (count_reg != 8'd0) count_reg <= count_reg - 8'd1;

      case (state_reg)
        S_IDLE, S_START: begin
          if (dispatch) begin
            cur_reg        <= item;
            state_reg      <= S_START;
            byte_index_reg <= 2'd0;
            key_reg        <= seed;
            case (kind)
              `MNF_IK_SEL: begin
                if (select_valid_reg && (select_target_reg == item_target)) begin
                  state_reg <= S_IDLE;
                end else begin
                  if (select_valid_reg) ch_left_reg <= span(t_ch);
                  select_valid_reg <= 1'b0;
                  state_reg        <= S_CH;
                end
              end
              `MNF_IK_CMD, `MNF_IK_ADDR: begin
                if (start_ok) begin
                  count_reg <= span(t_wp);
                  state_reg <= S_WE_LO;
                end
              end
              `MNF_IK_WAIT: begin
                count_reg <= span(item[`MNF_ITEM_BYTE]);
                state_reg <= S_WAIT;
              end
              `MNF_IK_DINF, `MNF_IK_DINC: begin
                if (start_ok) begin
                  bytes_reg <= (kind == `MNF_IK_DINF) ? 15'd4 : CW_BYTES;
                  if (!ddr_reg) begin
                    state_reg <= S_WNEXT;
                  end else if (din_first) begin
                    count_reg    <= span(t_wpre);
                    din_open_reg <= 1'b1;
                    state_reg    <= S_WPRE;
                  end else begin
                    state_reg <= S_WDATA;
                  end
                end
              end
              `MNF_IK_DOUT: begin
                if (start_ok) begin
                  bytes_reg <= item[`MNF_ITEM_BYTES];
                  if (item[`MNF_ITEM_BYTES] == 15'd0) begin
                    state_reg <= S_IDLE;
                  end else if (ddr_reg) begin
                    count_reg <= span(t_rpre);
                    state_reg <= S_RNEXT;
                  end else begin
                    state_reg <= S_RNEXT;
                  end
                end
              end
              `MNF_IK_MODE: begin
                if (select_valid_reg) ch_left_reg <= span(mode_t_ch);
                select_valid_reg <= 1'b0;
                ddr_reg          <= item[`MNF_ITEM_DDR];
                state_reg        <= S_IDLE;
              end
              default: begin
                state_reg <= S_IDLE;
              end
            endcase
          end
        end

        // Chip select
        S_CH: begin
          if (ch_left_reg == 8'd0) begin
            select_valid_reg  <= 1'b1;
            select_target_reg <= item_target;
            count_reg         <= span(t_cs);
            state_reg         <= S_CS;
          end
        end

        S_CS: begin
          if (count_done) state_reg <= S_IDLE;
        end

        // WE_n pulses
        S_WE_LO: begin
          if (count_done) begin
            count_reg <= span(t_wh);
            state_reg <= S_WE_HI;
          end
        end

        S_WE_HI: begin
          if (count_done) begin
            wb_left_reg[8*select_target_reg+:8] <= t_wb;
            if (!is_din) begin
              state_reg <= S_IDLE;
            end else begin
              bytes_reg      <= bytes_reg - 15'd1;
              byte_index_reg <= byte_index_reg + 2'd1;
              if (byte_index_reg == 2'd3) key_reg <= key_next;
              if (bytes_reg == 15'd1) begin
                state_reg <= S_IDLE;
              end else if ((kind == `MNF_IK_DINF) || (byte_index_reg != 2'd3) || (data_count > 5'd1)) begin
                count_reg <= span(t_wp);
                state_reg <= S_WE_LO;
              end else begin
                state_reg <= S_WNEXT;
              end
            end
          end
        end

        S_WNEXT: begin
          if (write_source) begin
            count_reg <= span(t_wp);
            state_reg <= S_WE_LO;
          end
        end

        S_WAIT: begin
          if (count_done) state_reg <= S_IDLE;
        end

        // DDR data input
        S_WPRE: begin
          if (count_done) state_reg <= S_WDATA;
        end

        S_WDATA: begin
          if (write_issue) begin
            bytes_reg <= bytes_reg - {12'd0, write_beats};
            key_reg   <= key_next;
            if (bytes_reg == 15'd4) begin
              if (din_last) begin
                count_reg <= span(t_wpst);
                state_reg <= S_WPST;
              end else begin
                state_reg <= S_IDLE;
              end
            end
          end
        end

        // A Set Features ends on its data, so tWB also runs from the end of
        // an NV-DDR3 data burst
        S_WPST: begin
          if (count_done) begin
            wb_left_reg[8*select_target_reg+:8] <= t_wb;
            din_open_reg <= 1'b0;
            state_reg    <= S_IDLE;
          end
        end

        // Data output
        S_RNEXT: begin
          if (ddr_reg) begin
            if (count_done) state_reg <= S_RDATA;
          end else if (room) begin
            count_reg <= span(t_rp);
            state_reg <= S_RLO;
          end
        end

        S_RLO: begin
          if (count_done) begin
            count_reg <= span(t_reh);
            bytes_reg <= bytes_reg - 15'd1;
            state_reg <= S_RHI;
            if (bytes_reg == 15'd1) begin
              rhw_left_reg[8*select_target_reg+:8] <= t_rhw;
              guard_left_reg <= READ_GUARD;
            end
          end
        end

        S_RHI: begin
          if (count_done) begin
            if (bytes_reg == 15'd0) begin
              state_reg <= S_IDLE;
            end else if (room) begin
              count_reg <= span(t_rp);
              state_reg <= S_RLO;
            end else begin
              state_reg <= S_RNEXT;
            end
          end
        end

        S_RDATA: begin
          if (read_issue) begin
            bytes_reg <= bytes_reg - {12'd0, read_beats};
            if (bytes_reg <= 15'd4) begin
              count_reg                            <= span(t_rpst);
              rhw_left_reg[8*select_target_reg+:8] <= t_rhw;
              guard_left_reg                       <= READ_GUARD;
              state_reg                            <= S_RPST;
            end
          end else if (read_pause) begin
            count_reg <= span(t_rpst);
            state_reg <= S_RPST;
          end
        end

        S_RPST: begin
          if (count_done && (bytes_reg == 15'd0)) begin
            state_reg <= S_IDLE;
          end else if (count_done && room) begin
            count_reg <= span(t_rpre);
            state_reg <= S_RNEXT;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // Item completions
  reg                    done_valid_reg;
  reg [             4:0] done_id_reg;
  reg                    ufree_valid_reg;
  reg [`MNF_BADDR_W-1:0] ufree_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      done_id_reg     <= 5'd0;
      ufree_valid_reg <= 1'b0;
      ufree_addr_reg  <= {`MNF_BADDR_W{1'b0}};
    end else begin
      done_valid_reg  <= dispatch && (kind == `MNF_IK_END);
      done_id_reg     <= item[`MNF_ITEM_ID];
      ufree_valid_reg <= din_item_done && (kind == `MNF_IK_DINC) && item[`MNF_ITEM_FREE];
      ufree_addr_reg  <= item[`MNF_ITEM_FADDR];
    end
  end

  // PHY levels
  reg  [ 7:0] ce_n_next;
  reg  [ 3:0] cle_next;
  reg  [ 3:0] ale_next;
  reg  [ 3:0] we_n_next;
  reg  [ 3:0] re_n_next;
  reg         dq_oe_next;
  reg  [31:0] dq_out_next;
  reg         dqs_oe_next;
  reg  [ 3:0] dqs_next;

  wire        we_state = (state_reg == S_WE_LO) || (state_reg == S_WE_HI);

  // Function calls sit outside the block, since a call made under a condition
  // leaves its locals as latches in elaboration
  wire [ 3:0] write_toggles = toggles(write_beats);
  wire [ 3:0] read_toggles = toggles(read_beats);

  always @* begin
    ce_n_next   = select_valid_reg ? ~(8'd1 << select_target_reg) : 8'hff;
    cle_next    = (we_state && (kind == `MNF_IK_CMD)) ? 4'hf : 4'h0;
    ale_next    = (we_state && (kind == `MNF_IK_ADDR)) ? 4'hf : 4'h0;
    we_n_next   = (state_reg == S_WE_LO) ? 4'h0 : 4'hf;
    re_n_next   = 4'hf;
    dq_oe_next  = we_state || (state_reg == S_WDATA);
    dq_out_next = 32'd0;
    dqs_oe_next = din_open_reg;
    dqs_next    = 4'h0;

    if (we_state) dq_out_next = is_din ? {4{din_byte}} : {4{cur_reg[`MNF_ITEM_BYTE]}};
    if (state_reg == S_WDATA) dq_out_next = din_word;
    if (write_issue) dqs_next = write_toggles;

    if (state_reg == S_RLO) re_n_next = 4'h0;
    if (ddr_reg && (state_reg == S_RNEXT)) re_n_next = 4'h0;
    if (state_reg == S_RDATA) re_n_next = read_issue ? read_toggles : 4'h0;
  end

  reg [ 7:0] ce_n_reg;
  reg [ 3:0] cle_reg;
  reg [ 3:0] ale_reg;
  reg [ 3:0] we_n_reg;
  reg [ 3:0] re_n_reg;
  reg        dq_oe_reg;
  reg [31:0] dq_out_reg;
  reg        dqs_oe_reg;
  reg [ 3:0] dqs_reg;
  reg [31:0] dly_tap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_n_reg    <= 8'hff;
      cle_reg     <= 4'h0;
      ale_reg     <= 4'h0;
      we_n_reg    <= 4'hf;
      re_n_reg    <= 4'hf;
      dq_oe_reg   <= 1'b0;
      dq_out_reg  <= 32'd0;
      dqs_oe_reg  <= 1'b0;
      dqs_reg     <= 4'h0;
      dly_tap_reg <= 32'd0;
    end else begin
      ce_n_reg    <= ce_n_next;
      cle_reg     <= cle_next;
      ale_reg     <= ale_next;
      we_n_reg    <= we_n_next;
      re_n_reg    <= re_n_next;
      dq_oe_reg   <= dq_oe_next;
      dq_out_reg  <= dq_out_next;
      dqs_oe_reg  <= dqs_oe_next;
      dqs_reg     <= dqs_next;
      dly_tap_reg <= cfg_dly_tap;
    end
  end

  assign phy_ce_n = ce_n_reg;
  assign phy_cle = cle_reg;
  assign phy_ale = ale_reg;
  assign phy_we_n = we_n_reg;
  assign phy_re_n = re_n_reg;
  assign phy_dq_oe = dq_oe_reg;
  assign phy_dq_out = dq_out_reg;
  assign phy_dqs_oe = dqs_oe_reg;
  assign phy_dqs = dqs_reg;
  assign phy_ddr = ddr_reg;
  assign phy_dly_tap = dly_tap_reg;

  assign done_valid = done_valid_reg;
  assign done_id = done_id_reg;
  assign ufree_valid = ufree_valid_reg;
  assign ufree_addr = ufree_addr_reg;
  assign ddr = ddr_reg;
  assign idle        = (state_reg == S_IDLE) && (queue_count == 3'd0) && !cap_busy &&
                       (flight_reg == 9'd0) && !rd_valid && !din_open_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // tWHR to tWB are waited for by the LUN contexts
  wire unused_ok = ^tim[79:40];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
