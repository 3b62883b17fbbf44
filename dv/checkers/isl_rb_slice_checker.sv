// =============================================================================
// isl_rb_slice_checker.sv : register bus slice assertions
// =============================================================================

`include "isl_defs.vh"

module isl_rb_slice_checker #(
    parameter VALIDS = 1
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [         VALIDS-1:0] s_rb_valid,
    input wire                       s_rb_ack,
    input wire [         VALIDS-1:0] m_rb_valid,
    input wire                       m_rb_write,
    input wire [`ISL_REG_ADDR_W-1:0] m_rb_addr,
    input wire [`ISL_REG_DATA_W-1:0] m_rb_wdata,
    input wire                       m_rb_ack
);

  wire unit_open = |m_rb_valid;

  // =========================================================================
  // Register block side
  // =========================================================================
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) s_rb_ack |=> !s_rb_ack)
  else $error("acknowledge longer than one cycle");

  a_ack_under_valid :
  assert property (@(posedge clk) disable iff (!rst_n) s_rb_ack |-> |s_rb_valid)
  else $error("acknowledge without a request");

  // =========================================================================
  // Unit side
  // =========================================================================
  a_one_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_rb_valid))
  else $error("two units requested at once");

  a_valid_drops_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) unit_open && m_rb_ack |=> !unit_open)
  else $error("request still open after its acknowledge");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) unit_open && !m_rb_ack |=> !unit_open || $stable(
      {m_rb_valid, m_rb_write, m_rb_addr, m_rb_wdata}
  ))
  else $error("request changed before its acknowledge");

  a_request_from_valid :
  assert property (@(posedge clk) disable iff (!rst_n) unit_open |-> $past(
      s_rb_valid
  ) == m_rb_valid)
  else $error("unit request without the register block's request");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_rb_valid, s_rb_ack}))
  else $error("slice control unknown");

endmodule

bind isl_rb_slice isl_rb_slice_checker #(
    .VALIDS(VALIDS)
) u_rb_slice_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_rb_valid(s_rb_valid),
    .s_rb_ack  (s_rb_ack),
    .m_rb_valid(m_rb_valid),
    .m_rb_write(m_rb_write),
    .m_rb_addr (m_rb_addr),
    .m_rb_wdata(m_rb_wdata),
    .m_rb_ack  (m_rb_ack)
);
