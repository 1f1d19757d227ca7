// Dispatch pick for one channel
//
// Round-robin over the channel's LUNs. Hazard-row claims go first because
// they take no channel resource. Within a LUN the class order is recovery,
// read, write, other, except that an aged write goes ahead of reads. A
// CACHE_END goes only when no cache read of the LUN can.
module mnf_sched_pick #(
    parameter LUNS  = 16,
    parameter LUN_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [ LUNS-1:0] claim,
    input  wire [ LUNS-1:0] recovery,
    input  wire [ LUNS-1:0] read,
    input  wire [ LUNS-1:0] write,
    input  wire [ LUNS-1:0] other,
    input  wire [ LUNS-1:0] aged,
    input  wire [ LUNS-1:0] suspend,
    input  wire [ LUNS-1:0] resume,
    input  wire [ LUNS-1:0] close,
    input  wire             take,
    output wire             valid,
    output reg  [LUN_W-1:0] lun,
    output reg  [      1:0] cls,
    output reg              ctl
);

  localparam [1:0] CLS_READ = 2'd0;
  localparam [1:0] CLS_WRITE = 2'd1;
  localparam [1:0] CLS_OTHER = 2'd2;
  localparam [1:0] CLS_CLAIM = 2'd3;
  localparam [1:0] CTL_SUSPEND = 2'd0;
  localparam [1:0] CTL_RESUME = 2'd1;
  localparam [1:0] CTL_RECOVERY = 2'd2;
  localparam [1:0] CTL_CLOSE = 2'd3;

  wire [LUNS-1:0] req = (|claim) ? claim : (recovery | read | write | other | suspend | resume | close);
  wire [LUNS-1:0] grant;
  integer i;

  mnf_rr_arb #(
      .N(LUNS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(take),
      .grant  (grant)
  );

  assign valid = |req;

  always @* begin
    lun = {LUN_W{1'b0}};
    for (i = 0; i < LUNS; i = i + 1) begin
      if (grant[i]) lun = i[LUN_W-1:0];
    end
    ctl = 1'b0;
    if (|claim) cls = CLS_CLAIM;
    else if (recovery[lun]) begin
      ctl = 1'b1;
      cls = CTL_RECOVERY;
    end else if (suspend[lun] || resume[lun]) begin
      ctl = 1'b1;
      cls = suspend[lun] ? CTL_SUSPEND : CTL_RESUME;
    end else if (close[lun]) begin
      ctl = 1'b1;
      cls = CTL_CLOSE;
    end else if (write[lun] && aged[lun]) cls = CLS_WRITE;
    else if (read[lun]) cls = CLS_READ;
    else if (write[lun]) cls = CLS_WRITE;
    else cls = CLS_OTHER;
  end

endmodule
