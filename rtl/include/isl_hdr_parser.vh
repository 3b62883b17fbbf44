// =============================================================================
// isl_hdr_parser.vh : header parser fields, registers and codes
// =============================================================================

`ifndef ISL_HDR_PARSER_VH
`define ISL_HDR_PARSER_VH

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
`define ISL_HP_POS_W         16
`define ISL_HP_HB_OCTETS     128
`define ISL_HP_HB_W          1024
`define ISL_HP_WIN_OCTETS    12
`define ISL_HP_WIN_W         96
`define ISL_HP_CNT_W         4
`define ISL_HP_OFS_W         14
`define ISL_HP_DIST_W        17
`define ISL_HP_SIG_OCTETS    64
`define ISL_HP_SEQ_W         4
`define ISL_HP_QUEUE         3
`define ISL_HP_GAP           4

// Contexts
`define ISL_HP_CTX_EXPRESS   1'b0
`define ISL_HP_CTX_PREEMPT   1'b1

// Comparator anchors
`define ISL_HP_ANCHOR_W      2
`define ISL_HP_ANCHOR_L2     2'd0
`define ISL_HP_ANCHOR_L3     2'd1
`define ISL_HP_ANCHOR_L4     2'd2
`define ISL_HP_ANCHOR_PAY    2'd3

// Fixed protocol values
`define ISL_HP_PROTO_UDP     8'd17
`define ISL_HP_PTP_HDR       34

// CRC-64/XZ, reflected form of 0x42F0E1EBA9EA3693
`define ISL_HP_CRC64_POLY    64'hC96C5795D7870F42

// -----------------------------------------------------------------------------
// Registers, byte offsets within the port's 1 KiB slice
// -----------------------------------------------------------------------------
`define ISL_HP_SLICE_W       10
`define ISL_HP_TPID          10'h000
`define ISL_HP_RTAG_TYPE     10'h004
`define ISL_HP_PTP_TYPE      10'h008
`define ISL_HP_PTP_PORTS     10'h00C
`define ISL_HP_CLASS         10'h010
`define ISL_HP_SID           10'h014
`define ISL_HP_IP_TYPES      10'h018
`define ISL_HP_CMP_BASE      10'h100
`define ISL_HP_CMP_STRIDE    16
`define ISL_HP_CMP_CTRL      2'd0
`define ISL_HP_CMP_MASK      2'd1
`define ISL_HP_CMP_VALUE     2'd2

// Register fields
`define ISL_HP_SID_METHOD    1:0
`define ISL_HP_SID_SRC       4
`define ISL_HP_SID_DSCP      5
`define ISL_HP_SID_PORT      6
`define ISL_HP_SID_W         7
`define ISL_HP_CLASS_W       27
`define ISL_HP_CMP_OFFSET    13:0
`define ISL_HP_CMP_ANCHOR    17:16
`define ISL_HP_CMP_ENABLE    31

// Reset values
`define ISL_HP_TPID_RESET    32'h88A8_8100
`define ISL_HP_RTAG_RESET    16'hF1C1
`define ISL_HP_PTPE_RESET    16'h88F7
`define ISL_HP_PORTS_RESET   32'h0140_013F
`define ISL_HP_CLASS_RESET   27'h0FA_C688
`define ISL_HP_SID_RESET     7'h40
`define ISL_HP_IPT_RESET     32'h86DD_0800

// -----------------------------------------------------------------------------
// Configuration groups, by the stage that adopts them
// -----------------------------------------------------------------------------
// Group 1: {ip types, anchors[15..0], offsets[15..0], sid, class, ptp type,
// rtag type, tpids}
`define ISL_HP_G1_W          386
`define ISL_HP_G1_TPID0      15:0
`define ISL_HP_G1_TPID1      31:16
`define ISL_HP_G1_RTAG       47:32
`define ISL_HP_G1_PTPE       63:48
`define ISL_HP_G1_CLASS      90:64
`define ISL_HP_G1_SID        97:91
`define ISL_HP_G1_OFS_LSB    98
`define ISL_HP_G1_ANC_LSB    322
`define ISL_HP_G1_IPV4       369:354
`define ISL_HP_G1_IPV6       385:370

// Group 2: {values, masks, enables}
`define ISL_HP_G2_W          1040
`define ISL_HP_G2_EN_LSB     0
`define ISL_HP_G2_MASK_LSB   16
`define ISL_HP_G2_VAL_LSB    528

// Group 3: PTP UDP ports {general, event}
`define ISL_HP_G3_W          32

// -----------------------------------------------------------------------------
// Layer 2 decode (stage 1)
// -----------------------------------------------------------------------------
`define ISL_HP_D1_W          32
`define ISL_HP_D1_TAG1       0
`define ISL_HP_D1_TAGS       2:1
`define ISL_HP_D1_RTAG       3
`define ISL_HP_D1_RSEQ       19:4
`define ISL_HP_D1_L2         20
`define ISL_HP_D1_IPV4E      21
`define ISL_HP_D1_IPV6E      22
`define ISL_HP_D1_L3POS      27:23
`define ISL_HP_D1_PTPE       28
`define ISL_HP_D1_CLASS      31:29

// Layer 3 decode (stage 2)
`define ISL_HP_D2_W          19
`define ISL_HP_D2_V4         0
`define ISL_HP_D2_V6         1
`define ISL_HP_D2_L3DONE     2
`define ISL_HP_D2_UDPC       3
`define ISL_HP_D2_L4POS      10:4
`define ISL_HP_D2_L3KIND     12:11
`define ISL_HP_D2_PTPE       13
`define ISL_HP_D2_L3POS      18:14

// Layer 4 decode (stage 3)
`define ISL_HP_D3_W          9
`define ISL_HP_D3_UDP        0
`define ISL_HP_D3_PTPC       1
`define ISL_HP_D3_PTPB       8:2

// PTP decode (stage 4)
`define ISL_HP_D4_W          29
`define ISL_HP_D4_PTP        0
`define ISL_HP_D4_TYPE       4:1
`define ISL_HP_D4_DOMAIN     12:5
`define ISL_HP_D4_SEQ        28:13

`endif
