// =============================================================================
// isl_dma.vh : DMA register map, entry format and limits
// =============================================================================

`ifndef ISL_DMA_VH
`define ISL_DMA_VH

// -----------------------------------------------------------------------------
// Register offsets inside the DMA window
// -----------------------------------------------------------------------------
`define ISL_DMA_CTRL          12'h000
`define ISL_DMA_STATUS        12'h004
`define ISL_DMA_BUF_SIZE      12'h008
`define ISL_DMA_DESC_INDEX    12'h010
`define ISL_DMA_DESC_ADDR_LO  12'h014
`define ISL_DMA_DESC_ADDR_HI  12'h018
`define ISL_DMA_DESC_CMD      12'h01C
`define ISL_DMA_DESC_PROD     12'h020
`define ISL_DMA_DESC_CONS     12'h024
`define ISL_DMA_CMPL_BASE_LO  12'h030
`define ISL_DMA_CMPL_BASE_HI  12'h034
`define ISL_DMA_CMPL_SIZE     12'h038
`define ISL_DMA_CMPL_PROD     12'h03C
`define ISL_DMA_CMPL_CONS     12'h040
`define ISL_DMA_IRQ_STATUS    12'h050
`define ISL_DMA_IRQ_ENABLE    12'h054
`define ISL_DMA_IRQ_COUNT     12'h058
`define ISL_DMA_IRQ_TIMER     12'h05C

// CTRL
`define ISL_DMA_CTRL_RUN      0
`define ISL_DMA_CTRL_OVERWRITE 1
`define ISL_DMA_CTRL_RESTART  8
`define ISL_DMA_CTRL_CLEAR    9

// STATUS
`define ISL_DMA_ST_RUNNING    0
`define ISL_DMA_ST_ERROR      1
`define ISL_DMA_ST_RESP       3:2
`define ISL_DMA_ST_ERROR_CMPL 4
`define ISL_DMA_ST_IDLE       5
`define ISL_DMA_ST_HALTED     6

// DESC_CMD
`define ISL_DMA_CMD_WRITE     0
`define ISL_DMA_CMD_READ      1
`define ISL_DMA_CMD_BUSY      31

// IRQ_STATUS and IRQ_ENABLE
`define ISL_DMA_IRQ_CMPL      0
`define ISL_DMA_IRQ_ERROR     1

// Reset values
`define ISL_DMA_BUF_SIZE_RESET  9'd1
`define ISL_DMA_CMPL_SIZE_RESET 16'd256
`define ISL_DMA_IRQ_COUNT_RESET 16'd1

// -----------------------------------------------------------------------------
// Rings and limits
// -----------------------------------------------------------------------------
`define ISL_DMA_DESC_N        256
`define ISL_DMA_DESC_AW       8
`define ISL_DMA_PAGE_W        52
`define ISL_DMA_CMPL_CNT_W    17
`define ISL_DMA_CMPL_SIZE_W   16
`define ISL_DMA_DATA_OUT_MAX  16
`define ISL_DMA_CMPL_OUT_MAX  4
`define ISL_DMA_CMPL_BURST_MAX 16
`define ISL_DMA_SLOTS         32
`define ISL_DMA_SLOT_W        5
`define ISL_DMA_PAGE_LINES    64
`define ISL_DMA_BUF_LINES_W   15
`define ISL_DMA_BURSTS_W      9

// -----------------------------------------------------------------------------
// Completion entry, 256 bits, octet 0 in bits [7:0]
// -----------------------------------------------------------------------------
`define ISL_DMA_ENTRY_W       256
`define ISL_DMA_E_OCTETS      20:0
`define ISL_DMA_E_RECORDS     63:32
`define ISL_DMA_E_FIRST       127:64
`define ISL_DMA_E_LAST        191:128
`define ISL_DMA_E_DESC        199:192
`define ISL_DMA_E_ERROR       200
`define ISL_DMA_E_TIMER       201
`define ISL_DMA_E_CLOSE       204:202
`define ISL_DMA_E_PHASE       223

`endif
