// =============================================================================
// isl_integ_bench.svh : integration bench wiring, bus access and checks
// =============================================================================

`ifndef ISL_INTEG_BENCH_SVH
`define ISL_INTEG_BENCH_SVH

// -----------------------------------------------------------------------------
// Random streams
// -----------------------------------------------------------------------------
// The bus slave and the traffic draw from streams of their own, seeded once
// from the simulator, so a change in process order elsewhere does not move
// them.
int unsigned axi_state = 1;
int unsigned traffic_state = 1;

function automatic int unsigned xorshift(int unsigned x);
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  return x;
endfunction

function automatic int axi_range(int lo, int hi);
  axi_state = xorshift(axi_state);
  return lo + int'(axi_state % (hi - lo + 1));
endfunction

function automatic int traffic_range(int lo, int hi);
  traffic_state = xorshift(traffic_state);
  return lo + int'(traffic_state % (hi - lo + 1));
endfunction

// -----------------------------------------------------------------------------
// Design under test
// -----------------------------------------------------------------------------
logic [P*64-1:0] rx_data;
logic [P*8-1:0] rx_ctrl;
logic [63:0] port_data[P] = '{default: 64'h0707_0707_0707_0707};
logic [7:0] port_ctrl[P] = '{default: 8'hFF};

for (genvar gp = 0; gp < P; gp++) begin : g_pins
  assign rx_data[64*gp+:64] = port_data[gp];
  assign rx_ctrl[8*gp+:8]   = port_ctrl[gp];
end

// Each testbench idles the bus inputs from time zero
logic [1:0] m_axi_awid;
logic [63:0] m_axi_awaddr;
logic [7:0] m_axi_awlen;
logic [2:0] m_axi_awsize;
logic [1:0] m_axi_awburst;
logic m_axi_awlock;
logic [3:0] m_axi_awcache;
logic [2:0] m_axi_awprot;
logic m_axi_awvalid;
logic m_axi_awready;
logic [511:0] m_axi_wdata;
logic [63:0] m_axi_wstrb;
logic m_axi_wlast;
logic m_axi_wvalid;
logic m_axi_wready;
logic [1:0] m_axi_bid;
logic [1:0] m_axi_bresp;
logic m_axi_bvalid;
logic m_axi_bready;

logic [19:0] s_axil_awaddr;
logic s_axil_awvalid;
logic s_axil_awready;
logic [31:0] s_axil_wdata;
logic [3:0] s_axil_wstrb;
logic s_axil_wvalid;
logic s_axil_wready;
logic [1:0] s_axil_bresp;
logic s_axil_bvalid;
logic s_axil_bready;
logic [19:0] s_axil_araddr;
logic s_axil_arvalid;
logic s_axil_arready;
logic [31:0] s_axil_rdata;
logic [1:0] s_axil_rresp;
logic s_axil_rvalid;
logic s_axil_rready;

logic pps_out;
logic [3:0] trig_out;
logic irq;

isl_tsn_analyzer dut (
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
    .s_axil_awprot (3'b000),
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
    .s_axil_arprot (3'b000),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .pps_in        (1'b0),
    .pps_out       (pps_out),
    .trig_in       (4'b0000),
    .trig_out      (trig_out),
    .irq           (irq)
);

// -----------------------------------------------------------------------------
// Error counting
// -----------------------------------------------------------------------------
int errors = 0;
int checks = 0;

task automatic fail(input string msg);
  errors++;
  $display("ERROR %0t: %s", $realtime, msg);
endtask

task automatic check(input bit cond, input string msg);
  checks++;
  if (!cond) fail(msg);
endtask

// -----------------------------------------------------------------------------
// Frame content
// -----------------------------------------------------------------------------
function automatic bit [7:0] payload_octet(int gidx, int i);
  bit [31:0] h;
  h = gidx * 32'h9E37_79B1 ^ i * 32'h85EB_CA6B;
  h = h ^ (h >> 13);
  h = h * 32'hC2B2_AE35;
  return h[23:16];
endfunction

function automatic bit [31:0] crc32_next(bit [31:0] crc, bit [7:0] d);
  bit [31:0] c = crc ^ {24'h0, d};
  for (int b = 0; b < 8; b++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
  return c;
endfunction

localparam bit [7:0] CH_IDLE = 8'h07;
localparam bit [7:0] CH_START = 8'hFB;
localparam bit [7:0] CH_TERM = 8'hFD;

// -----------------------------------------------------------------------------
// Host memory
// -----------------------------------------------------------------------------
bit [511:0] mem[longint];

function automatic bit [63:0] mem_read64(longint addr);
  longint line = addr >> 6;
  if (!mem.exists(line)) return '0;
  return mem[line][64*((addr>>3)&7)+:64];
endfunction

function automatic bit [7:0] mem_read8(longint addr);
  bit [63:0] w = mem_read64(addr);
  return w[8*(addr&7)+:8];
endfunction

// -----------------------------------------------------------------------------
// AXI4-Lite master
// -----------------------------------------------------------------------------
task automatic reg_write(input int unsigned addr, input int unsigned data);
  bit aw_done = 0;
  bit w_done = 0;
  @(posedge core_clk);
  s_axil_awaddr  <= addr[19:0];
  s_axil_awvalid <= 1'b1;
  s_axil_wdata   <= data;
  s_axil_wstrb   <= 4'hF;
  s_axil_wvalid  <= 1'b1;
  s_axil_bready  <= 1'b1;
  while (!(aw_done && w_done)) begin
    @(posedge core_clk);
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1;
      s_axil_awvalid <= 1'b0;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1;
      s_axil_wvalid <= 1'b0;
    end
  end
  do @(posedge core_clk); while (!s_axil_bvalid);
  check(s_axil_bresp == 2'b00, $sformatf("register write 0x%05h response %0d", addr, s_axil_bresp));
  s_axil_bready <= 1'b0;
endtask

task automatic reg_read(input int unsigned addr, output int unsigned data);
  @(posedge core_clk);
  s_axil_araddr  <= addr[19:0];
  s_axil_arvalid <= 1'b1;
  s_axil_rready  <= 1'b1;
  do @(posedge core_clk); while (!s_axil_arready);
  s_axil_arvalid <= 1'b0;
  while (!s_axil_rvalid) @(posedge core_clk);
  data = s_axil_rdata;
  check(s_axil_rresp == 2'b00, $sformatf("register read 0x%05h response %0d", addr, s_axil_rresp));
  @(posedge core_clk);
  s_axil_rready <= 1'b0;
endtask

// -----------------------------------------------------------------------------
// Bring-up
// -----------------------------------------------------------------------------
// Resets are released away from the clock edges
task automatic release_resets();
  repeat (20) @(posedge core_clk);
  #0.3;
  core_rst_n = 1'b1;
  rx_rst_n   = '1;
  repeat (10) @(posedge core_clk);
endtask

// Leaves the last STATUS read in status
task automatic wait_servo_lock(output int unsigned status);
  do begin
    repeat (400) @(posedge core_clk);
    reg_read(REG_STATUS, status);
  end while (((status >> STATUS_LOCKED_SHIFT) & 4'hF) != 4'hF && $realtime < 400_000.0);
  check(((status >> STATUS_LOCKED_SHIFT) & 4'hF) == 4'hF, $sformatf(
        "servo lock, STATUS 0x%08h", status));
endtask

// -----------------------------------------------------------------------------
// Descriptor ring
// -----------------------------------------------------------------------------
longint next_buf_addr = BUF_BASE;
longint desc_addr[256];
int desc_prod = 0;
int desc_posted = 0;

task automatic post_descriptor();
  int unsigned v;
  int idx = desc_prod % 256;
  desc_addr[idx] = next_buf_addr;
  reg_write(REG_DMA_DESC_INDEX, idx);
  reg_write(REG_DMA_DESC_LO, next_buf_addr[31:0]);
  reg_write(REG_DMA_DESC_HI, next_buf_addr[63:32]);
  reg_write(REG_DMA_DESC_CMD, DESC_CMD_WRITE);
  do reg_read(REG_DMA_DESC_CMD, v); while (v & DESC_CMD_BUSY);
  next_buf_addr += 4096;
  desc_prod = (desc_prod + 1) % 512;
  desc_posted++;
endtask

// Nanosecond value of an 80-bit record time
function automatic real rec_ns(bit [63:0] ns, bit [15:0] frac);
  return real'(ns) + real'(frac) / 65536.0;
endfunction

`endif
