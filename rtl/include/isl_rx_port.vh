// =============================================================================
// isl_rx_port.vh : receiver item codes and lane offsets
// =============================================================================

`ifndef ISL_RX_PORT_VH
`define ISL_RX_PORT_VH

// -----------------------------------------------------------------------------
// Aligned items, delineation to hold stage
// -----------------------------------------------------------------------------
`define ISL_RXI_W            2
`define ISL_RXI_HDR          2'd0
`define ISL_RXI_DATA         2'd1
`define ISL_RXI_END          2'd2
`define ISL_RXI_LINE         2'd3

// -----------------------------------------------------------------------------
// Octet position offsets, p x 0.32 ns rounded to 2^-16 ns
// -----------------------------------------------------------------------------
`define ISL_RX_OFS_W         19
`define ISL_RX_OFS_0         19'd0
`define ISL_RX_OFS_1         19'd20972
`define ISL_RX_OFS_2         19'd41943
`define ISL_RX_OFS_3         19'd62915
`define ISL_RX_OFS_4         19'd83886
`define ISL_RX_OFS_5         19'd104858
`define ISL_RX_OFS_6         19'd125829
`define ISL_RX_OFS_7         19'd146801
`define ISL_RX_OFS_8         19'd167772
`define ISL_RX_OFS_9         19'd188744
`define ISL_RX_OFS_10        19'd209715
`define ISL_RX_OFS_11        19'd230687
`define ISL_RX_OFS_12        19'd251658
`define ISL_RX_OFS_13        19'd272630
`define ISL_RX_OFS_14        19'd293601
`define ISL_RX_OFS_15        19'd314573

// Smallest maximum length the receiver accepts
`define ISL_RX_MIN_MAX_LEN   14'd64
`define ISL_RX_RUNT_LEN      14'd64

`endif
