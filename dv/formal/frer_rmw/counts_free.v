// =============================================================================
// counts_free.v : FRER counter pipeline stand-in with free outputs
// =============================================================================

// The per-stream state never reads the counters. The stand-in gives the
// room, the command completion and the walk flag from free inputs of the
// harness, which allows every admission and every completion the unit can
// see.
module isl_frer_counts (
    input wire clk,
    input wire rst_n,

    input wire [               `ISL_FRER_CQ_SLOTS-1:0] s_rq_valid,
    input wire [`ISL_FRER_CQ_SLOTS*`ISL_FRER_CQ_W-1:0] s_rq_data,

    input  wire [`ISL_FRER_CQ_CLAIM_W-1:0] s_claim,
    output reg  [ `ISL_FRER_CQ_ROOM_W-1:0] m_room,

    input  wire                 snap_valid,
    input  wire [`ISL_NS_W-1:0] snap_key,
    output reg                  m_key_valid,
    output reg  [`ISL_NS_W-1:0] m_key,

    output reg                                       m_done,
    output reg                                       m_read_valid,
    output reg [                      `ISL_NS_W-1:0] m_read_updated,
    output reg [`ISL_FRER_CNT_N*`ISL_FRER_CNT_W-1:0] m_read_counters,

    output reg                            m_init,
    output wire [ `ISL_FRER_CQ_CNT_W-1:0] m_queue_used,
    output reg  [`ISL_FRER_CWB_CNT_W-1:0] m_wb_used
);

  wire unused_inputs = &{1'b0, clk, rst_n, s_rq_valid, s_rq_data, s_claim, snap_valid, snap_key};

  always @* begin
    m_room          = rmw_serial.counts_room;
    m_done          = rmw_serial.counts_done;
    m_init          = rmw_serial.counts_init;
    m_key_valid     = 1'b0;
    m_key           = {`ISL_NS_W{1'b0}};
    m_read_valid    = 1'b0;
    m_read_updated  = {`ISL_NS_W{1'b0}};
    m_read_counters = {`ISL_FRER_CNT_N * `ISL_FRER_CNT_W{1'b0}};
    m_wb_used       = {`ISL_FRER_CWB_CNT_W{1'b0}};
  end

  assign m_queue_used = {`ISL_FRER_CQ_CNT_W{1'b0}};

endmodule
