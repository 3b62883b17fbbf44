// =============================================================================
// isl_async_fifo.v : receive FIFO across two clocks with reset handshake
// =============================================================================

`include "isl_defs.vh"

module isl_async_fifo #(
    parameter WIDTH  = `ISL_RXE_W,
    parameter ADDR_W = 4
) (
    // Write side
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             wr_open,
    output wire             wr_overflow,

    // Read side
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             m_src_reset
);

  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;

  // -------------------------------------------------------------------------
  // Resets seen across the crossing
  // -------------------------------------------------------------------------
  // Each reset enters the other domain through a reset synchronizer, whose
  // immediate assertion catches a reset pulse of any width, even while that
  // domain's clock is stopped. That output and the side's own reset both
  // assert asynchronously, so they are joined and passed through two more
  // flops of the side's clock before they reach the pointers. The same clean
  // signal closes the side's outputs, so nothing outside a synchronizer sees
  // an asynchronous edge from this block.
  //
  // A side clears its pointer two or three edges after a reset asserts, and
  // the other side, which sees the reset through flops of the same depth,
  // has closed by then. The peer reset holds a side until three edges past
  // the other side's reset, and the clean copy two more, so after a reset of
  // the other side a side restarts only after that side's pointer is zero.
  wire       peer_rd_rst_n;
  wire       peer_wr_rst_n;
  wire [1:0] wr_both_n;
  wire [1:0] wr_clear_sync;
  wire       wr_clear_n;
  wire       wr_own_n;
  wire [1:0] rd_both_n;
  wire [1:0] rd_clear_sync;
  wire       rd_clear_n;
  wire       rd_src_up;

  isl_reset_sync u_rd_rst_to_wr (
      .clk      (wr_clk),
      .rst_in_n (rd_rst_n),
      .rst_out_n(peer_rd_rst_n)
  );

  isl_reset_sync u_wr_rst_to_rd (
      .clk      (rd_clk),
      .rst_in_n (wr_rst_n),
      .rst_out_n(peer_wr_rst_n)
  );

  assign wr_both_n = {wr_rst_n, wr_rst_n && peer_rd_rst_n};
  assign rd_both_n = {peer_wr_rst_n, rd_rst_n && peer_wr_rst_n};

  isl_sync2 #(
      .WIDTH(2)
  ) u_wr_clear (
      .clk  (wr_clk),
      .rst_n(1'b1),
      .d    (wr_both_n),
      .q    (wr_clear_sync)
  );

  isl_sync2 #(
      .WIDTH(2)
  ) u_rd_clear (
      .clk  (rd_clk),
      .rst_n(1'b1),
      .d    (rd_both_n),
      .q    (rd_clear_sync)
  );

  assign wr_clear_n = wr_clear_sync[0];
  assign wr_own_n   = wr_clear_sync[1];
  assign rd_clear_n = rd_clear_sync[0];
  assign rd_src_up  = rd_clear_sync[1];

  // -------------------------------------------------------------------------
  // Reopening after a side's own reset
  // -------------------------------------------------------------------------
  // The other side clears its pointer only on its own clock edges, and a
  // receive clock may stop across a core reset, so after its own reset a side
  // stays closed until it knows that the other side has cleared.
  //
  // The read side waits for the write side's copy of the read reset. That
  // copy falls at once with the reset, even with the write clock stopped, and
  // rises only after the write pointer has cleared. A write clock that
  // returns with the reset pending runs two edges on its old state and may
  // write, so no earlier sign from the write side will do.
  //
  // The write side waits for a flag that the read side raises at each edge
  // that clears its pointer. A flag left over from before the reset by a
  // stopped read clock is harmless, because the read side needs two edges to
  // see a write, and this path lets the write side open in time for an
  // mPacket that starts in the first cycle after its reset.
  reg  rd_cleared_reg;
  wire rd_cleared_sync;
  reg  wr_ready_reg;
  reg  wr_ready_next;
  wire rd_rst_taken;
  wire rd_open;

  isl_sync2 #(
      .WIDTH(1)
  ) u_rd_cleared (
      .clk  (wr_clk),
      .rst_n(1'b1),
      .d    (rd_cleared_reg),
      .q    (rd_cleared_sync)
  );

  isl_sync2 #(
      .WIDTH(1)
  ) u_rd_rst_taken (
      .clk  (rd_clk),
      .rst_n(1'b1),
      .d    (peer_rd_rst_n),
      .q    (rd_rst_taken)
  );

  // Taken afresh at every edge of the own reset, then held
  always @* begin
    wr_ready_next = rd_cleared_sync || (wr_own_n && wr_ready_reg);
  end

  always @(posedge wr_clk) begin
    wr_ready_reg <= wr_ready_next;
  end

  assign rd_open = rd_clear_n && rd_rst_taken;

  // -------------------------------------------------------------------------
  // Pointers and handshake
  // -------------------------------------------------------------------------
  reg  [ PTR_W-1:0] wr_bin_reg;
  reg  [ PTR_W-1:0] wr_bin_next;
  reg  [ PTR_W-1:0] wr_gray_reg;
  reg  [ PTR_W-1:0] wr_gray_next;
  reg               wr_overflow_reg;
  reg               wr_overflow_next;
  wire [ PTR_W-1:0] rd_gray_sync;
  wire              wr_full;
  wire [ PTR_W-1:0] wr_bin_inc;

  reg  [ PTR_W-1:0] rd_bin_reg;
  reg  [ PTR_W-1:0] rd_bin_next;
  reg  [ PTR_W-1:0] rd_gray_reg;
  reg  [ PTR_W-1:0] rd_gray_next;
  wire [ PTR_W-1:0] wr_gray_sync;
  wire              rd_empty;
  wire              rd_take;
  wire [ PTR_W-1:0] rd_bin_inc;

  // -------------------------------------------------------------------------
  // Storage
  // -------------------------------------------------------------------------
  // Flop array, written on the write clock and read without a register. A
  // word is stable for two read cycles before its pointer is seen.
  reg  [ WIDTH-1:0] mem_reg          [0:DEPTH-1];
  wire [ADDR_W-1:0] rd_addr;
  wire [ADDR_W-1:0] wr_addr;
  wire              wr_accept;

  always @(posedge wr_clk) begin
    if (wr_accept) begin
      mem_reg[wr_addr] <= s_data;
    end
  end

  assign m_data = mem_reg[rd_addr];

  // =========================================================================
  // Write side
  // =========================================================================
  isl_sync2 #(
      .WIDTH(PTR_W)
  ) u_to_wr (
      .clk  (wr_clk),
      .rst_n(wr_open),
      .d    (rd_gray_reg),
      .q    (rd_gray_sync)
  );

  assign wr_full    = wr_gray_reg == {~rd_gray_sync[PTR_W-1:PTR_W-2], rd_gray_sync[PTR_W-3:0]};
  assign wr_accept  = wr_open && s_valid && !wr_full;
  assign wr_bin_inc = wr_bin_reg + 1'b1;
  assign wr_addr    = wr_bin_reg[ADDR_W-1:0];

  always @* begin
    wr_bin_next      = wr_bin_reg;
    wr_gray_next     = wr_gray_reg;
    wr_overflow_next = wr_open && s_valid && wr_full;

    if (wr_accept) begin
      wr_bin_next  = wr_bin_inc;
      wr_gray_next = wr_bin_inc ^ (wr_bin_inc >> 1);
    end
  end

  always @(posedge wr_clk) begin
    if (!wr_clear_n) begin
      wr_bin_reg      <= {PTR_W{1'b0}};
      wr_gray_reg     <= {PTR_W{1'b0}};
      wr_overflow_reg <= 1'b0;
    end else begin
      wr_bin_reg      <= wr_bin_next;
      wr_gray_reg     <= wr_gray_next;
      wr_overflow_reg <= wr_overflow_next;
    end
  end

  assign wr_open     = wr_clear_n && wr_own_n && wr_ready_reg;
  assign wr_overflow = wr_overflow_reg;

  // =========================================================================
  // Read side
  // =========================================================================
  isl_sync2 #(
      .WIDTH(PTR_W)
  ) u_to_rd (
      .clk  (rd_clk),
      .rst_n(rd_open),
      .d    (wr_gray_reg),
      .q    (wr_gray_sync)
  );

  assign rd_empty   = rd_gray_reg == wr_gray_sync;
  assign rd_take    = m_valid && m_ready;
  assign rd_bin_inc = rd_bin_reg + 1'b1;
  assign rd_addr    = rd_bin_reg[ADDR_W-1:0];

  always @* begin
    rd_bin_next  = rd_bin_reg;
    rd_gray_next = rd_gray_reg;

    if (rd_take) begin
      rd_bin_next  = rd_bin_inc;
      rd_gray_next = rd_bin_inc ^ (rd_bin_inc >> 1);
    end
  end

  always @(posedge rd_clk) begin
    if (!rd_clear_n) begin
      rd_bin_reg     <= {PTR_W{1'b0}};
      rd_gray_reg    <= {PTR_W{1'b0}};
      rd_cleared_reg <= 1'b1;
    end else begin
      rd_bin_reg     <= rd_bin_next;
      rd_gray_reg    <= rd_gray_next;
      rd_cleared_reg <= 1'b0;
    end
  end

  assign m_valid     = rd_open && !rd_empty;
  assign m_src_reset = !rd_src_up;

endmodule
