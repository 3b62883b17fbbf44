// =============================================================================
// isl_dma_checker.sv : DMA write-channel and queue assertions
// =============================================================================

module isl_dma_checker (
    input wire         clk,
    input wire         rst_n,
    input wire [  1:0] m_axi_awid,
    input wire [ 63:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [511:0] m_axi_wdata,
    input wire [ 63:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [  1:0] m_axi_bid,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire         m_stg_rd_valid,
    input wire         m_stg_rd_ready,
    input wire [ 11:0] m_stg_rd_line,
    input wire [ 12:0] stg_commit_ptr,
    input wire [ 12:0] stg_free_ptr,
    input wire         s_buf_valid,
    input wire         s_buf_ready,
    input wire [ 12:0] s_buf_lines,
    input wire         buf_open,
    input wire         rb_valid,
    input wire         rb_ack,
    input wire         dma_running,
    input wire         dma_buf_done,
    input wire         dma_error,
    input wire         irq
);

  // -------------------------------------------------------------------------
  // Burst bookkeeping
  // -------------------------------------------------------------------------
  // A burst counts from the first cycle its address is presented, because
  // its W beats may go ahead of the address handshake.
  localparam LQ_N = 32;

  logic       aw_shown;
  logic [7:0] len_mem                                               [0:LQ_N-1];
  logic [5:0] lq_wr;
  logic [5:0] lq_rd;
  logic [7:0] beat;
  int         data_out;
  int         cmpl_out;

  wire        aw_fire = m_axi_awvalid && m_axi_awready;
  wire        w_fire = m_axi_wvalid && m_axi_wready;
  wire        b_fire = m_axi_bvalid && m_axi_bready;
  wire        aw_new = m_axi_awvalid && !aw_shown;
  wire        lq_empty = (lq_wr == lq_rd);
  wire        exp_last = !lq_empty && (beat == len_mem[lq_rd[4:0]]);
  wire        w_orphan = lq_empty && !aw_new;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_shown <= 1'b0;
      lq_wr    <= 6'd0;
      lq_rd    <= 6'd0;
      beat     <= 8'd0;
      data_out <= 0;
      cmpl_out <= 0;
    end else begin
      aw_shown <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        len_mem[lq_wr[4:0]] <= m_axi_awlen;
        lq_wr <= lq_wr + 6'd1;
      end
      if (w_fire && !lq_empty) begin
        if (exp_last) begin
          lq_rd <= lq_rd + 6'd1;
          beat  <= 8'd0;
        end else begin
          beat <= beat + 8'd1;
        end
      end
      data_out <= data_out + ((aw_fire && m_axi_awid == 2'd0) ? 1 : 0)
                      - ((b_fire && m_axi_bid == 2'd0) ? 1 : 0);
      cmpl_out <= cmpl_out + ((aw_fire && m_axi_awid == 2'd1) ? 1 : 0)
                      - ((b_fire && m_axi_bid == 2'd1) ? 1 : 0);
    end
  end

  // -------------------------------------------------------------------------
  // Write address channel
  // -------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
        && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("AW payload changed or valid dropped before awready");

  a_aw_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axi_awvalid))
  else $error("awvalid unknown");

  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !$isunknown(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("AW payload unknown");

  a_aw_format :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 && m_axi_awaddr[5:0] == 6'd0
        && m_axi_awlen <= 8'd63 && m_axi_awid <= 2'd1)
  else $error("AW size, burst, alignment, length or ID out of range");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:6]} + {1'b0, m_axi_awlen[5:0]}) < 7'd64)
  else $error("burst crosses a 4 KiB boundary");

  a_data_out_max :
  assert property (@(posedge clk) disable iff (!rst_n) data_out <= 16 && data_out >= 0)
  else $error("more than 16 data bursts outstanding");

  a_cmpl_out_max :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_out <= 4 && cmpl_out >= 0)
  else $error("more than 4 completion bursts outstanding");

  // -------------------------------------------------------------------------
  // Write data channel
  // -------------------------------------------------------------------------
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid
        && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W payload changed or valid dropped before wready");

  a_w_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axi_wvalid))
  else $error("wvalid unknown");

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !$isunknown(
      {m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W payload unknown");

  a_w_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !w_orphan)
  else $error("W beat with no burst presented");

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
        w_fire && !lq_empty |-> m_axi_wlast == exp_last)
  else $error("wlast on the wrong beat");

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axi_bready))
  else $error("bready unknown");

  // -------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------
  // The first edge has no earlier sample, so $past there gives the start
  // value, which a random start state makes a false reset cycle.
  logic past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) past_valid && !$past(
      rst_n
  ) && !$isunknown(
      $past(rst_n)
  ) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_stg_rd_valid && !rb_ack)
  else $error("transfer offered after a reset cycle");

  // -------------------------------------------------------------------------
  // Staging and closes
  // -------------------------------------------------------------------------
  a_stg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_stg_rd_valid && !m_stg_rd_ready |=> m_stg_rd_valid && $stable(
      m_stg_rd_line
  ))
  else $error("staging read request dropped or changed");

  a_stg_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_stg_rd_valid |-> ((m_stg_rd_line - stg_free_ptr[11:0]) & 12'hFFF)
        < (stg_commit_ptr - stg_free_ptr))
  else $error("staging read outside the committed lines");

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
        ((stg_commit_ptr - stg_free_ptr) & 13'h1FFF) <= 13'd4096)
  else $error("free pointer passed the commit pointer");

  a_free_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(stg_free_ptr))
  else $error("free pointer unknown");

  a_close_reset :
  assert property (@(posedge clk) !rst_n |-> !s_buf_ready)
  else $error("close taken during reset");

  a_close_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        s_buf_valid && !s_buf_ready |=> s_buf_valid && $stable(
      s_buf_lines
  ))
  else $error("close withdrawn before it was taken");

  a_close_lines :
  assert property (@(posedge clk) disable iff (!rst_n) s_buf_valid |-> s_buf_lines != 13'd0)
  else $error("close with no lines");

  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) s_buf_valid |-> buf_open)
  else $error("close presented while the packer flags no open buffer");

  // -------------------------------------------------------------------------
  // Status outputs
  // -------------------------------------------------------------------------
  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dma_running, dma_buf_done, dma_error, irq, rb_ack}
  ))
  else $error("status output unknown");

  a_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dma_error |=> !dma_error)
  else $error("dma_error longer than one cycle");

  a_error_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) dma_error |-> !dma_running)
  else $error("dma_error while running");

  // A stop by RUN holds until RUN is set again, as nothing is left to write
  wire run = isl_dma.u_regs.run_reg;
  wire idle_status = isl_dma.u_regs.idle_status;
  wire stopped_by_run = !run && idle_status && !isl_dma.u_regs.halted_reg;

  a_stop_holds :
  assert property (@(posedge clk) disable iff (!rst_n) stopped_by_run |=> run || idle_status)
  else $error("IDLE fell while RUN was clear");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> rb_valid ##1 !rb_ack)
  else $error("register acknowledge without request or longer than a cycle");

endmodule

// =============================================================================
// Queue assertions inside the data path
// =============================================================================
module isl_dma_burst_checker (
    input wire       clk,
    input wire       rst_n,
    input wire [4:0] out_count_reg,
    input wire [3:0] reserved_reg,
    input wire       pop,
    input wire       s_stg_rd_valid,
    input wire       m_line_valid,
    input wire [6:0] ack_reg,
    input wire [6:0] tail_reg,
    input wire [5:0] free_slot_ptr,
    input wire       data_beat_done,
    input wire       halted
);

  wire [5:0] ack = ack_reg[5:0];
  wire [5:0] tail = tail_reg[5:0];

  a_out_max :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_reg <= 5'd16)
  else $error("outstanding burst queue overflow");

  a_line_fifo_max :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_reg <= 4'd8)
  else $error("line FIFO overflow");

  a_line_fifo_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> m_line_valid)
  else $error("line FIFO underflow");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
        ((ack - free_slot_ptr) & 6'h3F) <= ((tail - free_slot_ptr) & 6'h3F)
        && ((tail - free_slot_ptr) & 6'h3F) <= 6'd32)
  else $error("buffer queue pointers out of order");

  a_no_beat_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halted |-> !data_beat_done)
  else $error("data beat while halted");

endmodule

bind isl_dma isl_dma_checker u_dma_checker (.*);

bind isl_dma_burst isl_dma_burst_checker u_burst_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .out_count_reg (out_count_reg),
    .reserved_reg  (reserved_reg),
    .pop           (pop),
    .s_stg_rd_valid(s_stg_rd_valid),
    .m_line_valid  (m_line_valid),
    .ack_reg       ({1'b0, ack_reg}),
    .tail_reg      ({1'b0, tail_reg}),
    .free_slot_ptr (free_slot_ptr),
    .data_beat_done(data_beat_done),
    .halted        (halted)
);
