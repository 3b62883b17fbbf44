// =============================================================================
// isl_pulse_sync.v : sticky event crossing to another clock
// =============================================================================

`include "isl_defs.vh"

module isl_pulse_sync (
    input  wire src_clk,
    input  wire src_rst_n,
    input  wire src_pulse,
    input  wire dst_clk,
    input  wire dst_rst_n,
    output wire dst_pulse
);

  localparam SETTLE_W = 2;

  // Source sticky level
  // The level only rises, so a source reset that clears it gives no event.
  reg seen_reg;

  always @(posedge src_clk) begin
    if (!src_rst_n) begin
      seen_reg <= 1'b0;
    end else if (src_pulse) begin
      seen_reg <= 1'b1;
    end
  end

  // Destination rising edge
  // After a destination reset the edge detector follows the synchronized
  // level for three cycles without reporting, so a level that was already
  // high before that reset is not reported again.
  wire                seen_sync;
  reg                 seen_last_reg;
  reg  [SETTLE_W-1:0] settle_reg;
  wire                armed;

  isl_sync2 #(
      .WIDTH(1)
  ) u_seen_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (seen_reg),
      .q    (seen_sync)
  );

  assign armed = &settle_reg;

  always @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      seen_last_reg <= 1'b0;
      settle_reg    <= {SETTLE_W{1'b0}};
    end else begin
      seen_last_reg <= seen_sync;
      if (!armed) begin
        settle_reg <= settle_reg + 1'b1;
      end
    end
  end

  assign dst_pulse = armed && seen_sync && !seen_last_reg;

endmodule
