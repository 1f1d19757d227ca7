`include "mnf_defs.vh"

// Final events, BUSY events and completion parts of one LUN context
module mnf_seq_report #(
    parameter LUN = 0
) (
    input  wire                  reporting,
    input  wire                  cache_report,
    // tags of the group and the head
    input  wire                  group_hidden,
    input  wire [           1:0] group_count,
    input  wire                  group_read,
    input  wire [           2:0] rep_index,
    input  wire [           8:0] head_tag,
    input  wire [           8:0] member_tag,
    input  wire [           3:0] member_mask,
    input  wire [           1:0] out_member,
    input  wire                  alloc_on,
    input  wire [           2:0] left_count,
    // report of the head
    input  wire                  head,
    input  wire                  part,
    input  wire [           2:0] count,
    input  wire [           3:0] evt,
    input  wire [           7:0] code,
    input  wire                  close,
    input  wire [           7:0] status,
    input  wire [          63:0] data,
    // cache page in the array
    input  wire [           8:0] cprog_tag,
    input  wire [           3:0] cprog_event,
    input  wire [           7:0] cprog_code,
    // array busy
    input  wire                  conf_pend,
    input  wire [           8:0] conf_tag,
    // handshakes
    input  wire                  lev_sent,
    input  wire                  prt_sent,
    output wire                  lev_req,
    output wire [`MNF_LEV_W-1:0] lev_data,
    input  wire                  lev_ack,
    output wire                  prt_req,
    output wire [`MNF_PRT_W-1:0] prt_data,
    input  wire                  prt_ack,
    output wire                  rep_active,
    output wire                  conf_ack,
    output wire                  rep_ack,
    output wire                  lev_done,
    output wire                  prt_done,
    output wire                  crep_done
);

  // Group members are reported only with the operation that closes the group
  wire [1:0] rep_group = group_hidden ? 2'd0 : group_count;
  wire rep_is_head = (rep_index == {1'b0, rep_group});
  wire [8:0] rep_tag = rep_is_head ? head_tag : member_tag;
  // A read member whose codewords all went out is finished by buf's parts,
  // whatever ended the rest of the group
  wire member_current = (rep_index[1:0] == out_member) && alloc_on;
  wire [2:0] member_left = member_current ? left_count :
                           {2'd0, member_mask[0]} + {2'd0, member_mask[1]} +
                           {2'd0, member_mask[2]} + {2'd0, member_mask[3]};
  wire member_out = group_read && (member_left == 3'd0);
  wire rep_part = rep_is_head ? part : !member_out;
  wire [2:0] rep_count = rep_is_head ? count : group_read ? member_left : 3'd1;
  wire [3:0] rep_event = (!rep_is_head && member_out) ? `MNF_EVT_DONE : evt;
  wire [7:0] rep_code = (!rep_is_head && member_out) ? `MNF_ST_OK : code;
  assign rep_active = reporting && ((rep_index < {1'b0, rep_group}) || (rep_is_head && head));
  // The array-busy event of a program or erase confirm goes ahead of any report
  assign conf_ack = lev_ack && conf_pend;
  assign rep_ack = lev_ack && !conf_pend;
  assign lev_done = lev_sent || rep_ack;
  assign prt_done = !rep_part || prt_sent || prt_ack;

  // The cache page in the array is reported on its own, ahead of the head
  assign crep_done = lev_done && (prt_sent || prt_ack);

  assign lev_req = conf_pend || ((rep_active || cache_report) && !lev_sent);
  assign prt_req = ((rep_active && rep_part) || cache_report) && !prt_sent;

  reg [`MNF_LEV_W-1:0] lev_word;
  reg [`MNF_PRT_W-1:0] prt_word;
  always @* begin
    lev_word                  = {`MNF_LEV_W{1'b0}};
    lev_word[`MNF_LEV_TAG]    = rep_tag;
    lev_word[`MNF_LEV_LUN]    = LUN[3:0];
    lev_word[`MNF_LEV_EVT]    = rep_event;
    lev_word[`MNF_LEV_STATUS] = status;
    lev_word[`MNF_LEV_CLOSE]  = close;
    if (cache_report) begin
      lev_word[`MNF_LEV_TAG]   = cprog_tag;
      lev_word[`MNF_LEV_EVT]   = cprog_event;
      lev_word[`MNF_LEV_CLOSE] = 1'b0;
    end
    if (conf_pend) begin
      lev_word               = {`MNF_LEV_W{1'b0}};
      lev_word[`MNF_LEV_TAG] = conf_tag;
      lev_word[`MNF_LEV_LUN] = LUN[3:0];
      lev_word[`MNF_LEV_EVT] = `MNF_EVT_BUSY;
    end
    prt_word                  = {`MNF_PRT_W{1'b0}};
    prt_word[`MNF_PRT_TAG]    = rep_tag;
    prt_word[`MNF_PRT_STATUS] = rep_code;
    prt_word[`MNF_PRT_COUNT]  = rep_count;
    prt_word[`MNF_PRT_DATA]   = data;
    if (cache_report) begin
      prt_word[`MNF_PRT_TAG]    = cprog_tag;
      prt_word[`MNF_PRT_STATUS] = cprog_code;
      prt_word[`MNF_PRT_COUNT]  = 3'd1;
    end
  end

  assign lev_data = lev_word;
  assign prt_data = prt_word;

endmodule
