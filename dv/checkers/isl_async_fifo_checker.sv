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
    input wire [WIDTH-1:0] s_data,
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
    input wire             peer_wr_rst_n,
    input wire             wr_clear_n,
    input wire             rd_clear_n,
    input wire [ ADDR_W:0] wr_gray_reg,
    input wire [ ADDR_W:0] rd_gray_reg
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
  assert property (@(posedge wr_clk) !wr_rst_n [* 3] |-> !wr_open)
  else $error("write side open three edges into its reset");

  a_wr_closed_in_clear :
  assert property (@(posedge wr_clk) !wr_clear_n |-> !wr_open && !wr_accept)
  else $error("write side open while its pointer clears");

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

  // A write clock that returns after a read-side reset sees the cleared read
  // pointer one edge before its own pointer clears. The side is closed by
  // then and its entries go with the reset, so the bound waits for the reset.
  a_fill_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) peer_rd_rst_n |-> PTR_W'(wr_bin_reg - gray_to_bin(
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
  assert property (@(posedge rd_clk) !rd_rst_n [* 3] |-> !m_valid)
  else $error("read side valid three edges into its reset");

  a_rd_closed_in_clear :
  assert property (@(posedge rd_clk) !rd_clear_n |-> !m_valid && !rd_take)
  else $error("read side valid while its pointer clears");

  // -------------------------------------------------------------------------
  // Pointer clears
  // -------------------------------------------------------------------------
  // Both resets assert asynchronously. The signal that clears a side's
  // pointers must change only at that side's own clock edge, so it has passed
  // a synchronizer.
  realtime wr_edge_time = 0.0;
  realtime rd_edge_time = 0.0;

  always @(posedge wr_clk) wr_edge_time = $realtime;
  always @(posedge rd_clk) rd_edge_time = $realtime;

  always @(wr_clear_n)
    if ($realtime > 0.0)
      a_wr_clear_clocked :
      assert ($realtime == wr_edge_time)
      else $error("write-side pointer clear changed away from a write clock edge");

  always @(rd_clear_n)
    if ($realtime > 0.0)
      a_rd_clear_clocked :
      assert ($realtime == rd_edge_time)
      else $error("read-side pointer clear changed away from a read clock edge");

  // A pointer that jumps to zero is seen by the other side's pointer
  // synchronizer at the first of its edges after the jump, and that side must
  // be closed from the next edge on, before the jump can reach its outputs.
  bit wr_jump = 1'b0;
  bit rd_jump = 1'b0;
  bit wr_armed = 1'b0;
  bit rd_armed = 1'b0;

  // Random start state holds arbitrary pointers until each side has cleared once
  // and the checker's own state may start arbitrary too, so a reset input
  // disarms it.
  always @(posedge wr_clk)
    if (!wr_rst_n) wr_armed <= 1'b0;
    else if ($past(!wr_clear_n) && wr_clear_n) wr_armed <= 1'b1;
  always @(posedge rd_clk)
    if (!rd_rst_n) rd_armed <= 1'b0;
    else if ($past(!rd_clear_n) && rd_clear_n) rd_armed <= 1'b1;

  always @(posedge wr_clk) wr_jump <= !wr_clear_n && wr_gray_reg != '0;
  always @(posedge rd_clk) rd_jump <= !rd_clear_n && rd_gray_reg != '0;

  a_rd_closed_at_wr_jump :
  assert property (@(posedge rd_clk) disable iff (!wr_armed || !rd_armed)
        wr_jump |=> !m_valid ##1 !m_valid)
  else $error("read side open while the write pointer jumps to zero");

  a_wr_closed_at_rd_jump :
  assert property (@(posedge wr_clk) disable iff (!wr_armed || !rd_armed)
        rd_jump |=> !wr_open ##1 !wr_open)
  else $error("write side open while the read pointer jumps to zero");

  // -------------------------------------------------------------------------
  // Word order across resets, as the formal harness states it
  // -------------------------------------------------------------------------
  // Every word taken by the write side is kept with the write epoch, which
  // advances each time the write side closes. A word read must be the oldest
  // word not yet read of the reader's epoch, or the first word of a later
  // epoch, which then becomes the reader's. Words of older epochs are dropped
  // with their reset, so none is read twice, out of order or after a reset.
  typedef struct packed {
    int unsigned      epoch;
    logic [WIDTH-1:0] data;
  } word_t;

  word_t       written[$];
  int unsigned wr_epoch = 0;
  int unsigned rd_epoch = 0;
  bit          wr_open_q = 1'b0;
  bit          order_ok;
  int          order_at;
  bit          rd_cleared = 1'b0;
  bit          rd_any = 1'b0;
  event        queue_changed;

  always @(posedge wr_clk) begin
    if (!wr_rst_n && !rd_rst_n) wr_epoch <= 0;
    else if (wr_accept) begin
      written.push_back('{wr_epoch, s_data});
      ->queue_changed;
    end
    wr_open_q <= wr_open;
    if (wr_open_q && !wr_open) wr_epoch <= wr_epoch + 1;
  end

  // After the read side clears, its old epoch may go on only if none of it
  // had been read.
  always @(m_data or rd_epoch or queue_changed or rd_cleared or rd_any) begin
    order_ok = 1'b0;
    order_at = -1;
    for (int i = 0; i < written.size(); i++) begin
      if (written[i].epoch == rd_epoch && rd_cleared && rd_any) continue;
      if (written[i].epoch >= rd_epoch && (i == 0 || written[i-1].epoch != written[i].epoch ||
                                           written[i-1].epoch < rd_epoch)) begin
        if (written[i].data == m_data) begin
          order_ok = 1'b1;
          order_at = i;
          break;
        end
      end
    end
  end

  // Both resets together start the record afresh
  always @(posedge rd_clk) begin
    if (!rd_rst_n && !wr_rst_n) begin
      written.delete();
      rd_epoch   <= 0;
      rd_cleared <= 1'b1;
      rd_any     <= 1'b0;
      ->queue_changed;
    end else begin
      if (!rd_clear_n) rd_cleared <= 1'b1;
      if (rd_take && order_ok) begin
        rd_cleared <= 1'b0;
        rd_any     <= 1'b1;
        rd_epoch   <= written[order_at].epoch;
        for (int i = 0; i <= order_at; i++) void'(written.pop_front());
        ->queue_changed;
      end
    end
  end

  a_word_in_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !wr_rst_n || !rd_armed || !wr_armed)
        rd_take |-> order_ok)
  else $error("word read out of order, twice, or never written in this epoch");

endmodule

bind isl_async_fifo isl_async_fifo_checker #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_checker (
    .wr_clk       (wr_clk),
    .wr_rst_n     (wr_rst_n),
    .s_valid      (s_valid),
    .s_data       (s_data),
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
    .peer_wr_rst_n(peer_wr_rst_n),
    .wr_clear_n   (wr_clear_n),
    .rd_clear_n   (rd_clear_n),
    .wr_gray_reg  (wr_gray_reg),
    .rd_gray_reg  (rd_gray_reg)
);
