// =============================================================================
// tb_gate.sv : reset from unknown state of the netlist
// =============================================================================

`timescale 1ns / 1ps

`include "isl_defs.vh"
`include "isl_tsn_regs.svh"

module tb;

  localparam PORTS = `ISL_PORTS;
  localparam real PERIOD_NS = 2.56;
  localparam RESET_CYCLES = 16;
  localparam SETTLE_CYCLES = 64;
  localparam WATCH_CYCLES = 256;
  localparam [31:0] ID_VALUE = 32'h4953_4C54;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic                                 core_clk = 1'b0;
  logic                                 core_rst_n;
  logic [                    PORTS-1:0] rx_clk = '0;
  logic [                    PORTS-1:0] rx_rst_n;
  logic [      PORTS*`ISL_RXD_W-1:0]    rx_data;
  logic [      PORTS*`ISL_RXC_W-1:0]    rx_ctrl;

  wire  [          `ISL_AXI_ID_W-1:0]   m_axi_awid;
  wire  [        `ISL_AXI_ADDR_W-1:0]   m_axi_awaddr;
  wire  [                        7:0]   m_axi_awlen;
  wire  [                        2:0]   m_axi_awsize;
  wire  [                        1:0]   m_axi_awburst;
  wire                                  m_axi_awlock;
  wire  [                        3:0]   m_axi_awcache;
  wire  [                        2:0]   m_axi_awprot;
  wire                                  m_axi_awvalid;
  logic                                 m_axi_awready;
  wire  [        `ISL_AXI_DATA_W-1:0]   m_axi_wdata;
  wire  [      `ISL_AXI_DATA_W/8-1:0]   m_axi_wstrb;
  wire                                  m_axi_wlast;
  wire                                  m_axi_wvalid;
  logic                                 m_axi_wready;
  logic [          `ISL_AXI_ID_W-1:0]   m_axi_bid;
  logic [                        1:0]   m_axi_bresp;
  logic                                 m_axi_bvalid;
  wire                                  m_axi_bready;

  logic [       `ISL_AXIL_ADDR_W-1:0]   s_axil_awaddr;
  logic [                        2:0]   s_axil_awprot;
  logic                                 s_axil_awvalid;
  wire                                  s_axil_awready;
  logic [       `ISL_AXIL_DATA_W-1:0]   s_axil_wdata;
  logic [     `ISL_AXIL_DATA_W/8-1:0]   s_axil_wstrb;
  logic                                 s_axil_wvalid;
  wire                                  s_axil_wready;
  wire  [                        1:0]   s_axil_bresp;
  wire                                  s_axil_bvalid;
  logic                                 s_axil_bready;
  logic [       `ISL_AXIL_ADDR_W-1:0]   s_axil_araddr;
  logic [                        2:0]   s_axil_arprot;
  logic                                 s_axil_arvalid;
  wire                                  s_axil_arready;
  wire  [       `ISL_AXIL_DATA_W-1:0]   s_axil_rdata;
  wire  [                        1:0]   s_axil_rresp;
  wire                                  s_axil_rvalid;
  logic                                 s_axil_rready;

  logic                                 pps_in;
  wire                                  pps_out;
  logic [                        3:0]   trig_in;
  wire  [                        3:0]   trig_out;
  wire                                  irq;

  int                                   errors = 0;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  always #(PERIOD_NS / 2.0) core_clk = ~core_clk;

  // Receive clocks start a quarter period apart, so no edge meets another
  for (genvar p = 0; p < PORTS; p++) begin : g_rx_clk
    initial begin
      #(PERIOD_NS * (p + 1) / 5.0);
      forever #(PERIOD_NS / 2.0) rx_clk[p] = ~rx_clk[p];
    end
  end

  `include "tb_axil.svh"

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic expect_known(string name, logic [3:0] value);
    if ($isunknown(value)) begin
      errors++;
      $error("%s is %b at %0t after reset", name, value, $realtime);
    end
  endtask

  task automatic expect_low(string name, logic [3:0] value);
    if (value !== 4'b0) begin
      errors++;
      $error("%s is %b at %0t after reset with nothing enabled", name, value, $realtime);
    end
  endtask

  task automatic check_controls();
    expect_known("m_axi_bready", 4'(m_axi_bready));
    expect_known("s_axil_awready", 4'(s_axil_awready));
    expect_known("s_axil_wready", 4'(s_axil_wready));
    expect_known("s_axil_arready", 4'(s_axil_arready));
    expect_known("pps_out", 4'(pps_out));
    expect_low("m_axi_awvalid", 4'(m_axi_awvalid));
    expect_low("m_axi_wvalid", 4'(m_axi_wvalid));
    expect_low("s_axil_bvalid", 4'(s_axil_bvalid));
    expect_low("s_axil_rvalid", 4'(s_axil_rvalid));
    expect_low("trig_out", trig_out);
    expect_low("irq", 4'(irq));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [`ISL_AXIL_DATA_W-1:0] id;
    logic [                 1:0] resp;

    core_rst_n    = 1'b0;
    rx_rst_n      = '0;
    rx_data       = '0;
    rx_ctrl       = '0;
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_bvalid  = 1'b0;
    pps_in        = 1'b0;
    trig_in       = '0;

    // Every flop starts unknown and only the resets clear it
    repeat (RESET_CYCLES) @(posedge core_clk);
    rx_rst_n = '1;
    @(posedge core_clk);
    core_rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge core_clk);

    repeat (WATCH_CYCLES) begin
      @(negedge core_clk);
      check_controls();
    end

    reg_read_resp(`SW_ISL_ID, id, resp);
    if (id !== ID_VALUE || resp !== 2'b00) begin
      errors++;
      $error("ID reads %h with response %b", id, resp);
    end
    repeat (16) begin
      @(negedge core_clk);
      check_controls();
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  isl_tsn_analyzer u_dut (
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_n),
      .rx_data       (rx_data),
      .rx_ctrl       (rx_ctrl),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .pps_in        (pps_in),
      .pps_out       (pps_out),
      .trig_in       (trig_in),
      .trig_out      (trig_out),
      .irq           (irq)
  );

endmodule
