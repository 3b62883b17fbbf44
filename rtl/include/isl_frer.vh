// =============================================================================
// isl_frer.vh : FRER analyzer widths, fields and codes
// =============================================================================

`ifndef ISL_FRER_VH
`define ISL_FRER_VH

// -----------------------------------------------------------------------------
// Streams and recovery
// -----------------------------------------------------------------------------
`define ISL_FRER_STREAMS      4096
`define ISL_FRER_AW           12
`define ISL_FRER_HIST_W       128
`define ISL_FRER_POS_W        7
`define ISL_FRER_FILL_W       8
`define ISL_FRER_FILL_FULL    8'd128
`define ISL_FRER_TMO_W        32
`define ISL_FRER_TMO_SHIFT    10
`define ISL_FRER_LOST_W       8
`define ISL_FRER_LEN_W        14

// Global timeout at reset: 1,953,125 x 1,024 ns = 2.000 s
`define ISL_FRER_TMO_RESET    32'h001D_CD65

// -----------------------------------------------------------------------------
// State row
// -----------------------------------------------------------------------------
`define ISL_FRER_ST_W         249
`define ISL_FRER_ST_SEQ       15:0
`define ISL_FRER_ST_HIST      143:16
`define ISL_FRER_ST_TAKE_ANY  144
`define ISL_FRER_ST_FILL      152:145
`define ISL_FRER_ST_LAST      216:153
`define ISL_FRER_ST_TMO       248:217
`define ISL_FRER_ST_HIST_LSB  16
`define ISL_FRER_ST_LAST_LSB  153
`define ISL_FRER_ST_TMO_LSB   217

// -----------------------------------------------------------------------------
// Counter row: eight live counters, their snapshot copies, last update time
// -----------------------------------------------------------------------------
`define ISL_FRER_CNT_N        8
`define ISL_FRER_CNT_W        64
`define ISL_FRER_CT_W         1088
`define ISL_FRER_CT_LIVE      511:0
`define ISL_FRER_CT_SNAP      1023:512
`define ISL_FRER_CT_UPD       1087:1024
`define ISL_FRER_CT_SNAP_LSB  512

`define ISL_FRER_CNT_PASSED   0
`define ISL_FRER_CNT_DUP      1
`define ISL_FRER_CNT_LOST     2
`define ISL_FRER_CNT_OOO      3
`define ISL_FRER_CNT_ROGUE    4
`define ISL_FRER_CNT_RESETS   5
`define ISL_FRER_CNT_FRAMES   6
`define ISL_FRER_CNT_OCTETS   7

// -----------------------------------------------------------------------------
// Operations in the read pipeline
// -----------------------------------------------------------------------------
// A tally counts a frame end with a handle that is not analyzed.
`define ISL_FRER_OP_W         3
`define ISL_FRER_OP_FRAME     3'd0
`define ISL_FRER_OP_READ      3'd1
`define ISL_FRER_OP_CLEAR     3'd2
`define ISL_FRER_OP_TIMEOUT   3'd3
`define ISL_FRER_OP_TALLY     3'd4

// -----------------------------------------------------------------------------
// Event queue, watermark queue, requests and write-back buffer
// -----------------------------------------------------------------------------
`define ISL_FRER_SLOTS        5
`define ISL_FRER_SLOT_W       3
`define ISL_FRER_EQ           32
`define ISL_FRER_EQ_AW        5
`define ISL_FRER_EQ_PTR_W     7
`define ISL_FRER_WMQ          8
`define ISL_FRER_WMQ_AW       3
`define ISL_FRER_REQS         32
`define ISL_FRER_REQ_AW       5
`define ISL_FRER_REQ_PTR_W    6
`define ISL_FRER_WB           8
`define ISL_FRER_WB_AW        3
`define ISL_FRER_WB_CNT_W     4

// Request entry: {length, snapshot view, event index, time ns, sequence,
// handle, op}
`define ISL_FRER_RQ_W         115
`define ISL_FRER_RQ_OP        2:0
`define ISL_FRER_RQ_HANDLE    14:3
`define ISL_FRER_RQ_SEQ       30:15
`define ISL_FRER_RQ_TIME      94:31
`define ISL_FRER_RQ_INDEX     99:95
`define ISL_FRER_RQ_SNAP      100
`define ISL_FRER_RQ_LEN       114:101

// -----------------------------------------------------------------------------
// Register window, byte offsets in 0x07000-0x07FFF
// -----------------------------------------------------------------------------
`define ISL_FRER_REG_STATUS     12'h000
`define ISL_FRER_REG_CMD        12'h004
`define ISL_FRER_REG_TMO_ARG    12'h008
`define ISL_FRER_REG_TMO_GLOBAL 12'h00C
`define ISL_FRER_REG_KEY_LO     12'h010
`define ISL_FRER_REG_KEY_HI     12'h014
`define ISL_FRER_REG_RES_STREAM 12'h020
`define ISL_FRER_REG_RES_SEQ    12'h024
`define ISL_FRER_REG_RES_TMO    12'h028
`define ISL_FRER_REG_RES_HIST0  12'h030
`define ISL_FRER_REG_RES_LAST   12'h040
`define ISL_FRER_REG_RES_UPD    12'h048
`define ISL_FRER_REG_RES_CNT0   12'h080
`define ISL_FRER_REG_EVENTS     12'h100
`define ISL_FRER_REG_FRAMES     12'h104
`define ISL_FRER_REG_UNTAGGED   12'h108
`define ISL_FRER_REG_BAD_CHECK  12'h10C
`define ISL_FRER_REG_SKIPPED    12'h110
`define ISL_FRER_REG_OVERFLOW   12'h114
`define ISL_FRER_REG_PEAK       12'h118

// STATUS bits
`define ISL_FRER_ST_BUSY      0
`define ISL_FRER_ST_DONE      1
`define ISL_FRER_ST_REFUSED   2
`define ISL_FRER_ST_INIT      3
`define ISL_FRER_ST_KEY_VALID 4

// CMD fields
`define ISL_FRER_CMD_OP       1:0
`define ISL_FRER_CMD_SNAP     4
`define ISL_FRER_CMD_STREAM   27:16

// -----------------------------------------------------------------------------
// Verdict stages
// -----------------------------------------------------------------------------
// Chain positions: 0 to 4 the frame ends of the batch ahead, 5 its command,
// 6 to 10 the frame ends of the batch, 11 its command. Choice index 12 stands
// for the row taken in stage G.
`define ISL_FRER_VD_POS       12
`define ISL_FRER_VD_NB        13
`define ISL_FRER_VD_ROW       12
`define ISL_FRER_VD_OWN       6
`define ISL_FRER_VD_CMD_AHEAD 5
`define ISL_FRER_VD_CMD_OWN   11
`define ISL_FRER_SEQ_W        16
`define ISL_FRER_CNT_SAT_W    8

// Classes of a sequence number against a base, one-hot
`define ISL_FRER_CLS_W        4
`define ISL_FRER_CLS_ROGUE    0
`define ISL_FRER_CLS_ZERO     1
`define ISL_FRER_CLS_BEHIND   2
`define ISL_FRER_CLS_AHEAD    3

// Timeout choices, one-hot: the row, the command of the batch ahead, the
// command of the batch
`define ISL_FRER_TSEL_W       3

// Command codes of CMD
`define ISL_FRER_CODE_READ    2'd1
`define ISL_FRER_CODE_CLEAR   2'd2
`define ISL_FRER_CODE_TMO     2'd3

// -----------------------------------------------------------------------------
// Row table beside the lane
// -----------------------------------------------------------------------------
// Lookups of a cycle: five lane arrivals, a stream table hint and a parser
// hint of each port, then the command.
`define ISL_FRER_LOOKUPS      14
`define ISL_FRER_LK_HINT      5
`define ISL_FRER_LK_CMD       13
`define ISL_FRER_RT           32
`define ISL_FRER_RT_AW        5
`define ISL_FRER_ALLOC        4
`define ISL_FRER_RDQ_AW       5
`define ISL_FRER_HINT_HOLD    8
`define ISL_FRER_SOURCES      5
`define ISL_FRER_LANE_Q       32
`define ISL_FRER_LANE_AW      5

// Side array codes of a lane event
`define ISL_FRER_SIDE_W       2
`define ISL_FRER_SIDE_NONE    2'd0
`define ISL_FRER_SIDE_ROW     2'd1
`define ISL_FRER_SIDE_SKIP    2'd2
`define ISL_FRER_SIDE_OVER    2'd3

`endif
