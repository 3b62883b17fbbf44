// =============================================================================
// isl_trigger_seq.vh : trigger sequencer fields, registers and codes
// =============================================================================

`ifndef ISL_TRIGGER_SEQ_VH
`define ISL_TRIGGER_SEQ_VH

// -----------------------------------------------------------------------------
// Geometry
// -----------------------------------------------------------------------------
`define ISL_TRG_SEQS         4
`define ISL_TRG_STAGES       8
`define ISL_TRG_STAGE_W      3
`define ISL_TRG_SLOTS        5
`define ISL_TRG_PAIRS        25

// Saturating difference of two times: {far, 48 bits in 2^-16 ns}
`define ISL_TRG_DIFF_W       49

// Difference before saturation: {below, one above, equal, borrow, 48 bits},
// the first three comparing the upper 32 bits of the two times
`define ISL_TRG_RAW_W        52

// Event fields by their low bit: CMP, ERR, GATE, PRE, FRER and TIN follow
// each other from bit 85
`define ISL_EV_PORT_LSB      80
`define ISL_EV_CMP_LSB       85
`define ISL_TRG_FIELDS_W     44

// Place of the FRER verdict among the class fields
`define ISL_TRG_FRER_LSB     36

// -----------------------------------------------------------------------------
// Event classes and stage timing modes
// -----------------------------------------------------------------------------
`define ISL_TRG_CLASS_CMP    3'd0
`define ISL_TRG_CLASS_PRE    3'd1
`define ISL_TRG_CLASS_GATE   3'd2
`define ISL_TRG_CLASS_FRER   3'd3
`define ISL_TRG_CLASS_ERR    3'd4
`define ISL_TRG_CLASS_TIN    3'd5

`define ISL_TRG_MODE_NONE    2'd0
`define ISL_TRG_MODE_WINDOW  2'd1
`define ISL_TRG_MODE_TIMER   2'd2

// -----------------------------------------------------------------------------
// Stage configuration word
// -----------------------------------------------------------------------------
`define ISL_TRG_SC_W         76
`define ISL_TRG_SC_CLASS     2:0
`define ISL_TRG_SC_PMASK     6:3
`define ISL_TRG_SC_MASK      22:7
`define ISL_TRG_SC_THR       38:23
`define ISL_TRG_SC_TIME      70:39
`define ISL_TRG_SC_MODE      72:71
`define ISL_TRG_SC_JUMP      75:73

// Sequencer configuration word, after the eight stage words
`define ISL_TRG_QC_W         52
`define ISL_TRG_QC_LAST      2:0
`define ISL_TRG_QC_STOP      3
`define ISL_TRG_QC_DELAY     35:4
`define ISL_TRG_QC_WIDTH     51:36

// One sequencer's whole configuration: stage s at s * SC_W, then the QC word
`define ISL_TRG_CFG_W        660
`define ISL_TRG_CFG_QC_LSB   608

// Reset values
`define ISL_TRG_THR_RESET    16'd1
`define ISL_TRG_DELAY_RESET  32'd100
`define ISL_TRG_WIDTH_RESET  16'd16
`define ISL_TRG_STAGE_RESET  {3'd0, 2'd0, 32'd0, `ISL_TRG_THR_RESET, 16'd0, 4'd0, 3'd0}
`define ISL_TRG_QC_RESET     {`ISL_TRG_WIDTH_RESET, `ISL_TRG_DELAY_RESET, 1'b0, 3'd0}
`define ISL_TRG_CFG_RESET    {`ISL_TRG_QC_RESET, {8{`ISL_TRG_STAGE_RESET}}}

// -----------------------------------------------------------------------------
// Register map, byte offsets within the unit window
// -----------------------------------------------------------------------------
`define ISL_TRG_REG_FIRST    12'h100
`define ISL_TRG_REG_ARM      12'h100
`define ISL_TRG_REG_DISARM   12'h104
`define ISL_TRG_REG_STATUS   12'h108
`define ISL_TRG_REG_FIRES    12'h10C
`define ISL_TRG_REG_LATE     12'h110
`define ISL_TRG_REG_LAT_MAX  12'h114
`define ISL_TRG_REG_POST     12'h118

// Sequencer q at 0x200 + 0x100 * q
`define ISL_TRG_REG_SEQ_BASE 12'h200
`define ISL_TRG_QR_CTRL      8'h00
`define ISL_TRG_QR_DELAY     8'h04
`define ISL_TRG_QR_WIDTH     8'h08
`define ISL_TRG_QR_STATE     8'h0C
`define ISL_TRG_QR_EV_LO     8'h10
`define ISL_TRG_QR_EV_HI     8'h14
`define ISL_TRG_QR_FIRE_LO   8'h18
`define ISL_TRG_QR_FIRE_HI   8'h1C
`define ISL_TRG_QR_FRAC      8'h20
// Stage s at 0x40 + 0x10 * s: MATCH, COUNT, TIME, CTRL
`define ISL_TRG_QR_STAGE     8'h40

// Outcome of a run of slots judged against one stage: the fire flag and slot,
// the stage, the reference (1 for a slot of the batch), the slot whose view
// the stage was entered under, and the count left
`define ISL_TRG_SEG_W        14
`define ISL_TRG_SEG_FIRE     0
`define ISL_TRG_SEG_FSLOT    3:1
`define ISL_TRG_SEG_STAGE    6:4
`define ISL_TRG_SEG_REF      7
`define ISL_TRG_SEG_SLOT     10:8
`define ISL_TRG_SEG_HITS     13:11

// Fire notice to the capture packer
`define ISL_TRG_NOTICE_W     164

`endif
