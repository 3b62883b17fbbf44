// =============================================================================
// isl_frer_cnt_add.v : FRER counter row update and snapshot view
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module isl_frer_cnt_add (
    input wire [`ISL_FRER_CQ_W-1:0] request,
    input wire [`ISL_FRER_CT_W-1:0] row_in,
    input wire                      key_valid,
    input wire [     `ISL_NS_W-1:0] key,

    output reg  [                 `ISL_FRER_CT_W-1:0] row_out,
    output wire [`ISL_FRER_CNT_N*`ISL_FRER_CNT_W-1:0] view
);

  localparam N = `ISL_FRER_CNT_N;
  localparam CW = `ISL_FRER_CNT_W;
  localparam NW = `ISL_NS_W;
  localparam LW = `ISL_FRER_LOST_W;
  localparam LNW = `ISL_FRER_LEN_W;

  wire [`ISL_FRER_CQ_OP_W-1:0] op = request[`ISL_FRER_CQ_OP];
  wire [NW-1:0] time_ns = request[`ISL_FRER_CQ_TIME];
  wire count = (op == `ISL_FRER_CQ_OP_COUNT);
  wire clear = (op == `ISL_FRER_CQ_OP_CLEAR);

  wire [N*CW-1:0] live = row_in[`ISL_FRER_CT_LIVE];
  wire [N*CW-1:0] snap = row_in[`ISL_FRER_CT_SNAP];
  wire [NW-1:0] updated = row_in[`ISL_FRER_CT_UPD];

  // -------------------------------------------------------------------------
  // Snapshot key
  // -------------------------------------------------------------------------
  wire before_key = (updated < key);
  wire copy = key_valid && before_key && (time_ns >= key) && count;

  assign view = (request[`ISL_FRER_CQ_SNAP] && key_valid && !before_key) ? snap : live;

  // -------------------------------------------------------------------------
  // Increments
  // -------------------------------------------------------------------------
  reg [N*CW-1:0] step;

  always @* begin
    step                              = {(N * CW) {1'b0}};
    step[`ISL_FRER_CNT_PASSED*CW+:CW] = {{(CW - 1) {1'b0}}, request[`ISL_FRER_CQ_PASSED]};
    step[`ISL_FRER_CNT_DUP*CW+:CW]    = {{(CW - 1) {1'b0}}, request[`ISL_FRER_CQ_DUP]};
    step[`ISL_FRER_CNT_LOST*CW+:CW]   = {{(CW - LW) {1'b0}}, request[`ISL_FRER_CQ_LOST]};
    step[`ISL_FRER_CNT_OOO*CW+:CW]    = {{(CW - 1) {1'b0}}, request[`ISL_FRER_CQ_OOO]};
    step[`ISL_FRER_CNT_ROGUE*CW+:CW]  = {{(CW - 1) {1'b0}}, request[`ISL_FRER_CQ_ROGUE]};
    step[`ISL_FRER_CNT_RESETS*CW+:CW] = {{(CW - 1) {1'b0}}, request[`ISL_FRER_CQ_RESET]};
    step[`ISL_FRER_CNT_FRAMES*CW+:CW] = {{(CW - 1) {1'b0}}, 1'b1};
    step[`ISL_FRER_CNT_OCTETS*CW+:CW] = {{(CW - LNW) {1'b0}}, request[`ISL_FRER_CQ_LEN]};
  end

  // -------------------------------------------------------------------------
  // New row
  // -------------------------------------------------------------------------
  integer k;

  always @* begin
    row_out = row_in;
    if (clear) begin
      row_out = {`ISL_FRER_CT_W{1'b0}};
    end else if (count) begin
      for (k = 0; k < N; k = k + 1) begin
        row_out[k*CW+:CW] = live[k*CW+:CW] + step[k*CW+:CW];
      end
      if (copy) begin
        row_out[`ISL_FRER_CT_SNAP] = live;
      end
      row_out[`ISL_FRER_CT_UPD] = time_ns;
    end
  end

  wire unused = &{1'b0, request[`ISL_FRER_CQ_HANDLE]};

endmodule
