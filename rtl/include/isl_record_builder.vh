// =============================================================================
// isl_record_builder.vh : record builder constants and record fields
// =============================================================================

`ifndef ISL_RECORD_BUILDER_VH
`define ISL_RECORD_BUILDER_VH

// -----------------------------------------------------------------------------
// Record buffer
// -----------------------------------------------------------------------------
`define ISL_BLD_BUF_WORDS     4096
`define ISL_BLD_PTR_W         13
`define ISL_BLD_HDR_WORDS     4
`define ISL_BLD_RESERVE_WORDS 4
`define ISL_BLD_SNAP_MAX      14'd16344

// Core cycles without an entry before an open mPacket is truncated:
// 16,384 octets at 8 octets per cycle, plus 256 cycles
`define ISL_BLD_MAX_IDLE      2304

// -----------------------------------------------------------------------------
// Word 2 of a line-event record
// -----------------------------------------------------------------------------
`define ISL_HL_KIND           1:0
`define ISL_HL_OS_DATA        31:8

// -----------------------------------------------------------------------------
// Words 2 and 3 of a record-buffer drop marker
// -----------------------------------------------------------------------------
`define ISL_HD_RECORDS        31:0
`define ISL_HD_OCTETS         63:32
`define ISL_HD_FIRST_SEQ      31:0
`define ISL_HD_SPAN           63:32

// -----------------------------------------------------------------------------
// Time replacement
// -----------------------------------------------------------------------------
// Bound on how far a first-octet time may lead core time, ns
`define ISL_BLD_FUTURE_NS     64'd1024

// Allowance for the receive latency from the first octet at the pins to the
// builder, ns. The measured latency is 18.2 to 23.0 ns, so a replaced time
// stays below the true time of the mPacket that follows it.
`define ISL_BLD_PIPE_NS       16'd32

`endif
