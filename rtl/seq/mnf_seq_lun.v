`include "mnf_defs.vh"
`include "mnf_seq_phase.vh"
`include "mnf_seq_lun.vh"

// LUN context of the channel sequencer
//
// One context runs the ONFI sequence of the operation at the head of its
// LUN's queue as a chain of short bus phases, asking the phase arbiter for
// each one and waiting on its own timers between them (tWB, the array time,
// poll intervals, tWHR, tRR and tCCS), so the bus is free for the other LUNs
// meanwhile. Here we keep the read, program and erase steps, the units of
// read data and the reports, and the cache and suspend state sit in their own
// modules beside the decode of the operation.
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
    // target-wide commands
    input  wire                    sibling_wide,
    output wire                    wide_wait,
    output wire                    fresh_start,
    output wire                    at_rest,
    output wire                    param_early,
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
    input  wire                    restore_go,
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

  localparam [3:0] TRAIN_LAST_TAP = 4'd15;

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
  reg [3:0] tap_reg;
  reg reselect_reg;
  reg out_change_reg;
  reg [1:0] offset_step_reg;
  reg restore_pend_reg;
  reg [7:0] restore_faddr_reg;
  reg [31:0] restore_fdef_reg;
  reg conf_pend_reg;
  reg rep_close_reg;
  reg group_read_reg;
  reg [5:0] crep_next_reg;

  // Cache read and cache program state
  wire cache_head;
  wire cache_step;
  wire chain_next;
  wire close_poll;
  wire [1:0] cache_cmd;
  wire cprog_pend;
  wire [8:0] cprog_tag;
  wire cprog_more;
  wire [26:0] group_tags;
  wire [19:0] cprog_row;
  wire [31:0] cprog_left;
  wire cprog_finish;
  wire cprog_resumed;
  wire [3:0] cprog_event;
  wire [7:0] cprog_code;

  // Suspend state
  wire suspend_start;
  wire suspended;
  wire [1:0] susp_step;
  wire [31:0] saved_elapsed;
  wire [31:0] resume_wait;
  wire rep_next;
  wire cache_susp_reg;
  wire susp_enter = (susp_step == `MNF_SUSP_ENTER);
  wire susp_leave = (susp_step == `MNF_SUSP_LEAVE);
  // The flag clears a cycle after the page's report, so it is gated here
  wire cache_susp = cache_susp_reg && cprog_pend;
  // cache page suspended on the die, reads and the RESUME run at the head
  wire cache_on = cache_susp && (susp_step == `MNF_SUSP_NONE);

  // While the head is suspended, the context runs the second entry
  wire op_valid = suspended ? next_valid : head_valid;
  wire [147:0] op_data = suspended ? next_data : head_data;

  // Operation in hand
  wire [3:0] op_code;
  wire [8:0] op_tag;
  wire [19:0] op_row;
  wire [3:0] op_mask;
  wire op_last;
  wire [55:0] op_units;
  wire [1:0] first_cw;
  wire [2:0] mask_count;
  wire offset_op;
  wire move_op;
  wire no_part_op;
  wire copyback_read;
  wire copyback_prog;
  wire is_read;
  wire is_prog;
  wire is_erase;
  wire is_param;
  wire is_id;
  wire is_mode;
  wire is_train;
  wire is_getf;
  wire is_lun_level;
  wire read_like;
  wire plane_step;
  wire cache_page;
  wire overlay_op;
  wire [3:0] next_code;
  wire [19:0] next_row;
  wire [1:0] next_first_cw;
  wire next_cache_read;
  wire chain_ok;
  wire next_sequential;
  wire [7:0] t_whr;
  wire [7:0] t_ccs;
  wire [7:0] t_wb;
  wire [7:0] t_out;
  wire [7:0] t_out_change;
  wire [31:0] array_time;
  wire start_ok;
  wire start_report;
  wire [3:0] start_event;
  wire [7:0] start_code;
  wire start_part;
  wire [2:0] start_count;
  wire staged_drop;

  mnf_seq_lun_op u_op (
      .op_data        (op_data),
      .next_valid     (next_valid),
      .next_data      (next_data),
      .internal       (internal_reg),
      .to_sdr         (to_sdr_reg),
      .offset_step    (offset_step_reg),
      .suspended      (suspended),
      .susp_step      (susp_step),
      .group_read     (group_read_reg),
      .cache_step     (cache_step),
      .cprog_pend     (cprog_pend),
      .cprog_left     (cprog_left),
      .resume_wait    (resume_wait),
      .abort          (abort),
      .failed         (failed),
      .tim            (tim),
      .ltim           (ltim),
      .op_code        (op_code),
      .op_tag         (op_tag),
      .op_row         (op_row),
      .op_mask        (op_mask),
      .op_last        (op_last),
      .op_units       (op_units),
      .first_cw       (first_cw),
      .mask_count     (mask_count),
      .offset_op      (offset_op),
      .move_op        (move_op),
      .no_part_op     (no_part_op),
      .copyback_read  (copyback_read),
      .copyback_prog  (copyback_prog),
      .is_read        (is_read),
      .is_prog        (is_prog),
      .is_erase       (is_erase),
      .is_param       (is_param),
      .is_id          (is_id),
      .is_mode        (is_mode),
      .is_train       (is_train),
      .is_getf        (is_getf),
      .is_lun_level   (is_lun_level),
      .read_like      (read_like),
      .plane_step     (plane_step),
      .cache_page     (cache_page),
      .overlay_op     (overlay_op),
      .next_code      (next_code),
      .next_row       (next_row),
      .next_first_cw  (next_first_cw),
      .next_cache_read(next_cache_read),
      .chain_ok       (chain_ok),
      .next_sequential(next_sequential),
      .t_whr          (t_whr),
      .t_ccs          (t_ccs),
      .t_wb           (t_wb),
      .t_out          (t_out),
      .t_out_change   (t_out_change),
      .array_time     (array_time),
      .start_ok       (start_ok),
      .start_report   (start_report),
      .start_event    (start_event),
      .start_code     (start_code),
      .start_part     (start_part),
      .start_count    (start_count),
      .staged_drop    (staged_drop)
  );

  wire cache_sequential = (cache_cmd == `MNF_CACHE_SEQUENTIAL) && !reselect_reg;
  wire cache_close = (cache_cmd == `MNF_CACHE_CLOSE);

  // Codeword bookkeeping
  wire [3:0] need_units = left_reg & ~unit_valid_reg;
  wire [3:0] have = left_reg & unit_valid_reg;
  wire [1:0] next_cw = left_reg[0] ? 2'd0 : left_reg[1] ? 2'd1 : left_reg[2] ? 2'd2 : 2'd3;
  wire [1:0] alloc_cw = need_units[0] ? 2'd0 : need_units[1] ? 2'd1 : need_units[2] ? 2'd2 : 2'd3;
  wire [2:0] left_count = {2'd0, left_reg[0]} + {2'd0, left_reg[1]} + {2'd0, left_reg[2]} +
                          {2'd0, left_reg[3]};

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
                  (cprog_finish ? sr_byte[`MNF_SR_ARDY] :
                   (read_like || plane_step || cache_page || sr_byte[`MNF_SR_ARDY]));
  wire timed_out = (elapsed_reg >= ltim[`MNF_LTIM_TIMEOUT]);

  // The other LUN of the target may have taken the die's LUN selection
  // since our poll, and a plain 00h would then return its data. The first
  // output of a read goes through 06h-E0h with our row in that case.
  // After a 35h the page register is always selected again with 06h-E0h.
  wire out_plain = first_out_reg && !(is_read && (reselect_reg || group_read_reg || copyback_read));

  // A parameter page read takes its unit before it asks for ECh, because
  // from ECh to its report the other LUN is kept off the die, and a staged
  // page held there would keep the units it needs. Until the unit comes it
  // counts as at rest and holds nobody back.
  assign param_early = (state_reg == L_CMD_REQ) && is_param && !internal_reg;
  wire param_unit_wait = param_early && !unit_valid_reg[0];

  // Phase requests
  wire close_blocked = cache_close && reselect_reg;
  assign req = ((state_reg == L_CMD_REQ) && !param_unit_wait) || (state_reg == L_POLL_REQ) ||
               (state_reg == L_SUSP_REQ) || (state_reg == L_STAT_REQ) || (state_reg == L_OCMD_REQ) ||
               (state_reg == L_OUT_REQ) || (state_reg == L_MODE_REQ) ||
               ((state_reg == L_CACHE_REQ) && !close_blocked);
  assign req_pair = (state_reg == L_STAT_REQ) || (state_reg == L_OUT_REQ);
  // Feature, parameter page and ID bytes cannot be re-selected with 06h-E0h,
  // and a target-wide command makes the whole target busy, so the other LUN
  // of the target is kept off the die from the command to its report. Not in
  // L_CMD_REQ, where both LUNs could then wait.
  wire target_wide = (op_code == `MNF_LOPC_GET_FEAT) || (op_code == `MNF_LOPC_SET_FEAT) ||
                     is_param || is_id;
  wire target_bytes = (is_getf || target_wide) && (state_reg != L_IDLE) &&
                      (state_reg != L_CMD_REQ) && (state_reg != L_REPORT);
  // 3Fh has no address, so after the poll that selects us the other LUN is
  // kept off the die until the 3Fh is granted. The lock starts with our own
  // poll grant, so the other LUN cannot be holding one.
  wire close_lock = close_poll && ((state_reg == L_STAT_WAIT) || (state_reg == L_CACHE_REQ));
  assign lock = group_lock_reg || (state_reg == L_POLL_INFL) || (state_reg == L_POLL_GAP) ||
                (state_reg == L_STAT_REQ) || (state_reg == L_OCMD_INFL) ||
                (state_reg == L_OUT_GAP) || (state_reg == L_OUT_REQ) || target_bytes ||
                (is_train && (state_reg == L_CMD_INFL)) || close_lock;

  // Target-wide commands
  // mnf_seq sends a waiting target-wide command only when the other LUN of
  // the target is at rest or held at the first command of its next
  // operation. Meanwhile that LUN closes a cache chain at its next step and
  // ends a cache program chain with the page in the die.
  assign wide_wait = (state_reg == L_CMD_REQ) && target_wide && !internal_reg && !param_unit_wait;
  assign fresh_start = (state_reg == L_CMD_REQ) && !target_wide && !internal_reg && !is_mode &&
                       !is_train && !suspended && !cprog_pend && (group_count_reg == 2'd0) &&
                       !group_lock_reg && ((offset_step_reg == `MNF_OFFSET_NONE) ||
                                           (offset_step_reg == `MNF_OFFSET_SET));
  // A plain read that is only reading out leaves the array idle, and its
  // next output goes through 06h-E0h after the other LUN's command.
  wire read_out = (state_reg == L_ALLOC) || (state_reg == L_OCMD_REQ) || (state_reg == L_OCMD_INFL) ||
                  (state_reg == L_OUT_GAP) || (state_reg == L_OUT_REQ) || (state_reg == L_OUT_INFL);
  assign at_rest = (((state_reg == L_IDLE) || (read_out && is_read) || param_unit_wait) && !suspended &&
                    !cprog_pend && !cache_head && !chain_next) || (state_reg == L_TRAIN_WAIT);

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
      .offset_restore  (offset_step_reg == `MNF_OFFSET_RESTORE),
      .restore_faddr   (restore_faddr_reg),
      .restore_fdef    (restore_fdef_reg),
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
      .cache_close     (cache_close),
      .cache_sequential(cache_sequential),
      .next_row        (next_row),
      .next_first_cw   (next_first_cw),
      .cprog_finish    (cprog_finish || (cache_susp && susp_enter)),
      .cprog_row       (cprog_row),
      .susp_enter      (susp_enter),
      .head_row        (cache_susp ? cprog_row : head_data[`MNF_LOP_ROW]),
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
      .group_hidden(suspended || susp_enter),
      .group_count (group_count_reg),
      .group_read  (group_read_reg),
      .rep_index   (rep_index_reg),
      .head_tag    (rep_next ? next_data[`MNF_LOP_TAG] : op_tag),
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
      .cprog_tag   (cprog_tag),
      .cprog_event (cprog_event),
      .cprog_code  (cprog_code),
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

  assign drop_req   = drop_pend_reg;
  assign drop_units = unit_addr_reg;

  // Steps at the head
  wire waiting = (state_reg == L_IDLE) || (state_reg == L_GROUP);
  wire take_internal = (state_reg == L_IDLE) && (internal_reset || internal_sdr);
  wire group_abort = (state_reg == L_GROUP) && abort;

  // Offset restore owed
  // The die keeps its read offset across FFh, so a LUN whose offset Set
  // Features went out without the matching restore gets the restore before
  // anything else of its own. A failed LUN waits for the Reset that clears
  // it, and a cache page in the array is left to finish first.
  wire restoring = internal_reg && (offset_step_reg == `MNF_OFFSET_RESTORE);
  wire take_restore = (state_reg == L_IDLE) && restore_pend_reg && restore_go && !failed && !cprog_pend &&
                      !take_internal;
  wire head_free = waiting && !take_internal && !group_abort && !take_restore;
  wire release_suspended = head_free && suspended && abort && !next_valid;
  wire take_resume = head_free && !release_suspended && op_valid && (suspended || cache_on) && !abort &&
                     (op_code == `MNF_LOPC_RESUME);
  wire take_op = head_free && !release_suspended && !take_resume && op_valid;
  wire answer_now = take_op && start_report;

  // Status verdicts, in order of precedence
  wire read_end = is_read && op_last;
  wire stat_seen = (state_reg == L_STAT_WAIT) && mine_stat;
  wire stat_timeout = stat_seen && !sr_ready && timed_out;
  wire stat_repoll = stat_seen && !sr_ready && !timed_out;
  wire stat_ready = stat_seen && sr_ready;
  wire stat_cprog_end = stat_ready && cprog_finish;
  wire stat_suspended = stat_ready && !cprog_finish && susp_enter;
  wire stat_close = stat_ready && !cprog_finish && !susp_enter && close_poll;
  wire chain_go = chain_ok && !cache_step && !sibling_wide;
  wire stat_chain = stat_ready && !cprog_finish && !susp_enter && !close_poll && chain_go;
  wire stat_done = stat_ready && !cprog_finish && !susp_enter && !close_poll && !chain_go;
  wire stat_group_out = stat_done && read_end && group_read_reg;
  wire stat_read_out = stat_done && ((read_end && !group_read_reg) || is_param);
  wire stat_no_data = stat_done && !read_end && !is_param && !is_getf;
  wire stat_offset = stat_no_data && (offset_step_reg == `MNF_OFFSET_SET);
  wire stat_array = stat_no_data && (offset_step_reg != `MNF_OFFSET_SET);
  wire stat_plane = stat_array && plane_step;
  wire stat_cache_page = stat_array && !plane_step && cache_page;
  wire stat_final = stat_array && !plane_step && !cache_page;

  // Cache steps
  wire wait_chain = (state_reg == L_CACHE_WAIT) && next_cache_read && !sibling_wide;
  wire wait_close = (state_reg == L_CACHE_WAIT) && (sibling_wide || (!next_cache_read && next_valid));
  wire close_repoll = (state_reg == L_CACHE_REQ) && close_blocked;
  wire close_granted = (state_reg == L_CACHE_REQ) && !close_blocked && grant;
  wire cache_confirmed = (state_reg == L_CACHE_INFL) && mine_done;
  // A cache group is reported one plane at a time, its last plane at the end
  wire crep_step = (state_reg == L_CREP) && crep_done;
  wire cprog_reported = crep_step && !cprog_more;
  // Only a program may follow a cache page at once. Anything else waits
  // until the page has left the array.
  wire next_program = head_valid && (head_data[`MNF_LOP_OP] == `MNF_LOPC_PROGRAM) && !failed && !cprog_resumed &&
                      !sibling_wide;
  // A SUSPEND that reaches the head while the page is in the array acts on
  // that page, whose cache register is empty by then
  wire cache_susp_start = (state_reg == L_CPROG_WAIT) && cprog_pend && !cache_susp && !abort &&
                          head_valid && (head_data[`MNF_LOP_OP] == `MNF_LOPC_SUSPEND);
  wire cprog_poll = (state_reg == L_CPROG_WAIT) && !next_program && !cache_susp_start &&
                    (timer_zero || rb_rise);
  // A channel reset while the page is suspended and the queue is empty
  wire cprog_abort = (state_reg == L_IDLE) && cache_susp && abort && !op_valid;
  // After the page's own report, a SUSPEND or RESUME in hand goes back to
  // the head to be answered there, so its tag gets no second final event
  wire [5:0] crep_after = (cache_susp && overlay_op) ? L_IDLE : L_REPORT;

  // Report steps
  wire report_idle = (state_reg == L_REPORT) && !rep_active;
  wire report_suspend = report_idle && rep_next;
  wire report_resume = report_idle && !rep_next && susp_leave;
  wire report_final = report_idle && !rep_next && !susp_leave && !drop_pend_reg;
  wire report_end = report_idle && !drop_pend_reg;

  // L_CPUSH pops the head, so the abort waits a cycle for L_CPROG_WAIT
  wire abort_now = abort && (state_reg != L_IDLE) && (state_reg != L_REPORT) && (state_reg != L_CREP) &&
                   (state_reg != L_CPUSH) && (!internal_reg || restoring);

  mnf_seq_lun_cache u_cache (
      .clk             (clk),
      .rst_n           (rst_n),
      .answer_now      (answer_now),
      .report_final    (report_final && !suspended),
      .abort_now       (abort_now),
      .group_abort     (group_abort || cprog_abort),
      .stat_timeout    (stat_timeout),
      .stat_chain      (stat_chain),
      .stat_read_out   (stat_read_out),
      .stat_cprog_end  (stat_cprog_end),
      .stat_failc      (stat_cache_page || stat_final),
      .wait_chain      (wait_chain),
      .wait_close      (wait_close),
      .close_repoll    (close_repoll),
      .close_granted   (close_granted),
      .cache_confirmed (cache_confirmed),
      .cprog_push      (state_reg == L_CPUSH),
      .cprog_reported  (cprog_reported),
      .cprog_poll      (cprog_poll),
      .cprog_next      (take_op && is_prog),
      .cprog_suspend   (cache_susp_start),
      .cprog_hold      (cache_susp),
      .cprog_resume    (report_resume && cache_susp),
      .next_sequential (next_sequential),
      .status_fail     (sr_byte[`MNF_SR_FAIL]),
      .status_failc    (sr_byte[`MNF_SR_FAILC]),
      .op_tag          (op_tag),
      .op_row          (op_row),
      .t_prog          (ltim[`MNF_LTIM_TPROG]),
      .group_count     (group_count_reg),
      .group_tags      (group_tags),
      .crep_step       (crep_step),
      .cache_head_reg  (cache_head),
      .cache_step_reg  (cache_step),
      .chain_next_reg  (chain_next),
      .close_poll_reg  (close_poll),
      .cache_cmd_reg   (cache_cmd),
      .cprog_pend_reg  (cprog_pend),
      .cprog_tag       (cprog_tag),
      .cprog_more      (cprog_more),
      .cprog_row_reg   (cprog_row),
      .cprog_left_reg  (cprog_left),
      .cprog_finish_reg(cprog_finish),
      .cprog_resumed_reg(cprog_resumed),
      .cprog_event_reg (cprog_event),
      .cprog_code_reg  (cprog_code)
  );

  mnf_seq_lun_susp u_susp (
      .clk              (clk),
      .rst_n            (rst_n),
      .busy_wait        (state_reg == L_BUSY),
      .next_valid       (next_valid),
      .next_code        (next_code),
      .is_prog          (is_prog),
      .is_erase         (is_erase),
      .op_last          (op_last),
      .cache_page       (cache_page),
      .cprog_pend       (cprog_pend),
      .head_erase       (head_data[`MNF_LOP_OP] == `MNF_LOPC_ERASE),
      .cache_start      (cache_susp_start),
      .take_resume      (take_resume),
      .release_suspended(release_suspended),
      .stat_timeout     (stat_timeout),
      .stat_suspended   (stat_suspended),
      .report_suspend   (report_suspend),
      .report_resume    (report_resume),
      .report_final     (report_final),
      .abort            (abort),
      .abort_now        (abort_now),
      .elapsed          (elapsed_reg),
      .t_prog           (ltim[`MNF_LTIM_TPROG]),
      .t_bers           (ltim[`MNF_LTIM_TBERS]),
      .t_poll           (ltim[`MNF_LTIM_POLL]),
      .suspend_start    (suspend_start),
      .suspended_reg    (suspended),
      .susp_step_reg    (susp_step),
      .saved_elapsed_reg(saved_elapsed),
      .resume_wait_reg  (resume_wait),
      .rep_next_reg     (rep_next),
      .cache_susp_reg   (cache_susp_reg)
  );

  wire from_next = suspended || rep_next;

  assign head_pop = (report_end && rep_head_reg && !internal_reg && !from_next) ||
                    (state_reg == L_CPUSH) ||
                    ((state_reg == L_STAT_WAIT) && mine_stat && sr_ready && plane_step && !susp_enter);
  assign next_pop = report_end && rep_head_reg && from_next;

  // Group members, with the strobes of the steps that store and walk them
  wire group_out_next = (state_reg == L_OUT_INFL) && mine_done && is_read && (left_reg == 4'd0) &&
                        out_stored;
  wire group_out_clear = report_end && !rep_next && !susp_leave && !suspended;

  mnf_seq_group u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .store        (stat_plane),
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
      .out_start    (stat_group_out),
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
      .member_mask  (member_mask),
      .program_tags (group_tags)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= L_IDLE;
      timer_reg        <= 32'd0;
      elapsed_reg      <= 32'd0;
      group_count_reg  <= 2'd0;
      group_lock_reg   <= 1'b0;
      left_reg         <= 4'd0;
      first_out_reg    <= 1'b0;
      alloc_on_reg     <= 1'b0;
      unit_valid_reg   <= 4'd0;
      unit_addr_reg    <= 56'd0;
      drop_pend_reg    <= 1'b0;
      target_count_reg <= 3'd0;
      status_reg       <= 8'd0;
      data_reg         <= 64'd0;
      internal_reg     <= 1'b0;
      to_sdr_reg       <= 1'b0;
      rep_event_reg    <= 4'd0;
      rep_code_reg     <= 8'd0;
      rep_count_reg    <= 3'd0;
      rep_part_reg     <= 1'b0;
      rep_head_reg     <= 1'b0;
      rep_index_reg    <= 3'd0;
      lev_sent_reg     <= 1'b0;
      prt_sent_reg     <= 1'b0;
      data_got_reg     <= 1'b0;
      phases_out_reg   <= 2'd0;
      tap_reg          <= 4'd0;
      reselect_reg     <= 1'b0;
      out_change_reg   <= 1'b0;
      offset_step_reg  <= `MNF_OFFSET_NONE;
      restore_pend_reg <= 1'b0;
      restore_faddr_reg <= 8'd0;
      restore_fdef_reg <= 32'd0;
      conf_pend_reg    <= 1'b0;
      rep_close_reg    <= 1'b0;
      group_read_reg   <= 1'b0;
      crep_next_reg    <= L_IDLE;
    end else begin
      if (conf_ack) conf_pend_reg <= 1'b0;

      // The 78h before 3Fh selects our LUN even when mnf_seq reports it as
      // the other LUN's grant because feature bytes are open. 3Fh needs no
      // more, so that poll clears the flag, or the close would wait forever.
      if (grant && (state_reg == L_POLL_REQ) && close_poll) reselect_reg <= 1'b0;
      else if (sibling_grant) reselect_reg <= 1'b1;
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

      // Offset set on the die until its restore is polled ready
      if (grant && (state_reg == L_CMD_REQ) && (offset_step_reg == `MNF_OFFSET_SET)) begin
        restore_pend_reg  <= 1'b1;
        restore_faddr_reg <= op_data[`MNF_LOP_FADDR];
        restore_fdef_reg  <= op_data[`MNF_LOP_FDEF];
      end
      if (stat_ready && (offset_step_reg == `MNF_OFFSET_RESTORE)) restore_pend_reg <= 1'b0;

      case (state_reg)
        L_IDLE, L_GROUP: begin
          rep_index_reg <= 3'd0;
          lev_sent_reg  <= 1'b0;
          prt_sent_reg  <= 1'b0;
          if (take_internal) begin
            internal_reg     <= 1'b1;
            to_sdr_reg       <= internal_sdr;
            target_count_reg <= 3'd0;
            rep_head_reg     <= 1'b0;
            state_reg        <= L_CMD_REQ;
          end else if (take_restore) begin
            internal_reg    <= 1'b1;
            to_sdr_reg      <= 1'b0;
            offset_step_reg <= `MNF_OFFSET_RESTORE;
            rep_head_reg    <= 1'b0;
            state_reg       <= L_CMD_REQ;
          end else if (group_abort) begin
            rep_close_reg <= 1'b0;
            rep_event_reg <= `MNF_EVT_ABORTED;
            rep_code_reg  <= `MNF_ST_ABORTED;
            rep_head_reg  <= 1'b0;
            crep_next_reg <= L_REPORT;
            state_reg     <= cprog_pend ? L_CREP : L_REPORT;
          end else if (cprog_abort) begin
            rep_head_reg  <= 1'b0;
            crep_next_reg <= L_IDLE;
            state_reg     <= L_CREP;
          end else if (take_resume) begin
            rep_event_reg <= `MNF_EVT_RESUMED;
            rep_code_reg  <= `MNF_ST_OK;
            rep_close_reg <= 1'b0;
            rep_part_reg  <= 1'b0;
            rep_head_reg  <= 1'b1;
            state_reg     <= L_SUSP_REQ;
          end else if (take_op) begin
            left_reg       <= is_param ? 4'b0001 : op_mask;
            // an offset read lands in the buffer at CW0 and takes no unit
            unit_valid_reg <= no_part_op ? op_mask : 4'd0;
            if (offset_op) unit_addr_reg <= {4{op_data[`MNF_LOP_CW0]}};
            if (move_op) unit_addr_reg <= op_units;
            if (start_ok && offset_op) offset_step_reg <= `MNF_OFFSET_SET;
            first_out_reg    <= 1'b1;
            alloc_on_reg     <= start_ok && is_param;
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
              state_reg <= L_REPORT;
              // A staged program answered LUN_FAILED never sends its data,
              // so its units go back to buf before the LUN is released
              if (staged_drop) begin
                drop_pend_reg <= 1'b1;
                unit_addr_reg <= op_units;
              end
            end else if (start_ok && is_train) state_reg <= L_TRAIN_WAIT;
            else if (start_ok && cache_head) state_reg <= L_CACHE_WAIT;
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
          if (suspend_start) state_reg <= L_SUSP_REQ;
          else if (timer_zero || (rb_rise && !is_mode)) state_reg <= is_mode ? L_MODE_REQ : L_POLL_REQ;
        end

        // Suspend and resume commands
        L_SUSP_REQ: begin
          if (grant) state_reg <= L_SUSP_INFL;
        end

        L_SUSP_INFL: begin
          if (mine_done) begin
            if (susp_enter) begin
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
          if (mine_stat) status_reg <= sr_byte;
          if (stat_timeout) begin
            rep_event_reg <= `MNF_EVT_TIMEOUT;
            rep_code_reg  <= `MNF_ST_TIMEOUT;
            rep_part_reg  <= !no_part_op;
            rep_count_reg <= is_read ? head_left : 3'd1;
            rep_head_reg  <= !cprog_finish && !internal_reg;
            crep_next_reg <= crep_after;
            state_reg     <= cprog_pend ? L_CREP : L_REPORT;
            // the unit taken before ECh goes back to buf
            if (is_param && !internal_reg) begin
              drop_pend_reg <= 1'b1;
              unit_addr_reg <= {4{unit_addr_reg[13:0]}};
            end
          end else if (stat_repoll) begin
            timer_reg <= ltim[`MNF_LTIM_POLL];
            state_reg <= cprog_finish ? L_CPROG_WAIT : L_BUSY;
          end else if (stat_cprog_end) begin
            // last cache page ended without a page behind it
            crep_next_reg <= L_IDLE;
            state_reg     <= L_CREP;
          end else if (stat_suspended) begin
            rep_event_reg <= `MNF_EVT_SUSPENDED;
            rep_code_reg  <= `MNF_ST_OK;
            rep_part_reg  <= 1'b0;
            rep_head_reg  <= 1'b1;
            state_reg     <= L_REPORT;
          end else if (stat_close || stat_chain) begin
            state_reg <= L_CACHE_REQ;
          end else if (stat_group_out) begin
            // first plane of the group comes out first
            left_reg       <= first_mask;
            unit_valid_reg <= first_preset ? first_mask : 4'd0;
            unit_addr_reg  <= first_units;
            alloc_on_reg   <= 1'b1;
            state_reg      <= L_ALLOC;
          end else if (stat_read_out) begin
            alloc_on_reg <= 1'b1;
            state_reg    <= L_ALLOC;
          end else if (stat_done && is_getf) begin
            state_reg <= L_OCMD_REQ;
          end else if (stat_offset) begin
            offset_step_reg <= `MNF_OFFSET_READ;
            state_reg       <= L_CMD_REQ;
          end else if (stat_plane) begin
            group_count_reg <= group_count_reg + 2'd1;
            if (is_read) group_read_reg <= 1'b1;
            state_reg <= L_GROUP;
          end else if (stat_cache_page) begin
            // RDY is back, so the page before this one has left the array
            // and FAILC is its result
            crep_next_reg <= L_CPUSH;
            state_reg     <= cprog_pend ? L_CREP : L_CPUSH;
          end else if (stat_final) begin
            rep_event_reg <= ((is_prog || is_erase) && sr_byte[`MNF_SR_FAIL]) ?
                             `MNF_EVT_FAIL : `MNF_EVT_DONE;
            rep_code_reg  <= !sr_byte[`MNF_SR_FAIL] ? `MNF_ST_OK :
                             is_prog ? `MNF_ST_PROG_FAIL :
                             is_erase ? `MNF_ST_ERASE_FAIL : `MNF_ST_OK;
            crep_next_reg <= L_REPORT;
            state_reg     <= cprog_pend ? L_CREP : L_REPORT;
          end
        end

        // Cache program steps
        L_CREP: begin
          if (rep_ack) lev_sent_reg <= 1'b1;
          if (prt_ack) prt_sent_reg <= 1'b1;
          if (crep_done) begin
            lev_sent_reg <= 1'b0;
            prt_sent_reg <= 1'b0;
            if (!cprog_more) state_reg <= crep_next_reg;
          end
        end

        // The planes of a cache group move to the cache program state, so
        // the next group can take their places
        L_CPUSH: begin
          group_count_reg <= 2'd0;
          timer_reg       <= ltim[`MNF_LTIM_TPROG];
          state_reg       <= L_CPROG_WAIT;
        end

        L_CPROG_WAIT: begin
          if (cache_susp_start) state_reg <= L_SUSP_REQ;
          else if (next_program) state_reg <= L_IDLE;
          else if (cprog_poll) state_reg <= L_POLL_REQ;
        end

        // Cache read steps
        L_CACHE_WAIT: begin
          if (wait_chain || wait_close) state_reg <= L_CACHE_REQ;
        end

        L_CACHE_REQ: begin
          if (close_repoll) state_reg <= L_POLL_REQ;
          else if (close_granted) state_reg <= L_CACHE_INFL;
        end

        L_CACHE_INFL: begin
          if (cache_confirmed) begin
            elapsed_reg <= 32'd0;
            timer_reg   <= {24'd0, t_wb};
            state_reg   <= L_WB;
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
              offset_step_reg <= `MNF_OFFSET_RESTORE;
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
          end else if (report_suspend) begin
            // the head keeps its place and the reads run on the second entry
            state_reg <= L_IDLE;
          end else if (report_resume && cache_susp) begin
            // back to the page's wait, with the array time it has left
            rep_index_reg <= 3'd0;
            elapsed_reg   <= saved_elapsed;
            timer_reg     <= (cprog_left > ltim[`MNF_LTIM_POLL]) ? cprog_left : ltim[`MNF_LTIM_POLL];
            state_reg     <= L_CPROG_WAIT;
          end else if (report_resume) begin
            // back to the resumed head, whose own report is still to come
            rep_index_reg <= 3'd0;
            rep_part_reg  <= 1'b1;
            rep_count_reg <= 3'd1;
            elapsed_reg   <= saved_elapsed;
            timer_reg     <= {24'd0, t_wb};
            state_reg     <= L_WB;
          end else if (report_final) begin
            if (!suspended) begin
              group_count_reg <= 2'd0;
              group_lock_reg  <= 1'b0;
              group_read_reg  <= 1'b0;
            end
            alloc_on_reg    <= 1'b0;
            internal_reg    <= 1'b0;
            to_sdr_reg      <= 1'b0;
            offset_step_reg <= `MNF_OFFSET_NONE;
            state_reg       <= L_IDLE;
          end
        end

        default: state_reg <= L_IDLE;
      endcase

      // Channel reset takes every waiting operation out of the sequence
      if (abort_now) begin
        rep_event_reg   <= `MNF_EVT_ABORTED;
        rep_code_reg    <= `MNF_ST_ABORTED;
        rep_part_reg    <= start_part;
        rep_count_reg   <= is_read ? head_left : 3'd1;
        offset_step_reg <= `MNF_OFFSET_NONE;
        rep_head_reg    <= op_valid && !internal_reg;
        rep_index_reg   <= 3'd0;
        lev_sent_reg    <= 1'b0;
        prt_sent_reg    <= 1'b0;
        crep_next_reg   <= crep_after;
        state_reg       <= cprog_pend ? L_CREP : L_REPORT;
      end
    end
  end

  assign fail_set = stat_timeout;
  assign target_clear = stat_ready && (op_code == `MNF_LOPC_RESET);
  assign busy = (state_reg != L_IDLE) || head_valid || next_valid || cprog_pend;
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
  // The other head fields are read by the decode and the request logic
  wire unused_ok = ^{head_data};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
