`include "mnf_defs.vh"

// Command token to list class and LUN operation
module mnf_sched_map (
    /* verilator lint_off UNUSEDSIGNAL */
    // ring, masks and move destination are taken elsewhere or not at all
    input  wire [   `MNF_TOK_W-1:0] tok_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                      known,
    output reg  [              1:0] cls,
    output reg  [`MNF_LOP_OP_W-1:0] lopc,
    output reg                      stage,
    output reg  [              1:0] src,
    output reg                      xen,
    output reg                      nocrc,
    output reg                      norcv,
    output reg                      full_page,
    output reg                      erase,
    output reg                      barrier,
    output reg                      barrier_channel
);

  localparam [1:0] CLS_READ = 2'd0;
  localparam [1:0] CLS_WRITE = 2'd1;
  localparam [1:0] CLS_OTHER = 2'd2;

  wire [7:0] opcode = tok_data[`MNF_TOK_OPCODE];
  /* verilator lint_off UNUSEDSIGNAL */
  // IRQ_NOW is taken by q and CACHE is reserved
  wire [7:0] flags = tok_data[`MNF_TOK_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    known = 1'b1;
    cls = CLS_OTHER;
    lopc = `MNF_LOPC_RESET;
    stage = 1'b0;
    src = `MNF_SRC_HOST;
    xen = 1'b0;
    nocrc = 1'b0;
    norcv = 1'b0;
    full_page = 1'b0;
    erase = 1'b0;
    barrier = 1'b0;
    barrier_channel = 1'b0;
    case (opcode)
      `MNF_OP_READ: begin
        lopc  = `MNF_LOPC_READ;
        cls   = CLS_READ;
        nocrc = flags[`MNF_FLAG_NO_CRC];
        norcv = flags[`MNF_FLAG_NO_RCV];
      end
      `MNF_OP_PROGRAM: begin
        lopc = `MNF_LOPC_PROGRAM;
        cls = CLS_WRITE;
        stage = 1'b1;
        xen = flags[`MNF_FLAG_XOR];
        nocrc = flags[`MNF_FLAG_NO_CRC];
        full_page = 1'b1;
      end
      `MNF_OP_PROG_PARITY: begin
        lopc = `MNF_LOPC_PROGRAM;
        cls = CLS_WRITE;
        stage = 1'b1;
        src = `MNF_SRC_XOR;
        nocrc = 1'b1;
        full_page = 1'b1;
      end
      `MNF_OP_MOVE: begin
        lopc = `MNF_LOPC_PROGRAM;
        cls = CLS_WRITE;
        stage = 1'b1;
        src = `MNF_SRC_RELOC;
        nocrc = flags[`MNF_FLAG_NO_CRC];
        full_page = 1'b1;
      end
      `MNF_OP_ERASE: begin
        lopc  = `MNF_LOPC_ERASE;
        cls   = CLS_WRITE;
        erase = 1'b1;
      end
      `MNF_OP_RESET: lopc = `MNF_LOPC_RESET;
      `MNF_OP_SET_FEAT: begin
        lopc = `MNF_LOPC_SET_FEAT;
        barrier = 1'b1;
      end
      `MNF_OP_GET_FEAT: lopc = `MNF_LOPC_GET_FEAT;
      `MNF_OP_LUN_SET_FEAT: lopc = `MNF_LOPC_LSET_FEAT;
      `MNF_OP_LUN_GET_FEAT: lopc = `MNF_LOPC_LGET_FEAT;
      `MNF_OP_PARAM_PAGE: lopc = `MNF_LOPC_PARAM;
      `MNF_OP_READ_ID: lopc = `MNF_LOPC_READ_ID;
      `MNF_OP_MODE_SWITCH: begin
        lopc = `MNF_LOPC_MODE_SW;
        barrier = 1'b1;
        barrier_channel = 1'b1;
      end
      `MNF_OP_TRAIN: lopc = `MNF_LOPC_TRAIN;
      default: known = 1'b0;
    endcase
  end

endmodule
