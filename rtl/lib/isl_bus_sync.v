// =============================================================================
// isl_bus_sync.v : quasi-static bus crossing with resend on reset
// =============================================================================

module isl_bus_sync #(
    parameter WIDTH = 32
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_valid,
    input  wire [WIDTH-1:0] src_data,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_data
);

  // =========================================================================
  // Source side
  // =========================================================================
  reg  [WIDTH-1:0] newest_reg;
  reg  [WIDTH-1:0] hold_reg;
  reg              have_reg;
  reg              pending_reg;
  reg              req_reg;
  reg              dst_up_seen_reg;

  wire             ack_sync;
  wire             dst_up_sync;
  wire             dst_up_rise;
  wire             kept_sync;
  wire             start;

  reg              dst_up_reg;
  reg              ack_reg;
  wire             kept_rst_n;

  // After a reset of this side the destination may still hold a request from
  // before it, which a stopped destination clock keeps for as long as it is
  // stopped. The held word must not change under such a request, so nothing
  // starts until the destination's copy of this reset has released.
  isl_sync2 #(
      .WIDTH(3)
  ) u_src_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    ({kept_rst_n, ack_reg, dst_up_reg}),
      .q    ({kept_sync, ack_sync, dst_up_sync})
  );

  assign dst_up_rise = dst_up_sync && !dst_up_seen_reg;
  assign start = !req_reg && !ack_sync && dst_up_sync && dst_up_seen_reg && kept_sync &&
      have_reg && pending_reg;

  always @(posedge src_clk) begin
    if (src_valid) begin
      newest_reg <= src_data;
    end
    if (start) begin
      hold_reg <= newest_reg;
    end
  end

  // Handshake
  always @(posedge src_clk) begin
    if (!src_rst_n) begin
      have_reg        <= 1'b0;
      pending_reg     <= 1'b0;
      req_reg         <= 1'b0;
      dst_up_seen_reg <= 1'b0;
    end else begin
      dst_up_seen_reg <= dst_up_sync;

      if (src_valid) begin
        have_reg <= 1'b1;
      end

      if (src_valid || dst_up_rise) begin
        pending_reg <= 1'b1;
      end else if (start) begin
        pending_reg <= 1'b0;
      end

      // A destination in reset cannot answer, so the request is withdrawn
      // and the newest value goes again once it is back.
      if (!dst_up_sync) begin
        req_reg <= 1'b0;
      end else if (start) begin
        req_reg <= 1'b1;
      end else if (req_reg && ack_sync) begin
        req_reg <= 1'b0;
      end
    end
  end

  // =========================================================================
  // Destination side
  // =========================================================================
  reg  [WIDTH-1:0] data_reg;
  reg              valid_reg;
  reg              armed_reg;

  reg              kept_reg;
  wire             req_sync;
  wire             take;
  wire             replay;

  // The last word taken is kept through a reset of this side alone and given
  // again in the second cycle after the reset ends, long before the resend
  // can arrive, so the destination is configured from its first cycle. Only
  // a source reset forgets it.
  isl_reset_sync u_src_rst_to_dst (
      .clk      (dst_clk),
      .rst_in_n (src_rst_n),
      .rst_out_n(kept_rst_n)
  );

  // The source's reset also clears the request synchronizer, and no word is
  // given while its copy is low. A stopped destination clock would otherwise
  // keep a request from before that reset and deliver the old word when it
  // returns. The copy is already low at the first edge after the clock
  // returns, whichever flop the request had reached. Only the valid flop
  // looks at the copy, to keep it off the enables of the data word.
  wire req_rst_n = dst_rst_n && kept_rst_n;

  isl_sync2 #(
      .WIDTH(1)
  ) u_dst_sync (
      .clk  (dst_clk),
      .rst_n(req_rst_n),
      .d    (req_reg),
      .q    (req_sync)
  );

  // A request still high from before the reset is ignored until it drops.
  assign take   = req_sync && armed_reg && !ack_reg;
  assign replay = kept_reg && !dst_up_reg;

  always @(posedge dst_clk) begin
    if (take) begin
      data_reg <= hold_reg;
    end
  end

  always @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_up_reg <= 1'b0;
      armed_reg  <= 1'b0;
      ack_reg    <= 1'b0;
      valid_reg  <= 1'b0;
    end else begin
      dst_up_reg <= 1'b1;
      valid_reg  <= (take && kept_rst_n) || replay;

      if (!req_sync) begin
        armed_reg <= 1'b1;
      end

      if (take) begin
        ack_reg <= 1'b1;
      end else if (!req_sync) begin
        ack_reg <= 1'b0;
      end
    end
  end

  always @(posedge dst_clk) begin
    if (!kept_rst_n) begin
      kept_reg <= 1'b0;
    end else if (take) begin
      kept_reg <= 1'b1;
    end
  end

  assign dst_valid = valid_reg;
  assign dst_data  = data_reg;

endmodule
