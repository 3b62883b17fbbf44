// =============================================================================
// isl_bus_sync_checker.sv : bus crossing assertions
// =============================================================================

module isl_bus_sync_checker #(
    parameter WIDTH = 32
) (
    input wire             src_clk,
    input wire             src_rst_n,
    input wire             dst_clk,
    input wire             dst_rst_n,
    input wire             dst_valid,
    input wire [WIDTH-1:0] hold_reg,
    input wire             req_reg,
    input wire             ack_sync,
    input wire             ack_reg,
    input wire             take
);

  // =========================================================================
  // Source side
  // =========================================================================
  a_hold_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) req_reg && $past(
      req_reg
  ) |-> $stable(
      hold_reg
  ))
  else $error("held data changed during a request");

  a_req_after_ack_low :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) req_reg && !$past(
      req_reg
  ) |-> !$past(
      ack_sync
  ))
  else $error("request raised before the previous acknowledge dropped");

  a_src_known :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !$isunknown(req_reg))
  else $error("request unknown");

  // =========================================================================
  // Destination side
  // =========================================================================
  a_valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |=> !dst_valid)
  else $error("dst_valid longer than one cycle");

  a_take_once :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) take |=> !take)
  else $error("one request taken twice");

  a_dst_known :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !$isunknown({dst_valid, ack_reg}))
  else $error("destination control unknown");

  // The word taken was offered a whole destination cycle before the take
  a_take_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) take |-> $stable(hold_reg))
  else $error("held data changed in the destination cycle before its take");

  a_quiet_in_reset :
  assert property (@(posedge dst_clk) !dst_rst_n |=> !dst_valid)
  else $error("dst_valid after a reset cycle");

endmodule

bind isl_bus_sync isl_bus_sync_checker #(
    .WIDTH(WIDTH)
) u_bus_sync_checker (
    .src_clk  (src_clk),
    .src_rst_n(src_rst_n),
    .dst_clk  (dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_valid(dst_valid),
    .hold_reg (hold_reg),
    .req_reg  (req_reg),
    .ack_sync (ack_sync),
    .ack_reg  (ack_reg),
    .take     (take)
);
