// Read byte landing
//
// The beats that mnf_if captures come back in the order the phases were
// issued, so we match them against landing descriptors pushed by the phase
// generator. Status bytes and feature or ID data go to their LUN context,
// codeword and raw data go to the buffer through nwr, and a codeword is
// announced once its last word is acknowledged. Recovery codewords go out on
// rcl from their own queue, so they never wait behind a host codeword.
`include "mnf_defs.vh"
`include "mnf_seq_phase.vh"

module mnf_seq_land #(
    parameter CHANNEL = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // descriptors
    input  wire                    land_valid,
    output wire                    land_ready,
    input  wire [   `MNF_LD_W-1:0] land_data,
    // captured beats
    input  wire                    rd_valid,
    output wire                    rd_ready,
    input  wire [            31:0] rd_data,
    // LUN contexts
    output wire                    stat_valid,
    output wire                    data_valid,
    output wire                    data_last,
    output wire                    data_index,
    output wire [             3:0] to_lun,
    output wire [            31:0] to_data,
    // buffer
    output wire                    nwr_valid,
    input  wire                    nwr_ready,
    output wire [`MNF_BADDR_W-1:0] nwr_addr,
    output wire [             2:0] nwr_beat,
    output wire [            31:0] nwr_data,
    output wire                    nwr_last,
    input  wire                    nwr_ack,
    // codeword landed
    output wire                    cwl_valid,
    input  wire                    cwl_ready,
    output wire [  `MNF_CWL_W-1:0] cwl_data,
    output wire                    rcl_valid,
    input  wire                    rcl_ready,
    output wire [  `MNF_CWL_W-1:0] rcl_data,
    output wire                    idle
);

  localparam [6:0] LUN_BASE = CHANNEL * `MNF_NLUN_CH;
  // Raw transfers carry their length in words in the reserved top byte of cwl
  localparam CWL_LEN_HI = 63;
  localparam CWL_LEN_LO = 56;
  // The host queue has a place for a codeword in each of the channel's eight
  // units and each of the eight relocation slot codewords, so the bus never
  // waits for rr on it. The order queue holds one bit per entry of both.
  localparam HOST_DEPTH = 16;
  localparam RCV_DEPTH = 4;
  localparam ORDER_DEPTH = 20;

  // Descriptor queue
  wire                 desc_valid;
  wire                 desc_pop;
  wire [`MNF_LD_W-1:0] desc;
  wire [          3:0] desc_count;

  mnf_fifo #(
      .WIDTH(`MNF_LD_W),
      .DEPTH(8),
      .CNT_W(4)
  ) u_desc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(land_valid),
      .s_ready(land_ready),
      .s_data (land_data),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data (desc),
      .count  (desc_count)
  );

  reg  [          10:0] beat_reg;

  wire [           1:0] kind = desc[`MNF_LD_KIND];
  wire                  to_buffer = (kind == `MNF_LDK_CW) || (kind == `MNF_LDK_RAW);
  wire                  last_beat = (beat_reg == desc[`MNF_LD_BEATS] - 11'd1);

  // Landed codewords waiting for their acknowledge
  wire                  host_in_ready;
  wire                  host_valid;
  wire [`MNF_CWL_W-1:0] host_data;
  wire [           4:0] host_count;
  wire                  rcv_in_ready;
  wire                  rcv_valid;
  wire [`MNF_CWL_W-1:0] rcv_data;
  wire [           2:0] rcv_count;
  wire                  order_in_ready;
  reg  [`MNF_CWL_W-1:0] cwl_entry;

  wire                  entry_rcv = (kind == `MNF_LDK_CW) && (desc[`MNF_LD_PURPOSE] == `MNF_PURP_RCV);
  wire                  queue_room = entry_rcv ? rcv_in_ready : host_in_ready;
  wire                  room = !last_beat || (queue_room && order_in_ready);
  wire                  beat_valid = desc_valid && rd_valid;
  wire                  buffer_fire = beat_valid && to_buffer && room && nwr_ready;
  wire                  local_fire = beat_valid && !to_buffer;
  wire                  beat_fire = buffer_fire || local_fire;
  wire                  entry_push = buffer_fire && last_beat;
  wire                  cwl_fire = cwl_valid && cwl_ready;
  wire                  rcl_fire = rcl_valid && rcl_ready;

  assign desc_pop   = beat_fire && last_beat;
  assign rd_ready   = desc_valid && (to_buffer ? (room && nwr_ready) : 1'b1);

  assign nwr_valid  = beat_valid && to_buffer && room;
  assign nwr_addr   = desc[`MNF_LD_ADDR] + {6'd0, beat_reg[10:3]};
  assign nwr_beat   = beat_reg[2:0];
  assign nwr_data   = rd_data;
  assign nwr_last   = last_beat;

  assign stat_valid = local_fire && (kind == `MNF_LDK_STAT);
  assign data_valid = local_fire && (kind == `MNF_LDK_DATA);
  assign data_last  = last_beat;
  assign data_index = beat_reg[0];
  assign to_lun     = desc[`MNF_LD_LUN];
  assign to_data    = rd_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 11'd0;
    end else if (beat_fire) begin
      beat_reg <= last_beat ? 11'd0 : beat_reg + 11'd1;
    end
  end

  wire [10:0] beats = desc[`MNF_LD_BEATS];
  wire [ 7:0] raw_words = beats[10:3] + {7'd0, beats[2:0] != 3'd0};

  always @* begin
    cwl_entry                        = {`MNF_CWL_W{1'b0}};
    cwl_entry[`MNF_CWL_TAG]          = desc[`MNF_LD_TAG];
    cwl_entry[`MNF_CWL_ADDR]         = desc[`MNF_LD_ADDR];
    cwl_entry[`MNF_CWL_CWIDX]        = desc[`MNF_LD_CW];
    cwl_entry[`MNF_CWL_ROW]          = desc[`MNF_LD_ROW];
    cwl_entry[`MNF_CWL_LUN]          = LUN_BASE + {3'd0, desc[`MNF_LD_LUN]};
    cwl_entry[`MNF_CWL_PURPOSE]      = desc[`MNF_LD_PURPOSE];
    cwl_entry[`MNF_CWL_RAW]          = (kind == `MNF_LDK_RAW);
    cwl_entry[`MNF_CWL_NOCRC]        = desc[`MNF_LD_NOCRC];
    cwl_entry[`MNF_CWL_NORCV]        = desc[`MNF_LD_NORCV];
    cwl_entry[CWL_LEN_HI:CWL_LEN_LO] = (kind == `MNF_LDK_RAW) ? raw_words : 8'd0;
  end

  mnf_fifo #(
      .WIDTH(`MNF_CWL_W),
      .DEPTH(HOST_DEPTH),
      .CNT_W(5)
  ) u_cwl_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(entry_push && !entry_rcv),
      .s_ready(host_in_ready),
      .s_data (cwl_entry),
      .m_valid(host_valid),
      .m_ready(cwl_fire),
      .m_data (host_data),
      .count  (host_count)
  );

  mnf_fifo #(
      .WIDTH(`MNF_CWL_W),
      .DEPTH(RCV_DEPTH),
      .CNT_W(3)
  ) u_rcl_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(entry_push && entry_rcv),
      .s_ready(rcv_in_ready),
      .s_data (cwl_entry),
      .m_valid(rcv_valid),
      .m_ready(rcl_fire),
      .m_data (rcv_data),
      .count  (rcv_count)
  );

  // Acknowledge order. The buffer acknowledges last words in the order they
  // were written, which interleaves the two queues, so we keep one bit per
  // codeword written and not yet acknowledged.
  wire       order_valid;
  wire       order_rcv;
  // The queues already count every codeword in flight
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH),
      .CNT_W(5)
  ) u_order_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(entry_push),
      .s_ready(order_in_ready),
      .s_data (entry_rcv),
      .m_valid(order_valid),
      .m_ready(nwr_ack),
      .m_data (order_rcv),
      .count  (order_count)
  );

  // Acknowledged entries
  reg  [4:0] host_acked_reg;
  reg  [2:0] rcv_acked_reg;
  wire       host_ack = nwr_ack && order_valid && !order_rcv;
  wire       rcv_ack = nwr_ack && order_valid && order_rcv;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_acked_reg <= 5'd0;
      rcv_acked_reg  <= 3'd0;
    end else begin
      host_acked_reg <= host_acked_reg + {4'd0, host_ack} - {4'd0, cwl_fire};
      rcv_acked_reg  <= rcv_acked_reg + {2'd0, rcv_ack} - {2'd0, rcl_fire};
    end
  end

  assign cwl_valid = host_valid && (host_acked_reg != 5'd0);
  assign cwl_data  = host_data;
  assign rcl_valid = rcv_valid && (rcv_acked_reg != 3'd0);
  assign rcl_data  = rcv_data;
  assign idle      = (desc_count == 4'd0) && (host_count == 5'd0) && (rcv_count == 3'd0);

endmodule
