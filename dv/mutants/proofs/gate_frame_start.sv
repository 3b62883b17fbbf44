// =============================================================================
// gate_frame_start.sv : receive entries restart at a START after reset
// =============================================================================

`include "isl_defs.vh"

module gate_frame_start (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  s_rx_valid,
    input wire [`ISL_RXE_W-1:0] s_rx_entry
);

  wire [1:0] entry_type;
  reg        started_reg;

  assign entry_type = s_rx_entry[`ISL_RXE_TYPE];

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
    end else if (s_rx_valid && entry_type == `ISL_RXT_START) begin
      started_reg <= 1'b1;
    end
  end

  // Assumed here, proved on the port and the receive FIFO
  always @* begin
    if (s_rx_valid && entry_type == `ISL_RXT_DATA) begin
      assume (started_reg);
    end
  end

endmodule
