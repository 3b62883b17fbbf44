// =============================================================================
// isl_capture_packer.vh : capture packer operations and markers
// =============================================================================

`ifndef ISL_CAPTURE_PACKER_VH
`define ISL_CAPTURE_PACKER_VH

// -----------------------------------------------------------------------------
// Staging operations, planner to copier
// -----------------------------------------------------------------------------
`define ISL_PKOP_W 283
`define ISL_PKOP_KIND 1:0
`define ISL_PKOP_PORT 3:2
`define ISL_PKOP_ADDR 15:4
`define ISL_PKOP_LEN 26:16
`define ISL_PKOP_DATA 282:27
`define ISL_PKOP_DATA_LSB 27

// Lane item kinds inside the packer, beside RECORD and STEP
`define ISL_PK_ITEM_TRIGGER 2'd2
`define ISL_PK_ITEM_STOPPED 2'd3

// Capture mode with the post-trigger count
`define ISL_PK_MODE_TRIG_STOP 2'd1

// Trigger notices waiting for their place in lane order
`define ISL_PK_TRIG_DEPTH 8
`define ISL_PK_TRIG_DEPTH_AW 3

`define ISL_PKOP_COPY 2'd0
`define ISL_PKOP_SYNTH 2'd1
`define ISL_PKOP_DROP 2'd2
`define ISL_PKOP_CLOSE 2'd3

// COPY data: header patch values
`define ISL_PKCP_NS 63:0
`define ISL_PKCP_FRAC 79:64
`define ISL_PKCP_EPOCH 83:80
`define ISL_PKCP_LATE 84
`define ISL_PKCP_PROBE 85
`define ISL_PKCP_TAG 92:86

// DROP data: read the record first, it may be a builder's drop marker
`define ISL_PKDR_PROBE 0

// CLOSE data: buffer close values
`define ISL_PKCL_LINES 14:0
`define ISL_PKCL_RECORDS 46:15
`define ISL_PKCL_FIRST 110:47
`define ISL_PKCL_LAST 174:111
`define ISL_PKCL_FLAGS 178:175

// -----------------------------------------------------------------------------
// Records written by the packer
// -----------------------------------------------------------------------------
`define ISL_PK_MARKER_WORDS 4
`define ISL_PK_MARKER_OCTETS 32
`define ISL_PK_WORDS_4K 512
`define ISL_PK_STG_LIMIT 4095

// TRIGGER word 3 and STOPPED word 2
`define ISL_PK_TR3_FLAGS 1:0
`define ISL_PK_TR3_EPOCH 7:4
`define ISL_PK_TR3_FRAC 31:16
`define ISL_PK_TR3_DELAY 63:32
`define ISL_PK_ST2_COUNT 31:0
`define ISL_PK_ST2_EPOCH 35:32

// Close flags
`define ISL_PK_CLOSE_TIMER 0
`define ISL_PK_CLOSE_STOP 1

// Buffers closed and not yet done, kept for DMA error accounting
`define ISL_PK_OPEN_BUFS 64
`define ISL_PK_OPEN_BUFS_AW 6
`define ISL_PK_BUF_TAG_W 7

// Cycles a close may wait for the DMA before records that need a close drop
`define ISL_PK_CLOSE_WAIT 512
`define ISL_PK_CLOSE_WAIT_W 10

`endif
