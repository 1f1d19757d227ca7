`include "mnf_defs.vh"

// Command table, 512 descriptors of 512 bits in one single-port RAM
//
// Landing writes always win the port because fetch data is never held back.
// A rebuild lookup from rr comes next, and retire reads and buf lookups share
// what is left and take turns when both wait.
module mnf_q_ctab (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  wr_valid,
    input  wire [`MNF_TAG_W-1:0] wr_tag,
    input  wire [`MNF_DSC_W-1:0] wr_data,
    input  wire                  rd_valid,
    output wire                  rd_ready,
    input  wire [`MNF_TAG_W-1:0] rd_tag,
    output wire [`MNF_DSC_W-1:0] rd_data,
    input  wire                  lkp_valid,
    output wire                  lkp_ready,
    input  wire [`MNF_TAG_W-1:0] lkp_tag,
    output wire                  lkr_valid,
    output wire [`MNF_TAG_W-1:0] lkr_tag,
    output wire [`MNF_DSC_W-1:0] lkr_data,
    input  wire                  rlk_valid,
    output wire                  rlk_ready,
    input  wire [`MNF_TAG_W-1:0] rlk_tag,
    output wire                  rlr_valid,
    output wire [`MNF_DSC_W-1:0] rlr_data
);

  reg turn_reg;
  reg lkr_valid_reg;
  reg rlr_valid_reg;
  reg [`MNF_TAG_W-1:0] lkr_tag_reg;

  wire [`MNF_DSC_W-1:0] ram_rdata;
  reg active_reg;

  // A rebuild looks up one descriptor, so its priority starves nobody
  wire rlk_go = rlk_valid && active_reg && !wr_valid;
  wire lkp_want = lkp_valid && active_reg && !rlk_go;
  wire rd_want = rd_valid && !rlk_go;
  wire lkp_go = lkp_want && !wr_valid && (!rd_want || !turn_reg);
  wire rd_go = rd_want && !wr_valid && (!lkp_want || turn_reg);
  wire [`MNF_TAG_W-1:0] ram_addr = wr_valid ? wr_tag : rlk_go ? rlk_tag : (lkp_go ? lkp_tag : rd_tag);

  assign lkp_ready = lkp_go;
  assign rd_ready  = rd_go;
  assign rd_data   = ram_rdata;
  assign lkr_valid = lkr_valid_reg;
  assign lkr_tag   = lkr_tag_reg;
  assign lkr_data  = ram_rdata;
  assign rlk_ready = rlk_go;
  assign rlr_valid = rlr_valid_reg;
  assign rlr_data  = ram_rdata;

  mnf_ram_sp #(
      .DEPTH (`MNF_NTAG),
      .WIDTH (`MNF_DSC_W),
      .MACRO (0),
      .ADDR_W(`MNF_TAG_W)
  ) u_ram (
      .clk  (clk),
      .en   (wr_valid || rlk_go || lkp_go || rd_go),
      .we   (wr_valid),
      .addr (ram_addr),
      .wdata(wr_data),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg      <= 1'b0;
      active_reg    <= 1'b0;
      lkr_valid_reg <= 1'b0;
      lkr_tag_reg   <= {`MNF_TAG_W{1'b0}};
      rlr_valid_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
      if (lkp_want && rd_want && !wr_valid) turn_reg <= !turn_reg;
      lkr_valid_reg <= lkp_go;
      rlr_valid_reg <= rlk_go;
      if (lkp_go) lkr_tag_reg <= lkp_tag;
    end
  end

endmodule
