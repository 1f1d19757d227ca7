// Read byte landing
//
// The beats that mnf_if captures come back in the order the phases were
// issued, so we match them against landing descriptors pushed by the phase
// generator. Status bytes and feature or ID data go to their LUN context,
// codeword and raw data go to the buffer through nwr, and cwl is sent for a
// codeword once its last word is acknowledged.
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
    output wire                    idle
);

  localparam [6:0] LUN_BASE = CHANNEL * `MNF_NLUN_CH;
  // Raw transfers carry their length in words in the reserved top byte of cwl
  localparam CWL_LEN_HI = 63;
  localparam CWL_LEN_LO = 56;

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
  wire                  cwq_ready;
  wire                  cwq_valid;
  wire [`MNF_CWL_W-1:0] cwq_data;
  wire [           2:0] cwq_count;
  reg  [`MNF_CWL_W-1:0] cwl_entry;

  wire                  room = !last_beat || cwq_ready;
  wire                  beat_valid = desc_valid && rd_valid;
  wire                  buffer_fire = beat_valid && to_buffer && room && nwr_ready;
  wire                  local_fire = beat_valid && !to_buffer;
  wire                  beat_fire = buffer_fire || local_fire;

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
      .DEPTH(4),
      .CNT_W(3)
  ) u_cwl_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(buffer_fire && last_beat),
      .s_ready(cwq_ready),
      .s_data (cwl_entry),
      .m_valid(cwq_valid),
      .m_ready(cwl_valid && cwl_ready),
      .m_data (cwq_data),
      .count  (cwq_count)
  );

  // Acknowledged entries
  reg  [2:0] acked_reg;
  wire       cwl_fire = cwl_valid && cwl_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      acked_reg <= 3'd0;
    end else begin
      acked_reg <= acked_reg + {2'd0, nwr_ack} - {2'd0, cwl_fire};
    end
  end

  assign cwl_valid = cwq_valid && (acked_reg != 3'd0);
  assign cwl_data  = cwq_data;
  assign idle      = (desc_count == 4'd0) && (cwq_count == 3'd0);

endmodule
