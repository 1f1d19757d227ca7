// LUN context states and step codes, shared by the context and its parts
`ifndef MNF_SEQ_LUN_VH
`define MNF_SEQ_LUN_VH

`define MNF_LS_W 6
`define MNF_LS_IDLE       6'd0
`define MNF_LS_CMD_REQ    6'd1
`define MNF_LS_CMD_INFL   6'd2
`define MNF_LS_WB         6'd3
`define MNF_LS_BUSY       6'd4
`define MNF_LS_POLL_REQ   6'd5
`define MNF_LS_POLL_INFL  6'd6
`define MNF_LS_POLL_GAP   6'd7
`define MNF_LS_STAT_REQ   6'd8
`define MNF_LS_STAT_WAIT  6'd9
`define MNF_LS_ALLOC      6'd10
`define MNF_LS_OCMD_REQ   6'd11
`define MNF_LS_OCMD_INFL  6'd12
`define MNF_LS_OUT_GAP    6'd13
`define MNF_LS_OUT_REQ    6'd14
`define MNF_LS_OUT_INFL   6'd15
`define MNF_LS_DATA_WAIT  6'd16
`define MNF_LS_GROUP      6'd17
`define MNF_LS_MODE_REQ   6'd18
`define MNF_LS_MODE_INFL  6'd19
`define MNF_LS_REPORT     6'd20
`define MNF_LS_SUSP_REQ   6'd21
`define MNF_LS_SUSP_INFL  6'd22
`define MNF_LS_TRAIN_WAIT 6'd23
`define MNF_LS_TRAIN_STEP 6'd24
`define MNF_LS_TRAIN_END  6'd25
`define MNF_LS_CACHE_WAIT 6'd26
`define MNF_LS_CACHE_REQ  6'd27
`define MNF_LS_CACHE_INFL 6'd28
`define MNF_LS_CREP       6'd29
`define MNF_LS_CPUSH      6'd30
`define MNF_LS_CPROG_WAIT 6'd31

// Cache read command for the page behind the head
`define MNF_CACHE_SEQUENTIAL 2'd0
`define MNF_CACHE_RANDOM     2'd1
`define MNF_CACHE_CLOSE      2'd2

// Suspend steps
`define MNF_SUSP_NONE    2'd0
`define MNF_SUSP_ENTER   2'd1
`define MNF_SUSP_LEAVE   2'd2
`define MNF_SUSP_RESUMED 2'd3

// Offset read steps of recovery
`define MNF_OFFSET_NONE    2'd0
`define MNF_OFFSET_SET     2'd1
`define MNF_OFFSET_READ    2'd2
`define MNF_OFFSET_RESTORE 2'd3

`endif
