// =============================================================================
// isl_trg_span.vh : difference against whole-ns limit compares
// =============================================================================

// Included after isl_trg_order.vh inside the module body.

  // Difference beyond or at a whole-ns limit
  function diff_gt;
    input [`ISL_TRG_DIFF_W-1:0] span;
    input [31:0] bound;
    reg [1:0] rank;
    begin
      rank    = order({32'd0, span[47:16]}, {32'd0, bound});
      diff_gt = span[`ISL_TRG_DIFF_W-1] || rank[1] || (rank[0] && (span[15:0] != 16'd0));
    end
  endfunction

  // The fraction never decides "at or beyond", so only the whole ns are taken.
  function diff_ge;
    input [`ISL_TRG_DIFF_W-1:16] whole;
    input [31:0] bound;
    reg [1:0] rank;
    begin
      rank    = order({32'd0, whole[47:16]}, {32'd0, bound});
      diff_ge = whole[`ISL_TRG_DIFF_W-1] || rank[1] || rank[0];
    end
  endfunction
