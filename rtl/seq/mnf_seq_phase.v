// Bus-phase arbiter and item generator
//
// Each LUN context asks for one short phase at a time. We grant one phase
// when the generator is free, first to phases that finish a pair the same LUN
// started (a status read after its poll, data output after its 00h or 06h),
// then to everything else round-robin.
// The generator turns the granted phase into bus items, landing descriptors
// for the bytes it will read, and buffer read requests for program data.
`include "mnf_defs.vh"
`include "mnf_if_item.vh"
`include "mnf_seq_phase.vh"

module mnf_seq_phase #(
    parameter CHANNEL = 0
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // requests
    input  wire [          `MNF_NLUN_CH-1:0] req,
    input  wire [          `MNF_NLUN_CH-1:0] req_pair,
    input  wire [          `MNF_NLUN_CH-1:0] lock,
    input  wire [`MNF_NLUN_CH*`MNF_PH_W-1:0] params,
    input  wire                              hold,
    output wire [          `MNF_NLUN_CH-1:0] grant,
    // configuration
    input  wire [            `MNF_TIM_W-1:0] tim,
    input  wire                              scramble,
    // items to mnf_if
    output wire                              item_valid,
    input  wire                              item_ready,
    output wire [           `MNF_ITEM_W-1:0] item_data,
    input  wire                              done_valid,
    // landing descriptors
    output wire                              land_valid,
    input  wire                              land_ready,
    output wire [             `MNF_LD_W-1:0] land_data,
    // program data requests
    output wire                              nrd_req_valid,
    input  wire                              nrd_req_ready,
    output wire [          `MNF_BADDR_W-1:0] nrd_req_addr,
    output wire [                       7:0] nrd_req_len,
    output wire                              idle
);

  localparam N = `MNF_NLUN_CH;
  localparam [13:0] CHAN_BASE = CHANNEL * `MNF_REG_CHAN_SIZE;
  localparam [13:0] CHAN_SIZE = `MNF_REG_CHAN_SIZE;
  localparam [14:0] CW_BYTES = 15'd4608;
  localparam [10:0] CW_BEATS = 11'd1152;
  // Every DQ bit toggles from one training byte to the next
  localparam [15:0] TRAIN_PATTERN = `MNF_TRAIN_PATTERN;

  reg                  active_reg;
  reg                  mode_wait_reg;
  reg  [          4:0] step_reg;
  reg  [          4:0] id_reg;
  reg  [`MNF_PH_W-1:0] phase_reg;

  // Arbitration
  wire [        N-1:0] sibling_lock;

  genvar pair;
  generate
    for (pair = 0; pair < N; pair = pair + 2) begin : g_sibling
      assign sibling_lock[pair]   = lock[pair+1];
      assign sibling_lock[pair+1] = lock[pair];
    end
  endgenerate

  wire [N-1:0] eligible = req & ~sibling_lock & {N{!hold}};
  wire [N-1:0] eligible_pair = eligible & req_pair;
  wire [N-1:0] eligible_rest = eligible & ~req_pair;
  wire free = !active_reg && !mode_wait_reg;
  wire take_pair = free && (eligible_pair != {N{1'b0}});
  wire take_rest = free && (eligible_pair == {N{1'b0}}) && (eligible_rest != {N{1'b0}});
  wire [N-1:0] grant_pair;
  wire [N-1:0] grant_rest;

  mnf_rr_arb #(
      .N(N)
  ) u_arb_pair (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible_pair),
      .advance(take_pair),
      .grant  (grant_pair)
  );

  mnf_rr_arb #(
      .N(N)
  ) u_arb_rest (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible_rest),
      .advance(take_rest),
      .grant  (grant_rest)
  );

  assign grant = take_pair ? grant_pair : take_rest ? grant_rest : {N{1'b0}};

  // Granted phase
  reg     [`MNF_PH_W-1:0] granted_params;
  reg     [          4:0] granted_id;
  integer                 lun;
  always @* begin
    granted_params = {`MNF_PH_W{1'b0}};
    granted_id     = 5'd0;
    for (lun = 0; lun < N; lun = lun + 1) begin
      if (grant[lun]) begin
        granted_params = params[lun*`MNF_PH_W+:`MNF_PH_W];
        granted_id     = lun[4:0];
      end
    end
  end

  // Phase fields
  wire [ 3:0] ph_type = phase_reg[`MNF_PH_TYPE];
  wire [ 2:0] ph_tgt = phase_reg[`MNF_PH_TGT];
  wire [ 7:0] ph_cmd = phase_reg[`MNF_PH_CMD];
  wire [19:0] ph_row = phase_reg[`MNF_PH_ROW];
  wire [ 1:0] ph_cw = phase_reg[`MNF_PH_CW];
  wire [ 2:0] ph_ncw = phase_reg[`MNF_PH_NCW];
  wire [55:0] ph_units = phase_reg[`MNF_PH_UNITS];
  wire [ 7:0] ph_faddr = phase_reg[`MNF_PH_FADDR];
  wire [31:0] ph_fdata = phase_reg[`MNF_PH_FDATA];
  wire [14:0] ph_bytes = phase_reg[`MNF_PH_BYTES];
  wire [ 7:0] row0 = ph_row[7:0];
  wire [ 7:0] row1 = ph_row[15:8];
  wire [ 7:0] row2 = {3'd0, phase_reg[`MNF_PH_LUNSEL], ph_row[19:16]};
  wire [ 7:0] lun_addr = {7'd0, phase_reg[`MNF_PH_LUNSEL]};
  wire [ 7:0] t_adl = tim[`MNF_TIM_TADL];

  // Column high byte of codeword k is k * 0x12
  reg  [ 7:0] column_high;
  always @* begin
    case (ph_cw)
      2'd0:    column_high = 8'h00;
      2'd1:    column_high = 8'h12;
      2'd2:    column_high = 8'h24;
      default: column_high = 8'h36;
    endcase
  end

  // Step decode
  localparam [1:0] ACT_NONE = 2'd0;
  localparam [1:0] ACT_ITEM = 2'd1;
  localparam [1:0] ACT_LAND = 2'd2;
  localparam [1:0] ACT_NRD = 2'd3;

  reg  [            1:0] action;
  reg  [            3:0] item_kind;
  reg  [            7:0] item_byte;
  reg  [`MNF_ITEM_W-1:0] item_word;
  reg  [  `MNF_LD_W-1:0] land_word;
  reg  [            1:0] step_cw;
  reg                    last_step;

  wire [            1:0] land_cw = step_reg[1:0] - 2'd1 + ph_cw;

  always @* begin
    action                     = ACT_ITEM;
    item_kind                  = `MNF_IK_END;
    item_byte                  = 8'd0;
    land_word                  = {`MNF_LD_W{1'b0}};
    step_cw                    = 2'd0;
    last_step                  = 1'b0;

    land_word[`MNF_LD_LUN]     = id_reg[3:0];
    land_word[`MNF_LD_TAG]     = phase_reg[`MNF_PH_TAG];
    land_word[`MNF_LD_ROW]     = ph_row;
    land_word[`MNF_LD_PURPOSE] = phase_reg[`MNF_PH_PURPOSE];
    land_word[`MNF_LD_NOCRC]   = phase_reg[`MNF_PH_NOCRC];
    land_word[`MNF_LD_NORCV]   = phase_reg[`MNF_PH_NORCV];

    if (step_reg == 5'd0 && ph_type != `MNF_PHT_MODE && ph_type != `MNF_PHT_PROG) begin
      item_kind = `MNF_IK_SEL;
    end else begin
      case (ph_type)
        `MNF_PHT_RDCMD, `MNF_PHT_CHGCOL: begin
          case (step_reg)
            5'd1: begin
              item_kind = `MNF_IK_CMD;
              item_byte = (ph_type == `MNF_PHT_RDCMD) ? `MNF_ONFI_READ1 : `MNF_ONFI_CRC_E1;
            end
            5'd2: item_kind = `MNF_IK_ADDR;
            5'd3: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = column_high;
            end
            5'd4: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row0;
            end
            5'd5: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row1;
            end
            5'd6: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row2;
            end
            5'd7: begin
              item_kind = `MNF_IK_CMD;
              item_byte = (ph_type == `MNF_PHT_RDCMD) ? ph_cmd : `MNF_ONFI_CRC_E2;
            end
            default: last_step = 1'b1;
          endcase
        end

        `MNF_PHT_POLL, `MNF_PHT_SUSP: begin
          case (step_reg)
            5'd1: begin
              item_kind = `MNF_IK_CMD;
              item_byte = (ph_type == `MNF_PHT_SUSP) ? ph_cmd : `MNF_ONFI_STATUS_EN;
            end
            5'd2: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row0;
            end
            5'd3: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row1;
            end
            5'd4: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row2;
            end
            default: last_step = 1'b1;
          endcase
        end

        `MNF_PHT_POLL70, `MNF_PHT_CMD: begin
          if (step_reg == 5'd1) begin
            item_kind = `MNF_IK_CMD;
            item_byte = (ph_type == `MNF_PHT_POLL70) ? `MNF_ONFI_STATUS : ph_cmd;
          end else begin
            last_step = 1'b1;
          end
        end

        `MNF_PHT_STATUS, `MNF_PHT_RAW: begin
          case (step_reg)
            5'd1: begin
              action = ACT_LAND;
              land_word[`MNF_LD_KIND] = (ph_type == `MNF_PHT_STATUS) ? `MNF_LDK_STAT :
                                        phase_reg[`MNF_PH_LAND];
              land_word[`MNF_LD_ADDR] = ph_units[13:0];
              land_word[`MNF_LD_BEATS] = (ph_type == `MNF_PHT_STATUS) ? 11'd1 :
                                         ph_bytes[12:2] + {10'd0, ph_bytes[1:0] != 2'd0};
            end
            5'd2: item_kind = `MNF_IK_DOUT;
            default: last_step = 1'b1;
          endcase
        end

        `MNF_PHT_DOUT: begin
          if ({2'd0, step_reg} <= {4'd0, ph_ncw}) begin
            action                   = ACT_LAND;
            land_word[`MNF_LD_KIND]  = `MNF_LDK_CW;
            land_word[`MNF_LD_ADDR]  = ph_units[14*land_cw+:14];
            land_word[`MNF_LD_CW]    = land_cw;
            land_word[`MNF_LD_BEATS] = CW_BEATS;
          end else if ({2'd0, step_reg} == {4'd0, ph_ncw} + 7'd1) begin
            item_kind = `MNF_IK_DOUT;
          end else begin
            last_step = 1'b1;
          end
        end

        `MNF_PHT_PROG: begin
          // Each codeword's buffer read is asked for just ahead of its data
          // item, so a buffer that serves one request at a time still flows
          case (step_reg)
            5'd0: action = ACT_NRD;
            5'd1: item_kind = `MNF_IK_SEL;
            5'd2: begin
              item_kind = `MNF_IK_CMD;
              item_byte = phase_reg[`MNF_PH_COPY] ? `MNF_ONFI_COPY_PROG : `MNF_ONFI_PROG1;
            end
            5'd3, 5'd4: item_kind = `MNF_IK_ADDR;
            5'd5: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row0;
            end
            5'd6: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row1;
            end
            5'd7: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row2;
            end
            5'd8: begin
              item_kind = `MNF_IK_WAIT;
              item_byte = t_adl;
            end
            5'd10, 5'd12, 5'd14: begin
              action  = ACT_NRD;
              step_cw = step_reg[2:1];
            end
            5'd9, 5'd11, 5'd13, 5'd15: begin
              item_kind = `MNF_IK_DINC;
              step_cw   = step_reg[2:1];
            end
            5'd16: begin
              item_kind = `MNF_IK_CMD;
              item_byte = ph_cmd;
            end
            default: last_step = 1'b1;
          endcase
        end

        `MNF_PHT_ERASE: begin
          case (step_reg)
            5'd1: begin
              item_kind = `MNF_IK_CMD;
              item_byte = `MNF_ONFI_ERASE1;
            end
            5'd2: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row0;
            end
            5'd3: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row1;
            end
            5'd4: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = row2;
            end
            5'd5: begin
              item_kind = `MNF_IK_CMD;
              item_byte = ph_cmd;
            end
            default: last_step = 1'b1;
          endcase
        end

        `MNF_PHT_SETF, `MNF_PHT_GETF: begin
          case (step_reg)
            5'd1: begin
              item_kind = `MNF_IK_CMD;
              item_byte = ph_cmd;
            end
            5'd2: begin
              // LUN address cycle only for the LUN feature commands
              if ((ph_cmd == `MNF_ONFI_LSET_FEAT) || (ph_cmd == `MNF_ONFI_LGET_FEAT)) begin
                item_kind = `MNF_IK_ADDR;
                item_byte = lun_addr;
              end else begin
                action = ACT_NONE;
              end
            end
            5'd3: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = ph_faddr;
            end
            5'd4: begin
              if (ph_type == `MNF_PHT_SETF) begin
                item_kind = `MNF_IK_WAIT;
                item_byte = t_adl;
              end else begin
                last_step = 1'b1;
              end
            end
            5'd5: begin
              if (ph_type == `MNF_PHT_SETF) item_kind = `MNF_IK_DINF;
              else last_step = 1'b1;
            end
            default: last_step = 1'b1;
          endcase
        end

        `MNF_PHT_TRAIN: begin
          case (step_reg)
            5'd1: begin
              item_kind = `MNF_IK_CMD;
              item_byte = ph_cmd;
            end
            5'd2: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = lun_addr;
            end
            5'd3: item_kind = `MNF_IK_ADDR;
            5'd4: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = TRAIN_PATTERN[7:0];
            end
            5'd5: begin
              item_kind = `MNF_IK_ADDR;
              item_byte = TRAIN_PATTERN[15:8];
            end
            default: last_step = 1'b1;
          endcase
        end

        `MNF_PHT_MODE: begin
          if (step_reg == 5'd0) item_kind = `MNF_IK_MODE;
          else last_step = 1'b1;
        end

        default: last_step = 1'b1;
      endcase
    end

    // Item word
    item_word = {`MNF_ITEM_W{1'b0}};
    item_word[`MNF_ITEM_KIND] = item_kind;
    case (item_kind)
      `MNF_IK_SEL: item_word[`MNF_ITEM_TGT] = ph_tgt;
      `MNF_IK_MODE: item_word[`MNF_ITEM_DDR] = ph_cmd[0];
      `MNF_IK_END: item_word[`MNF_ITEM_ID] = id_reg;
      `MNF_IK_DINF: item_word[`MNF_ITEM_FDATA] = ph_fdata;
      `MNF_IK_DOUT: begin
        item_word[`MNF_ITEM_SCR]   = scramble && (ph_type == `MNF_PHT_DOUT);
        item_word[`MNF_ITEM_ROW]   = ph_row;
        item_word[`MNF_ITEM_CW]    = ph_cw;
        item_word[`MNF_ITEM_BYTES] = (ph_type == `MNF_PHT_DOUT) ? CW_BYTES * {12'd0, ph_ncw} :
                                     (ph_type == `MNF_PHT_STATUS) ? 15'd1 : ph_bytes;
      end
      `MNF_IK_DINC: begin
        item_word[`MNF_ITEM_SCR]   = scramble;
        item_word[`MNF_ITEM_ROW]   = ph_row;
        item_word[`MNF_ITEM_CW]    = step_cw;
        item_word[`MNF_ITEM_FREE]  = (ph_units[14*step_cw+:14] - CHAN_BASE) < CHAN_SIZE;
        item_word[`MNF_ITEM_FADDR] = ph_units[14*step_cw+:14];
        item_word[`MNF_ITEM_FIRST] = (step_cw == 2'd0);
        item_word[`MNF_ITEM_LAST]  = (step_cw == 2'd3);
      end
      default: item_word[`MNF_ITEM_BYTE] = item_byte;
    endcase
  end

  wire step_valid = active_reg;
  wire step_fire = step_valid && ((action == ACT_NONE) ||
                                  ((action == ACT_ITEM) && item_ready) ||
                                  ((action == ACT_LAND) && land_ready) ||
                                  ((action == ACT_NRD) && nrd_req_ready));

  assign item_valid    = step_valid && (action == ACT_ITEM);
  assign item_data     = item_word;
  assign land_valid    = step_valid && (action == ACT_LAND);
  assign land_data     = land_word;
  assign nrd_req_valid = step_valid && (action == ACT_NRD);
  assign nrd_req_addr  = ph_units[14*step_cw+:14];
  assign nrd_req_len   = `MNF_CW_WORDS;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg    <= 1'b0;
      mode_wait_reg <= 1'b0;
      step_reg      <= 5'd0;
      id_reg        <= 5'd0;
      phase_reg     <= {`MNF_PH_W{1'b0}};
    end else begin
      if (take_pair || take_rest) begin
        active_reg <= 1'b1;
        step_reg   <= 5'd0;
        id_reg     <= granted_id;
        phase_reg  <= granted_params;
      end else if (step_fire) begin
        step_reg <= step_reg + 5'd1;
        if (last_step) begin
          active_reg    <= 1'b0;
          mode_wait_reg <= (ph_type == `MNF_PHT_MODE);
        end
      end
      // A mode change must reach the bus before the next phase reads the timing set
      if (mode_wait_reg && done_valid) mode_wait_reg <= 1'b0;
    end
  end

  assign idle = !active_reg && !mode_wait_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only tADL goes into an item, the other waits are timed elsewhere
  wire unused_ok = ^{tim[127:56], tim[47:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
