// Unit pick proof of one channel of the stager
module mnf_buf_unit_pick_fv #(
    parameter SLOTS = 16
) (
    input wire             clk,
    input wire             rst_n,
    input wire [SLOTS-1:0] arrive,
    input wire [SLOTS-1:0] leave,
    input wire [SLOTS-1:0] later,
    input wire             cut,
    input wire             grant
);

  localparam [2:0] IDLE = 3'd0;
  localparam [2:0] WAIT = 3'd1;
  localparam [2:0] FILL = 3'd2;
  localparam [2:0] FULL = 3'd3;

  // Reset in the first cycle, and at any time after
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  wire checking = rst_n && !first_reg;

  // Slots as the stager runs them: a job waits for its first unit, holds
  // part of its four units, then has all four. A channel reset ends a job
  // that waits or holds part of its units, and a job with all four ends on
  // its own.
  reg [2:0] phase_reg[0:SLOTS-1];
  reg [1:0] count_reg[0:SLOTS-1];
  reg [SLOTS-1:0] start;
  reg [SLOTS-1:0] fill;
  wire req;
  wire [SLOTS-1:0] hit;
  integer s;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      start[s] = phase_reg[s] == WAIT;
      fill[s]  = phase_reg[s] == FILL;
    end
  end

  mnf_buf_unit_pick #(
      .SLOTS(SLOTS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .fill (fill),
      .later(later),
      .cut  (cut),
      .grant(grant),
      .req  (req),
      .hit  (hit)
  );

  // The allocator grants only on a request
  always @* begin
    if (checking) assume (!grant || req);
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!rst_n) begin
        phase_reg[s] <= IDLE;
        count_reg[s] <= 2'd0;
      end else begin
        case (phase_reg[s])
          IDLE: if (arrive[s]) phase_reg[s] <= WAIT;
          WAIT: begin
            if (hit[s]) begin
              phase_reg[s] <= FILL;
              count_reg[s] <= 2'd1;
            end else if (cut && leave[s]) begin
              phase_reg[s] <= IDLE;
            end
          end
          FILL: begin
            if (hit[s]) begin
              count_reg[s] <= count_reg[s] + 2'd1;
              if (count_reg[s] == 2'd3) phase_reg[s] <= FULL;
            end else if (cut && leave[s]) begin
              phase_reg[s] <= IDLE;
            end
          end
          default: if (leave[s]) phase_reg[s] <= IDLE;
        endcase
      end
    end
  end

  // Plain starts of other slots while a slot waits without priority
  wire plain_start = (|(hit & start)) && ((start & later) == {SLOTS{1'b0}});
  reg [4:0] passed_reg[0:SLOTS-1];

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!rst_n || !start[s] || hit[s]) passed_reg[s] <= 5'd0;
      else if (plain_start && !later[s] && (passed_reg[s] != 5'd31)) passed_reg[s] <= passed_reg[s] + 5'd1;
    end
  end

  reg [SLOTS-1:0] fill_low;
  reg             fill_one;

  always @* begin
    fill_low = fill & ~(fill - 1'b1);
    fill_one = fill == fill_low;
  end

  // At most one part set, every granted unit lands in exactly one waiting
  // slot, the part set first, then a later plane, and no request without a
  // slot that wants a unit
  always @(posedge clk) begin
    if (checking) begin
      p_one_fill : assert (fill_one);
      p_hit_one : assert ((hit & (hit - 1'b1)) == {SLOTS{1'b0}});
      p_hit_wants : assert ((hit & ~(start | fill)) == {SLOTS{1'b0}});
      p_no_loss : assert (!(grant && !cut) || (|hit));
      p_cut : assert (!cut || (!req && hit == {SLOTS{1'b0}}));
      p_req : assert (req == ((|(start | fill)) && !cut));
      p_fill_first : assert (fill == {SLOTS{1'b0}} || (hit & ~fill) == {SLOTS{1'b0}});
      p_later_first : assert ((start & later) == {SLOTS{1'b0}} || (hit & start & ~later) == {SLOTS{1'b0}});
    end
  end

  // A job without priority is passed by fewer plain starts than there are
  // other slots. The turn register holds ones above the slot that started
  // last, and a waiting job has been passed at most once by each slot that
  // the turn went over since it began to wait.
  wire [SLOTS-1:0] above = dut.above_reg;
  wire [SLOTS-1:0] below = ~above;
  reg  [      5:0] turn;

  always @* begin
    turn = 6'd0;
    for (s = 0; s < SLOTS; s = s + 1) turn = turn + {5'd0, below[s]};
  end

  always @(posedge clk) begin
    if (checking) p_turn_shape : assert ((below & (below + 1'b1)) == {SLOTS{1'b0}});
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_fair
      always @(posedge clk) begin
        if (checking) begin
          p_fair : assert (passed_reg[g] < SLOTS);
          p_fair_above :
          assert (!start[g] || g < turn || {1'b0, passed_reg[g]} <= SLOTS - 1 - g + turn);
          p_fair_below : assert (!start[g] || g >= turn || {1'b0, passed_reg[g]} + g + 1 <= turn);
        end
      end
    end
  endgenerate

  // Reachability: a later plane passes a job that waited first, and a part
  // set fills while new jobs wait
  reg passed_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) passed_seen_reg <= 1'b0;
    else if ((|(hit & start & later)) && (|(start & ~later))) passed_seen_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (checking) begin
      c_later_passes : cover (passed_seen_reg && plain_start);
      c_full_then_start : cover ((|(hit & fill)) && (|start) && !cut);
    end
  end

endmodule
