// Two-stage population count of the flip bits of one group
module mnf_bf_popcount #(
    parameter WIDTH   = 1024,
    parameter COUNT_W = 11
) (
    input  wire               clk,
    input  wire [  WIDTH-1:0] bits,
    output wire [COUNT_W-1:0] count
);

  localparam CHUNK_W = 32;
  localparam CHUNKS = WIDTH / CHUNK_W;

  function [3:0] count8;
    input [7:0] value;
    integer index;
    begin
      count8 = 4'd0;
      for (index = 0; index < 8; index = index + 1) count8 = count8 + {3'd0, value[index]};
    end
  endfunction

  // Stage one, 32-bit chunks
  reg [5:0] chunk_reg[0:CHUNKS-1];

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      wire [CHUNK_W-1:0] slice = bits[chunk*CHUNK_W+:CHUNK_W];
      wire [4:0] low = {1'b0, count8(slice[7:0])} + {1'b0, count8(slice[15:8])};
      wire [4:0] high = {1'b0, count8(slice[23:16])} + {1'b0, count8(slice[31:24])};

      always @(posedge clk) begin
        chunk_reg[chunk] <= {1'b0, low} + {1'b0, high};
      end
    end
  endgenerate

  // Stage two, a balanced adder tree. Node n adds nodes 2n + 1 and 2n + 2,
  // and the chunks are the leaves from node CHUNKS - 1 on.
  wire [COUNT_W-1:0] node[0:2*CHUNKS-2];
  reg [COUNT_W-1:0] count_reg;

  genvar leaf;
  genvar inner;
  generate
    for (leaf = 0; leaf < CHUNKS; leaf = leaf + 1) begin : g_leaf
      assign node[CHUNKS-1+leaf] = {{(COUNT_W - 6) {1'b0}}, chunk_reg[leaf]};
    end
    for (inner = 0; inner < CHUNKS - 1; inner = inner + 1) begin : g_inner
      assign node[inner] = node[2*inner+1] + node[2*inner+2];
    end
  endgenerate

  always @(posedge clk) begin
    count_reg <= node[0];
  end

  assign count = count_reg;

endmodule
