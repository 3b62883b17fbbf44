// =============================================================================
// isl_defs.vh : shared widths, fields and codes
// =============================================================================

`ifndef ISL_DEFS_VH
`define ISL_DEFS_VH

// -----------------------------------------------------------------------------
// Ports and time
// -----------------------------------------------------------------------------
`define ISL_PORTS            4
`define ISL_PORT_W           2

// Monotonic and linear time: {ns[63:0], frac[15:0]}, frac in 2^-16 ns
`define ISL_NS_W             64
`define ISL_FRAC_W           16
`define ISL_TIME_W           80
`define ISL_EPOCH_W          4

// PTP form
`define ISL_SEC_W            48
`define ISL_PTPNS_W          32
`define ISL_INCFRAC_W        32

// -----------------------------------------------------------------------------
// Receive interface (25GMII-style)
// -----------------------------------------------------------------------------
`define ISL_RXD_W            64
`define ISL_RXC_W            8
`define ISL_LANES            8

`define ISL_CC_IDLE          8'h07
`define ISL_CC_START         8'hFB
`define ISL_CC_TERM          8'hFD
`define ISL_CC_ERROR         8'hFE
`define ISL_CC_SEQ           8'h9C
`define ISL_PREAMBLE         8'h55

// Code table indices
`define ISL_CT_ENTRIES       16
`define ISL_CT_SMD_E         4'd0
`define ISL_CT_SMD_S0        4'd1
`define ISL_CT_SMD_C0        4'd5
`define ISL_CT_SMD_V         4'd9
`define ISL_CT_SMD_R         4'd10
`define ISL_CT_FRAG0         4'd11
`define ISL_CT_W             128

// Reset contents of the code table, entry 0 in the low octet
`define ISL_CT_RESET         128'h00_B3_7F_4C_E6_19_07_2A_9E_52_61_B3_7F_4C_E6_D5

// mPacket kinds
`define ISL_KIND_W           3
`define ISL_KIND_EXPRESS     3'd0
`define ISL_KIND_START       3'd1
`define ISL_KIND_CONT        3'd2
`define ISL_KIND_VERIFY      3'd3
`define ISL_KIND_RESPOND     3'd4
`define ISL_KIND_BAD_SMD     3'd5

// Check-octet result
`define ISL_CHK_W            2
`define ISL_CHK_BAD          2'd0
`define ISL_CHK_FCS          2'd1
`define ISL_CHK_MCRC         2'd2
`define ISL_CHK_NONE         2'd3

// Line-event kinds
`define ISL_LINE_W           2
`define ISL_LINE_ERROR       2'd0
`define ISL_LINE_LOCAL_FAULT 2'd1
`define ISL_LINE_REMOTE_FAULT 2'd2
`define ISL_LINE_OTHER_OS    2'd3

`define ISL_LEN_W            14
`define ISL_MAX_LEN_RESET    14'd9216

// -----------------------------------------------------------------------------
// Receive entry, carried from isl_rx_port through the asynchronous FIFO
//   [109:108] apply tag, [107:106] type, [105:42] payload, [41:0] control
// -----------------------------------------------------------------------------
`define ISL_RXE_W            110
`define ISL_RXE_TAG          109:108
`define ISL_RXE_TYPE         107:106
`define ISL_RXE_PAYLOAD      105:42
`define ISL_RXE_CTRL         41:0

`define ISL_RXT_DATA         2'd0
`define ISL_RXT_START        2'd1
`define ISL_RXT_LINE         2'd2

// Past the tag gate the tag field holds the bank and the stale flag
`define ISL_RXE_BANK         108
`define ISL_RXE_STALE        109
`define ISL_TAG_W            2

// START control fields (payload holds the first-octet time, ns)
`define ISL_RXS_FRAC         15:0
`define ISL_RXS_KIND         18:16
`define ISL_RXS_FRAME        20:19
`define ISL_RXS_FRAG         22:21
`define ISL_RXS_FRAG_BREAK   23
`define ISL_RXS_BAD_PRE      24
`define ISL_RXS_UNLOCKED     25
`define ISL_RXS_PREEMPT      26
`define ISL_RXS_CODE_ERR     27

// DATA control fields (payload holds up to eight octets, first octet in [7:0])
`define ISL_RXD_NBYTES       3:0
`define ISL_RXD_LAST         4
`define ISL_RXD_CHK          6:5
`define ISL_RXD_CODE_ERR     7
`define ISL_RXD_GIANT        8
`define ISL_RXD_RUNT         9
`define ISL_RXD_LEN          23:10
`define ISL_RXD_WCODE        24
`define ISL_RXD_WCODE_OCT    27:25

// LINE control fields (payload holds the run's start time, ns)
`define ISL_RXL_FRAC         15:0
`define ISL_RXL_KIND         17:16
`define ISL_RXL_OS_DATA      41:18

// -----------------------------------------------------------------------------
// Port configuration, carried to each receive domain
// -----------------------------------------------------------------------------
`define ISL_LATCOMP_W        32
`define ISL_PCFG_W           242
`define ISL_PCFG_ENABLE      0
`define ISL_PCFG_PREEMPT     1
`define ISL_PCFG_MAX_LEN     15:2
`define ISL_PCFG_LATCOMP     47:16
`define ISL_PCFG_CODES       175:48
`define ISL_PCFG_KEY         239:176
`define ISL_PCFG_TAG         241:240

// -----------------------------------------------------------------------------
// Servo crossing between isl_time_base and isl_port_time
// -----------------------------------------------------------------------------
`define ISL_SRV_STAMP_W      80
`define ISL_SRV_CORR_W       128

// -----------------------------------------------------------------------------
// Record buffer and record lane
// -----------------------------------------------------------------------------
`define ISL_RB_LINE_W        512
`define ISL_RB_LINES         512
`define ISL_RB_LINE_AW       9
`define ISL_RB_WORD_AW       12
`define ISL_REC_LEN_W        11

// Lane item kinds, merger to packer
`define ISL_ITEM_W           2
`define ISL_ITEM_RECORD      2'd0
`define ISL_ITEM_STEP        2'd1

// -----------------------------------------------------------------------------
// Record header, four 64-bit words at the start of every record
// -----------------------------------------------------------------------------
`define ISL_HDR_OCTETS       32

// word 0
`define ISL_H0_LEN           15:0
`define ISL_H0_TYPE          19:16
`define ISL_H0_PORT          21:20
`define ISL_H0_EPOCH         25:22
`define ISL_H0_LATE          26
`define ISL_H0_UNLOCKED      27
`define ISL_H0_SOURCE        31:28
`define ISL_H0_LEFT_EXP      31:28
`define ISL_H0_CAPLEN        45:32
`define ISL_H0_LEFT_MAN      47:46
`define ISL_H0_FRAC          63:48

// word 2 of a frame record
`define ISL_H2_WIRELEN       13:0
`define ISL_H2_CHK           15:14
`define ISL_H2_KIND          18:16
`define ISL_H2_FRAME         20:19
`define ISL_H2_FRAG          22:21
`define ISL_H2_CODE_ERR      23
`define ISL_H2_GIANT         24
`define ISL_H2_RUNT          25
`define ISL_H2_FRAG_BREAK    26
`define ISL_H2_BAD_PRE       27
`define ISL_H2_TRUNC         28
`define ISL_H2_PT_SEQ        29
`define ISL_H2_PT_SHORT      30
`define ISL_H2_FRAME_END     31
`define ISL_H2_SEQ           63:32

// word 3 of a frame record
`define ISL_H3_CMP           15:0
`define ISL_H3_HANDLE        27:16
`define ISL_H3_HIT           28
`define ISL_H3_TC            31:29
`define ISL_H3_RSEQ          47:32
`define ISL_H3_RTAG          48
`define ISL_H3_VLANS         50:49
`define ISL_H3_L3            52:51
`define ISL_H3_UDP           53
`define ISL_H3_PTP           54
`define ISL_H3_PTP_TYPE      58:55
`define ISL_H3_GATE_FIRST    59
`define ISL_H3_GATE_LAST     60
`define ISL_H3_GATE_CLOSED   61
`define ISL_H3_GUARD         62
`define ISL_H3_PT_GATE       63

// Time left of a frame record, exponent and mantissa of a 6-bit code
// counted in units of 8 ns, rounded down and saturating at the top code
`define ISL_LEFT_EXP_W       4
`define ISL_LEFT_MAN_W       2
`define ISL_LEFT_UNIT_SHIFT  3
`define ISL_LEFT_SAT_NS      32'd917504

// Record types
`define ISL_REC_FRAME        4'd0
`define ISL_REC_LINE         4'd1
`define ISL_REC_DROP         4'd2
`define ISL_REC_STEP         4'd3
`define ISL_REC_TRIGGER      4'd4
`define ISL_REC_STOPPED      4'd5
`define ISL_REC_PAD          4'd15

// Drop sources
`define ISL_DROP_RECBUF      4'd0
`define ISL_DROP_STAGING     4'd1
`define ISL_DROP_DMA_ERROR   4'd2
`define ISL_DROP_STOPPED     4'd3

// -----------------------------------------------------------------------------
// Staging and host buffers
// -----------------------------------------------------------------------------
`define ISL_STG_LINE_W       512
`define ISL_STG_LINES        4096
`define ISL_STG_PTR_W        13
`define ISL_BUFSZ_W          9
`define ISL_BUF_BYTES_W      21
`define ISL_CNT_W            32

// Builder status counters, in order within each port's group
`define ISL_BLD_CNT_N        5
`define ISL_BLD_CNT_RECORDS  0
`define ISL_BLD_CNT_DROPS    1
`define ISL_BLD_CNT_DROP_OCT 2
`define ISL_BLD_CNT_FILTERED 3
`define ISL_BLD_CNT_TRUNC    4

// Packer status counters
`define ISL_PK_CNT_N         4
`define ISL_PK_CNT_RECORDS   0
`define ISL_PK_CNT_DROPS     1
`define ISL_PK_CNT_DROP_OCT  2
`define ISL_PK_CNT_MARKERS   3

// Error classes for the capture filter
`define ISL_FILT_W           8
`define ISL_FILT_CHK_BAD     0
`define ISL_FILT_CODE_ERR    1
`define ISL_FILT_GIANT       2
`define ISL_FILT_RUNT        3
`define ISL_FILT_FRAG_BREAK  4
`define ISL_FILT_BAD_PRE     5
`define ISL_FILT_TRUNC       6
`define ISL_FILT_BAD_SMD     7

// -----------------------------------------------------------------------------
// Per-port analysis
// -----------------------------------------------------------------------------
// Latencies in core cycles after the cycle in which the receive entry is taken
`define ISL_PARSE_LAT        3
`define ISL_GATE_LAT         6
`define ISL_PT_LAT           8
`define ISL_ANL_LAT          13
`define ISL_SID_LAT          8

// Octet time steps in 2^-16 ns: one 8-octet entry, and O[j] within an entry
`define ISL_WORD_STEP        24'd167772
`define ISL_OCT_STEPS        {19'd146801, 19'd125829, 19'd104858, 19'd83886, 19'd62915, 19'd41943, 19'd20972, 19'd0}

`define ISL_TC_W             3
`define ISL_TCS              8
`define ISL_CMPS             16
`define ISL_HANDLE_W         12
`define ISL_SIG_W            64
`define ISL_RSEQ_W           16
`define ISL_GLEFT_W          32

// Header forms
`define ISL_L3_NONE          2'd0
`define ISL_L3_IPV4          2'd1
`define ISL_L3_IPV6          2'd2

// Classification key: {PTP_TYPE, PTP, UDP, L3, RTAG, VLANS, TC}
`define ISL_CKEY_W           14
`define ISL_CKEY_TC          2:0
`define ISL_CKEY_VLANS       4:3
`define ISL_CKEY_RTAG        5
`define ISL_CKEY_L3          7:6
`define ISL_CKEY_UDP         8
`define ISL_CKEY_PTP         9
`define ISL_CKEY_PTP_TYPE    13:10

// Stream key to isl_stream_id: {method, key bits}, port added by the table
`define ISL_SID_METHOD_W     2
`define ISL_SID_VID          2'd0
`define ISL_SID_DMAC_VID     2'd1
`define ISL_SID_SMAC_VID     2'd2
`define ISL_SID_IP           2'd3
`define ISL_SKEY_BITS        96
`define ISL_SKEY_W           98

// Parser result of one mPacket (ph_*), at end + ISL_ANL_LAT
`define ISL_PH_W             152
`define ISL_PH_CKEY          13:0
`define ISL_PH_CMP           29:14
`define ISL_PH_HIT           30
`define ISL_PH_HANDLE        42:31
`define ISL_PH_RSEQ          58:43
`define ISL_PH_PTP_DOMAIN    66:59
`define ISL_PH_PTP_SEQ       82:67
`define ISL_PH_SIG           146:83
`define ISL_PH_SIG_VALID     147
`define ISL_PH_KEY_VALID     148
`define ISL_PH_RSV           151:149

// Gate result of one mPacket (pg_*), at end + ISL_GATE_LAT
`define ISL_PG_W             72
`define ISL_PG_FIRST         0
`define ISL_PG_LAST          1
`define ISL_PG_CLOSED        2
`define ISL_PG_GUARD         3
`define ISL_PG_CUT           4
`define ISL_PG_LIST_ERR      5
`define ISL_PG_IDLE          6
`define ISL_PG_RSV           7
`define ISL_PG_LEFT          39:8
`define ISL_PG_OPEN_FIRST    47:40
`define ISL_PG_OPEN_LAST     55:48
`define ISL_PG_CLOSED_IN     63:56
`define ISL_PG_CLOSED_GAP    71:64

// Preemption tracker result of one mPacket (pt_*), at end + ISL_PT_LAT
`define ISL_PT_W             96
`define ISL_PT_KINDS         7:0
`define ISL_PT_FRAME_END     8
`define ISL_PT_RSV           15:9
`define ISL_PT_FIRST_TIME    95:16

// Decision kinds, one bit each, shared by the event format and the units
`define ISL_GK_W             4
`define ISL_GK_CLOSED        0
`define ISL_GK_GUARD         1
`define ISL_GK_LIST_ERR      2

`define ISL_PK_W             8
`define ISL_PK_START_OPEN    0
`define ISL_PK_CONT_NO_OPEN  1
`define ISL_PK_CONT_FRAME    2
`define ISL_PK_FRAG_COUNT    3
`define ISL_PK_SHORT         4
`define ISL_PK_SHORT_FINAL   5
`define ISL_PK_GATE_CLOSE    6
`define ISL_PK_GATE_RESUME   7

`define ISL_FK_W             4
`define ISL_FK_DUPLICATE     0
`define ISL_FK_LOST          1
`define ISL_FK_OUT_OF_ORDER  2
`define ISL_FK_ROGUE         3

// -----------------------------------------------------------------------------
// Events: common part, then the end payload (valid when END is set)
// -----------------------------------------------------------------------------
`define ISL_EVC_W            132
`define ISL_EV_TIME          79:0
`define ISL_EV_PORT          81:80
`define ISL_EV_END           82
`define ISL_EV_LATE          83
`define ISL_EV_WM            84
`define ISL_EV_CMP           100:85
`define ISL_EV_ERR           108:101
`define ISL_EV_GATE          112:109
`define ISL_EV_PRE           120:113
`define ISL_EV_FRER          124:121
`define ISL_EV_TIN           128:125
`define ISL_EV_RSV           131:129

`define ISL_EV_W             480
`define ISL_EV_FIRST_TIME    211:132
`define ISL_EV_WIRELEN       225:212
`define ISL_EV_KIND          228:226
`define ISL_EV_CHECK         230:229
`define ISL_EV_CODE_ERR      231
`define ISL_EV_GIANT         232
`define ISL_EV_RUNT          233
`define ISL_EV_FRAG_BREAK    234
`define ISL_EV_BAD_PRE       235
`define ISL_EV_TRUNC         236
`define ISL_EV_UNLOCKED      237
`define ISL_EV_FRAME_END     238
`define ISL_EV_PH            390:239
`define ISL_EV_PG            462:391
`define ISL_EV_PT_KINDS      470:463
`define ISL_EV_BANK          471
`define ISL_EV_END_RSV       479:472

// -----------------------------------------------------------------------------
// AXI
// -----------------------------------------------------------------------------
`define ISL_AXI_ADDR_W       64
`define ISL_AXI_DATA_W       512
`define ISL_AXI_STRB_W       64
`define ISL_AXI_ID_W         2
`define ISL_AXI_ID_DATA      2'd0
`define ISL_AXI_ID_CMPL      2'd1
`define ISL_AXIL_ADDR_W      20
`define ISL_AXIL_DATA_W      32

// -----------------------------------------------------------------------------
// Internal register bus
// -----------------------------------------------------------------------------
`define ISL_REG_ADDR_W       20
`define ISL_REG_DATA_W       32

// Unit windows, by address bits [19:12]
`define ISL_WIN_PARSE        8'h03
`define ISL_WIN_SID          8'h04
`define ISL_WIN_PT           8'h05
`define ISL_WIN_TRIG         8'h06
`define ISL_WIN_FRER         8'h07
`define ISL_WIN_STATS        8'h08
`define ISL_WIN_CORR         8'h09
`define ISL_WIN_GATE0        8'h10

`endif
