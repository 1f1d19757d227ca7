`include "mnf_defs.vh"
`include "mnf_seq_lun.vh"

// Cache read and cache program state of one LUN context
//
// A read with a cache read queued behind it starts that read with 31h before
// its own data goes out, and the chain ends with 3Fh. We keep here whether
// the head was started that way, which command goes next and whether the die
// is in its cache register move. A cache program page that RDY has taken off
// the queue stays here with its tag, row and remaining array time until the
// page behind it, or a final poll, gives its result. Its remaining time
// stands still while the page is suspended. A cache group keeps the tags of
// its earlier planes beside the last one, and all of them are reported with
// the same result.
module mnf_seq_lun_cache (
    input wire clk,
    input wire rst_n,

    // steps of the context
    input wire       answer_now,
    input wire       report_final,
    input wire       abort_now,
    input wire       group_abort,
    input wire       stat_timeout,
    input wire       stat_chain,
    input wire       stat_read_out,
    input wire       stat_cprog_end,
    input wire       stat_failc,
    input wire       wait_chain,
    input wire       wait_close,
    input wire       close_repoll,
    input wire       close_granted,
    input wire       cache_confirmed,
    input wire       cprog_push,
    input wire       cprog_reported,
    input wire       cprog_poll,
    input wire       cprog_next,
    input wire       cprog_suspend,
    input wire       cprog_hold,
    input wire       cprog_resume,
    input wire       next_sequential,
    input wire       status_fail,
    input wire       status_failc,

    // page going into the array, with the earlier planes of its group
    input wire [ 8:0] op_tag,
    input wire [19:0] op_row,
    input wire [31:0] t_prog,
    input wire [ 1:0] group_count,
    input wire [26:0] group_tags,

    // report of the page or group, one plane at a time
    input wire        crep_step,

    // cache read
    output reg       cache_head_reg,
    output reg       cache_step_reg,
    output reg       chain_next_reg,
    output reg       close_poll_reg,
    output reg [1:0] cache_cmd_reg,

    // cache program page in the array
    output reg        cprog_pend_reg,
    output wire [ 8:0] cprog_tag,
    output wire        cprog_more,
    output reg [19:0] cprog_row_reg,
    output reg [31:0] cprog_left_reg,
    output reg        cprog_finish_reg,
    output reg        cprog_resumed_reg,
    output reg [ 3:0] cprog_event_reg,
    output reg [ 7:0] cprog_code_reg
);

  wire [1:0] chain_cmd = next_sequential ? `MNF_CACHE_SEQUENTIAL : `MNF_CACHE_RANDOM;

  reg [ 8:0] cprog_last_tag_reg;
  reg [26:0] cprog_members_reg;
  reg [ 1:0] cprog_count_reg;
  reg [ 1:0] crep_index_reg;

  // Earlier planes first, the last plane at the end
  assign cprog_more = (crep_index_reg != cprog_count_reg);
  assign cprog_tag = cprog_more ? cprog_members_reg[9*crep_index_reg+:9] : cprog_last_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cache_head_reg   <= 1'b0;
      chain_next_reg   <= 1'b0;
      cache_step_reg   <= 1'b0;
      close_poll_reg   <= 1'b0;
      cache_cmd_reg    <= `MNF_CACHE_SEQUENTIAL;
      cprog_pend_reg   <= 1'b0;
      cprog_last_tag_reg <= 9'd0;
      cprog_members_reg <= 27'd0;
      cprog_count_reg  <= 2'd0;
      crep_index_reg   <= 2'd0;
      cprog_row_reg    <= 20'd0;
      cprog_left_reg   <= 32'd0;
      cprog_finish_reg <= 1'b0;
      cprog_resumed_reg <= 1'b0;
      cprog_event_reg  <= 4'd0;
      cprog_code_reg   <= 8'd0;
    end else begin
      if ((cprog_left_reg != 32'd0) && !cprog_hold) cprog_left_reg <= cprog_left_reg - 32'd1;

      // Cache read chain
      if (answer_now) begin
        cache_head_reg <= 1'b0;
        chain_next_reg <= 1'b0;
      end

      if (report_final) begin
        cache_head_reg <= chain_next_reg;
        chain_next_reg <= 1'b0;
      end

      if (stat_chain || wait_chain) begin
        cache_cmd_reg  <= chain_cmd;
        chain_next_reg <= 1'b1;
      end

      if (wait_close) cache_cmd_reg <= `MNF_CACHE_CLOSE;

      if (close_repoll) close_poll_reg <= 1'b1;
      if (close_granted) close_poll_reg <= 1'b0;

      if (cache_confirmed) cache_step_reg <= 1'b1;
      if (stat_read_out) cache_step_reg <= 1'b0;

      // Cache program page
      if (cprog_push) begin
        cprog_pend_reg     <= 1'b1;
        cprog_last_tag_reg <= op_tag;
        cprog_members_reg  <= group_tags;
        cprog_count_reg    <= group_count;
        cprog_row_reg      <= op_row;
        cprog_left_reg     <= t_prog;
      end

      if (crep_step) crep_index_reg <= cprog_more ? crep_index_reg + 2'd1 : 2'd0;
      if (cprog_reported) cprog_pend_reg <= 1'b0;

      // After a resume the die holds RDY low until the page has ended, and
      // takes no 80h for the next page before then
      if (cprog_resume) cprog_resumed_reg <= 1'b1;
      if (cprog_push || cprog_reported) cprog_resumed_reg <= 1'b0;
      if (cprog_poll) cprog_finish_reg <= 1'b1;

      // The next page of the chain takes the result of this one in FAILC,
      // so the final poll that cprog_poll armed is no longer owed
      if (cprog_next) cprog_finish_reg <= 1'b0;

      // A suspend of the page stops its final poll, which its wait after the
      // resume arms again
      if (cprog_suspend) cprog_finish_reg <= 1'b0;

      // RDY after the next 15h or 10h gives the earlier page's result in
      // FAILC. A final poll of the page alone gives it in FAIL.
      if (stat_cprog_end) begin
        cprog_finish_reg <= 1'b0;
        cprog_event_reg  <= status_fail ? `MNF_EVT_FAIL : `MNF_EVT_DONE;
        cprog_code_reg   <= status_fail ? `MNF_ST_PROG_FAIL : `MNF_ST_OK;
      end

      if (stat_failc) begin
        cprog_event_reg <= status_failc ? `MNF_EVT_FAIL : `MNF_EVT_DONE;
        cprog_code_reg  <= status_failc ? `MNF_ST_PROG_FAIL : `MNF_ST_OK;
      end

      // Timeout and abort
      if (stat_timeout) begin
        chain_next_reg   <= 1'b0;
        cache_step_reg   <= 1'b0;
        close_poll_reg   <= 1'b0;
        cprog_finish_reg <= 1'b0;
        cprog_event_reg  <= `MNF_EVT_TIMEOUT;
        cprog_code_reg   <= `MNF_ST_TIMEOUT;
      end

      if (group_abort) begin
        cprog_event_reg <= `MNF_EVT_ABORTED;
        cprog_code_reg  <= `MNF_ST_ABORTED;
      end

      if (abort_now) begin
        cache_head_reg   <= 1'b0;
        chain_next_reg   <= 1'b0;
        cache_step_reg   <= 1'b0;
        close_poll_reg   <= 1'b0;
        cprog_finish_reg <= 1'b0;
        cprog_event_reg  <= `MNF_EVT_ABORTED;
        cprog_code_reg   <= `MNF_ST_ABORTED;
      end
    end
  end

endmodule
