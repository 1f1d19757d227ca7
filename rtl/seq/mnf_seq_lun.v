// LUN context of the channel sequencer
//
// One context runs the ONFI sequence of the operation at the head of its
// LUN's queue as a chain of short bus phases, asking the phase arbiter for
// each one and waiting on its own timers between them (tWB, the array time,
// poll intervals, tWHR, tRR and tCCS), so the bus is free for the other LUNs
// meanwhile. It also collects the units of read data, holds the tags of an
// open multi-plane group and reports the final events and completion parts.
// A read with a cache read queued behind it starts that read's array time
// with 31h before its own data goes out, and the chain ends with 3Fh. The
// planes of a read group come out one by one after the last plane's tR, and
// a cache program page is reported once the page behind it finds RDY.
`include "mnf_defs.vh"
`include "mnf_seq_phase.vh"
`include "mnf_seq_lun.vh"

module mnf_seq_lun #(
    parameter LUN = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // operation queue
    input  wire                    head_valid,
    input  wire [           147:0] head_data,
    output wire                    head_pop,
    input  wire                    next_valid,
    input  wire [           147:0] next_data,
    output wire                    next_pop,
    // phases
    output wire                    req,
    output wire                    req_pair,
    output wire                    lock,
    output wire [   `MNF_PH_W-1:0] params,
    input  wire                    grant,
    input  wire                    sibling_grant,
    input  wire                    done_valid,
    input  wire [             4:0] done_id,
    // landed bytes
    input  wire                    stat_valid,
    input  wire                    data_valid,
    input  wire                    data_last,
    input  wire                    data_index,
    input  wire [             3:0] land_lun,
    input  wire [            31:0] land_data,
    // units
    output wire                    ua_req,
    input  wire                    ua_grant,
    input  wire [`MNF_BADDR_W-1:0] ua_addr,
    output wire                    drop_req,
    output wire [            55:0] drop_units,
    input  wire                    drop_grant,
    // ready/busy
    input  wire                    rb_rise,
    // events and parts
    output wire                    lev_req,
    output wire [  `MNF_LEV_W-1:0] lev_data,
    input  wire                    lev_ack,
    output wire                    prt_req,
    output wire [  `MNF_PRT_W-1:0] prt_data,
    input  wire                    prt_ack,
    // read DQ training
    output wire                    train_wait,
    input  wire                    train_go,
    output wire                    train_sweep,
    output wire [             3:0] train_tap,
    output wire                    train_step,
    output wire [            63:0] train_sample,
    input  wire [            31:0] train_taps,
    input  wire [             7:0] train_found,
    // failure state
    input  wire                    failed,
    output wire                    fail_set,
    output wire                    target_clear,
    // channel reset
    input  wire                    abort,
    input  wire                    internal_reset,
    input  wire                    internal_sdr,
    output wire                    busy,
    output wire                    mode_open,
    // configuration
    input  wire [  `MNF_TIM_W-1:0] tim,
    input  wire [ `MNF_LTIM_W-1:0] ltim,
    input  wire [             7:0] mode_faddr,
    input  wire [            31:0] mode_fdata,
    input  wire [             7:0] suspend_opcode,
    input  wire [             7:0] resume_opcode
);

  localparam [4:0] MY_ID = LUN;

  localparam [5:0] L_IDLE = `MNF_LS_IDLE;
  localparam [5:0] L_CMD_REQ = `MNF_LS_CMD_REQ;
  localparam [5:0] L_CMD_INFL = `MNF_LS_CMD_INFL;
  localparam [5:0] L_WB = `MNF_LS_WB;
  localparam [5:0] L_BUSY = `MNF_LS_BUSY;
  localparam [5:0] L_POLL_REQ = `MNF_LS_POLL_REQ;
  localparam [5:0] L_POLL_INFL = `MNF_LS_POLL_INFL;
  localparam [5:0] L_POLL_GAP = `MNF_LS_POLL_GAP;
  localparam [5:0] L_STAT_REQ = `MNF_LS_STAT_REQ;
  localparam [5:0] L_STAT_WAIT = `MNF_LS_STAT_WAIT;
  localparam [5:0] L_ALLOC = `MNF_LS_ALLOC;
  localparam [5:0] L_OCMD_REQ = `MNF_LS_OCMD_REQ;
  localparam [5:0] L_OCMD_INFL = `MNF_LS_OCMD_INFL;
  localparam [5:0] L_OUT_GAP = `MNF_LS_OUT_GAP;
  localparam [5:0] L_OUT_REQ = `MNF_LS_OUT_REQ;
  localparam [5:0] L_OUT_INFL = `MNF_LS_OUT_INFL;
  localparam [5:0] L_DATA_WAIT = `MNF_LS_DATA_WAIT;
  localparam [5:0] L_GROUP = `MNF_LS_GROUP;
  localparam [5:0] L_MODE_REQ = `MNF_LS_MODE_REQ;
  localparam [5:0] L_MODE_INFL = `MNF_LS_MODE_INFL;
  localparam [5:0] L_REPORT = `MNF_LS_REPORT;
  localparam [5:0] L_SUSP_REQ = `MNF_LS_SUSP_REQ;
  localparam [5:0] L_SUSP_INFL = `MNF_LS_SUSP_INFL;
  localparam [5:0] L_TRAIN_WAIT = `MNF_LS_TRAIN_WAIT;
  localparam [5:0] L_TRAIN_STEP = `MNF_LS_TRAIN_STEP;
  localparam [5:0] L_TRAIN_END = `MNF_LS_TRAIN_END;
  localparam [5:0] L_CACHE_WAIT = `MNF_LS_CACHE_WAIT;
  localparam [5:0] L_CACHE_REQ = `MNF_LS_CACHE_REQ;
  localparam [5:0] L_CACHE_INFL = `MNF_LS_CACHE_INFL;
  localparam [5:0] L_CREP = `MNF_LS_CREP;
  localparam [5:0] L_CPUSH = `MNF_LS_CPUSH;
  localparam [5:0] L_CPROG_WAIT = `MNF_LS_CPROG_WAIT;

  localparam [1:0] CACHE_SEQUENTIAL = 2'd0;
  localparam [1:0] CACHE_RANDOM = 2'd1;
  localparam [1:0] CACHE_CLOSE = 2'd2;

  localparam [3:0] TRAIN_LAST_TAP = 4'd15;

  localparam [1:0] SUSP_NONE = 2'd0;
  localparam [1:0] SUSP_ENTER = 2'd1;
  localparam [1:0] SUSP_LEAVE = 2'd2;
  localparam [1:0] SUSP_RESUMED = 2'd3;

  localparam [1:0] OFFSET_NONE = 2'd0;
  localparam [1:0] OFFSET_SET = 2'd1;
  localparam [1:0] OFFSET_READ = 2'd2;
  localparam [1:0] OFFSET_RESTORE = 2'd3;

  reg [5:0] state_reg;
  reg [31:0] timer_reg;
  reg [31:0] elapsed_reg;
  reg [1:0] group_count_reg;
  reg group_lock_reg;
  reg [3:0] left_reg;
  reg first_out_reg;
  reg alloc_on_reg;
  reg [3:0] unit_valid_reg;
  reg [55:0] unit_addr_reg;
  reg drop_pend_reg;
  reg [2:0] target_count_reg;
  reg [7:0] status_reg;
  reg [63:0] data_reg;
  reg internal_reg;
  reg to_sdr_reg;
  reg [3:0] rep_event_reg;
  reg [7:0] rep_code_reg;
  reg [2:0] rep_count_reg;
  reg rep_part_reg;
  reg rep_head_reg;
  reg [2:0] rep_index_reg;
  reg lev_sent_reg;
  reg data_got_reg;
  reg [1:0] phases_out_reg;
  reg prt_sent_reg;
  reg suspended_reg;
  reg [1:0] susp_step_reg;
  reg [31:0] saved_elapsed_reg;
  reg rep_next_reg;
  reg [3:0] tap_reg;
  reg reselect_reg;
  reg out_change_reg;
  reg [1:0] offset_step_reg;
  reg conf_pend_reg;
  reg rep_close_reg;
  reg cache_head_reg;
  reg chain_next_reg;
  reg cache_step_reg;
  reg close_poll_reg;
  reg [1:0] cache_cmd_reg;
  reg group_read_reg;
  reg cprog_pend_reg;
  reg [8:0] cprog_tag_reg;
  reg [19:0] cprog_row_reg;
  reg [31:0] cprog_left_reg;
  reg cprog_finish_reg;
  reg [3:0] cprog_event_reg;
  reg [7:0] cprog_code_reg;
  reg [5:0] crep_next_reg;

  // While the head is suspended, the context runs the second entry
  wire op_valid = suspended_reg ? next_valid : head_valid;
  wire [147:0] op_data = suspended_reg ? next_data : head_data;
  wire [3:0] next_code = next_data[`MNF_LOP_OP];

  // Head operation. An offset read of recovery runs as LUN Set Features,
  // the read, and LUN Set Features again.
  wire [8:0] op_tag = op_data[`MNF_LOP_TAG];
  wire offset_op = (op_data[`MNF_LOP_OP] == `MNF_LOPC_READ) && (op_data[`MNF_LOP_LEVEL] != 4'd0);
  // The source read of a move lands in its relocation slot and sends no part
  wire move_op = (op_data[`MNF_LOP_OP] == `MNF_LOPC_READ) && (op_data[`MNF_LOP_LEVEL] == 4'd0) &&
                 (op_data[`MNF_LOP_PURPOSE] == `MNF_PURP_MOVE);
  wire no_part_op = offset_op || move_op;
  wire copyback_read = move_op && op_data[`MNF_LOP_COPYBACK];
  wire copyback_prog = (op_data[`MNF_LOP_OP] == `MNF_LOPC_PROGRAM) && op_data[`MNF_LOP_COPYBACK];
  wire offset_feat = (offset_step_reg == OFFSET_SET) || (offset_step_reg == OFFSET_RESTORE);
  wire [3:0] op_code = internal_reg ? (to_sdr_reg ? `MNF_LOPC_MODE_SW : `MNF_LOPC_RESET) :
                       offset_feat ? `MNF_LOPC_LSET_FEAT : op_data[`MNF_LOP_OP];
  wire [19:0] op_row = op_data[`MNF_LOP_ROW];
  wire [3:0] op_mask = op_data[`MNF_LOP_CWMASK];
  wire op_last = op_data[`MNF_LOP_LAST];
  wire op_cache = op_data[`MNF_LOP_CACHE];

  wire is_read = (op_code == `MNF_LOPC_READ);
  wire is_prog = (op_code == `MNF_LOPC_PROGRAM);
  wire is_erase = (op_code == `MNF_LOPC_ERASE);
  wire is_param = (op_code == `MNF_LOPC_PARAM);
  wire is_id = (op_code == `MNF_LOPC_READ_ID);
  wire is_mode = (op_code == `MNF_LOPC_MODE_SW);
  wire is_train = (op_code == `MNF_LOPC_TRAIN);
  wire is_getf = (op_code == `MNF_LOPC_GET_FEAT) || (op_code == `MNF_LOPC_LGET_FEAT);
  wire is_lun_level = is_read || is_prog || is_erase ||
                      (op_code == `MNF_LOPC_LSET_FEAT) || (op_code == `MNF_LOPC_LGET_FEAT);
  wire read_like = is_read || is_param || is_getf;
  wire plane_step = (is_read || is_prog || is_erase) && !op_last;
  // A cache page is confirmed with 15h and done at the die once RDY is back
  // A copy-back program is always confirmed with 10h, whatever its CACHE flag
  wire cache_page = is_prog && op_cache && op_last && !internal_reg && !copyback_prog;

  // Cache read behind the head. The sequential form (31h alone) takes the
  // next row on the LUN the die selected last, so it is only used while no
  // other LUN of the target has had a phase since our own.
  wire [19:0] next_row = next_data[`MNF_LOP_ROW];
  wire [3:0] next_mask = next_data[`MNF_LOP_CWMASK];
  wire [1:0] next_first_cw = next_mask[0] ? 2'd0 : next_mask[1] ? 2'd1 : next_mask[2] ? 2'd2 : 2'd3;
  wire next_cache_read = next_valid && (next_code == `MNF_LOPC_READ) && next_data[`MNF_LOP_CACHE] &&
                         (next_data[`MNF_LOP_LEVEL] == 4'd0);
  wire chain_ok = is_read && op_last && !offset_op && !copyback_read && !suspended_reg && !internal_reg &&
                  !group_read_reg &&
                  (susp_step_reg == SUSP_NONE) && next_cache_read;
  wire next_sequential = (next_row == op_row + 20'd1) && (op_row[7:0] != 8'hff) && next_mask[0];
  wire cache_sequential = (cache_cmd_reg == CACHE_SEQUENTIAL) && !reselect_reg;

  // Timing fields
  wire [7:0] t_whr = tim[`MNF_TIM_TWHR];
  wire [7:0] t_rr = tim[`MNF_TIM_TRR];
  wire [7:0] t_ccs = tim[`MNF_TIM_TCCS];
  wire [7:0] t_wb = tim[`MNF_TIM_TWB];
  wire [7:0] t_out = (t_whr > t_rr) ? t_whr : t_rr;
  wire [7:0] t_out_change = (t_out > t_ccs) ? t_out : t_ccs;

  reg [31:0] array_time;
  always @* begin
    case (op_code)
      `MNF_LOPC_READ: array_time = op_last ? ltim[`MNF_LTIM_TR] : 32'd0;
      `MNF_LOPC_PARAM: array_time = ltim[`MNF_LTIM_TR];
      `MNF_LOPC_PROGRAM: begin
        array_time = op_last ? ltim[`MNF_LTIM_TPROG] : 32'd0;
        // Behind a cache page in the array, RDY waits for that page to end
        if (cache_page) array_time = cprog_pend_reg ? cprog_left_reg : ltim[`MNF_LTIM_POLL];
        else if (op_last && cprog_pend_reg) array_time = cprog_left_reg + ltim[`MNF_LTIM_TPROG];
      end
      `MNF_LOPC_ERASE: array_time = op_last ? ltim[`MNF_LTIM_TBERS] : 32'd0;
      `MNF_LOPC_RESET: array_time = ltim[`MNF_LTIM_TRST];
      `MNF_LOPC_MODE_SW: array_time = ltim[`MNF_LTIM_TITC];
      default: array_time = ltim[`MNF_LTIM_TFEAT];
    endcase
    // Entering a suspend is polled at once, a resumed operation at the poll interval
    if (susp_step_reg == SUSP_ENTER) array_time = 32'd0;
    if (susp_step_reg == SUSP_RESUMED) array_time = ltim[`MNF_LTIM_POLL];
    // the die is busy only for the cache register move, and its R/B_n rise cuts this short
    if (cache_step_reg) array_time = ltim[`MNF_LTIM_POLL];
  end

  // Codeword bookkeeping
  wire [3:0] need_units = left_reg & ~unit_valid_reg;
  wire [3:0] have = left_reg & unit_valid_reg;
  wire [1:0] next_cw = left_reg[0] ? 2'd0 : left_reg[1] ? 2'd1 : left_reg[2] ? 2'd2 : 2'd3;
  wire [1:0] alloc_cw = need_units[0] ? 2'd0 : need_units[1] ? 2'd1 : need_units[2] ? 2'd2 : 2'd3;
  wire [1:0] first_cw = op_mask[0] ? 2'd0 : op_mask[1] ? 2'd1 : op_mask[2] ? 2'd2 : 2'd3;
  wire [2:0] mask_count = {2'd0, op_mask[0]} + {2'd0, op_mask[1]} + {2'd0, op_mask[2]} +
                          {2'd0, op_mask[3]};
  wire [2:0] left_count = {2'd0, left_reg[0]} + {2'd0, left_reg[1]} + {2'd0, left_reg[2]} +
                          {2'd0, left_reg[3]};

  wire [55:0] op_units = {
    op_data[`MNF_LOP_CW3], op_data[`MNF_LOP_CW2], op_data[`MNF_LOP_CW1], op_data[`MNF_LOP_CW0]
  };

  // Multi-plane read output
  wire [1:0] out_member;
  wire out_stored;
  wire [19:0] out_row;
  wire [8:0] out_tag;
  wire [1:0] out_purpose;
  wire out_nocrc;
  wire out_norcv;
  wire [3:0] first_mask;
  wire first_preset;
  wire [55:0] first_units;
  wire [3:0] after_mask;
  wire after_preset;
  wire [55:0] after_units;
  wire [8:0] member_tag;
  wire [3:0] member_mask;
  wire [2:0] head_left = out_stored ? mask_count : left_count;

  // Run of consecutive codewords from next_cw whose units are in hand
  reg [3:0] chain;
  reg [2:0] chain_count;
  integer bit_index;
  reg run;
  always @* begin
    chain = 4'd0;
    run   = 1'b1;
    for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
      if (bit_index >= next_cw) begin
        run = run && have[bit_index];
        chain[bit_index] = run;
      end
    end
    chain_count = {2'd0, chain[0]} + {2'd0, chain[1]} + {2'd0, chain[2]} + {2'd0, chain[3]};
  end

  // Landed bytes can overtake the end of their own phase, so a phase counts
  // as done only when every phase granted to us has ended
  wire done_any = done_valid && (done_id == MY_ID);
  wire mine_done = done_any && (phases_out_reg == 2'd1);
  wire mine_stat = stat_valid && (land_lun == LUN[3:0]);
  wire mine_data = data_valid && (land_lun == LUN[3:0]);
  wire timer_zero = (timer_reg == 32'd0);
  wire [7:0] sr_byte = land_data[7:0];
  wire sr_ready = sr_byte[`MNF_SR_RDY] &&
                  (cprog_finish_reg ? sr_byte[`MNF_SR_ARDY] :
                   (read_like || plane_step || cache_page || sr_byte[`MNF_SR_ARDY]));
  wire timed_out = (elapsed_reg >= ltim[`MNF_LTIM_TIMEOUT]);

  // The other LUN of the target may have taken the die's LUN selection
  // since our poll, and a plain 00h would then return its data. The first
  // output of a read goes through 06h-E0h with our row in that case.
  // After a 35h the page register is always selected again with 06h-E0h.
  wire out_plain = first_out_reg && !(is_read && (reselect_reg || group_read_reg || copyback_read));

  // Phase requests
  wire close_blocked = (cache_cmd_reg == CACHE_CLOSE) && reselect_reg;
  assign req = (state_reg == L_CMD_REQ) || (state_reg == L_POLL_REQ) || (state_reg == L_SUSP_REQ) ||
               (state_reg == L_STAT_REQ) || (state_reg == L_OCMD_REQ) ||
               (state_reg == L_OUT_REQ) || (state_reg == L_MODE_REQ) ||
               ((state_reg == L_CACHE_REQ) && !close_blocked);
  assign req_pair = (state_reg == L_STAT_REQ) || (state_reg == L_OUT_REQ);
  // Feature and parameter page bytes cannot be re-selected with 06h-E0h, so
  // the other LUN of the target is kept off the die from the command to the
  // end of their output. Not in L_CMD_REQ, where both LUNs could then wait.
  wire target_bytes = (is_getf || is_param) && (state_reg != L_IDLE) &&
                      (state_reg != L_CMD_REQ) && (state_reg != L_REPORT);
  // 3Fh has no address, so after the poll that selects us the other LUN is
  // kept off the die until the 3Fh is granted. The lock starts with our own
  // poll grant, so the other LUN cannot be holding one.
  wire close_lock = close_poll_reg && ((state_reg == L_STAT_WAIT) || (state_reg == L_CACHE_REQ));
  assign lock = group_lock_reg || (state_reg == L_POLL_INFL) || (state_reg == L_POLL_GAP) ||
                (state_reg == L_STAT_REQ) || (state_reg == L_OCMD_INFL) ||
                (state_reg == L_OUT_GAP) || (state_reg == L_OUT_REQ) || target_bytes ||
                ((is_id || is_train) && (state_reg == L_CMD_INFL)) || close_lock;

  mnf_seq_request #(
      .LUN(LUN)
  ) u_request (
      .state           (state_reg),
      .op_data         (op_data),
      .op_code         (op_code),
      .is_read         (is_read),
      .is_param        (is_param),
      .is_id           (is_id),
      .is_train        (is_train),
      .is_lun_level    (is_lun_level),
      .cache_page      (cache_page),
      .copyback_read   (copyback_read),
      .copyback_prog   (copyback_prog),
      .offset_restore  (offset_step_reg == OFFSET_RESTORE),
      .out_plain       (out_plain),
      .out_stored      (out_stored),
      .out_row         (out_row),
      .out_tag         (out_tag),
      .out_purpose     (out_purpose),
      .out_nocrc       (out_nocrc),
      .out_norcv       (out_norcv),
      .unit_addr       (unit_addr_reg),
      .first_cw        (first_cw),
      .next_cw         (next_cw),
      .chain_count     (chain_count),
      .target_count    (target_count_reg),
      .to_sdr          (to_sdr_reg),
      .mode_faddr      (mode_faddr),
      .mode_fdata      (mode_fdata),
      .cache_close     (cache_cmd_reg == CACHE_CLOSE),
      .cache_sequential(cache_sequential),
      .next_row        (next_row),
      .next_first_cw   (next_first_cw),
      .cprog_finish    (cprog_finish_reg),
      .cprog_row       (cprog_row_reg),
      .susp_enter      (susp_step_reg == SUSP_ENTER),
      .head_row        (head_data[`MNF_LOP_ROW]),
      .suspend_opcode  (suspend_opcode),
      .resume_opcode   (resume_opcode),
      .params          (params)
  );

  assign ua_req = alloc_on_reg && (need_units != 4'd0);

  // Events and parts
  wire rep_active;
  wire conf_ack;
  wire rep_ack;
  wire lev_done;
  wire prt_done;
  wire crep_done;

  mnf_seq_report #(
      .LUN(LUN)
  ) u_report (
      .reporting   (state_reg == L_REPORT),
      .cache_report(state_reg == L_CREP),
      .group_hidden(suspended_reg || (susp_step_reg == SUSP_ENTER)),
      .group_count (group_count_reg),
      .group_read  (group_read_reg),
      .rep_index   (rep_index_reg),
      .head_tag    (rep_next_reg ? next_data[`MNF_LOP_TAG] : op_tag),
      .member_tag  (member_tag),
      .member_mask (member_mask),
      .out_member  (out_member),
      .alloc_on    (alloc_on_reg),
      .left_count  (left_count),
      .head        (rep_head_reg),
      .part        (rep_part_reg),
      .count       (rep_count_reg),
      .evt         (rep_event_reg),
      .code        (rep_code_reg),
      .close       (rep_close_reg),
      .status      (status_reg),
      .data        (data_reg),
      .cprog_tag   (cprog_tag_reg),
      .cprog_event (cprog_event_reg),
      .cprog_code  (cprog_code_reg),
      .conf_pend   (conf_pend_reg),
      .conf_tag    (op_tag),
      .lev_sent    (lev_sent_reg),
      .prt_sent    (prt_sent_reg),
      .lev_req     (lev_req),
      .lev_data    (lev_data),
      .lev_ack     (lev_ack),
      .prt_req     (prt_req),
      .prt_data    (prt_data),
      .prt_ack     (prt_ack),
      .rep_active  (rep_active),
      .conf_ack    (conf_ack),
      .rep_ack     (rep_ack),
      .lev_done    (lev_done),
      .prt_done    (prt_done),
      .crep_done   (crep_done)
  );

  // Dispatch of the head operation
  wire       overlay_op = (op_code == `MNF_LOPC_SUSPEND) || (op_code == `MNF_LOPC_RESUME);

  reg        start_ok;
  reg        start_report;
  reg  [3:0] start_event;
  reg  [7:0] start_code;
  reg        start_part;
  reg  [2:0] start_count;

  // A SUSPEND or RESUME that reaches the head has nothing running to act on
  // (its operation ended, failed or is being aborted). It still gets its own
  // answer, never a final event, because sched counts no operation for it.
  always @* begin
    start_ok     = 1'b0;
    start_report = 1'b0;
    start_event  = `MNF_EVT_FAIL;
    start_code   = `MNF_ST_OK;
    start_part   = !no_part_op;
    start_count  = is_read ? mask_count : 3'd1;
    if (overlay_op) begin
      start_report = 1'b1;
      start_event  = (op_code == `MNF_LOPC_SUSPEND) ? `MNF_EVT_SUSPENDED : `MNF_EVT_RESUMED;
      start_part   = 1'b0;
    end else if (abort) begin
      start_report = 1'b1;
      start_event  = `MNF_EVT_ABORTED;
      start_code   = `MNF_ST_ABORTED;
    end else if (failed && (op_code != `MNF_LOPC_RESET)) begin
      start_report = 1'b1;
      start_code   = `MNF_ST_LUN_FAILED;
    end else begin
      case (op_code)
        `MNF_LOPC_CACHE_END: begin
          start_report = 1'b1;
          start_event  = `MNF_EVT_DONE;
          start_part   = 1'b0;
        end
        default: start_ok = 1'b1;
      endcase
    end
    if (overlay_op || (op_code == `MNF_LOPC_CACHE_END) || no_part_op) start_part = 1'b0;
  end

  wire staged_drop = !abort && failed && (op_code == `MNF_LOPC_PROGRAM) && op_data[`MNF_LOP_STAGED];

  assign drop_req   = drop_pend_reg;
  assign drop_units = unit_addr_reg;

  wire report_end = (state_reg == L_REPORT) && !rep_active && !drop_pend_reg;
  // L_CPUSH pops the head, so the abort waits a cycle for L_CPROG_WAIT
  wire abort_now = abort && (state_reg != L_IDLE) && (state_reg != L_REPORT) && (state_reg != L_CREP) &&
                   (state_reg != L_CPUSH) && !internal_reg;

  wire from_next = suspended_reg || rep_next_reg;

  assign head_pop = (report_end && rep_head_reg && !internal_reg && !from_next) ||
                    (state_reg == L_CPUSH) ||
                    ((state_reg == L_STAT_WAIT) && mine_stat && sr_ready && plane_step &&
                     (susp_step_reg != SUSP_ENTER));
  assign next_pop = report_end && rep_head_reg && from_next;

  // Group members, with the strobes of the steps that store and walk them
  wire stat_done = (state_reg == L_STAT_WAIT) && mine_stat && sr_ready && !cprog_finish_reg &&
                   (susp_step_reg != SUSP_ENTER) && !close_poll_reg && !(chain_ok && !cache_step_reg);
  wire group_out_start = stat_done && is_read && op_last && group_read_reg;
  wire group_store = stat_done && !(is_read && op_last) && !is_param && !is_getf &&
                     (offset_step_reg != OFFSET_SET) && plane_step;
  wire group_out_next = (state_reg == L_OUT_INFL) && mine_done && is_read && (left_reg == 4'd0) &&
                        out_stored;
  wire group_out_clear = report_end && !rep_next_reg && (susp_step_reg != SUSP_LEAVE) && !suspended_reg;

  mnf_seq_group u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .store        (group_store),
      .store_read   (is_read),
      .store_tag    (op_tag),
      .store_row    (op_row),
      .store_mask   (op_mask),
      .store_units  (op_units),
      .store_preset (move_op),
      .store_purpose(op_data[`MNF_LOP_PURPOSE]),
      .store_nocrc  (op_data[`MNF_LOP_NOCRC]),
      .store_norcv  (op_data[`MNF_LOP_NORCV]),
      .count        (group_count_reg),
      .group_read   (group_read_reg),
      .alloc_on     (alloc_on_reg),
      .out_start    (group_out_start),
      .out_next     (group_out_next),
      .out_clear    (group_out_clear),
      .out_member   (out_member),
      .out_stored   (out_stored),
      .out_row      (out_row),
      .out_tag      (out_tag),
      .out_purpose  (out_purpose),
      .out_nocrc    (out_nocrc),
      .out_norcv    (out_norcv),
      .first_mask   (first_mask),
      .first_preset (first_preset),
      .first_units  (first_units),
      .after_mask   (after_mask),
      .after_preset (after_preset),
      .after_units  (after_units),
      .head_row     (op_row),
      .head_tag     (op_tag),
      .head_mask    (op_mask),
      .head_units   (op_units),
      .head_preset  (move_op),
      .member       (rep_index_reg[1:0]),
      .member_tag   (member_tag),
      .member_mask  (member_mask)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= L_IDLE;
      timer_reg         <= 32'd0;
      elapsed_reg       <= 32'd0;
      group_count_reg   <= 2'd0;
      group_lock_reg    <= 1'b0;
      left_reg          <= 4'd0;
      first_out_reg     <= 1'b0;
      alloc_on_reg      <= 1'b0;
      unit_valid_reg    <= 4'd0;
      unit_addr_reg     <= 56'd0;
      drop_pend_reg     <= 1'b0;
      target_count_reg  <= 3'd0;
      status_reg        <= 8'd0;
      data_reg          <= 64'd0;
      internal_reg      <= 1'b0;
      to_sdr_reg        <= 1'b0;
      rep_event_reg     <= 4'd0;
      rep_code_reg      <= 8'd0;
      rep_count_reg     <= 3'd0;
      rep_part_reg      <= 1'b0;
      rep_head_reg      <= 1'b0;
      rep_index_reg     <= 3'd0;
      lev_sent_reg      <= 1'b0;
      prt_sent_reg      <= 1'b0;
      data_got_reg      <= 1'b0;
      phases_out_reg    <= 2'd0;
      suspended_reg     <= 1'b0;
      susp_step_reg     <= SUSP_NONE;
      saved_elapsed_reg <= 32'd0;
      rep_next_reg      <= 1'b0;
      tap_reg           <= 4'd0;
      reselect_reg      <= 1'b0;
      out_change_reg    <= 1'b0;
      offset_step_reg   <= OFFSET_NONE;
      conf_pend_reg     <= 1'b0;
      rep_close_reg     <= 1'b0;
      cache_head_reg    <= 1'b0;
      chain_next_reg    <= 1'b0;
      cache_step_reg    <= 1'b0;
      close_poll_reg    <= 1'b0;
      cache_cmd_reg     <= CACHE_SEQUENTIAL;
      group_read_reg    <= 1'b0;
      cprog_pend_reg    <= 1'b0;
      cprog_tag_reg     <= 9'd0;
      cprog_row_reg     <= 20'd0;
      cprog_left_reg    <= 32'd0;
      cprog_finish_reg  <= 1'b0;
      cprog_event_reg   <= 4'd0;
      cprog_code_reg    <= 8'd0;
      crep_next_reg     <= L_IDLE;
    end else begin
      if (cprog_left_reg != 32'd0) cprog_left_reg <= cprog_left_reg - 32'd1;
      if (conf_ack) conf_pend_reg <= 1'b0;

      if (sibling_grant) reselect_reg <= 1'b1;
      else if (grant && ((state_reg == L_POLL_REQ) || ((state_reg == L_OCMD_REQ) && !out_plain)))
        reselect_reg <= 1'b0;

      phases_out_reg <= phases_out_reg + {1'b0, grant} - {1'b0, done_any};
      // Timers
      if (!timer_zero) timer_reg <= timer_reg - 32'd1;
      if (elapsed_reg != 32'hffff_ffff) elapsed_reg <= elapsed_reg + 32'd1;

      // Units and landed data
      if (ua_grant) begin
        unit_valid_reg[alloc_cw]       <= 1'b1;
        unit_addr_reg[14*alloc_cw+:14] <= ua_addr;
      end
      if (drop_grant) drop_pend_reg <= 1'b0;
      if (mine_data) data_reg[32*data_index+:32] <= land_data;
      if (mine_data && data_last) data_got_reg <= 1'b1;

      case (state_reg)
        L_IDLE, L_GROUP: begin
          rep_index_reg <= 3'd0;
          lev_sent_reg  <= 1'b0;
          prt_sent_reg  <= 1'b0;
          if ((state_reg == L_IDLE) && (internal_reset || internal_sdr)) begin
            internal_reg     <= 1'b1;
            to_sdr_reg       <= internal_sdr;
            target_count_reg <= 3'd0;
            rep_head_reg     <= 1'b0;
            state_reg        <= L_CMD_REQ;
          end else if ((state_reg == L_GROUP) && abort) begin
            rep_close_reg   <= 1'b0;
            rep_event_reg   <= `MNF_EVT_ABORTED;
            rep_code_reg    <= `MNF_ST_ABORTED;
            rep_head_reg    <= 1'b0;
            cprog_event_reg <= `MNF_EVT_ABORTED;
            cprog_code_reg  <= `MNF_ST_ABORTED;
            crep_next_reg   <= L_REPORT;
            state_reg       <= cprog_pend_reg ? L_CREP : L_REPORT;
          end else if (suspended_reg && abort && !next_valid) begin
            // the suspended head is reported once its overlays are gone
            suspended_reg <= 1'b0;
          end else if (op_valid && suspended_reg && !abort && (op_code == `MNF_LOPC_RESUME)) begin
            rep_event_reg <= `MNF_EVT_RESUMED;
            rep_code_reg  <= `MNF_ST_OK;
            rep_close_reg <= 1'b0;
            rep_part_reg  <= 1'b0;
            rep_head_reg  <= 1'b1;
            susp_step_reg <= SUSP_LEAVE;
            state_reg     <= L_SUSP_REQ;
          end else if (op_valid) begin
            left_reg       <= is_param ? 4'b0001 : op_mask;
            // an offset read lands in the buffer at CW0 and takes no unit
            unit_valid_reg <= no_part_op ? op_mask : 4'd0;
            if (offset_op) unit_addr_reg <= {4{op_data[`MNF_LOP_CW0]}};
            if (move_op) begin
              unit_addr_reg <= {
                op_data[`MNF_LOP_CW3],
                op_data[`MNF_LOP_CW2],
                op_data[`MNF_LOP_CW1],
                op_data[`MNF_LOP_CW0]
              };
            end
            if (start_ok && offset_op) offset_step_reg <= OFFSET_SET;
            first_out_reg    <= 1'b1;
            alloc_on_reg     <= 1'b0;
            target_count_reg <= 3'd0;
            data_reg         <= 64'd0;
            data_got_reg     <= 1'b0;
            rep_event_reg    <= start_event;
            rep_code_reg     <= start_code;
            rep_part_reg     <= start_part;
            rep_count_reg    <= start_count;
            rep_head_reg     <= 1'b1;
            rep_close_reg    <= (op_code == `MNF_LOPC_CACHE_END);
            // SUSP clear tells sched that nothing was suspended
            if (overlay_op) status_reg[`MNF_SR_SUSP] <= 1'b0;
            if (start_report) begin
              cache_head_reg <= 1'b0;
              chain_next_reg <= 1'b0;
              state_reg      <= L_REPORT;
              // A staged program answered LUN_FAILED never sends its data,
              // so its units go back to buf before the LUN is released
              if (staged_drop) begin
                drop_pend_reg <= 1'b1;
                unit_addr_reg <= {
                  op_data[`MNF_LOP_CW3],
                  op_data[`MNF_LOP_CW2],
                  op_data[`MNF_LOP_CW1],
                  op_data[`MNF_LOP_CW0]
                };
              end
            end else if (start_ok && is_train) state_reg <= L_TRAIN_WAIT;
            else if (start_ok && cache_head_reg) state_reg <= L_CACHE_WAIT;
            else if (start_ok) state_reg <= L_CMD_REQ;
          end
        end

        L_CMD_REQ: begin
          if (grant) begin
            state_reg <= L_CMD_INFL;
            if (plane_step) group_lock_reg <= 1'b1;
          end
        end

        L_CMD_INFL: begin
          if (mine_done) begin
            elapsed_reg <= 32'd0;
            if ((is_read || is_prog || is_erase) && op_last) group_lock_reg <= 1'b0;
            if ((is_prog || is_erase) && op_last && !internal_reg) conf_pend_reg <= 1'b1;
            if (is_id || is_train) begin
              timer_reg <= {24'd0, t_whr};
              state_reg <= L_OUT_GAP;
            end else if (is_mode && (target_count_reg != 3'd7)) begin
              target_count_reg <= target_count_reg + 3'd1;
              state_reg        <= L_CMD_REQ;
            end else begin
              timer_reg <= {24'd0, t_wb};
              state_reg <= L_WB;
            end
          end
        end

        L_WB: begin
          if (timer_zero) begin
            timer_reg <= array_time;
            state_reg <= L_BUSY;
          end
        end

        L_BUSY: begin
          if (!suspended_reg && next_valid && (next_code == `MNF_LOPC_SUSPEND) &&
              (is_prog || is_erase) && op_last && (susp_step_reg != SUSP_ENTER) &&
              !cache_page && !cprog_pend_reg) begin
            susp_step_reg <= SUSP_ENTER;
            state_reg     <= L_SUSP_REQ;
          end else if (timer_zero || (rb_rise && !is_mode)) begin
            state_reg <= is_mode ? L_MODE_REQ : L_POLL_REQ;
          end
        end

        // Suspend and resume commands
        L_SUSP_REQ: begin
          if (grant) state_reg <= L_SUSP_INFL;
        end

        L_SUSP_INFL: begin
          if (mine_done) begin
            if (susp_step_reg == SUSP_ENTER) begin
              timer_reg <= {24'd0, t_wb};
              state_reg <= L_WB;
            end else begin
              state_reg <= L_REPORT;
            end
          end
        end

        // Status poll
        L_POLL_REQ: begin
          if (grant) state_reg <= L_POLL_INFL;
        end

        L_POLL_INFL: begin
          if (mine_done) begin
            timer_reg <= {24'd0, t_whr};
            state_reg <= L_POLL_GAP;
          end
        end

        L_POLL_GAP: begin
          if (timer_zero) state_reg <= L_STAT_REQ;
        end

        L_STAT_REQ: begin
          if (grant) state_reg <= L_STAT_WAIT;
        end

        L_STAT_WAIT: begin
          if (mine_stat) begin
            status_reg <= sr_byte;
            if (!sr_ready) begin
              if (timed_out) begin
                susp_step_reg    <= SUSP_NONE;
                cache_step_reg   <= 1'b0;
                close_poll_reg   <= 1'b0;
                chain_next_reg   <= 1'b0;
                rep_event_reg    <= `MNF_EVT_TIMEOUT;
                rep_code_reg     <= `MNF_ST_TIMEOUT;
                rep_part_reg     <= !no_part_op;
                rep_count_reg    <= is_read ? head_left : 3'd1;
                rep_head_reg     <= !cprog_finish_reg;
                cprog_finish_reg <= 1'b0;
                cprog_event_reg  <= `MNF_EVT_TIMEOUT;
                cprog_code_reg   <= `MNF_ST_TIMEOUT;
                crep_next_reg    <= L_REPORT;
                state_reg        <= cprog_pend_reg ? L_CREP : L_REPORT;
              end else begin
                timer_reg <= ltim[`MNF_LTIM_POLL];
                state_reg <= cprog_finish_reg ? L_CPROG_WAIT : L_BUSY;
              end
            end else if (cprog_finish_reg) begin
              // last cache page ended without a page behind it
              cprog_finish_reg <= 1'b0;
              cprog_event_reg  <= sr_byte[`MNF_SR_FAIL] ? `MNF_EVT_FAIL : `MNF_EVT_DONE;
              cprog_code_reg   <= sr_byte[`MNF_SR_FAIL] ? `MNF_ST_PROG_FAIL : `MNF_ST_OK;
              crep_next_reg    <= L_IDLE;
              state_reg        <= L_CREP;
            end else if (susp_step_reg == SUSP_ENTER) begin
              rep_event_reg <= `MNF_EVT_SUSPENDED;
              rep_code_reg  <= `MNF_ST_OK;
              rep_part_reg  <= 1'b0;
              rep_head_reg  <= 1'b1;
              rep_next_reg  <= 1'b1;
              state_reg     <= L_REPORT;
            end else if (close_poll_reg) begin
              state_reg <= L_CACHE_REQ;
            end else if (chain_ok && !cache_step_reg) begin
              cache_cmd_reg  <= next_sequential ? CACHE_SEQUENTIAL : CACHE_RANDOM;
              chain_next_reg <= 1'b1;
              state_reg      <= L_CACHE_REQ;
            end else if (is_read && op_last && group_read_reg) begin
              // first plane of the group comes out first
              left_reg       <= first_mask;
              unit_valid_reg <= first_preset ? first_mask : 4'd0;
              unit_addr_reg  <= first_units;
              alloc_on_reg   <= 1'b1;
              state_reg      <= L_ALLOC;
            end else if ((is_read && op_last) || is_param) begin
              cache_step_reg <= 1'b0;
              alloc_on_reg   <= 1'b1;
              state_reg      <= L_ALLOC;
            end else if (is_getf) begin
              state_reg <= L_OCMD_REQ;
            end else if (offset_step_reg == OFFSET_SET) begin
              offset_step_reg <= OFFSET_READ;
              state_reg       <= L_CMD_REQ;
            end else if (plane_step) begin
              group_count_reg <= group_count_reg + 2'd1;
              if (is_read) group_read_reg <= 1'b1;
              state_reg <= L_GROUP;
            end else if (cache_page) begin
              // RDY is back, so the page before this one has left the array
              // and FAILC is its result
              cprog_event_reg <= sr_byte[`MNF_SR_FAILC] ? `MNF_EVT_FAIL : `MNF_EVT_DONE;
              cprog_code_reg  <= sr_byte[`MNF_SR_FAILC] ? `MNF_ST_PROG_FAIL : `MNF_ST_OK;
              crep_next_reg   <= L_CPUSH;
              state_reg       <= cprog_pend_reg ? L_CREP : L_CPUSH;
            end else begin
              rep_event_reg <= ((is_prog || is_erase) && sr_byte[`MNF_SR_FAIL]) ?
                               `MNF_EVT_FAIL : `MNF_EVT_DONE;
              rep_code_reg  <= !sr_byte[`MNF_SR_FAIL] ? `MNF_ST_OK :
                               is_prog ? `MNF_ST_PROG_FAIL :
                               is_erase ? `MNF_ST_ERASE_FAIL : `MNF_ST_OK;
              cprog_event_reg <= sr_byte[`MNF_SR_FAILC] ? `MNF_EVT_FAIL : `MNF_EVT_DONE;
              cprog_code_reg <= sr_byte[`MNF_SR_FAILC] ? `MNF_ST_PROG_FAIL : `MNF_ST_OK;
              crep_next_reg <= L_REPORT;
              state_reg <= cprog_pend_reg ? L_CREP : L_REPORT;
            end
          end
        end

        // Cache program steps
        L_CREP: begin
          if (rep_ack) lev_sent_reg <= 1'b1;
          if (prt_ack) prt_sent_reg <= 1'b1;
          if (crep_done) begin
            lev_sent_reg   <= 1'b0;
            prt_sent_reg   <= 1'b0;
            cprog_pend_reg <= 1'b0;
            state_reg      <= crep_next_reg;
          end
        end

        L_CPUSH: begin
          cprog_pend_reg <= 1'b1;
          cprog_tag_reg  <= op_tag;
          cprog_row_reg  <= op_row;
          cprog_left_reg <= ltim[`MNF_LTIM_TPROG];
          timer_reg      <= ltim[`MNF_LTIM_TPROG];
          state_reg      <= L_CPROG_WAIT;
        end

        // Only a program may follow a cache page at once. Anything else
        // waits until the page has left the array.
        L_CPROG_WAIT: begin
          if (head_valid && (head_data[`MNF_LOP_OP] == `MNF_LOPC_PROGRAM) && !failed) begin
            state_reg <= L_IDLE;
          end else if (timer_zero || rb_rise) begin
            cprog_finish_reg <= 1'b1;
            state_reg        <= L_POLL_REQ;
          end
        end

        // Cache read steps
        L_CACHE_WAIT: begin
          if (next_cache_read) begin
            cache_cmd_reg  <= next_sequential ? CACHE_SEQUENTIAL : CACHE_RANDOM;
            chain_next_reg <= 1'b1;
            state_reg      <= L_CACHE_REQ;
          end else if (next_valid) begin
            cache_cmd_reg <= CACHE_CLOSE;
            state_reg     <= L_CACHE_REQ;
          end
        end

        L_CACHE_REQ: begin
          if (close_blocked) begin
            close_poll_reg <= 1'b1;
            state_reg      <= L_POLL_REQ;
          end else if (grant) begin
            close_poll_reg <= 1'b0;
            state_reg      <= L_CACHE_INFL;
          end
        end

        L_CACHE_INFL: begin
          if (mine_done) begin
            elapsed_reg    <= 32'd0;
            cache_step_reg <= 1'b1;
            timer_reg      <= {24'd0, t_wb};
            state_reg      <= L_WB;
          end
        end

        // Data output
        L_ALLOC: begin
          if (unit_valid_reg[next_cw]) state_reg <= L_OCMD_REQ;
        end

        L_OCMD_REQ: begin
          if (grant) begin
            out_change_reg <= !out_plain;
            state_reg      <= L_OCMD_INFL;
          end
        end

        L_OCMD_INFL: begin
          if (mine_done) begin
            timer_reg <= {24'd0, !out_change_reg ? t_out : first_out_reg ? t_out_change : t_ccs};
            state_reg <= L_OUT_GAP;
          end
        end

        L_OUT_GAP: begin
          if (timer_zero) state_reg <= L_OUT_REQ;
        end

        L_OUT_REQ: begin
          if (grant) begin
            first_out_reg <= 1'b0;
            if (is_read) begin
              left_reg       <= left_reg & ~chain;
              unit_valid_reg <= (unit_valid_reg | ({4{ua_grant}} & (4'd1 << alloc_cw))) & ~chain;
            end
            state_reg <= L_OUT_INFL;
          end
        end

        L_OUT_INFL: begin
          if (mine_done) begin
            rep_event_reg <= `MNF_EVT_DONE;
            rep_code_reg  <= `MNF_ST_OK;
            if (is_read && (left_reg != 4'd0)) begin
              state_reg <= L_ALLOC;
            end else if (is_read && out_stored) begin
              // next plane of the group
              left_reg       <= after_mask;
              unit_valid_reg <= after_preset ? after_mask : 4'd0;
              unit_addr_reg  <= after_units;
              first_out_reg  <= 1'b1;
              state_reg      <= L_ALLOC;
            end else if (is_read && offset_op) begin
              // default offset back before the LUN is released
              alloc_on_reg    <= 1'b0;
              rep_part_reg    <= 1'b0;
              offset_step_reg <= OFFSET_RESTORE;
              state_reg       <= L_CMD_REQ;
            end else if (is_read || is_param) begin
              // buf reports read and parameter page parts after their DMA
              alloc_on_reg <= 1'b0;
              rep_part_reg <= 1'b0;
              state_reg    <= L_REPORT;
            end else begin
              state_reg <= L_DATA_WAIT;
            end
          end
        end

        // Feature and ID bytes may land before the phase end is seen
        L_DATA_WAIT: begin
          if (data_got_reg) state_reg <= is_train ? L_TRAIN_STEP : L_REPORT;
        end

        // Read DQ training, one pattern read per tap
        L_TRAIN_WAIT: begin
          if (train_go) begin
            tap_reg   <= 4'd0;
            state_reg <= L_CMD_REQ;
          end
        end

        L_TRAIN_STEP: begin
          data_got_reg <= 1'b0;
          if (tap_reg == TRAIN_LAST_TAP) begin
            state_reg <= L_TRAIN_END;
          end else begin
            tap_reg   <= tap_reg + 4'd1;
            state_reg <= L_CMD_REQ;
          end
        end

        L_TRAIN_END: begin
          data_reg      <= {24'd0, train_found, train_taps};
          rep_event_reg <= `MNF_EVT_DONE;
          rep_code_reg  <= `MNF_ST_OK;
          state_reg     <= L_REPORT;
        end

        // Mode switch
        L_MODE_REQ: begin
          if (grant) state_reg <= L_MODE_INFL;
        end

        L_MODE_INFL: begin
          if (mine_done) begin
            rep_event_reg <= `MNF_EVT_DONE;
            rep_code_reg  <= `MNF_ST_OK;
            state_reg     <= L_REPORT;
          end
        end

        // Events and parts, group members first
        L_REPORT: begin
          if (rep_active) begin
            if (rep_ack) lev_sent_reg <= 1'b1;
            if (prt_ack) prt_sent_reg <= 1'b1;
            if (lev_done && prt_done) begin
              rep_index_reg <= rep_index_reg + 3'd1;
              lev_sent_reg  <= 1'b0;
              prt_sent_reg  <= 1'b0;
            end
          end else if (rep_next_reg) begin
            // suspended: the head keeps its place and the reads run on the second entry
            suspended_reg     <= 1'b1;
            saved_elapsed_reg <= elapsed_reg;
            susp_step_reg     <= SUSP_NONE;
            rep_next_reg      <= 1'b0;
            state_reg         <= L_IDLE;
          end else if (susp_step_reg == SUSP_LEAVE) begin
            // back to the resumed head, whose own report is still to come
            rep_index_reg <= 3'd0;
            rep_part_reg  <= 1'b1;
            rep_count_reg <= 3'd1;
            suspended_reg <= 1'b0;
            elapsed_reg   <= saved_elapsed_reg;
            susp_step_reg <= SUSP_RESUMED;
            timer_reg     <= {24'd0, t_wb};
            state_reg     <= L_WB;
          end else if (!drop_pend_reg) begin
            if (!suspended_reg) begin
              group_count_reg <= 2'd0;
              group_lock_reg  <= 1'b0;
              group_read_reg  <= 1'b0;
              susp_step_reg   <= SUSP_NONE;
              cache_head_reg  <= chain_next_reg;
              chain_next_reg  <= 1'b0;
            end else if (abort) begin
              suspended_reg <= 1'b0;
            end
            alloc_on_reg    <= 1'b0;
            internal_reg    <= 1'b0;
            to_sdr_reg      <= 1'b0;
            offset_step_reg <= OFFSET_NONE;
            state_reg       <= L_IDLE;
          end
        end

        default: state_reg <= L_IDLE;
      endcase

      // Channel reset takes every waiting operation out of the sequence
      if (abort_now) begin
        susp_step_reg    <= SUSP_NONE;
        cache_head_reg   <= 1'b0;
        chain_next_reg   <= 1'b0;
        cache_step_reg   <= 1'b0;
        close_poll_reg   <= 1'b0;
        rep_next_reg     <= 1'b0;
        rep_event_reg    <= `MNF_EVT_ABORTED;
        rep_code_reg     <= `MNF_ST_ABORTED;
        rep_part_reg     <= start_part;
        rep_count_reg    <= is_read ? head_left : 3'd1;
        offset_step_reg  <= OFFSET_NONE;
        rep_head_reg     <= op_valid;
        rep_index_reg    <= 3'd0;
        lev_sent_reg     <= 1'b0;
        prt_sent_reg     <= 1'b0;
        cprog_finish_reg <= 1'b0;
        cprog_event_reg  <= `MNF_EVT_ABORTED;
        cprog_code_reg   <= `MNF_ST_ABORTED;
        crep_next_reg    <= L_REPORT;
        state_reg        <= cprog_pend_reg ? L_CREP : L_REPORT;
      end
    end
  end

  assign fail_set = (state_reg == L_STAT_WAIT) && mine_stat && !sr_ready && timed_out;
  assign target_clear = (state_reg == L_STAT_WAIT) && mine_stat && sr_ready &&
                        (op_code == `MNF_LOPC_RESET);
  assign busy = (state_reg != L_IDLE) || head_valid || next_valid;
  // From its first Set Features on, a mode switch is not aborted
  assign mode_open = is_mode && !internal_reg && (state_reg != L_IDLE) && (state_reg != L_REPORT) &&
                     !((state_reg == L_CMD_REQ) && (target_count_reg == 3'd0));

  assign train_sweep = is_train && (state_reg != L_IDLE) && (state_reg != L_TRAIN_WAIT) &&
                       (state_reg != L_REPORT);
  assign train_wait = (state_reg == L_TRAIN_WAIT);
  assign train_tap = tap_reg;
  assign train_step = (state_reg == L_TRAIN_STEP);
  assign train_sample = data_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Target and LUN are fixed by the queue, and the other timing fields are mnf_if's
  wire unused_ok = ^{op_data[`MNF_LOP_TGT], next_mask[3],
                    op_data[`MNF_LOP_LUNSEL], tim[127:80], tim[55:48], tim[39:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
