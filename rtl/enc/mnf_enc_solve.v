`include "mnf_defs.vh"

// Parity solver of the encoder
//
// The twelve row sums of a codeword are reduced one step per cycle. A
// triangular step takes work row k, adds its back-substitution value to
// parity word g+k and XORs rotated copies of it into every row of parity
// column g+k. Pass 1 leaves E T^-1 A s + C s in the bottom rows, the dense
// phi^-1 block turns that into p1 a chunk at a time, and after p1 is folded
// back through B and D, pass 2 completes p2. A correct solve leaves every
// work row at zero.
module mnf_enc_solve #(
    parameter CIRC = `MNF_CIRC
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           start,
    input  wire [`MNF_BASE_ROWS*CIRC-1:0] start_rows,
    output wire                           idle,
    input  wire [                    3:0] par_index,
    output wire [               CIRC-1:0] par_word,
    output wire [     `MNF_BASE_ROWS-1:0] par_ready,
    output wire                           done
);

  /* verilator lint_off UNUSEDPARAM */
  // Each module uses only part of the generated table
  `include "mnf_ldpc_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROWS = `MNF_BASE_ROWS;
  localparam GAP = LDPC_GAP;
  localparam TRI = ROWS - GAP;
  localparam SHIFT_W = `MNF_SHIFT_W;
  localparam ROW_W = 4;
  localparam COLUMN_W = 52;
  localparam ENTRIES = 4;
  localparam ENTRY_W = 13;
  localparam ENTRY_VALID = 12;
  localparam PHI_CHUNK_W = CIRC / 8;
  localparam PHI_CHUNK_INDEX_W = 3;
  localparam PHI_CHUNKS = CIRC / PHI_CHUNK_W;
  localparam PHI_STEPS = GAP * PHI_CHUNKS;
  localparam STEP_W = 6;
  localparam integer TRI_LAST_VALUE = TRI - 1;
  localparam integer PHI_LAST_VALUE = PHI_STEPS - 1;
  localparam integer COL_LAST_VALUE = GAP - 1;
  localparam [STEP_W-1:0] TRI_LAST = TRI_LAST_VALUE[STEP_W-1:0];
  localparam [STEP_W-1:0] PHI_LAST = PHI_LAST_VALUE[STEP_W-1:0];
  localparam [STEP_W-1:0] COL_LAST = COL_LAST_VALUE[STEP_W-1:0];
  localparam [ROW_W-1:0] GAP_ROWS = GAP[ROW_W-1:0];
  localparam [ROW_W-1:0] LAST_ROW = 4'd11;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_TRI1 = 3'd1;
  localparam [2:0] ST_PHI = 3'd2;
  localparam [2:0] ST_COL = 3'd3;
  localparam [2:0] ST_TRI2 = 3'd4;

  reg [                  2:0] state_reg;
  reg [           STEP_W-1:0] step_reg;

  reg                         ctl_step_valid_reg;
  reg                         ctl_src_par_reg;
  reg [            ROW_W-1:0] ctl_src_index_reg;
  reg [          ENTRIES-1:0] ctl_entry_en_reg;
  reg [    ENTRIES*ROW_W-1:0] ctl_entry_row_reg;
  reg [  ENTRIES*SHIFT_W-1:0] ctl_entry_amount_reg;
  reg                         ctl_out_en_reg;
  reg [            ROW_W-1:0] ctl_out_index_reg;
  reg [          SHIFT_W-1:0] ctl_out_amount_reg;
  reg                         ctl_ready_set_reg;
  reg                         ctl_phi_valid_reg;
  reg                         ctl_phi_last_reg;
  reg [                  1:0] ctl_phi_block_reg;
  reg [PHI_CHUNK_INDEX_W-1:0] ctl_phi_chunk_reg;

  reg [        ROWS*CIRC-1:0] work_reg;
  reg [        ROWS*CIRC-1:0] work_next;
  reg [        ROWS*CIRC-1:0] par_reg;
  reg [        ROWS*CIRC-1:0] par_next;
  reg [             ROWS-1:0] par_ready_reg;
  reg                         done_reg;

  // Sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg  <= {STEP_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) state_reg <= ST_TRI1;
          step_reg <= {STEP_W{1'b0}};
        end
        ST_TRI1: begin
          if (step_reg == TRI_LAST) begin
            state_reg <= ST_PHI;
            step_reg  <= {STEP_W{1'b0}};
          end else begin
            step_reg <= step_reg + 1'b1;
          end
        end
        ST_PHI: begin
          if (step_reg == PHI_LAST) begin
            state_reg <= ST_COL;
            step_reg  <= {STEP_W{1'b0}};
          end else begin
            step_reg <= step_reg + 1'b1;
          end
        end
        ST_COL: begin
          if (step_reg == COL_LAST) begin
            state_reg <= ST_TRI2;
            step_reg  <= {STEP_W{1'b0}};
          end else begin
            step_reg <= step_reg + 1'b1;
          end
        end
        ST_TRI2: begin
          if (step_reg == TRI_LAST) begin
            state_reg <= ST_IDLE;
            step_reg  <= {STEP_W{1'b0}};
          end else begin
            step_reg <= step_reg + 1'b1;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
          step_reg  <= {STEP_W{1'b0}};
        end
      endcase
    end
  end

  // Step decode
  wire is_tri = (state_reg == ST_TRI1) || (state_reg == ST_TRI2);
  wire is_col = (state_reg == ST_COL);
  wire is_phi = (state_reg == ST_PHI);
  wire [ROW_W-1:0] parity_column = is_tri ? (GAP_ROWS + step_reg[ROW_W-1:0]) : step_reg[ROW_W-1:0];
  reg [COLUMN_W-1:0] column_entries;

  // The table is read as an AND-OR over its parity columns, because an
  // indexed select is inferred as a ROM and synthesis refuses one this large
  integer table_column;
  always @* begin
    column_entries = {COLUMN_W{1'b0}};
    for (table_column = 0; table_column < ROWS; table_column = table_column + 1) begin
      if (parity_column == table_column[ROW_W-1:0]) begin
        column_entries = column_entries |
            LDPC_COL[(`MNF_INFO_COLS+table_column)*COLUMN_W+:COLUMN_W];
      end
    end
  end
  reg [SHIFT_W-1:0] diag_shift;
  reg [ENTRIES*SHIFT_W-1:0] entry_amount;

  integer entry;
  always @* begin
    diag_shift = {SHIFT_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (is_tri && column_entries[entry*ENTRY_W+ENTRY_VALID] &&
          (column_entries[entry*ENTRY_W+SHIFT_W+:ROW_W] == step_reg[ROW_W-1:0])) begin
        diag_shift = column_entries[entry*ENTRY_W+:SHIFT_W];
      end
    end
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      entry_amount[entry*SHIFT_W+:SHIFT_W] = column_entries[entry*ENTRY_W+:SHIFT_W] - diag_shift;
    end
  end

  // Step control
  integer field;
  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_step_valid_reg   <= 1'b0;
      ctl_src_par_reg      <= 1'b0;
      ctl_src_index_reg    <= {ROW_W{1'b0}};
      ctl_entry_en_reg     <= {ENTRIES{1'b0}};
      ctl_entry_row_reg    <= {(ENTRIES * ROW_W) {1'b0}};
      ctl_entry_amount_reg <= {(ENTRIES * SHIFT_W) {1'b0}};
      ctl_out_en_reg       <= 1'b0;
      ctl_out_index_reg    <= {ROW_W{1'b0}};
      ctl_out_amount_reg   <= {SHIFT_W{1'b0}};
      ctl_ready_set_reg    <= 1'b0;
      ctl_phi_valid_reg    <= 1'b0;
      ctl_phi_last_reg     <= 1'b0;
      ctl_phi_block_reg    <= 2'd0;
      ctl_phi_chunk_reg    <= {PHI_CHUNK_INDEX_W{1'b0}};
    end else begin
      ctl_step_valid_reg <= is_tri || is_col;
      ctl_src_par_reg    <= is_col;
      ctl_src_index_reg  <= step_reg[ROW_W-1:0];
      for (field = 0; field < ENTRIES; field = field + 1) begin
        ctl_entry_en_reg[field] <= column_entries[field*ENTRY_W+ENTRY_VALID];
        ctl_entry_row_reg[field*ROW_W+:ROW_W] <= column_entries[field*ENTRY_W+SHIFT_W+:ROW_W];
      end
      ctl_entry_amount_reg <= entry_amount;
      ctl_out_en_reg       <= is_tri;
      ctl_out_index_reg    <= GAP_ROWS + step_reg[ROW_W-1:0];
      ctl_out_amount_reg   <= {SHIFT_W{1'b0}} - diag_shift;
      ctl_ready_set_reg    <= (state_reg == ST_TRI2);
      ctl_phi_valid_reg    <= is_phi;
      ctl_phi_last_reg     <= is_phi && (step_reg == PHI_LAST);
      ctl_phi_block_reg    <= step_reg[PHI_CHUNK_INDEX_W+:2];
      ctl_phi_chunk_reg    <= step_reg[PHI_CHUNK_INDEX_W-1:0];
    end
  end

  // Step datapath
  // Only p1 words are ever a step's source, so two index bits select them
  wire [        CIRC-1:0] source = ctl_src_par_reg ? par_reg[ctl_src_index_reg[1:0]*CIRC+:CIRC] :
                                   work_reg[ctl_src_index_reg*CIRC+:CIRC];
  wire [ENTRIES*CIRC-1:0] update;
  wire [CIRC-1:0] out_word;

  genvar lane;
  generate
    for (lane = 0; lane < ENTRIES; lane = lane + 1) begin : g_update
      mnf_enc_rotr #(
          .WIDTH   (CIRC),
          .AMOUNT_W(SHIFT_W)
      ) u_rotr (
          .data  (source),
          .amount(ctl_entry_amount_reg[lane*SHIFT_W+:SHIFT_W]),
          .result(update[lane*CIRC+:CIRC])
      );
    end
  endgenerate

  mnf_enc_rotr #(
      .WIDTH   (CIRC),
      .AMOUNT_W(SHIFT_W)
  ) u_out_rotr (
      .data  (source),
      .amount(ctl_out_amount_reg),
      .result(out_word)
  );

  // Dense block
  wire [ROW_W-1:0] phi_row = TRI[ROW_W-1:0] + {2'b00, ctl_phi_block_reg};
  wire [PHI_CHUNK_W-1:0] phi_chunk = work_reg[phi_row*CIRC+ctl_phi_chunk_reg*PHI_CHUNK_W+:PHI_CHUNK_W];
  wire [3*CIRC-1:0] phi_product;

  mnf_enc_phi #(
      .CIRC         (CIRC),
      .CHUNK_W      (PHI_CHUNK_W),
      .CHUNK_INDEX_W(PHI_CHUNK_INDEX_W)
  ) u_phi (
      .block      (ctl_phi_block_reg),
      .chunk_index(ctl_phi_chunk_reg),
      .chunk      (phi_chunk),
      .product    (phi_product)
  );

  // Row and parity updates
  integer row;
  integer lane_index;
  always @* begin
    // Loop variables are set on every path so they infer no latch
    row        = 0;
    lane_index = 0;
    work_next  = work_reg;
    par_next   = par_reg;
    if (ctl_step_valid_reg) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        for (lane_index = 0; lane_index < ENTRIES; lane_index = lane_index + 1) begin
          if (ctl_entry_en_reg[lane_index] &&
              (ctl_entry_row_reg[lane_index*ROW_W+:ROW_W] == row[ROW_W-1:0])) begin
            work_next[row*CIRC+:CIRC] = work_next[row*CIRC+:CIRC] ^ update[lane_index*CIRC+:CIRC];
          end
        end
      end
      if (ctl_out_en_reg) begin
        par_next[ctl_out_index_reg*CIRC+:CIRC] = par_next[ctl_out_index_reg*CIRC+:CIRC] ^ out_word;
      end
    end
    if (ctl_phi_valid_reg) begin
      for (row = 0; row < GAP; row = row + 1) begin
        par_next[row*CIRC+:CIRC] = par_next[row*CIRC+:CIRC] ^ phi_product[row*CIRC+:CIRC];
      end
    end
  end

  // Work and parity rows are loaded whole at start, so they need no reset
  always @(posedge clk) begin
    if (start) begin
      work_reg <= start_rows;
      par_reg  <= {(ROWS * CIRC) {1'b0}};
    end else if (ctl_step_valid_reg || ctl_phi_valid_reg) begin
      work_reg <= work_next;
      par_reg  <= par_next;
    end
  end

  // Parity word ready flags
  always @(posedge clk) begin
    if (!rst_n) begin
      par_ready_reg <= {ROWS{1'b0}};
      done_reg      <= 1'b0;
    end else begin
      done_reg <= ctl_step_valid_reg && ctl_ready_set_reg && (ctl_out_index_reg == LAST_ROW);
      if (start) begin
        par_ready_reg <= {ROWS{1'b0}};
      end else begin
        if (ctl_step_valid_reg && ctl_ready_set_reg) par_ready_reg[ctl_out_index_reg] <= 1'b1;
        if (ctl_phi_valid_reg && ctl_phi_last_reg) par_ready_reg[GAP-1:0] <= {GAP{1'b1}};
      end
    end
  end

  assign idle      = (state_reg == ST_IDLE) && !ctl_step_valid_reg && !ctl_phi_valid_reg;
  assign par_word  = par_reg[par_index*CIRC+:CIRC];
  assign par_ready = par_ready_reg;
  assign done      = done_reg;

endmodule
