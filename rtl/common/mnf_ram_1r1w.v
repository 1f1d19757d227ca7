// One-read one-write RAM wrapper
//
// Arrays of 4,096 bits or less are flops; larger arrays are tiled from the
// ASAP7 fakeregfile_128x64 macro. A read returns the old word when it meets a
// write to the same address, as the macro does. Read data appears one cycle
// after an enabled read.
//
// With EARLY_READ set, re and raddr are given one cycle before the read and
// are registered at each macro column, so the read pins of a wide memory are
// driven by nearby flops instead of one high-fanout net. Read data then
// appears two cycles after re.
module mnf_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = 6,
    parameter EARLY_READ = 0
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_AW = 7;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;

  generate
    if (DEPTH * WIDTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      wire read;
      wire [ADDR_W-1:0] read_addr;

      if (EARLY_READ != 0) begin : g_early
        reg re_reg;
        reg [ADDR_W-1:0] raddr_reg;

        always @(posedge clk) begin
          re_reg <= re;
          if (re) raddr_reg <= raddr;
        end

        assign read = re_reg;
        assign read_addr = raddr_reg;
      end else begin : g_direct
        assign read = re;
        assign read_addr = raddr;
      end

      always @(posedge clk) begin
        if (we) mem[waddr] <= wdata;
        if (read) rdata_reg <= mem[read_addr];
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      wire [PAD_W-1:0] row_rdata[0:ROWS-1];
      wire [ROW_W-1:0] rrow;
      wire [ROW_W-1:0] wrow;
      reg [ROW_W-1:0] rrow_reg;

      if (ROWS > 1) begin : g_row_sel
        assign rrow = raddr[ADDR_W-1:MACRO_AW];
        assign wrow = waddr[ADDR_W-1:MACRO_AW];
      end else begin : g_row_one
        assign rrow = 1'b0;
        assign wrow = 1'b0;
      end

      // Row of the data on the macro outputs
      if (EARLY_READ != 0) begin : g_early_row
        reg re_reg;
        reg [ROW_W-1:0] rrow_early_reg;

        always @(posedge clk) begin
          re_reg <= re;
          if (re) rrow_early_reg <= rrow;
          if (re_reg) rrow_reg <= rrow_early_reg;
        end
      end else begin : g_direct_row
        always @(posedge clk) begin
          if (re) rrow_reg <= rrow;
        end
      end

      genvar row;
      genvar col;
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        wire [ROWS-1:0] macro_ren;
        wire [MACRO_AW-1:0] macro_raddr;

        // Read pins of one macro column
        if (EARLY_READ != 0) begin : g_early_pins
          reg [MACRO_AW-1:0] raddr_reg;

          // Every column keeps its own copies. Without keep, synthesis
          // merges them back into one flop.
          for (row = 0; row < ROWS; row = row + 1) begin : g_ren
            reg ren_reg;

            (* keep *)
            always @(posedge clk) begin
              ren_reg <= re && (rrow == row);
            end

            assign macro_ren[row] = ren_reg;
          end

          (* keep *)
          always @(posedge clk) begin
            raddr_reg <= raddr[MACRO_AW-1:0];
          end

          assign macro_raddr = raddr_reg;
        end else begin : g_direct_pins
          for (row = 0; row < ROWS; row = row + 1) begin : g_ren
            assign macro_ren[row] = re && (rrow == row);
          end

          assign macro_raddr = raddr[MACRO_AW-1:0];
        end

        for (row = 0; row < ROWS; row = row + 1) begin : g_row
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_ren[row]),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (we && (wrow == row)),
              .waddr_in (waddr[MACRO_AW-1:0]),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end

      assign rdata = row_rdata[rrow_reg][WIDTH-1:0];
    end
  endgenerate

endmodule
