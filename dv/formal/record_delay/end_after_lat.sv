// =============================================================================
// end_after_lat.sv : END reaches the builder exactly ISL_ANL_LAT later
// =============================================================================

`default_nettype none

`include "isl_defs.vh"

module end_after_lat (
    input wire                      clk,
    input wire                      rst_n,
    input wire [   `ISL_TIME_W-1:0] core_time,
    input wire [`ISL_LATCOMP_W-1:0] cfg_latcomp,
    input wire                      s_rx_valid,
    input wire [    `ISL_RXE_W-1:0] s_rx_entry,
    input wire                      s_rx_src_reset
);

  localparam LAT = `ISL_ANL_LAT;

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
  wire                   s_rx_ready;
  wire                   m_valid;
  wire [ `ISL_RXE_W-1:0] m_entry;
  wire                   m_src_reset;
  wire [`ISL_TIME_W-1:0] m_pre_time;
  wire                   wm_busy;
  wire [`ISL_TIME_W-1:0] wm_time;

  isl_record_delay dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time),
      .cfg_latcomp   (cfg_latcomp),
      .s_rx_valid    (s_rx_valid),
      .s_rx_ready    (s_rx_ready),
      .s_rx_entry    (s_rx_entry),
      .s_rx_src_reset(s_rx_src_reset),
      .m_valid       (m_valid),
      .m_entry       (m_entry),
      .m_src_reset   (m_src_reset),
      .m_pre_time    (m_pre_time),
      .wm_busy       (wm_busy),
      .wm_time       (wm_time)
  );

  // -------------------------------------------------------------------------
  // Every END taken, delayed by ISL_ANL_LAT and cleared by the reset
  // -------------------------------------------------------------------------
  wire [   41:0] in_ctrl;
  wire [   41:0] out_ctrl;
  wire           in_end;
  wire           out_end;
  reg  [LAT-1:0] end_line_reg;

  assign in_ctrl = s_rx_entry[`ISL_RXE_CTRL];
  assign out_ctrl = m_entry[`ISL_RXE_CTRL];
  assign in_end   = s_rx_valid && s_rx_ready && s_rx_entry[`ISL_RXE_TYPE] == `ISL_RXT_DATA &&
      in_ctrl[`ISL_RXD_LAST];
  assign out_end = m_valid && m_entry[`ISL_RXE_TYPE] == `ISL_RXT_DATA && out_ctrl[`ISL_RXD_LAST];

  always @(posedge clk) begin
    if (!rst_n) begin
      end_line_reg <= {LAT{1'b0}};
    end else begin
      end_line_reg <= {end_line_reg[LAT-2:0], in_end};
    end
  end

  // An END at the record stage in exactly the cycles that follow a taken END
  // by ISL_ANL_LAT
  always @* begin
    if (!init_reg) begin
      a_end_after_lat : assert (out_end == end_line_reg[LAT-1]);
    end
  end

endmodule
