// =============================================================================
// isl_integ_regs.svh : register offsets used by the integration tests
// =============================================================================

`ifndef ISL_INTEG_REGS_SVH
`define ISL_INTEG_REGS_SVH

// -----------------------------------------------------------------------------
// Global and port registers
// -----------------------------------------------------------------------------
localparam int unsigned REG_ID              = 32'h0_0000;
localparam int unsigned REG_STATUS          = 32'h0_0008;
localparam int unsigned REG_FIFO_OVERFLOW   = 32'h0_000C;
localparam int unsigned REG_CAPTURE_CTRL    = 32'h0_0010;
localparam int unsigned REG_CLOSE_TIMEOUT   = 32'h0_0014;
localparam int unsigned REG_APPLY_CMD       = 32'h0_0040;
localparam int unsigned REG_APPLY_STATUS    = 32'h0_0044;

localparam int unsigned REG_PORT_BASE       = 32'h0_0100;
localparam int unsigned REG_PORT_STRIDE     = 32'h0_0040;
localparam int unsigned REG_PORT_CTRL       = 32'h00;
localparam int unsigned REG_PORT_MAX_LEN    = 32'h04;
localparam int unsigned REG_PORT_LATCOMP    = 32'h08;
localparam int unsigned REG_PORT_SNAP_LEN   = 32'h0C;

localparam int unsigned REG_BLD_BASE        = 32'h0_0400;
localparam int unsigned REG_BLD_STRIDE      = 32'h0_0020;
localparam int unsigned REG_BLD_DROPS       = 32'h04;
localparam int unsigned REG_MERGE_LATE      = 32'h0_0480;
localparam int unsigned REG_PK_RECORDS      = 32'h0_04C0;
localparam int unsigned REG_PK_DROPS        = 32'h0_04C4;

localparam int unsigned ID_VALUE            = 32'h4953_4C54;
localparam int unsigned APPLY_GO            = 32'h1;
localparam int unsigned APPLY_BUSY          = 32'h1;
localparam int unsigned APPLY_PENDING       = 32'h2;
localparam int unsigned APPLY_REFUSED       = 32'h4;
localparam int unsigned PORT_ENABLE         = 32'h1;
localparam int unsigned PORT_PREEMPT        = 32'h2;
localparam int unsigned STATUS_LOCKED_SHIFT = 4;

// -----------------------------------------------------------------------------
// DMA
// -----------------------------------------------------------------------------
localparam int unsigned REG_DMA_CTRL        = 32'h0_2000;
localparam int unsigned REG_DMA_STATUS      = 32'h0_2004;
localparam int unsigned REG_DMA_BUF_SIZE    = 32'h0_2008;
localparam int unsigned REG_DMA_DESC_INDEX  = 32'h0_2010;
localparam int unsigned REG_DMA_DESC_LO     = 32'h0_2014;
localparam int unsigned REG_DMA_DESC_HI     = 32'h0_2018;
localparam int unsigned REG_DMA_DESC_CMD    = 32'h0_201C;
localparam int unsigned REG_DMA_DESC_PROD   = 32'h0_2020;
localparam int unsigned REG_DMA_CMPL_LO     = 32'h0_2030;
localparam int unsigned REG_DMA_CMPL_HI     = 32'h0_2034;
localparam int unsigned REG_DMA_CMPL_SIZE   = 32'h0_2038;
localparam int unsigned REG_DMA_CMPL_PROD   = 32'h0_203C;
localparam int unsigned REG_DMA_CMPL_CONS   = 32'h0_2040;

localparam int unsigned DMA_RUN             = 32'h1;
localparam int unsigned DMA_STATUS_ERROR    = 32'h2;
localparam int unsigned DESC_CMD_WRITE      = 32'h1;
localparam int unsigned DESC_CMD_BUSY       = 32'h8000_0000;

`endif
