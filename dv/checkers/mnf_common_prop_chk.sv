// Order, occupancy and grant properties of the shared FIFO, register slice
// and round-robin arbiter, the same ones the formal proofs establish

module mnf_fifo_order_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [CNT_W-1:0] count
);

  logic [WIDTH-1:0] model   [$];
  logic             push;
  logic             pop;
  logic             head_ok;
  int               size;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  always_comb begin
    size    = model.size();
    head_ok = (size != 0) && (m_data == model[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop && size != 0) void'(model.pop_front());
      if (push) model.push_back(s_data);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_ok);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == size && size <= DEPTH);
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (size != DEPTH));
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (size != 0));

endmodule

module mnf_skid_order_chk #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  logic [WIDTH-1:0] model   [$];
  logic             push;
  logic             pop;
  logic             head_ok;
  int               size;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  always_comb begin
    size    = model.size();
    head_ok = (size != 0) && (m_data == model[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop && size != 0) void'(model.pop_front());
      if (push) model.push_back(s_data);
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_ok);
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (size != 2) && size <= 2);
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (size != 0));

endmodule

module mnf_rr_arb_prop_chk #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  // Grants taken by others while a request waits, held at N once reached.
  // One packed vector instead of an array, because Verilator keeps a
  // delayed copy of every array element and this checker is on every arbiter.
  localparam W = $clog2(N + 1);

  logic [N*W-1:0] passed;
  logic           over;

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !req[i] || (grant[i] && advance)) passed[i*W+:W] <= '0;
      else if (advance && passed[i*W+:W] != W'(N)) passed[i*W+:W] <= passed[i*W+:W] + 1'b1;
    end
  end

  always_comb begin
    over = 1'b0;
    for (int i = 0; i < N; i++) if (passed[i*W+:W] == W'(N)) over = 1'b1;
  end

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0 && (|req) == (|grant));
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !over);

endmodule

bind mnf_fifo mnf_fifo_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_order_chk (.*);

bind mnf_skid mnf_skid_order_chk #(.WIDTH(WIDTH)) u_order_chk (.*);

bind mnf_rr_arb mnf_rr_arb_prop_chk #(.N(N)) u_prop_chk (.*);
