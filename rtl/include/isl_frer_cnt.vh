// =============================================================================
// isl_frer_cnt.vh : FRER counter pipeline requests and sizes
// =============================================================================

`ifndef ISL_FRER_CNT_VH
`define ISL_FRER_CNT_VH

// -----------------------------------------------------------------------------
// Request intake
// -----------------------------------------------------------------------------
// Slots 0 to 4 carry the frame ends of a batch in slot order, slot 5 its
// command.
`define ISL_FRER_CQ_SLOTS      6
`define ISL_FRER_CQ_CLAIM_W    3
`define ISL_FRER_CQ_ROOM_W     6

// Request: {snapshot view, lost, reset, rogue, out of order, duplicate,
// passed, length, time ns, handle, op}
`define ISL_FRER_CQ_W          106
`define ISL_FRER_CQ_OP         1:0
`define ISL_FRER_CQ_HANDLE     13:2
`define ISL_FRER_CQ_TIME       77:14
`define ISL_FRER_CQ_LEN        91:78
`define ISL_FRER_CQ_PASSED     92
`define ISL_FRER_CQ_DUP        93
`define ISL_FRER_CQ_OOO        94
`define ISL_FRER_CQ_ROGUE      95
`define ISL_FRER_CQ_RESET      96
`define ISL_FRER_CQ_LOST       104:97
`define ISL_FRER_CQ_SNAP       105

// Ops: a counted frame end, or the counter part of a command, whose codes
// are those of CMD
`define ISL_FRER_CQ_OP_W       2
`define ISL_FRER_CQ_OP_COUNT   2'd0
`define ISL_FRER_CQ_OP_READ    2'd1
`define ISL_FRER_CQ_OP_CLEAR   2'd2
`define ISL_FRER_CQ_OP_KEEP    2'd3

// -----------------------------------------------------------------------------
// Queue and write-back buffer
// -----------------------------------------------------------------------------
`define ISL_FRER_CQ_DEPTH      32
`define ISL_FRER_CQ_AW         5
`define ISL_FRER_CQ_CNT_W      6
`define ISL_FRER_CWB_DEPTH     8
`define ISL_FRER_CWB_AW        3
`define ISL_FRER_CWB_CNT_W     4

`endif
