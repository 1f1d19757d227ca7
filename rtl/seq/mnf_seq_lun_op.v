`include "mnf_defs.vh"
`include "mnf_seq_lun.vh"

// Decode of the operation a LUN context runs, its array time and its dispatch
module mnf_seq_lun_op (
    // operation in hand and the entry behind the head
    input wire [147:0] op_data,
    input wire         next_valid,
    input wire [147:0] next_data,

    // context state
    input wire       internal,
    input wire       to_sdr,
    input wire [1:0] offset_step,
    input wire       suspended,
    input wire [1:0] susp_step,
    input wire       group_read,
    input wire       cache_step,
    input wire       cprog_pend,
    input wire [31:0] cprog_left,
    input wire [31:0] resume_wait,
    input wire       abort,
    input wire       failed,

    // configuration
    input wire [ `MNF_TIM_W-1:0] tim,
    input wire [`MNF_LTIM_W-1:0] ltim,

    // operation fields and kind
    output wire [ 3:0] op_code,
    output wire [ 8:0] op_tag,
    output wire [19:0] op_row,
    output wire [ 3:0] op_mask,
    output wire        op_last,
    output wire [55:0] op_units,
    output wire [ 1:0] first_cw,
    output wire [ 2:0] mask_count,
    output wire        offset_op,
    output wire        move_op,
    output wire        no_part_op,
    output wire        copyback_read,
    output wire        copyback_prog,
    output wire        is_read,
    output wire        is_prog,
    output wire        is_erase,
    output wire        is_param,
    output wire        is_id,
    output wire        is_mode,
    output wire        is_train,
    output wire        is_getf,
    output wire        is_lun_level,
    output wire        read_like,
    output wire        plane_step,
    output wire        cache_page,
    output wire        overlay_op,

    // cache read behind the head
    output wire [ 3:0] next_code,
    output wire [19:0] next_row,
    output wire [ 1:0] next_first_cw,
    output wire        next_cache_read,
    output wire        chain_ok,
    output wire        next_sequential,

    // waits
    output wire [ 7:0] t_whr,
    output wire [ 7:0] t_ccs,
    output wire [ 7:0] t_wb,
    output wire [ 7:0] t_out,
    output wire [ 7:0] t_out_change,
    output reg  [31:0] array_time,

    // dispatch at the head
    output reg        start_ok,
    output reg        start_report,
    output reg  [3:0] start_event,
    output reg  [7:0] start_code,
    output reg        start_part,
    output reg  [2:0] start_count,
    output wire       staged_drop
);

  // Operation kind
  // An offset read of recovery runs as LUN Set Features, the read, and LUN
  // Set Features again. The source read of a move lands in its relocation
  // slot and sends no part.
  assign op_tag = op_data[`MNF_LOP_TAG];
  assign offset_op = (op_data[`MNF_LOP_OP] == `MNF_LOPC_READ) && (op_data[`MNF_LOP_LEVEL] != 4'd0);
  assign move_op = (op_data[`MNF_LOP_OP] == `MNF_LOPC_READ) && (op_data[`MNF_LOP_LEVEL] == 4'd0) &&
                   (op_data[`MNF_LOP_PURPOSE] == `MNF_PURP_MOVE);
  assign no_part_op = offset_op || move_op;
  assign copyback_read = move_op && op_data[`MNF_LOP_COPYBACK];
  assign copyback_prog = (op_data[`MNF_LOP_OP] == `MNF_LOPC_PROGRAM) && op_data[`MNF_LOP_COPYBACK];

  wire offset_feat = (offset_step == `MNF_OFFSET_SET) || (offset_step == `MNF_OFFSET_RESTORE);
  // The restore that a context owes after a cut-short offset read runs as
  // an internal step with the offset step set
  assign op_code = offset_feat ? `MNF_LOPC_LSET_FEAT :
                   internal ? (to_sdr ? `MNF_LOPC_MODE_SW : `MNF_LOPC_RESET) : op_data[`MNF_LOP_OP];
  assign op_row = op_data[`MNF_LOP_ROW];
  assign op_mask = op_data[`MNF_LOP_CWMASK];
  assign op_last = op_data[`MNF_LOP_LAST];
  wire op_cache = op_data[`MNF_LOP_CACHE];

  assign op_units = {
    op_data[`MNF_LOP_CW3], op_data[`MNF_LOP_CW2], op_data[`MNF_LOP_CW1], op_data[`MNF_LOP_CW0]
  };
  assign first_cw = op_mask[0] ? 2'd0 : op_mask[1] ? 2'd1 : op_mask[2] ? 2'd2 : 2'd3;
  assign mask_count = {2'd0, op_mask[0]} + {2'd0, op_mask[1]} + {2'd0, op_mask[2]} +
                      {2'd0, op_mask[3]};

  assign is_read = (op_code == `MNF_LOPC_READ);
  assign is_prog = (op_code == `MNF_LOPC_PROGRAM);
  assign is_erase = (op_code == `MNF_LOPC_ERASE);
  assign is_param = (op_code == `MNF_LOPC_PARAM);
  assign is_id = (op_code == `MNF_LOPC_READ_ID);
  assign is_mode = (op_code == `MNF_LOPC_MODE_SW);
  assign is_train = (op_code == `MNF_LOPC_TRAIN);
  assign is_getf = (op_code == `MNF_LOPC_GET_FEAT) || (op_code == `MNF_LOPC_LGET_FEAT);
  assign is_lun_level = is_read || is_prog || is_erase ||
                        (op_code == `MNF_LOPC_LSET_FEAT) || (op_code == `MNF_LOPC_LGET_FEAT);
  assign read_like = is_read || is_param || is_getf;
  assign plane_step = (is_read || is_prog || is_erase) && !op_last;
  assign overlay_op = (op_code == `MNF_LOPC_SUSPEND) || (op_code == `MNF_LOPC_RESUME);

  // A copy-back program is always confirmed with 10h, whatever its CACHE flag
  assign cache_page = is_prog && op_cache && op_last && !internal && !copyback_prog;

  // Cache read behind the head
  // The sequential form (31h alone) takes the next row on the LUN the die
  // selected last, so it is used only while no other LUN of the target has
  // had a phase since our own.
  wire [3:0] next_mask = next_data[`MNF_LOP_CWMASK];
  assign next_code = next_data[`MNF_LOP_OP];
  assign next_row = next_data[`MNF_LOP_ROW];
  assign next_first_cw = next_mask[0] ? 2'd0 : next_mask[1] ? 2'd1 : next_mask[2] ? 2'd2 : 2'd3;
  assign next_cache_read = next_valid && (next_code == `MNF_LOPC_READ) && next_data[`MNF_LOP_CACHE] &&
                           (next_data[`MNF_LOP_LEVEL] == 4'd0);
  assign chain_ok = is_read && op_last && !offset_op && !copyback_read && !suspended && !internal &&
                    !group_read && (susp_step == `MNF_SUSP_NONE) && next_cache_read;
  assign next_sequential = (next_row == op_row + 20'd1) && (op_row[7:0] != 8'hff) && next_mask[0];

  // Waits
  wire [7:0] t_rr = tim[`MNF_TIM_TRR];
  assign t_whr = tim[`MNF_TIM_TWHR];
  assign t_ccs = tim[`MNF_TIM_TCCS];
  assign t_wb = tim[`MNF_TIM_TWB];
  assign t_out = (t_whr > t_rr) ? t_whr : t_rr;
  assign t_out_change = (t_out > t_ccs) ? t_out : t_ccs;

  always @* begin
    case (op_code)
      `MNF_LOPC_READ: array_time = op_last ? ltim[`MNF_LTIM_TR] : 32'd0;
      `MNF_LOPC_PARAM: array_time = ltim[`MNF_LTIM_TR];
      `MNF_LOPC_PROGRAM: begin
        array_time = op_last ? ltim[`MNF_LTIM_TPROG] : 32'd0;
        // Behind a cache page in the array, RDY waits for that page to end
        if (cache_page) array_time = cprog_pend ? cprog_left : ltim[`MNF_LTIM_POLL];
        else if (op_last && cprog_pend) array_time = cprog_left + ltim[`MNF_LTIM_TPROG];
      end
      `MNF_LOPC_ERASE: array_time = op_last ? ltim[`MNF_LTIM_TBERS] : 32'd0;
      `MNF_LOPC_RESET: array_time = ltim[`MNF_LTIM_TRST];
      `MNF_LOPC_MODE_SW: array_time = ltim[`MNF_LTIM_TITC];
      default: array_time = ltim[`MNF_LTIM_TFEAT];
    endcase

    // Entering a suspend is polled at once, a resumed operation after the
    // rest of its array time
    if (susp_step == `MNF_SUSP_ENTER) array_time = 32'd0;
    if (susp_step == `MNF_SUSP_RESUMED) array_time = resume_wait;

    // the die is busy only for the cache register move, and its R/B_n rise cuts this short
    if (cache_step) array_time = ltim[`MNF_LTIM_POLL];
  end

  // Dispatch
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

  assign staged_drop = !abort && failed && (op_code == `MNF_LOPC_PROGRAM) && op_data[`MNF_LOP_STAGED];

  /* verilator lint_off UNUSEDSIGNAL */
  // The context reads the other operation fields and the timeout, and the
  // other timing fields are mnf_if's
  wire unused_ok = ^{op_data, next_data, next_mask[3], ltim[`MNF_LTIM_TIMEOUT], tim[127:80], tim[55:48],
                    tim[39:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
