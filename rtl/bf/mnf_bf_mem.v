`include "mnf_defs.vh"

// Codeword memory pool of one decoder
//
// Five memories of 36 words x 4 lanes of 256 bits. Each memory is owned by one
// engine at a time, so the requests below never meet on one lane; the checker
// asserts it. Read data is returned one cycle after the request.
module mnf_bf_mem #(
    parameter CIRC  = `MNF_CIRC,
    parameter MEMS  = 5,
    parameter MEM_W = 3
) (
    input wire clk,

    // Load engine, one lane per write
    input wire             load_we,
    input wire [MEM_W-1:0] load_mem,
    input wire [      1:0] load_lane,
    input wire [      5:0] load_addr,
    input wire [ CIRC-1:0] load_wdata,

    // Decode engine, all lanes
    input  wire              dec_re,
    input  wire              dec_x_re,
    input  wire [ MEM_W-1:0] dec_y_mem,
    input  wire [ MEM_W-1:0] dec_x_mem,
    input  wire [       5:0] dec_raddr,
    output wire [4*CIRC-1:0] dec_y_rdata,
    output wire [4*CIRC-1:0] dec_x_rdata,
    input  wire              dec_we,
    input  wire [ MEM_W-1:0] dec_w_mem,
    input  wire [       5:0] dec_waddr,
    input  wire [4*CIRC-1:0] dec_wdata,

    // Write-back engine, one lane per read
    input  wire             wb_re,
    input  wire [MEM_W-1:0] wb_mem,
    input  wire [      1:0] wb_lane,
    input  wire [      5:0] wb_addr,
    output wire [ CIRC-1:0] wb_rdata
);

  localparam LANES = 4;
  localparam DEPTH = 36;

  wire [4*CIRC-1:0] mem_rdata     [0:MEMS-1];

  reg  [ MEM_W-1:0] dec_y_mem_reg;
  reg  [ MEM_W-1:0] dec_x_mem_reg;
  reg  [ MEM_W-1:0] wb_mem_reg;
  reg  [       1:0] wb_lane_reg;

  genvar mem;
  genvar lane;
  generate
    for (mem = 0; mem < MEMS; mem = mem + 1) begin : g_mem
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        wire load_hit = load_we && (load_mem == mem) && (load_lane == lane);
        wire dec_read_hit = dec_re && ((dec_y_mem == mem) || (dec_x_re && (dec_x_mem == mem)));
        wire dec_write_hit = dec_we && (dec_w_mem == mem);
        wire wb_hit = wb_re && (wb_mem == mem) && (wb_lane == lane);
        wire enable = load_hit || dec_read_hit || dec_write_hit || wb_hit;
        wire write = load_hit || dec_write_hit;
        wire [5:0] addr = load_hit ? load_addr : dec_read_hit ? dec_raddr : dec_write_hit ? dec_waddr : wb_addr;
        wire [CIRC-1:0] wdata = load_hit ? load_wdata : dec_wdata[lane*CIRC+:CIRC];

        mnf_ram_sp #(
            .DEPTH (DEPTH),
            .WIDTH (CIRC),
            .MACRO (1),
            .ADDR_W(6)
        ) u_ram (
            .clk  (clk),
            .en   (enable),
            .we   (write),
            .addr (addr),
            .wdata(wdata),
            .rdata(mem_rdata[mem][lane*CIRC+:CIRC])
        );
      end
    end
  endgenerate

  // Read routing
  always @(posedge clk) begin
    if (dec_re) begin
      dec_y_mem_reg <= dec_y_mem;
      dec_x_mem_reg <= dec_x_mem;
    end
    if (wb_re) begin
      wb_mem_reg  <= wb_mem;
      wb_lane_reg <= wb_lane;
    end
  end

  assign dec_y_rdata = mem_rdata[dec_y_mem_reg];
  assign dec_x_rdata = mem_rdata[dec_x_mem_reg];
  assign wb_rdata = mem_rdata[wb_mem_reg][wb_lane_reg*CIRC+:CIRC];

endmodule
