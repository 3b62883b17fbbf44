// =============================================================================
// fifo_order.sv : receive FIFO order and loss proof harness
// =============================================================================

`default_nettype none

module fifo_order #(
    parameter STOPS = 0,
    parameter ADDR_W = 2,
    parameter EPOCH_W = 3,
    parameter INDEX_W = 5
) (
    input wire wr_clk,
    input wire rd_clk,
    input wire wr_run,
    input wire rd_run,
    input wire wr_rst_req_n,
    input wire rd_rst_req_n,
    input wire s_valid,
    input wire [EPOCH_W+INDEX_W-1:0] s_free,
    input wire m_ready
);

  localparam WIDTH = EPOCH_W + INDEX_W;

  // -------------------------------------------------------------------------
  // Resets from synchronizers, as every reset of the block reaches the FIFO
  // -------------------------------------------------------------------------
  wire wr_rst_n;
  wire rd_rst_n;

  isl_reset_sync u_wr_rst (
      .clk      (wr_clk),
      .rst_in_n (wr_rst_req_n),
      .rst_out_n(wr_rst_n)
  );

  isl_reset_sync u_rd_rst (
      .clk      (rd_clk),
      .rst_in_n (rd_rst_req_n),
      .rst_out_n(rd_rst_n)
  );

  // -------------------------------------------------------------------------
  // Clocks of the same nominal rate, each able to stop
  // -------------------------------------------------------------------------
  // A running write clock toggles at every step. The read clock is free, but
  // while both run the numbers of rising edges of the two never differ by
  // more than one, so every order of their edges is reached. A drift of a
  // whole cycle takes far longer than any trace here. With STOPS set, either
  // clock may stop once, at any step, at either level and for any number of
  // steps, while the other runs alone. More stops, or both at once, slow the
  // proof down sharply.
  reg        wr_clk_q = 1'b0;
  reg        rd_clk_q = 1'b0;
  reg  [1:0] lead_reg = 2'd0;
  reg  [1:0] lead_next;
  wire       wr_rise;
  wire       rd_rise;
  wire       both_run;

  assign wr_rise  = wr_clk && !wr_clk_q;
  assign rd_rise  = rd_clk && !rd_clk_q;
  assign both_run = wr_run && rd_run;

  always @* begin
    lead_next = both_run ? lead_reg + wr_rise - rd_rise : 2'd0;
    assume (lead_next == 2'd0 || lead_next == 2'd1 || lead_next == 2'd3);
    assume (wr_run ? wr_clk != wr_clk_q : wr_clk == wr_clk_q);
    if (!rd_run) begin
      assume (rd_clk == rd_clk_q);
    end
  end

  reg wr_run_q = 1'b1;
  reg rd_run_q = 1'b1;
  reg wr_resumed_reg = 1'b0;
  reg rd_resumed_reg = 1'b0;

  always @* begin
    assume (wr_run || rd_run);
    if (!STOPS) begin
      assume (wr_run && rd_run);
    end
    if (wr_resumed_reg) begin
      assume (wr_run);
    end
    if (rd_resumed_reg) begin
      assume (rd_run);
    end
  end

  always @($global_clock) begin
    wr_clk_q <= wr_clk;
    rd_clk_q <= rd_clk;
    lead_reg <= lead_next;
    wr_run_q <= wr_run;
    rd_run_q <= rd_run;
    if (wr_run && !wr_run_q) wr_resumed_reg <= 1'b1;
    if (rd_run && !rd_run_q) rd_resumed_reg <= 1'b1;
  end

  reg init_reg = 1'b1;

  always @(posedge wr_clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg) begin
      assume (!wr_rst_req_n && !rd_rst_req_n);
    end
  end

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire             wr_open;
  wire             wr_overflow;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;
  wire             m_src_reset;
  wire [WIDTH-1:0] s_data;

  isl_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .s_valid    (s_valid),
      .s_data     (s_data),
      .wr_open    (wr_open),
      .wr_overflow(wr_overflow),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_data),
      .m_src_reset(m_src_reset)
  );

  // -------------------------------------------------------------------------
  // Writer: every word carries its epoch and its index in the epoch
  // -------------------------------------------------------------------------
  // A word offered while the side is open is taken unless wr_overflow reports
  // it refused one edge later, so the index of the current offer already
  // counts the previous offer once its verdict is known.
  reg  [EPOCH_W-1:0] w_epoch_reg = {EPOCH_W{1'b0}};
  reg  [INDEX_W-1:0] w_count_reg = {INDEX_W{1'b0}};
  reg                w_try_reg = 1'b0;
  reg                w_open_reg = 1'b0;
  wire [INDEX_W-1:0] w_count;

  assign w_count = w_count_reg + (w_try_reg && !wr_overflow);
  assign s_data  = s_valid ? {w_epoch_reg, w_count} : s_free;

  always @(posedge wr_clk) begin
    w_open_reg <= wr_open;
    w_try_reg  <= s_valid && wr_open;
    w_count_reg <= w_count;
    if (w_open_reg && !wr_open) begin
      w_epoch_reg <= w_epoch_reg + 1'b1;
      w_count_reg <= {INDEX_W{1'b0}};
    end
  end

  // -------------------------------------------------------------------------
  // Reader: words of one epoch in index order from 0, epochs only forward
  // -------------------------------------------------------------------------
  wire [EPOCH_W-1:0] d_epoch;
  wire [INDEX_W-1:0] d_index;
  wire [EPOCH_W-1:0] d_ahead;
  wire               take;
  reg  [EPOCH_W-1:0] r_epoch_reg = {EPOCH_W{1'b0}};
  reg  [INDEX_W-1:0] r_count_reg = {INDEX_W{1'b0}};
  reg                r_new_reg = 1'b0;

  assign {d_epoch, d_index} = m_data;
  assign d_ahead = d_epoch - r_epoch_reg;
  assign take    = m_valid && m_ready && rd_rst_n;

  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      r_new_reg <= 1'b1;
    end
    if (take) begin
      if (d_epoch == r_epoch_reg && !r_new_reg) begin
        a_in_order : assert (d_index == r_count_reg);
        r_count_reg <= r_count_reg + 1'b1;
      end else begin
        a_epoch_forward : assert (d_ahead < 4 && (d_ahead != 0 || r_count_reg == 0));
        a_epoch_from_first : assert (d_index == 0);
        r_epoch_reg <= d_epoch;
        r_count_reg <= 1;
        r_new_reg   <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Progress: a taken word is presented within three read edges
  // -------------------------------------------------------------------------
  // Counted once both sides are out of reset and both clocks have run for
  // more than eight edges each since either last stopped.
  reg  [3:0] wr_quiet_reg = 4'd0;
  reg  [3:0] rd_quiet_reg = 4'd0;
  reg  [2:0] stall_reg = 3'd0;
  wire       pending;

  assign pending = (w_epoch_reg != r_epoch_reg || r_new_reg) ? w_count_reg != 0 :
      w_count_reg != r_count_reg;

  always @($global_clock) begin
    if (!wr_rst_n || !rd_rst_n || !both_run) begin
      wr_quiet_reg <= 4'd0;
      rd_quiet_reg <= 4'd0;
    end else begin
      if (wr_rise && wr_quiet_reg != 4'd15) wr_quiet_reg <= wr_quiet_reg + 1'b1;
      if (rd_rise && rd_quiet_reg != 4'd15) rd_quiet_reg <= rd_quiet_reg + 1'b1;
    end
  end

  always @(posedge rd_clk) begin
    if (pending && !m_valid && wr_quiet_reg > 8 && rd_quiet_reg > 8) stall_reg <= stall_reg + 1'b1;
    else stall_reg <= 3'd0;
  end

  always @* begin
    a_no_stall : assert (stall_reg < 3'd4);
  end

  // -------------------------------------------------------------------------
  // Reach: a word read after each side's reset alone
  // -------------------------------------------------------------------------
  reg               wr_req_q = 1'b0;
  reg               rd_req_q = 1'b0;
  reg [        1:0] alone_reg = 2'd0;
  reg [EPOCH_W-1:0] alone_epoch_reg = {EPOCH_W{1'b0}};

  always @($global_clock) begin
    wr_req_q <= wr_rst_req_n;
    rd_req_q <= rd_rst_req_n;
    if (!init_reg && wr_req_q && !wr_rst_req_n && rd_rst_req_n) begin
      alone_reg       <= 2'd1;
      alone_epoch_reg <= w_epoch_reg;
    end
    if (!init_reg && rd_req_q && !rd_rst_req_n && wr_rst_req_n) begin
      alone_reg       <= 2'd2;
      alone_epoch_reg <= w_epoch_reg;
    end
  end

  always @(posedge rd_clk) begin
    c_after_wr_alone : cover (take && alone_reg == 2'd1 && d_epoch == alone_epoch_reg + 1'b1 && d_index == 1);
    c_after_rd_alone : cover (take && alone_reg == 2'd2 && d_epoch == alone_epoch_reg + 1'b1 && d_index == 1);
  end

endmodule
