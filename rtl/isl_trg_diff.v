// =============================================================================
// isl_trg_diff.v : raw time differences between event slots
// =============================================================================

`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module isl_trg_diff (
    input  wire [   `ISL_TRG_SLOTS*`ISL_TIME_W-1:0] cur_time,
    input  wire [                  `ISL_TIME_W-1:0] wm_time,
    input  wire [   `ISL_TRG_SLOTS*`ISL_TIME_W-1:0] prev_time,
    output wire [`ISL_TRG_PAIRS*`ISL_TRG_RAW_W-1:0] in_raw,
    output wire [`ISL_TRG_SLOTS*`ISL_TRG_RAW_W-1:0] in_wm_raw,
    output wire [`ISL_TRG_PAIRS*`ISL_TRG_RAW_W-1:0] cross_raw,
    output wire [`ISL_TRG_SLOTS*`ISL_TRG_RAW_W-1:0] cross_wm_raw
);

  localparam TW = `ISL_TIME_W;
  localparam RW = `ISL_TRG_RAW_W;
  localparam N = `ISL_TRG_SLOTS;

  `include "isl_trg_order.vh"

  // Low 48 bits of later minus earlier with the borrow on top. The borrows
  // are formed by a parallel prefix, because synthesis left to itself built
  // a ripple chain here that missed the period.
  function [48:0] difference;
    input [47:0] later;
    input [47:0] earlier;
    reg     [47:0] propagate;
    reg     [47:0] group_gen;
    reg     [47:0] group_prop;
    reg     [47:0] gen_next;
    reg     [47:0] prop_next;
    integer        bit_index;
    integer        span;
    begin
      propagate = ~(later ^ earlier);
      group_prop = propagate;
      group_gen = later & ~earlier;
      // the carry in of the two's complement
      group_gen[0] = group_gen[0] | propagate[0];
      for (span = 1; span < 48; span = span * 2) begin
        gen_next  = group_gen;
        prop_next = group_prop;
        for (bit_index = span; bit_index < 48; bit_index = bit_index + 1) begin
          gen_next[bit_index]  = group_gen[bit_index] | (group_prop[bit_index] & group_gen[bit_index-span]);
          prop_next[bit_index] = group_prop[bit_index] & group_prop[bit_index-span];
        end
        group_gen  = gen_next;
        group_prop = prop_next;
      end
      difference = {!group_gen[47], propagate ^ {group_gen[46:0], 1'b1}};
    end
  endfunction

  // Later minus earlier in the low 48 bits, with the borrow, and the order of
  // the upper 32 bits formed beside the subtraction. The saturation that
  // needs both is left to the next stage.
  function [RW-1:0] raw;
    input [TW-1:0] later;
    input [TW-1:0] earlier;
    reg [48:0] low;
    reg [ 1:0] rank;
    reg        equal;
    reg        above_one;
    reg        below;
    begin
      low       = difference(later[47:0], earlier[47:0]);
      rank      = order({32'd0, later[79:48]}, {32'd0, earlier[79:48]});
      equal     = rank[0];
      above_one = later[79:48] == earlier[79:48] + 32'd1;
      below     = !rank[1] && !rank[0];
      raw       = {below, above_one, equal, low};
    end
  endfunction

  genvar j;
  genvar k;
  generate
    for (j = 0; j < N; j = j + 1) begin : g_earlier
      for (k = 0; k < N; k = k + 1) begin : g_later
        if (k > j) begin : g_pair
          assign in_raw[(j*N+k)*RW+:RW] = raw(cur_time[k*TW+:TW], cur_time[j*TW+:TW]);
        end else begin : g_none
          assign in_raw[(j*N+k)*RW+:RW] = {RW{1'b0}};
        end
        assign cross_raw[(j*N+k)*RW+:RW] = raw(cur_time[k*TW+:TW], prev_time[j*TW+:TW]);
      end
      assign in_wm_raw[j*RW+:RW]    = raw(wm_time, cur_time[j*TW+:TW]);
      assign cross_wm_raw[j*RW+:RW] = raw(wm_time, prev_time[j*TW+:TW]);
    end
  endgenerate

endmodule
