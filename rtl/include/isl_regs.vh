// =============================================================================
// isl_regs.vh : register map of the register block
// =============================================================================

`ifndef ISL_REGS_VH
`define ISL_REGS_VH

// -----------------------------------------------------------------------------
// Windows, by address bits [19:12]
// -----------------------------------------------------------------------------
`define ISL_WIN_W            8
`define ISL_WIN_LOCAL        8'h00
`define ISL_WIN_TIME         8'h01
`define ISL_WIN_DMA          8'h02

// Analysis units on the register bus, one valid each
`define ISL_UNITS            11
`define ISL_UNIT_PARSE       0
`define ISL_UNIT_SID         1
`define ISL_UNIT_PT          2
`define ISL_UNIT_TRIG        3
`define ISL_UNIT_FRER        4
`define ISL_UNIT_STATS       5
`define ISL_UNIT_CORR        6
`define ISL_UNIT_GATE0       7
`define ISL_UNIT_PRESENT     11'b11111111111

// Word address inside a window, address bits [11:2]
`define ISL_WADDR_W          10

// -----------------------------------------------------------------------------
// Global registers (byte offsets)
// -----------------------------------------------------------------------------
`define ISL_REG_ID           12'h000
`define ISL_REG_VERSION      12'h004
`define ISL_REG_STATUS       12'h008
`define ISL_REG_FIFO_OVF     12'h00C
`define ISL_REG_CAPTURE_CTRL 12'h010
`define ISL_REG_CLOSE_TMO    12'h014
`define ISL_REG_IRQ_STATUS   12'h020
`define ISL_REG_IRQ_ENABLE   12'h024
`define ISL_REG_APPLY_CMD    12'h040
`define ISL_REG_APPLY_STATUS 12'h044
`define ISL_REG_APPLY_NS     12'h048
`define ISL_REG_APPLY_SEC_LO 12'h04C
`define ISL_REG_APPLY_SEC_HI 12'h050
`define ISL_REG_APPLY_KEY_LO 12'h058
`define ISL_REG_APPLY_KEY_HI 12'h05C
`define ISL_REG_ROLE_STATUS  12'h018

`define ISL_ID_VALUE         32'h49534C54
`define ISL_VERSION_VALUE    32'h00010000
`define ISL_CLOSE_TMO_RESET  32'd390625

// CAPTURE_CTRL
`define ISL_CAP_EN_BIT       0
`define ISL_CAP_MODE         5:4

// IRQ_STATUS and IRQ_ENABLE
`define ISL_IRQ_N            4
`define ISL_IRQ_TIME         0
`define ISL_IRQ_DMA          1
`define ISL_IRQ_OVERFLOW     2
`define ISL_IRQ_APPLY_DONE   3

// APPLY_CMD and APPLY_STATUS
`define ISL_APPLY_GO         0
`define ISL_APPLY_AT_TIME    1
`define ISL_APPLY_BUSY       0
`define ISL_APPLY_PENDING    1
`define ISL_APPLY_REFUSED    2

// Settling margin after an activation, 2^17 ns
`define ISL_SETTLE_SHIFT     18

// -----------------------------------------------------------------------------
// Port groups: shadow at 0x100 + 0x40 p, applied view at 0x900 + 0x40 p
// -----------------------------------------------------------------------------
`define ISL_PORT_SHADOW_BASE 12'h100
`define ISL_PORT_APPLIED_BASE 12'h900
`define ISL_PORT_STRIDE      12'h040

// Offsets inside a port group
`define ISL_PREG_CTRL        6'h00
`define ISL_PREG_MAX_LEN     6'h04
`define ISL_PREG_LATCOMP     6'h08
`define ISL_PREG_SNAP_LEN    6'h0C
`define ISL_PREG_FILT_MASK   6'h10
`define ISL_PREG_CODE0       6'h20
`define ISL_PREG_CODE1       6'h24
`define ISL_PREG_CODE2       6'h28
`define ISL_PREG_CODE3       6'h2C
`define ISL_PREG_FILT_CMP    6'h14

// PORT_CTRL
`define ISL_PCTRL_ENABLE     0
`define ISL_PCTRL_PREEMPT    1
`define ISL_PCTRL_FILTER_EN  2
`define ISL_PCTRL_ROLE_LO    4
`define ISL_PCTRL_PAIR       6
`define ISL_PCTRL_W          7
`define ISL_PCTRL_FIELDS     7'h77

// Port roles
`define ISL_ROLE_INDEPENDENT 2'd0
`define ISL_ROLE_INGRESS     2'd1
`define ISL_ROLE_EGRESS      2'd2

`define ISL_SNAP_LEN_RESET   14'd128

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------
`define ISL_REG_BLD_CNT_BASE 12'h400
`define ISL_BLD_CNT_STRIDE   12'h020
`define ISL_REG_MERGE_LATE   12'h480
`define ISL_REG_PK_CNT_BASE  12'h4C0

// -----------------------------------------------------------------------------
// AXI responses
// -----------------------------------------------------------------------------
`define ISL_RESP_OKAY        2'b00
`define ISL_RESP_SLVERR      2'b10

`endif
