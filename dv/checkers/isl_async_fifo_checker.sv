// =============================================================================
// isl_async_fifo_checker.sv : assertions for the receive FIFO
// =============================================================================

module isl_async_fifo_checker #(
    parameter WIDTH  = 106,
    parameter ADDR_W = 4
) (
    input wire             wr_clk,
    input wire             wr_rst_n,
    input wire             s_valid,
    input wire             wr_open,
    input wire             wr_overflow,
    input wire             wr_accept,
    input wire             wr_full,
    input wire             rd_clk,
    input wire             rd_rst_n,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire             m_src_reset,
    input wire             rd_take,
    input wire             rd_empty,
    input wire [ ADDR_W:0] wr_bin_reg,
    input wire [ ADDR_W:0] rd_gray_sync,
    input wire             peer_rd_rst_n,
    input wire             peer_wr_rst_n
);

  localparam PTR_W = ADDR_W + 1;

  function automatic [PTR_W-1:0] gray_to_bin(input [PTR_W-1:0] gray);
    gray_to_bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) gray_to_bin[i] = gray_to_bin[i+1] ^ gray[i];
  endfunction

  // -------------------------------------------------------------------------
  // Write side
  // -------------------------------------------------------------------------
  a_wr_known :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$isunknown({wr_open, wr_overflow}))
  else $error("wr_open or wr_overflow unknown");

  a_wr_closed_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |-> !wr_open)
  else $error("write side open in reset");

  a_no_overflow_write :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_accept |-> !wr_full)
  else $error("write into a full FIFO");

  a_overflow_cause :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_overflow |-> $past(
      s_valid && wr_open && wr_full
  ))
  else $error("wr_overflow without a write into a full FIFO");

  a_wr_closes :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
        !peer_rd_rst_n ##1 !peer_rd_rst_n |=> !wr_open)
  else $error("write side still open two edges into a read-side reset");

  a_fill_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) PTR_W'(wr_bin_reg - gray_to_bin(
      rd_gray_sync
  )) <= PTR_W'(1 << ADDR_W))
  else $error("write pointer more than the depth ahead");

  // -------------------------------------------------------------------------
  // Read side
  // -------------------------------------------------------------------------
  a_rd_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$isunknown({m_valid, m_src_reset}))
  else $error("m_valid or m_src_reset unknown");

  a_rd_data_known :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) m_valid |-> !$isunknown(m_data))
  else $error("m_data unknown while valid");

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_take |-> !rd_empty)
  else $error("read from an empty FIFO");

  a_valid_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
        m_valid && !m_ready |=> m_valid || m_src_reset || !peer_wr_rst_n)
  else $error("m_valid dropped without a transfer or flush");

  a_flush_follows :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
        !peer_wr_rst_n ##1 !peer_wr_rst_n |=> m_src_reset)
  else $error("no flush two edges into a write-side reset");

  a_flush_cause :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) m_src_reset |-> !$past(
      peer_wr_rst_n, 2
  ))
  else $error("flush without a write-side reset");

  a_data_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
        m_valid && !m_ready ##1 m_valid |-> $stable(
      m_data
  ))
  else $error("m_data changed while waiting");

  a_no_valid_in_flush :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) m_src_reset |-> !m_valid)
  else $error("m_valid during a flush");

  a_rd_closed_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |-> !m_valid)
  else $error("read side valid in reset");

endmodule

bind isl_async_fifo isl_async_fifo_checker #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_checker (
    .wr_clk       (wr_clk),
    .wr_rst_n     (wr_rst_n),
    .s_valid      (s_valid),
    .wr_open      (wr_open),
    .wr_overflow  (wr_overflow),
    .wr_accept    (wr_accept),
    .wr_full      (wr_full),
    .rd_clk       (rd_clk),
    .rd_rst_n     (rd_rst_n),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_data       (m_data),
    .m_src_reset  (m_src_reset),
    .rd_take      (rd_take),
    .rd_empty     (rd_empty),
    .wr_bin_reg   (wr_bin_reg),
    .rd_gray_sync (rd_gray_sync),
    .peer_rd_rst_n(peer_rd_rst_n),
    .peer_wr_rst_n(peer_wr_rst_n)
);
