// =============================================================================
// start_first.sv : no DATA entry after the FIFO opens until a START
// =============================================================================

`default_nettype none

`include "isl_defs.vh"

module start_first (
    input wire                   clk,
    input wire                   rst_n,
    input wire [ `ISL_RXD_W-1:0] rx_data,
    input wire [ `ISL_RXC_W-1:0] rx_ctrl,
    input wire [  `ISL_NS_W-1:0] time_ns,
    input wire [`ISL_FRAC_W-1:0] time_frac,
    input wire                   time_locked,
    input wire                   cfg_valid,
    input wire [`ISL_PCFG_W-1:0] cfg_data,
    input wire                   fifo_open
);

  // Reset in the first cycle, every input free after it
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire                  m_valid;
  wire [`ISL_RXE_W-1:0] m_entry;

  isl_rx_port dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_data    (rx_data),
      .rx_ctrl    (rx_ctrl),
      .time_ns    (time_ns),
      .time_frac  (time_frac),
      .time_locked(time_locked),
      .cfg_valid  (cfg_valid),
      .cfg_data   (cfg_data),
      .fifo_open  (fifo_open),
      .m_valid    (m_valid),
      .m_entry    (m_entry)
  );

  // -------------------------------------------------------------------------
  // A START handed over since the FIFO last opened or the port's reset
  // -------------------------------------------------------------------------
  wire [1:0] entry_type;
  wire       opening;
  reg        open_reg;
  reg        started_reg;

  assign entry_type = m_entry[`ISL_RXE_TYPE];
  assign opening    = fifo_open && !open_reg;

  always @(posedge clk) begin
    open_reg <= fifo_open;
    if (!rst_n || opening) begin
      started_reg <= 1'b0;
    end
    if (m_valid && entry_type == `ISL_RXT_START) begin
      started_reg <= 1'b1;
    end
  end

  always @* begin
    if (!init_reg && m_valid && entry_type == `ISL_RXT_DATA) begin
      a_start_first : assert (started_reg && !opening);
    end
  end

endmodule
