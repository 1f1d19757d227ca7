// Phase request fields, LUN context to phase generator
`ifndef MNF_SEQ_PHASE_VH
`define MNF_SEQ_PHASE_VH

`define MNF_PH_W 168
`define MNF_PH_TYPE 3:0
`define MNF_PH_TGT 6:4
`define MNF_PH_CMD 14:7
`define MNF_PH_ROW 34:15
`define MNF_PH_LUNSEL 35
`define MNF_PH_CW 37:36
`define MNF_PH_NCW 40:38
`define MNF_PH_UNITS 96:41
`define MNF_PH_FADDR 104:97
`define MNF_PH_FDATA 136:105
`define MNF_PH_BYTES 151:137
`define MNF_PH_LAND 153:152
`define MNF_PH_TAG 162:154
`define MNF_PH_PURPOSE 164:163
`define MNF_PH_NOCRC 165
`define MNF_PH_NORCV 166
`define MNF_PH_COPY 167

`define MNF_PHT_RDCMD 4'd1
`define MNF_PHT_POLL 4'd2
`define MNF_PHT_POLL70 4'd3
`define MNF_PHT_STATUS 4'd4
`define MNF_PHT_CMD 4'd5
`define MNF_PHT_CHGCOL 4'd6
`define MNF_PHT_DOUT 4'd7
`define MNF_PHT_PROG 4'd8
`define MNF_PHT_ERASE 4'd9
`define MNF_PHT_SETF 4'd10
`define MNF_PHT_GETF 4'd11
`define MNF_PHT_RAW 4'd12
`define MNF_PHT_MODE 4'd13
`define MNF_PHT_SUSP 4'd14
`define MNF_PHT_TRAIN 4'd15

// Opcodes that only the sequencer sends
`define MNF_ONFI_READ_MP 8'h32
`define MNF_ONFI_COPY_READ 8'h35
`define MNF_ONFI_COPY_PROG 8'h85

// Read DQ training pattern, first byte in bits 7:0
`define MNF_TRAIN_PATTERN 16'haa55

// Landing descriptor, phase generator to landing
`define MNF_LD_W 66
`define MNF_LD_KIND 1:0
`define MNF_LD_LUN 5:2
`define MNF_LD_ADDR 19:6
`define MNF_LD_CW 21:20
`define MNF_LD_TAG 30:22
`define MNF_LD_ROW 50:31
`define MNF_LD_PURPOSE 52:51
`define MNF_LD_BEATS 63:53
`define MNF_LD_NOCRC 64
`define MNF_LD_NORCV 65

`define MNF_LDK_STAT 2'd0
`define MNF_LDK_DATA 2'd1
`define MNF_LDK_CW 2'd2
`define MNF_LDK_RAW 2'd3

`endif
