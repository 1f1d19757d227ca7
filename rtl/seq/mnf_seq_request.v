`include "mnf_defs.vh"
`include "mnf_seq_phase.vh"
`include "mnf_seq_lun.vh"

// Phase request of one LUN context, from its state and head operation
module mnf_seq_request #(
    parameter LUN = 0
) (
    input  wire [`MNF_LS_W-1:0] state,
    input  wire [        147:0] op_data,
    input  wire [          3:0] op_code,
    input  wire                 is_read,
    input  wire                 is_param,
    input  wire                 is_id,
    input  wire                 is_train,
    input  wire                 is_lun_level,
    input  wire                 cache_page,
    input  wire                 copyback_read,
    input  wire                 copyback_prog,
    input  wire                 offset_restore,
    input  wire [          7:0] restore_faddr,
    input  wire [         31:0] restore_fdef,
    // data output
    input  wire                 out_plain,
    input  wire                 out_stored,
    input  wire [         19:0] out_row,
    input  wire [          8:0] out_tag,
    input  wire [          1:0] out_purpose,
    input  wire                 out_nocrc,
    input  wire                 out_norcv,
    input  wire [         55:0] unit_addr,
    input  wire [          1:0] first_cw,
    input  wire [          1:0] next_cw,
    input  wire [          2:0] chain_count,
    // mode switch
    input  wire [          2:0] target_count,
    input  wire                 to_sdr,
    input  wire [          7:0] mode_faddr,
    input  wire [         31:0] mode_fdata,
    // cache read and cache program
    input  wire                 cache_close,
    input  wire                 cache_sequential,
    input  wire [         19:0] next_row,
    input  wire [          1:0] next_first_cw,
    input  wire                 cprog_finish,
    input  wire [         19:0] cprog_row,
    // suspend and resume
    input  wire                 susp_enter,
    input  wire [         19:0] head_row,
    input  wire [          7:0] suspend_opcode,
    input  wire [          7:0] resume_opcode,
    output reg  [`MNF_PH_W-1:0] params
);

  localparam integer TARGET_INDEX = LUN / 2;
  localparam integer LUNSEL_INDEX = LUN % 2;
  localparam [2:0] TARGET = TARGET_INDEX[2:0];
  localparam [0:0] LUNSEL = LUNSEL_INDEX[0:0];

  wire [19:0] op_row = op_data[`MNF_LOP_ROW];
  wire [8:0] op_tag = op_data[`MNF_LOP_TAG];
  wire op_last = op_data[`MNF_LOP_LAST];

  always @* begin
    params = {`MNF_PH_W{1'b0}};
    params[`MNF_PH_TGT] = TARGET;
    params[`MNF_PH_ROW] = op_row;
    params[`MNF_PH_LUNSEL] = LUNSEL;
    params[`MNF_PH_TAG] = op_tag;
    params[`MNF_PH_PURPOSE] = op_data[`MNF_LOP_PURPOSE];
    params[`MNF_PH_NOCRC] = op_data[`MNF_LOP_NOCRC];
    params[`MNF_PH_NORCV] = op_data[`MNF_LOP_NORCV];
    params[`MNF_PH_UNITS] = unit_addr;
    params[`MNF_PH_CW] = next_cw;
    params[`MNF_PH_NCW] = chain_count;
    params[`MNF_PH_FADDR] = offset_restore ? restore_faddr : op_data[`MNF_LOP_FADDR];
    params[`MNF_PH_FDATA] = offset_restore ? restore_fdef : op_data[`MNF_LOP_FDATA];
    if (out_stored) begin
      params[`MNF_PH_ROW]     = out_row;
      params[`MNF_PH_TAG]     = out_tag;
      params[`MNF_PH_PURPOSE] = out_purpose;
      params[`MNF_PH_NOCRC]   = out_nocrc;
      params[`MNF_PH_NORCV]   = out_norcv;
    end
    case (state)
      `MNF_LS_CMD_REQ: begin
        case (op_code)
          `MNF_LOPC_READ: begin
            params[`MNF_PH_TYPE] = `MNF_PHT_RDCMD;
            params[`MNF_PH_CMD]  = !op_last ? `MNF_ONFI_READ_MP :
                                   copyback_read ? `MNF_ONFI_COPY_READ : `MNF_ONFI_READ2;
            params[`MNF_PH_CW] = first_cw;
          end
          `MNF_LOPC_PROGRAM: begin
            params[`MNF_PH_TYPE] = `MNF_PHT_PROG;
            params[`MNF_PH_CMD]   = !op_last ? `MNF_ONFI_PROG_MP :
cache_page ? `MNF_ONFI_PROG_CACHE : `MNF_ONFI_PROG2;
            params[`MNF_PH_COPY] = copyback_prog;
            params[`MNF_PH_UNITS] = {
              op_data[`MNF_LOP_CW3],
              op_data[`MNF_LOP_CW2],
              op_data[`MNF_LOP_CW1],
              op_data[`MNF_LOP_CW0]
            };
          end
          `MNF_LOPC_ERASE: begin
            params[`MNF_PH_TYPE] = `MNF_PHT_ERASE;
            params[`MNF_PH_CMD]  = op_last ? `MNF_ONFI_ERASE2 : `MNF_ONFI_ERASE_MP;
          end
          `MNF_LOPC_SET_FEAT, `MNF_LOPC_LSET_FEAT: begin
            params[`MNF_PH_TYPE] = `MNF_PHT_SETF;
            params[`MNF_PH_CMD]  = (op_code == `MNF_LOPC_SET_FEAT) ? `MNF_ONFI_SET_FEAT :
                                   `MNF_ONFI_LSET_FEAT;
          end
          `MNF_LOPC_GET_FEAT, `MNF_LOPC_LGET_FEAT: begin
            params[`MNF_PH_TYPE] = `MNF_PHT_GETF;
            params[`MNF_PH_CMD]  = (op_code == `MNF_LOPC_GET_FEAT) ? `MNF_ONFI_GET_FEAT :
                                   `MNF_ONFI_LGET_FEAT;
          end
          `MNF_LOPC_PARAM, `MNF_LOPC_READ_ID: begin
            params[`MNF_PH_TYPE]  = `MNF_PHT_GETF;
            params[`MNF_PH_CMD]   = is_param ? `MNF_ONFI_PARAM : `MNF_ONFI_READ_ID;
            params[`MNF_PH_FADDR] = 8'h00;
          end
          `MNF_LOPC_TRAIN: begin
            params[`MNF_PH_TYPE] = `MNF_PHT_TRAIN;
            params[`MNF_PH_CMD]  = `MNF_ONFI_TRAIN_RD;
          end
          `MNF_LOPC_MODE_SW: begin
            params[`MNF_PH_TYPE]  = `MNF_PHT_SETF;
            params[`MNF_PH_CMD]   = `MNF_ONFI_SET_FEAT;
            params[`MNF_PH_TGT]   = target_count;
            params[`MNF_PH_FADDR] = mode_faddr;
            params[`MNF_PH_FDATA] = to_sdr ? 32'd0 : mode_fdata;
          end
          default: begin
            params[`MNF_PH_TYPE] = `MNF_PHT_CMD;
            params[`MNF_PH_CMD]  = `MNF_ONFI_RESET;
          end
        endcase
      end
      `MNF_LS_POLL_REQ: begin
        params[`MNF_PH_TYPE] = (is_lun_level || cprog_finish) ? `MNF_PHT_POLL : `MNF_PHT_POLL70;
        if (cprog_finish) params[`MNF_PH_ROW] = cprog_row;
      end
      `MNF_LS_STAT_REQ: params[`MNF_PH_TYPE] = `MNF_PHT_STATUS;
      `MNF_LS_CACHE_REQ: begin
        if (cache_close || cache_sequential) begin
          params[`MNF_PH_TYPE] = `MNF_PHT_CMD;
          params[`MNF_PH_CMD]  = cache_close ? `MNF_ONFI_CACHE_END : `MNF_ONFI_CACHE_RD;
        end else begin
          params[`MNF_PH_TYPE] = `MNF_PHT_RDCMD;
          params[`MNF_PH_CMD]  = `MNF_ONFI_CACHE_RD;
          params[`MNF_PH_ROW]  = next_row;
          params[`MNF_PH_CW]   = next_first_cw;
        end
      end
      `MNF_LS_SUSP_REQ: begin
        params[`MNF_PH_TYPE] = `MNF_PHT_SUSP;
        params[`MNF_PH_CMD]  = susp_enter ? suspend_opcode : resume_opcode;
        params[`MNF_PH_ROW]  = head_row;
      end
      `MNF_LS_OCMD_REQ: begin
        params[`MNF_PH_TYPE] = out_plain ? `MNF_PHT_CMD : `MNF_PHT_CHGCOL;
        params[`MNF_PH_CMD]  = `MNF_ONFI_READ1;
      end
      `MNF_LS_OUT_REQ: begin
        if (is_read) begin
          params[`MNF_PH_TYPE] = `MNF_PHT_DOUT;
        end else begin
          params[`MNF_PH_TYPE]  = `MNF_PHT_RAW;
          params[`MNF_PH_LAND]  = is_param ? `MNF_LDK_RAW : `MNF_LDK_DATA;
          params[`MNF_PH_BYTES] = is_param ? 15'd768 : (is_id || is_train) ? 15'd8 : 15'd4;
        end
      end
      `MNF_LS_MODE_REQ: begin
        params[`MNF_PH_TYPE] = `MNF_PHT_MODE;
        params[`MNF_PH_CMD]  = {7'd0, !to_sdr};
      end
      default: params[`MNF_PH_TYPE] = 4'd0;
    endcase
  end


  /* verilator lint_off UNUSEDSIGNAL */
  // The operation code, mask, flags and level reach the phase through the context
  wire unused_ok = ^{op_data[145], op_data[48:45], op_data[42], op_data[40:37], op_data[16:9]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
