`include "mnf_defs.vh"

// Descriptor fetch, landing and retire
//
// The fetcher picks a ring by priority and credit, takes one tag for every
// posted descriptor it may read (up to 16, never past the ring end or a 4 KiB
// page) and reads them as one burst on AXI ID 0 or 1. Beats are paired into
// descriptors and written straight into the command table at their tags, so
// the data of the two IDs may interleave freely. The retire pipeline then
// reads each descriptor back in fetch order, checks it, sends its token and
// the tag's initial record, and advances SQ_HEAD.
module mnf_q_fetch (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   ctrl_enable,
    input  wire [       4*58-1:0] sq_base,
    input  wire [        4*4-1:0] sq_size,
    input  wire [        4*8-1:0] sq_weight,
    input  wire [       4*12-1:0] sq_tail,
    input  wire [            3:0] sq_enable,
    input  wire [            3:0] sq_stopped,
    output wire [       4*12-1:0] sq_head,
    output wire [            3:0] fetch_err,
    output wire                   fetch_idle,
    input  wire [   `MNF_TAG_W:0] tags_free,
    input  wire                   alloc_valid,
    output wire                   alloc_ready,
    input  wire [ `MNF_TAG_W-1:0] alloc_tag,
    output wire                   drop_valid,
    output wire [ `MNF_TAG_W-1:0] drop_tag,
    output wire                   ct_wr_valid,
    output wire [ `MNF_TAG_W-1:0] ct_wr_tag,
    output wire [ `MNF_DSC_W-1:0] ct_wr_data,
    output wire                   ct_rd_valid,
    input  wire                   ct_rd_ready,
    output wire [ `MNF_TAG_W-1:0] ct_rd_tag,
    input  wire [ `MNF_DSC_W-1:0] ct_rd_data,
    output wire                   fch_valid,
    input  wire                   fch_ready,
    output wire [           63:0] fch_addr,
    output wire [            7:0] fch_len,
    output wire                   fch_id,
    input  wire                   fdat_valid,
    output wire                   fdat_ready,
    input  wire [`MNF_WORD_W-1:0] fdat_data,
    input  wire                   fdat_last,
    input  wire [            1:0] fdat_resp,
    input  wire                   fdat_id,
    output wire                   tok_valid,
    input  wire                   tok_ready,
    output wire [ `MNF_TOK_W-1:0] tok_data,
    output wire                   init_valid,
    input  wire                   init_ready,
    output wire [ `MNF_TAG_W-1:0] init_tag,
    output wire [            2:0] init_count,
    output wire [            7:0] init_status,
    output wire [           15:0] init_cid,
    output wire [            1:0] init_ring,
    output wire                   init_irq,
    output wire                   init_parity,
    // Stripe members and closing contexts
    output wire                   xmb_valid,
    output wire [            2:0] xmb_ctx,
    input  wire [            7:0] xor_ctx_release,
    input  wire                   parity_done,
    input  wire [ `MNF_TAG_W-1:0] parity_tag,
    output wire                   xdrop_valid,
    output wire [            2:0] xdrop_ctx
);

  localparam NRING = 4;
  localparam PTR_W = 12;
  localparam BASE_W = 58;
  localparam TAG_W = `MNF_TAG_W;
  localparam N_W = 5;
  localparam MAX_DESC = 5'd16;
  localparam PAGE_DESC = 7'd64;
  localparam FIFO_DEPTH = 4;
  localparam INIT_W = TAG_W + 3 + 8 + 16 + 2 + 1 + 1;

  localparam [1:0] F_IDLE = 2'd0;
  localparam [1:0] F_ALLOC = 2'd1;
  localparam [1:0] F_ISSUE = 2'd2;

  // Ring state
  reg  [      PTR_W-1:0] fetch_ptr_reg   [0:NRING-1];
  reg  [      PTR_W-1:0] head_reg        [0:NRING-1];
  reg  [            7:0] credit_reg      [0:NRING-1];
  reg  [        N_W-1:0] candidate_reg   [0:NRING-1];
  reg  [     BASE_W-1:0] addr_reg        [0:NRING-1];
  reg  [      NRING-1:0] dead_reg;

  // Issue state
  reg  [            1:0] state_reg;
  reg                    cur_id_reg;
  reg  [        N_W-1:0] cur_n_reg;
  reg  [            3:0] alloc_idx_reg;
  reg  [     BASE_W-1:0] cur_addr_reg;

  // Per-ID state
  reg  [      TAG_W-1:0] taglist_reg     [     0:31];
  reg  [            1:0] id_busy_reg;
  reg  [            1:0] id_ring_reg     [      0:1];
  reg  [        N_W-1:0] id_n_reg        [      0:1];
  reg  [        N_W-1:0] beat_reg        [      0:1];
  reg  [            1:0] last_reg;
  reg  [           15:0] landed_reg      [      0:1];
  reg  [           15:0] bad_reg         [      0:1];
  reg  [        N_W-1:0] retire_idx_reg  [      0:1];
  reg  [`MNF_WORD_W-1:0] hold_reg        [      0:1];
  reg  [            1:0] hold_bad_reg;
  reg  [            1:0] order_reg;
  reg  [            1:0] order_count_reg;

  // Landing stage, open from the cycle after reset
  reg                    active_reg;
  reg                    land_valid_reg;
  reg                    land_id_reg;
  reg  [            3:0] land_idx_reg;
  reg                    land_bad_reg;
  reg  [ `MNF_DSC_W-1:0] land_data_reg;

  // Retire stages
  reg                    r1_valid_reg;
  reg  [      TAG_W-1:0] r1_tag_reg;
  reg  [            1:0] r1_ring_reg;
  reg                    r1_bad_reg;
  reg                    r2_valid_reg;
  reg  [      TAG_W-1:0] r2_tag_reg;
  reg  [            1:0] r2_ring_reg;
  reg                    r2_bad_reg;
  reg  [ `MNF_DSC_W-1:0] r2_data_reg;

  // Ring sizes and burst candidates
  wire [      PTR_W-1:0] ring_mask       [0:NRING-1];
  wire [      PTR_W-1:0] ring_tail       [0:NRING-1];
  wire [        N_W-1:0] candidate_next  [0:NRING-1];
  wire [     BASE_W-1:0] addr_next       [0:NRING-1];
  wire [            7:0] weight_eff      [0:NRING-1];

  genvar r;
  generate
    for (r = 0; r < NRING; r = r + 1) begin : g_ring
      wire [3:0] size_raw = sq_size[4*r+:4];
      wire [3:0] size_eff = (size_raw < 4'd2) ? 4'd2 : ((size_raw > 4'd12) ? 4'd12 : size_raw);
      wire [PTR_W:0] entries = {{PTR_W{1'b0}}, 1'b1} << size_eff;
      wire [PTR_W-1:0] posted = (ring_tail[r] - fetch_ptr_reg[r]) & ring_mask[r];
      wire [PTR_W:0] to_end = entries - {1'b0, fetch_ptr_reg[r]};
      wire [5:0] page_slot = sq_base[BASE_W*r+:6] + fetch_ptr_reg[r][5:0];
      wire [6:0] to_page = PAGE_DESC - {1'b0, page_slot};
      wire [PTR_W:0] min_end = ({1'b0, posted} < to_end) ? {1'b0, posted} : to_end;
      wire [PTR_W:0] min_page = (min_end < {6'd0, to_page}) ? min_end : {6'd0, to_page};
      wire [7:0] weight = sq_weight[8*r+:8];

      assign ring_mask[r] = entries[PTR_W-1:0] - 1'b1;
      assign ring_tail[r] = sq_tail[PTR_W*r+:PTR_W];
      assign candidate_next[r] = (min_page < {8'd0, MAX_DESC}) ? min_page[N_W-1:0] : MAX_DESC;
      assign addr_next[r] = sq_base[BASE_W*r+:BASE_W] + {{(BASE_W - PTR_W) {1'b0}}, fetch_ptr_reg[r]};
      assign weight_eff[r] = (weight == 8'd0) ? 8'd1 : weight;
      assign sq_head[PTR_W*r+:PTR_W] = head_reg[r];

      always @(posedge clk) begin
        addr_reg[r] <= addr_next[r];
      end
    end
  endgenerate

  // Ring choice
  reg     [NRING-1:0] live;
  reg     [NRING-1:0] pick_onehot;
  reg     [      1:0] pick_ring;
  reg                 pick_any;
  integer             i;
  integer             j;

  always @* begin
    pick_onehot = {NRING{1'b0}};
    pick_ring   = 2'd0;
    pick_any    = 1'b0;
    for (i = 0; i < NRING; i = i + 1) begin
      live[i] = ctrl_enable && sq_enable[i] && !sq_stopped[i] && !dead_reg[i] && (candidate_reg[i] != {N_W{1'b0}});
    end
    for (i = NRING - 1; i >= 0; i = i - 1) begin
      if (live[i] && (credit_reg[i] != 8'd0)) begin
        pick_onehot = {NRING{1'b0}};
        pick_onehot[i] = 1'b1;
        pick_ring = i[1:0];
        pick_any = 1'b1;
      end
    end
  end

  wire id_free = !id_busy_reg[0] || !id_busy_reg[1];
  wire new_id = id_busy_reg[0];
  wire [N_W-1:0] pick_candidate = candidate_reg[pick_ring];
  wire [N_W-1:0] pick_n = (tags_free < {{(TAG_W + 1 - N_W) {1'b0}}, pick_candidate}) ? tags_free[N_W-1:0] : pick_candidate;
  wire start = (state_reg == F_IDLE) && pick_any && id_free && (tags_free != {(TAG_W + 1) {1'b0}});
  wire reload = (state_reg == F_IDLE) && !pick_any;
  wire alloc_take = (state_reg == F_ALLOC) && alloc_valid;
  wire issue_done = (state_reg == F_ISSUE) && fch_ready;

  assign alloc_ready = (state_reg == F_ALLOC);
  assign fch_valid   = (state_reg == F_ISSUE);
  assign fch_addr    = {cur_addr_reg, 6'd0};
  assign fch_len     = {2'b00, cur_n_reg, 1'b0} - 8'd1;
  assign fch_id      = cur_id_reg;
  assign fdat_ready  = active_reg;

  // Landing
  wire beat_id = fdat_id;
  wire beat_odd = beat_reg[beat_id][0];
  wire beat_err = (fdat_resp != 2'b00);
  wire beat_take = fdat_valid && active_reg;

  assign ct_wr_valid = land_valid_reg;
  assign ct_wr_tag   = taglist_reg[{land_id_reg, land_idx_reg}];
  assign ct_wr_data  = land_data_reg;

  // Retire, stage 0
  wire head_id = order_reg[0];
  wire [N_W-1:0] head_idx = retire_idx_reg[head_id];
  wire [1:0] head_ring = id_ring_reg[head_id];
  wire head_active = (order_count_reg != 2'd0) && (head_idx != id_n_reg[head_id]);
  wire head_landed = landed_reg[head_id][head_idx[3:0]];
  wire head_dead = dead_reg[head_ring];
  wire head_done = (order_count_reg != 2'd0) && (head_idx == id_n_reg[head_id]) && last_reg[head_id];
  wire [TAG_W-1:0] head_tag = taglist_reg[{head_id, head_idx[3:0]}];

  wire [2:0] hold_count;
  wire [2:0] in_flight = {2'b00, r1_valid_reg} + {2'b00, r2_valid_reg};
  wire space_ok = (hold_count + in_flight < FIFO_DEPTH);

  wire r2_dead = dead_reg[r2_ring_reg];
  wire r2_drop = r2_valid_reg && (r2_dead || r2_bad_reg);
  wire r2_kill = r2_valid_reg && r2_bad_reg && !r2_dead;
  wire r2_good = r2_valid_reg && !r2_drop;
  wire r0_drop = head_active && head_landed && head_dead && !r2_drop;
  wire r0_read = ct_rd_valid && ct_rd_ready;

  assign ct_rd_valid = head_active && head_landed && !head_dead && space_ok;
  assign ct_rd_tag = head_tag;
  assign drop_valid = r2_drop || r0_drop;
  assign drop_tag = r2_drop ? r2_tag_reg : head_tag;
  assign fetch_err = r2_kill ? (4'b0001 << r2_ring_reg) : 4'b0000;
  assign fetch_idle  = (id_busy_reg == 2'b00) && (state_reg == F_IDLE) && !r1_valid_reg && !r2_valid_reg;

  // Retire, descriptor check
  /* verilator lint_off UNUSEDSIGNAL */
  // Pointers and metadata are only checked for alignment here
  wire [`MNF_DSC_W-1:0] dsc = r2_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           7:0] dsc_op = dsc[`MNF_DSC_OPCODE];
  wire [           3:0] dsc_mask = dsc[`MNF_DSC_CWMASK];
  wire [           7:0] dsc_flags = dsc[`MNF_DSC_FLAGS];
  reg                   op_known;

  always @* begin
    case (dsc_op)
      `MNF_OP_READ, `MNF_OP_PROGRAM, `MNF_OP_ERASE, `MNF_OP_MOVE, `MNF_OP_PROG_PARITY,
      `MNF_OP_REGEN_PAR, `MNF_OP_RESET, `MNF_OP_SET_FEAT, `MNF_OP_GET_FEAT,
      `MNF_OP_LUN_SET_FEAT, `MNF_OP_LUN_GET_FEAT, `MNF_OP_PARAM_PAGE, `MNF_OP_READ_ID,
      `MNF_OP_MODE_SWITCH, `MNF_OP_TRAIN:
      op_known = 1'b1;
      default: op_known = 1'b0;
    endcase
  end

  // A MOVE with XOR carries its source stripe where the metadata pointer would be
  wire dsc_stripe_in_meta = (dsc_op == `MNF_OP_MOVE) && dsc_flags[`MNF_FLAG_XOR];
  wire meta_misaligned = !dsc_stripe_in_meta && (|dsc[192+:5]);
  wire dsc_misaligned = meta_misaligned || (|dsc[256+:5]) || (|dsc[320+:5]) || (|dsc[384+:5]) || (|dsc[448+:5]);
  wire dsc_is_read = (dsc_op == `MNF_OP_READ);
  wire dsc_invalid = !op_known || (dsc_is_read && (dsc_mask == 4'h0)) ||
      ((dsc_op == `MNF_OP_PROGRAM) && (dsc_mask != 4'hf)) || dsc_misaligned;
  wire [2:0] mask_pop = {2'b00, dsc_mask[0]} + {2'b00, dsc_mask[1]} + {2'b00, dsc_mask[2]} + {2'b00, dsc_mask[3]};
  // A program that names a context whose PROG_PARITY has been fetched is
  // completed here with INV_CTX. The context stays closing until mnf_xor
  // releases it.
  reg [7:0] closing_reg;
  wire [2:0] dsc_ctx = dsc[`MNF_DSC_XCTX];
  wire dsc_member = (dsc_op == `MNF_OP_PROGRAM) && dsc_flags[`MNF_FLAG_XOR];
  wire dsc_inv_ctx = !dsc_invalid && dsc_member && closing_reg[dsc_ctx];
  wire dsc_closes = !dsc_invalid && (dsc_op == `MNF_OP_PROG_PARITY);
  wire dsc_token = !dsc_invalid && !dsc_inv_ctx;
  wire [2:0] dsc_count = !dsc_token ? 3'd0 : (dsc_is_read ? mask_pop : 3'd1);
  wire [7:0] dsc_status = dsc_invalid ? `MNF_ST_INVALID : dsc_inv_ctx ? `MNF_ST_INV_CTX : `MNF_ST_OK;

  reg xmb_valid_reg;
  reg [2:0] xmb_ctx_reg;
  wire [7:0] close_set = (r2_good && dsc_closes) ? (8'd1 << dsc_ctx) : 8'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      closing_reg   <= 8'd0;
      xmb_valid_reg <= 1'b0;
      xmb_ctx_reg   <= 3'd0;
    end else begin
      closing_reg   <= (closing_reg & ~xor_ctx_release) | close_set;
      xmb_valid_reg <= r2_good && dsc_token && dsc_member;
      xmb_ctx_reg   <= dsc_ctx;
    end
  end

  assign xmb_valid = xmb_valid_reg;
  assign xmb_ctx   = xmb_ctx_reg;

  // A PROG_PARITY that completes while its context is still closing was
  // aborted before its COPY, so no unit free will release the context and
  // we ask mnf_xor to drop it. The tag keeps an older parity page from
  // dropping a context that is already closing for the next stripe.
  reg [TAG_W-1:0] closer_reg      [0:7];
  reg [      7:0] closer_hit;
  reg [      2:0] closer_ctx;
  reg             xdrop_valid_reg;
  reg [      2:0] xdrop_ctx_reg;

  always @(posedge clk) begin
    if (r2_good && dsc_closes) closer_reg[dsc_ctx] <= r2_tag_reg;
  end

  always @* begin : closer_match
    integer x;
    closer_ctx = 3'd0;
    for (x = 0; x < 8; x = x + 1) begin
      closer_hit[x] = closing_reg[x] && !xor_ctx_release[x] && (closer_reg[x] == parity_tag);
      if (closer_hit[x]) closer_ctx = x[2:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      xdrop_valid_reg <= 1'b0;
      xdrop_ctx_reg   <= 3'd0;
    end else begin
      xdrop_valid_reg <= parity_done && (|closer_hit);
      xdrop_ctx_reg   <= closer_ctx;
    end
  end

  assign xdrop_valid = xdrop_valid_reg;
  assign xdrop_ctx   = xdrop_ctx_reg;

  // Token
  reg [`MNF_TOK_W-1:0] tok_next;

  always @* begin
    tok_next                   = {`MNF_TOK_W{1'b0}};
    tok_next[`MNF_TOK_TAG]     = r2_tag_reg;
    tok_next[`MNF_TOK_OPCODE]  = dsc_op;
    tok_next[`MNF_TOK_RING]    = r2_ring_reg;
    tok_next[`MNF_TOK_CH]      = dsc[`MNF_DSC_CH];
    tok_next[`MNF_TOK_TGT]     = dsc[`MNF_DSC_TGT];
    tok_next[`MNF_TOK_LUNSEL]  = dsc[`MNF_DSC_LUNSEL];
    tok_next[`MNF_TOK_ROW]     = dsc[`MNF_DSC_ROW];
    tok_next[`MNF_TOK_CWMASK]  = dsc_mask;
    tok_next[`MNF_TOK_XCTX]    = dsc[`MNF_DSC_XCTX];
    tok_next[`MNF_TOK_FLAGS]   = dsc_flags;
    tok_next[`MNF_TOK_DCH]     = dsc[`MNF_DSC_DCH];
    tok_next[`MNF_TOK_DTGT]    = dsc[`MNF_DSC_DTGT];
    tok_next[`MNF_TOK_DLUNSEL] = dsc[`MNF_DSC_DLUNSEL];
    tok_next[`MNF_TOK_DROW]    = dsc[`MNF_DSC_DROW];
    tok_next[`MNF_TOK_FADDR]   = dsc[`MNF_DSC_FADDR];
    tok_next[`MNF_TOK_FDATA]   = dsc[`MNF_DSC_FDATA];
  end

  // Each retired descriptor waits here with its initial record and token.
  // The token is let go only as the record enters the part pipeline, so no
  // part of the command can reach q ahead of it.
  localparam HOLD_W = 1 + `MNF_TOK_W + INIT_W;

  wire [INIT_W-1:0] init_next = {
    dsc_closes,
    dsc_flags[`MNF_FLAG_IRQ_NOW],
    r2_ring_reg,
    dsc[`MNF_DSC_CID],
    dsc_status,
    dsc_count,
    r2_tag_reg
  };
  wire [HOLD_W-1:0] hold_out;
  wire hold_valid;
  wire [INIT_W-1:0] init_out = hold_out[INIT_W-1:0];
  wire hold_tok = hold_out[HOLD_W-1];
  wire tok_fifo_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  // Room is reserved by space_ok before the table read, and the token FIFO
  // is only ever checked for one free entry
  wire hold_fifo_ready;
  wire [2:0] tok_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mnf_fifo #(
      .WIDTH(HOLD_W),
      .DEPTH(FIFO_DEPTH),
      .CNT_W(3)
  ) u_hold_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r2_good),
      .s_ready(hold_fifo_ready),
      .s_data ({dsc_token, tok_next, init_next}),
      .m_valid(hold_valid),
      .m_ready(init_ready),
      .m_data (hold_out),
      .count  (hold_count)
  );

  assign init_valid = hold_valid && (!hold_tok || tok_fifo_ready);

  mnf_fifo #(
      .WIDTH(`MNF_TOK_W),
      .DEPTH(FIFO_DEPTH),
      .CNT_W(3)
  ) u_tok_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(init_valid && init_ready && hold_tok),
      .s_ready(tok_fifo_ready),
      .s_data (hold_out[INIT_W+:`MNF_TOK_W]),
      .m_valid(tok_valid),
      .m_ready(tok_ready),
      .m_data (tok_data),
      .count  (tok_count)
  );

  assign init_tag    = init_out[TAG_W-1:0];
  assign init_count  = init_out[TAG_W+:3];
  assign init_status = init_out[TAG_W+3+:8];
  assign init_cid    = init_out[TAG_W+11+:16];
  assign init_ring   = init_out[TAG_W+27+:2];
  assign init_irq    = init_out[TAG_W+29];
  assign init_parity = init_out[TAG_W+30];

  // Ring pointers, credits and candidates
  always @(posedge clk) begin
    if (!rst_n) begin
      for (j = 0; j < NRING; j = j + 1) begin
        fetch_ptr_reg[j] <= {PTR_W{1'b0}};
        head_reg[j] <= {PTR_W{1'b0}};
        credit_reg[j] <= 8'd0;
        candidate_reg[j] <= {N_W{1'b0}};
      end
      dead_reg <= {NRING{1'b0}};
    end else begin
      for (j = 0; j < NRING; j = j + 1) begin
        candidate_reg[j] <= candidate_next[j];
        if (reload) credit_reg[j] <= weight_eff[j];
        else if (start && pick_onehot[j]) begin
          credit_reg[j] <= (credit_reg[j] > {3'd0, pick_n}) ? credit_reg[j] - {3'd0, pick_n} : 8'd0;
        end

        // A bad descriptor rewinds the ring to itself, which wins over a
        // fetch started in the same cycle because that fetch is dropped.
        if (r2_kill && (r2_ring_reg == j[1:0])) fetch_ptr_reg[j] <= head_reg[j];
        else if (start && pick_onehot[j])
          fetch_ptr_reg[j] <= (fetch_ptr_reg[j] + {{(PTR_W - N_W) {1'b0}}, pick_n}) & ring_mask[j];

        if (r2_good && (r2_ring_reg == j[1:0])) head_reg[j] <= (head_reg[j] + 1'b1) & ring_mask[j];

        if (r2_kill && (r2_ring_reg == j[1:0])) dead_reg[j] <= 1'b1;
        else if (dead_reg[j] && !sq_stopped[j] && !ring_in_use(j[1:0])) dead_reg[j] <= 1'b0;
      end
    end
  end

  function ring_in_use;
    input [1:0] ring;
    begin
      ring_in_use = (id_busy_reg[0] && (id_ring_reg[0] == ring)) ||
          (id_busy_reg[1] && (id_ring_reg[1] == ring)) ||
          (r1_valid_reg && (r1_ring_reg == ring)) || (r2_valid_reg && (r2_ring_reg == ring));
    end
  endfunction

  // Issue
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= F_IDLE;
      cur_id_reg    <= 1'b0;
      cur_n_reg     <= {N_W{1'b0}};
      alloc_idx_reg <= 4'd0;
    end else begin
      case (state_reg)
        F_IDLE: begin
          if (start) begin
            state_reg     <= F_ALLOC;
            cur_id_reg    <= new_id;
            cur_n_reg     <= pick_n;
            alloc_idx_reg <= 4'd0;
          end
        end
        F_ALLOC: begin
          if (alloc_take) begin
            alloc_idx_reg <= alloc_idx_reg + 1'b1;
            if ({1'b0, alloc_idx_reg} == cur_n_reg - 1'b1) state_reg <= F_ISSUE;
          end
        end
        F_ISSUE: begin
          if (fch_ready) state_reg <= F_IDLE;
        end
        default: state_reg <= F_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) cur_addr_reg <= addr_reg[pick_ring];
    if (alloc_take) taglist_reg[{cur_id_reg, alloc_idx_reg}] <= alloc_tag;
  end

  // Per-ID bookkeeping
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      id_busy_reg     <= 2'b00;
      last_reg        <= 2'b00;
      hold_bad_reg    <= 2'b00;
      order_reg       <= 2'b00;
      order_count_reg <= 2'd0;
      land_valid_reg  <= 1'b0;
      land_id_reg     <= 1'b0;
      land_idx_reg    <= 4'd0;
      land_bad_reg    <= 1'b0;
      r1_valid_reg    <= 1'b0;
      r2_valid_reg    <= 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        id_ring_reg[k]    <= 2'd0;
        id_n_reg[k]       <= {N_W{1'b0}};
        beat_reg[k]       <= {N_W{1'b0}};
        landed_reg[k]     <= 16'd0;
        bad_reg[k]        <= 16'd0;
        retire_idx_reg[k] <= {N_W{1'b0}};
      end
    end else begin
      active_reg <= 1'b1;

      // Reserve an ID
      if (start) begin
        id_busy_reg[new_id] <= 1'b1;
        id_ring_reg[new_id] <= pick_ring;
        id_n_reg[new_id]    <= pick_n;
      end

      // Issue order
      if (issue_done && head_done) begin
        order_reg[0] <= (order_count_reg == 2'd2) ? order_reg[1] : cur_id_reg;
        order_reg[1] <= cur_id_reg;
      end else if (issue_done) begin
        order_reg[order_count_reg[0]] <= cur_id_reg;
        order_count_reg <= order_count_reg + 1'b1;
      end else if (head_done) begin
        order_reg[0] <= order_reg[1];
        order_count_reg <= order_count_reg - 1'b1;
      end

      // Beats
      if (beat_take) begin
        beat_reg[beat_id] <= beat_reg[beat_id] + 1'b1;
        if (fdat_last) last_reg[beat_id] <= 1'b1;
        if (!beat_odd) hold_bad_reg[beat_id] <= beat_err;
      end
      land_valid_reg <= beat_take && beat_odd;
      if (beat_take && beat_odd) begin
        land_id_reg  <= beat_id;
        land_idx_reg <= beat_reg[beat_id][4:1];
        land_bad_reg <= hold_bad_reg[beat_id] || beat_err;
      end
      if (land_valid_reg) begin
        landed_reg[land_id_reg][land_idx_reg] <= 1'b1;
        bad_reg[land_id_reg][land_idx_reg]    <= land_bad_reg;
      end

      // Retire
      if (r0_read || r0_drop) retire_idx_reg[head_id] <= head_idx + 1'b1;
      r1_valid_reg <= r0_read;
      r2_valid_reg <= r1_valid_reg;

      // Release the ID once every descriptor and beat is through
      if (head_done) begin
        id_busy_reg[head_id]    <= 1'b0;
        last_reg[head_id]       <= 1'b0;
        beat_reg[head_id]       <= {N_W{1'b0}};
        landed_reg[head_id]     <= 16'd0;
        bad_reg[head_id]        <= 16'd0;
        retire_idx_reg[head_id] <= {N_W{1'b0}};
      end
    end
  end

  // Datapath registers
  always @(posedge clk) begin
    if (beat_take && !beat_odd) hold_reg[beat_id] <= fdat_data;
    if (beat_take && beat_odd) land_data_reg <= {fdat_data, hold_reg[beat_id]};
    if (r0_read) begin
      r1_tag_reg  <= head_tag;
      r1_ring_reg <= head_ring;
      r1_bad_reg  <= bad_reg[head_id][head_idx[3:0]];
    end
    if (r1_valid_reg) begin
      r2_tag_reg  <= r1_tag_reg;
      r2_ring_reg <= r1_ring_reg;
      r2_bad_reg  <= r1_bad_reg;
      r2_data_reg <= ct_rd_data;
    end
  end

endmodule
