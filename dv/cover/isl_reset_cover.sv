// =============================================================================
// isl_reset_cover.sv : each reset alone under traffic
// =============================================================================

`include "isl_defs.vh"

module isl_reset_cover (
    input wire                                core_clk,
    input wire                                core_rst_n,
    input wire [              `ISL_PORTS-1:0] rx_clk,
    input wire [              `ISL_PORTS-1:0] rx_rst_n,
    input wire [`ISL_PORTS*`ISL_RXC_W-1:0] rx_ctrl
);

  localparam P = `ISL_PORTS;
  localparam CW = `ISL_RXC_W;

  // ===========================================================================
  // Traffic on each port
  // ===========================================================================
  // A port is busy when a data octet was on its lanes in one of the last four
  // words of its own clock.
  reg [3:0] port_recent[0:P-1];
  wire [P-1:0] port_busy;

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      always @(posedge rx_clk[p]) begin
        port_recent[p] <= {port_recent[p][2:0], rx_ctrl[p*CW+:CW] != {CW{1'b1}}};
      end
      assign port_busy[p] = port_recent[p] != 4'd0;
    end
  endgenerate

  // Core view of the traffic, over the last 64 core cycles
  reg [6:0] core_quiet;

  always @(posedge core_clk) begin
    if (port_busy != {P{1'b0}}) begin
      core_quiet <= 7'd0;
    end else if (core_quiet != 7'd64) begin
      core_quiet <= core_quiet + 7'd1;
    end
  end

  wire core_busy = core_quiet < 7'd64;

  // ===========================================================================
  // Each reset alone
  // ===========================================================================
  c_reset_core_alone :
  cover property (@(posedge core_clk) $fell(core_rst_n) && rx_rst_n == {P{1'b1}} && core_busy);

  c_reset_rx0_alone :
  cover property (@(posedge rx_clk[0]) $fell(rx_rst_n[0]) && core_rst_n && rx_rst_n[3:1] == 3'b111 &&
                  port_busy[0]);
  c_reset_rx1_alone :
  cover property (@(posedge rx_clk[1]) $fell(rx_rst_n[1]) && core_rst_n && rx_rst_n[3:2] == 2'b11 &&
                  rx_rst_n[0] && port_busy[1]);
  c_reset_rx2_alone :
  cover property (@(posedge rx_clk[2]) $fell(rx_rst_n[2]) && core_rst_n && rx_rst_n[3] &&
                  rx_rst_n[1:0] == 2'b11 && port_busy[2]);
  c_reset_rx3_alone :
  cover property (@(posedge rx_clk[3]) $fell(rx_rst_n[3]) && core_rst_n && rx_rst_n[2:0] == 3'b111 &&
                  port_busy[3]);

endmodule

bind isl_tsn_analyzer isl_reset_cover u_reset_cover (.*);
