// =============================================================================
// isl_dma_wr.v : DMA write address and write data channels
// =============================================================================

`include "isl_defs.vh"
`include "isl_dma.vh"

module isl_dma_wr (
    input wire clk,
    input wire rst_n,
    input wire error,

    // Requests
    input  wire                       s_data_aw_valid,
    output wire                       s_data_aw_ready,
    input  wire [`ISL_AXI_ADDR_W-1:0] s_data_aw_addr,
    input  wire [                7:0] s_data_aw_len,
    input  wire                       s_cmpl_aw_valid,
    output wire                       s_cmpl_aw_ready,
    input  wire [`ISL_AXI_ADDR_W-1:0] s_cmpl_aw_addr,
    input  wire [                7:0] s_cmpl_aw_len,

    // Beat sources
    input  wire                       s_line_valid,
    output wire                       s_line_ready,
    input  wire [`ISL_AXI_DATA_W-1:0] s_line_data,
    input  wire                       s_cmpl_w_valid,
    output wire                       s_cmpl_w_ready,
    input  wire [`ISL_AXI_DATA_W-1:0] s_cmpl_w_data,
    input  wire [`ISL_AXI_STRB_W-1:0] s_cmpl_w_strb,
    output wire                       data_beat_done,

    // AXI write address and data
    output wire [  `ISL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`ISL_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`ISL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ISL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,

    output wire idle
);

  localparam ORDER_N = 32;
  localparam ORDER_AW = 5;

  // =========================================================================
  // Write address
  // =========================================================================
  reg awvalid_reg;
  reg awvalid_next;
  reg awcmpl_reg;
  reg awcmpl_next;
  reg [`ISL_AXI_ADDR_W-1:0] awaddr_reg;
  reg [`ISL_AXI_ADDR_W-1:0] awaddr_next;
  reg [7:0] awlen_reg;
  reg [7:0] awlen_next;

  wire aw_load = !awvalid_reg || m_axi_awready;
  wire take_cmpl = aw_load && s_cmpl_aw_valid;
  wire take_data = aw_load && !s_cmpl_aw_valid && s_data_aw_valid;
  wire aw_push = take_cmpl || take_data;
  wire [7:0] push_len = take_cmpl ? s_cmpl_aw_len : s_data_aw_len;

  // =========================================================================
  // Burst order for the write data
  // =========================================================================
  // A burst's beats may leave before its address is accepted. AXI4 allows it,
  // and the order is fixed when the address enters the output register.
  reg [8:0] order_mem[0:ORDER_N-1];
  reg [ORDER_AW:0] order_wr_reg;
  reg [ORDER_AW:0] order_wr_next;
  reg [ORDER_AW:0] order_rd_reg;
  reg [ORDER_AW:0] order_rd_next;
  reg [7:0] beat_reg;
  reg [7:0] beat_next;

  wire [8:0] order_head = order_mem[order_rd_reg[ORDER_AW-1:0]];
  wire order_valid = (order_wr_reg != order_rd_reg);
  wire head_cmpl = order_head[8];
  wire [7:0] head_len = order_head[7:0];

  always @(posedge clk) begin
    if (aw_push) begin
      order_mem[order_wr_reg[ORDER_AW-1:0]] <= {take_cmpl, push_len};
    end
  end

  // =========================================================================
  // Write data
  // =========================================================================
  reg                        wvalid_reg;
  reg                        wvalid_next;
  reg                        wdata_is_data_reg;
  reg                        wdata_is_data_next;
  reg                        wlast_reg;
  reg                        wlast_next;
  reg  [`ISL_AXI_DATA_W-1:0] wdata_reg;
  reg  [`ISL_AXI_DATA_W-1:0] wdata_next;
  reg  [`ISL_AXI_STRB_W-1:0] wstrb_reg;
  reg  [`ISL_AXI_STRB_W-1:0] wstrb_next;

  wire                       w_load = !wvalid_reg || m_axi_wready;
  wire                       src_valid = head_cmpl ? s_cmpl_w_valid : s_line_valid;
  wire                       w_take = w_load && order_valid && src_valid;
  wire                       w_end = w_take && (beat_reg == head_len);

  always @* begin
    awvalid_next       = awvalid_reg;
    awcmpl_next        = awcmpl_reg;
    awaddr_next        = awaddr_reg;
    awlen_next         = awlen_reg;
    order_wr_next      = order_wr_reg;
    order_rd_next      = order_rd_reg;
    beat_next          = beat_reg;
    wvalid_next        = wvalid_reg;
    wdata_is_data_next = wdata_is_data_reg;
    wlast_next         = wlast_reg;
    wdata_next         = wdata_reg;
    wstrb_next         = wstrb_reg;

    // Address register and order queue
    if (aw_load) begin
      awvalid_next = aw_push;
      awcmpl_next  = take_cmpl;
    end
    if (aw_push) begin
      awaddr_next   = take_cmpl ? s_cmpl_aw_addr : s_data_aw_addr;
      awlen_next    = push_len;
      order_wr_next = order_wr_reg + 1'b1;
    end

    // Beat count within the head burst
    if (w_end) begin
      order_rd_next = order_rd_reg + 1'b1;
      beat_next     = 8'd0;
    end else if (w_take) begin
      beat_next = beat_reg + 1'b1;
    end

    // Output beat, data beats first presented after an error carry no strobes
    if (w_load) begin
      wvalid_next        = w_take;
      wdata_is_data_next = w_take && !head_cmpl;
      wlast_next         = w_end;
    end
    if (w_take) begin
      wdata_next = head_cmpl ? s_cmpl_w_data : s_line_data;
      wstrb_next = head_cmpl ? s_cmpl_w_strb : {`ISL_AXI_STRB_W{!error}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg       <= 1'b0;
      awcmpl_reg        <= 1'b0;
      order_wr_reg      <= {(ORDER_AW + 1) {1'b0}};
      order_rd_reg      <= {(ORDER_AW + 1) {1'b0}};
      beat_reg          <= 8'd0;
      wvalid_reg        <= 1'b0;
      wdata_is_data_reg <= 1'b0;
      wlast_reg         <= 1'b0;
    end else begin
      awvalid_reg       <= awvalid_next;
      awcmpl_reg        <= awcmpl_next;
      order_wr_reg      <= order_wr_next;
      order_rd_reg      <= order_rd_next;
      beat_reg          <= beat_next;
      wvalid_reg        <= wvalid_next;
      wdata_is_data_reg <= wdata_is_data_next;
      wlast_reg         <= wlast_next;
    end
  end

  always @(posedge clk) begin
    awaddr_reg <= awaddr_next;
    awlen_reg  <= awlen_next;
    wdata_reg  <= wdata_next;
    wstrb_reg  <= wstrb_next;
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign s_data_aw_ready = take_data;
  assign s_cmpl_aw_ready = take_cmpl;
  assign s_line_ready    = w_take && !head_cmpl;
  assign s_cmpl_w_ready  = w_take && head_cmpl;
  assign data_beat_done  = wvalid_reg && m_axi_wready && wdata_is_data_reg;
  assign m_axi_awid      = awcmpl_reg ? `ISL_AXI_ID_CMPL : `ISL_AXI_ID_DATA;
  assign m_axi_awaddr    = awaddr_reg;
  assign m_axi_awlen     = awlen_reg;
  assign m_axi_awvalid   = awvalid_reg;
  assign m_axi_wdata     = wdata_reg;
  assign m_axi_wstrb     = wstrb_reg;
  assign m_axi_wlast     = wlast_reg;
  assign m_axi_wvalid    = wvalid_reg;
  assign idle            = !awvalid_reg && !order_valid && !wvalid_reg;

endmodule
