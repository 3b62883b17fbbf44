// =============================================================================
// frer_small.vh : FRER sizes for the read-modify-write proof
// =============================================================================

// Read after isl_frer.vh and before the units, whose own includes of that
// header are then skipped by its guard.

// Four streams
`undef ISL_FRER_STREAMS
`undef ISL_FRER_AW
`define ISL_FRER_STREAMS 4
`define ISL_FRER_AW      2

// Two table entries and one new entry a cycle
`undef ISL_FRER_RT
`undef ISL_FRER_RT_AW
`undef ISL_FRER_ALLOC
`define ISL_FRER_RT      2
`define ISL_FRER_RT_AW   1
`define ISL_FRER_ALLOC   1

// Two rows of state write-back buffer
`undef ISL_FRER_WB
`undef ISL_FRER_WB_AW
`define ISL_FRER_WB      2
`define ISL_FRER_WB_AW   1

// Four entries per lane queue
`undef ISL_FRER_LANE_Q
`undef ISL_FRER_LANE_AW
`define ISL_FRER_LANE_Q  4
`define ISL_FRER_LANE_AW 2
