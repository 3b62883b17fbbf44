// =============================================================================
// isl_regs.v : register block, global registers and counters
// =============================================================================

`include "isl_defs.vh"
`include "isl_regs.vh"

module isl_regs #(
    parameter [`ISL_UNITS-1:0] UNIT_PRESENT = `ISL_UNIT_PRESENT
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [  `ISL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                   2:0] s_axil_awprot,
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    input  wire [  `ISL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`ISL_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    output wire [                   1:0] s_axil_bresp,
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    input  wire [  `ISL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                   2:0] s_axil_arprot,
    input  wire                          s_axil_arvalid,
    output wire                          s_axil_arready,
    output wire [  `ISL_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                   1:0] s_axil_rresp,
    output wire                          s_axil_rvalid,
    input  wire                          s_axil_rready,

    // Internal register bus
    output wire                       rb_write,
    output wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    output wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       tb_rb_valid,
    input  wire                       tb_rb_ack,
    input  wire [`ISL_REG_DATA_W-1:0] tb_rb_rdata,
    output wire                       dma_rb_valid,
    input  wire                       dma_rb_ack,
    input  wire [`ISL_REG_DATA_W-1:0] dma_rb_rdata,
    output wire [     `ISL_UNITS-1:0] unit_rb_valid,
    input  wire                       unit_rb_ack,
    input  wire [`ISL_REG_DATA_W-1:0] unit_rb_rdata,

    // Apply scheduling
    input  wire [ `ISL_TIME_W-1:0] core_time,
    output wire                    sched_valid,
    output wire                    sched_now,
    output wire [  `ISL_SEC_W-1:0] sched_sec,
    output wire [`ISL_PTPNS_W-1:0] sched_ns,
    input  wire                    act_valid,
    input  wire [ `ISL_TIME_W-1:0] act_key,

    // Configuration
    output wire                                 pcfg_apply,
    output wire [   `ISL_PORTS*`ISL_PCFG_W-1:0] pcfg_data,
    output wire                                 cfg_apply,
    output wire [                `ISL_NS_W-1:0] cfg_key,
    output wire [               `ISL_TAG_W-1:0] cfg_tag,
    output wire [    `ISL_PORTS*`ISL_LEN_W-1:0] cfg_snap_len,
    output wire [               `ISL_PORTS-1:0] cfg_filter_en,
    output wire [   `ISL_PORTS*`ISL_FILT_W-1:0] cfg_filter_mask,
    output wire [`ISL_PORTS*`ISL_LATCOMP_W-1:0] cfg_latcomp,
    output wire                                 cfg_capture_en,
    output wire [                          1:0] cfg_mode,
    output wire [                         31:0] cfg_close_timeout,
    output wire [               `ISL_PORTS-1:0] cfg_preempt,
    output wire [     `ISL_PORTS*`ISL_CMPS-1:0] cfg_filter_cmp,
    output wire [             `ISL_PORTS*2-1:0] cfg_role,
    output wire [               `ISL_PORTS-1:0] cfg_pair,
    output wire [                          1:0] cfg_pair_valid,

    // Status and counters
    input wire [                          `ISL_PORTS-1:0] port_up,
    input wire [                          `ISL_PORTS-1:0] port_locked,
    input wire [                          `ISL_PORTS-1:0] fifo_overflow,
    input wire [`ISL_PORTS*`ISL_BLD_CNT_N*`ISL_CNT_W-1:0] bld_counters,
    input wire [                          `ISL_CNT_W-1:0] merge_late_count,
    input wire [            `ISL_PK_CNT_N*`ISL_CNT_W-1:0] pk_counters,

    // Interrupts
    input  wire tb_irq,
    input  wire dma_irq,
    output wire irq
);

  localparam P = `ISL_PORTS;
  localparam DW = `ISL_REG_DATA_W;
  localparam CNT = `ISL_CNT_W;
  localparam BLD_N = `ISL_BLD_CNT_N;
  localparam IRQ_N = `ISL_IRQ_N;

  wire            loc_valid;
  wire            loc_write;
  wire [    11:0] loc_addr;
  wire [  DW-1:0] loc_wdata;
  wire [DW/8-1:0] loc_wstrb;
  reg  [  DW-1:0] loc_rdata;
  reg             loc_error;

  wire [  DW-1:0] shadow_rdata;
  wire            shadow_hit;
  wire            apply_done;

  // =========================================================================
  // Bus front end
  // =========================================================================
  isl_axil_slave #(
      .UNIT_PRESENT(UNIT_PRESENT)
  ) u_axil_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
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
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .loc_valid     (loc_valid),
      .loc_write     (loc_write),
      .loc_addr      (loc_addr),
      .loc_wdata     (loc_wdata),
      .loc_wstrb     (loc_wstrb),
      .loc_rdata     (loc_rdata),
      .loc_error     (loc_error),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .tb_rb_valid   (tb_rb_valid),
      .tb_rb_ack     (tb_rb_ack),
      .tb_rb_rdata   (tb_rb_rdata),
      .dma_rb_valid  (dma_rb_valid),
      .dma_rb_ack    (dma_rb_ack),
      .dma_rb_rdata  (dma_rb_rdata),
      .unit_rb_valid (unit_rb_valid),
      .unit_rb_ack   (unit_rb_ack),
      .unit_rb_rdata (unit_rb_rdata)
  );

  // =========================================================================
  // Shadowed port registers
  // =========================================================================
  isl_shadow_regs u_shadow_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .loc_valid      (loc_valid),
      .loc_write      (loc_write),
      .loc_addr       (loc_addr),
      .loc_wdata      (loc_wdata),
      .loc_wstrb      (loc_wstrb),
      .rd_data        (shadow_rdata),
      .rd_hit         (shadow_hit),
      .core_time      (core_time),
      .sched_valid    (sched_valid),
      .sched_now      (sched_now),
      .sched_sec      (sched_sec),
      .sched_ns       (sched_ns),
      .act_valid      (act_valid),
      .act_key        (act_key),
      .apply_done     (apply_done),
      .pcfg_apply     (pcfg_apply),
      .pcfg_data      (pcfg_data),
      .cfg_apply      (cfg_apply),
      .cfg_key        (cfg_key),
      .cfg_tag        (cfg_tag),
      .cfg_snap_len   (cfg_snap_len),
      .cfg_filter_en  (cfg_filter_en),
      .cfg_filter_mask(cfg_filter_mask),
      .cfg_latcomp    (cfg_latcomp),
      .cfg_preempt    (cfg_preempt),
      .cfg_filter_cmp (cfg_filter_cmp),
      .cfg_role       (cfg_role),
      .cfg_pair       (cfg_pair)
  );

  // =========================================================================
  // Tap pairs
  // =========================================================================
  // A pair is valid with exactly one ingress and one egress port naming it.

  integer port_index;
  integer pair_index;
  reg [2:0] ingress_count;
  reg [2:0] egress_count;
  reg [1:0] pair_valid;
  reg [1:0] pair_conflict;

  always @* begin
    pair_valid    = 2'b00;
    pair_conflict = 2'b00;
    for (pair_index = 0; pair_index < 2; pair_index = pair_index + 1) begin
      ingress_count = 3'd0;
      egress_count  = 3'd0;
      for (port_index = 0; port_index < P; port_index = port_index + 1) begin
        if (cfg_pair[port_index] == pair_index[0]) begin
          if (cfg_role[port_index*2+:2] == `ISL_ROLE_INGRESS) begin
            ingress_count = ingress_count + 3'd1;
          end
          if (cfg_role[port_index*2+:2] == `ISL_ROLE_EGRESS) begin
            egress_count = egress_count + 3'd1;
          end
        end
      end
      pair_valid[pair_index] = (ingress_count == 3'd1) && (egress_count == 3'd1);
      pair_conflict[pair_index] = (ingress_count > 3'd1) || (egress_count > 3'd1);
    end
  end

  // Taken straight from the applied roles, so the pair state changes in the
  // cycle of the apply pulse together with the roles themselves.
  assign cfg_pair_valid = pair_valid;

  // =========================================================================
  // Global registers
  // =========================================================================
  reg [P-1:0] overflow_reg;
  reg [P-1:0] overflow_next;
  reg capture_en_reg;
  reg capture_en_next;
  reg [1:0] mode_reg;
  reg [1:0] mode_next;
  reg [31:0] close_timeout_reg;
  reg [31:0] close_timeout_next;
  reg [IRQ_N-1:0] irq_enable_reg;
  reg [IRQ_N-1:0] irq_enable_next;
  reg apply_done_reg;
  reg apply_done_next;
  reg irq_reg;

  wire [DW-1:0] strobe_mask = {
    {8{loc_wstrb[3]}}, {8{loc_wstrb[2]}}, {8{loc_wstrb[1]}}, {8{loc_wstrb[0]}}
  };
  wire [3:0] clear_bits = loc_wdata[3:0] & {4{loc_wstrb[0]}};
  wire write = loc_valid && loc_write;

  wire [IRQ_N-1:0] irq_status;
  assign irq_status[`ISL_IRQ_TIME]       = tb_irq;
  assign irq_status[`ISL_IRQ_DMA]        = dma_irq;
  assign irq_status[`ISL_IRQ_OVERFLOW]   = |overflow_reg;
  assign irq_status[`ISL_IRQ_APPLY_DONE] = apply_done_reg;

  wire irq_next = |(irq_status & irq_enable_reg);

  always @* begin
    overflow_next      = overflow_reg;
    capture_en_next    = capture_en_reg;
    mode_next          = mode_reg;
    close_timeout_next = close_timeout_reg;
    irq_enable_next    = irq_enable_reg;
    apply_done_next    = apply_done_reg;

    if (write) begin
      case (loc_addr)
        `ISL_REG_FIFO_OVF: overflow_next = overflow_reg & ~clear_bits[P-1:0];
        `ISL_REG_CAPTURE_CTRL: begin
          if (loc_wstrb[0]) begin
            capture_en_next = loc_wdata[`ISL_CAP_EN_BIT];
            mode_next       = loc_wdata[`ISL_CAP_MODE];
          end
        end
        `ISL_REG_CLOSE_TMO:
        close_timeout_next = (close_timeout_reg & ~strobe_mask) | (loc_wdata & strobe_mask);
        `ISL_REG_IRQ_STATUS: apply_done_next = apply_done_reg & ~clear_bits[`ISL_IRQ_APPLY_DONE];
        `ISL_REG_IRQ_ENABLE: begin
          if (loc_wstrb[0]) begin
            irq_enable_next = loc_wdata[IRQ_N-1:0];
          end
        end
        default: ;
      endcase
    end

    // Events win over clears
    overflow_next = overflow_next | fifo_overflow;
    if (apply_done) begin
      apply_done_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg      <= {P{1'b0}};
      capture_en_reg    <= 1'b0;
      mode_reg          <= 2'd0;
      close_timeout_reg <= `ISL_CLOSE_TMO_RESET;
      irq_enable_reg    <= {IRQ_N{1'b0}};
      apply_done_reg    <= 1'b0;
      irq_reg           <= 1'b0;
    end else begin
      overflow_reg      <= overflow_next;
      capture_en_reg    <= capture_en_next;
      mode_reg          <= mode_next;
      close_timeout_reg <= close_timeout_next;
      irq_enable_reg    <= irq_enable_next;
      apply_done_reg    <= apply_done_next;
      irq_reg           <= irq_next;
    end
  end

  assign cfg_capture_en    = capture_en_reg;
  assign cfg_mode          = mode_reg;
  assign cfg_close_timeout = close_timeout_reg;
  assign irq               = irq_reg;

  // =========================================================================
  // Read
  // =========================================================================
  localparam [11:0] BLD_BASE = `ISL_REG_BLD_CNT_BASE;
  localparam [11:0] PK_BASE = `ISL_REG_PK_CNT_BASE;
  localparam [4:0] BLD_COUNT = BLD_N;

  wire              bld_area = (loc_addr[11:7] == BLD_BASE[11:7]);
  wire [       1:0] bld_port = loc_addr[6:5];
  wire [       2:0] bld_index = loc_addr[4:2];
  wire [       4:0] bld_slot = {3'b000, bld_port} * BLD_COUNT + {2'b00, bld_index};

  // Padded to the reach of the slot number, so no read passes the end
  wire [32*CNT-1:0] bld_padded = {{(32 - P * BLD_N) * CNT{1'b0}}, bld_counters};
  wire              pk_area = (loc_addr[11:4] == PK_BASE[11:4]);
  wire [       1:0] pk_index = loc_addr[3:2];

  // Protection bits carry no meaning here
  wire              unused_prot = &{1'b0, s_axil_awprot, s_axil_arprot};

  always @* begin
    loc_rdata = {DW{1'b0}};
    loc_error = 1'b0;
    case (loc_addr)
      `ISL_REG_ID:          loc_rdata = `ISL_ID_VALUE;
      `ISL_REG_VERSION:     loc_rdata = `ISL_VERSION_VALUE;
      `ISL_REG_STATUS:      loc_rdata[2*P-1:0] = {port_locked, port_up};
      `ISL_REG_FIFO_OVF:    loc_rdata[P-1:0] = overflow_reg;
      `ISL_REG_CAPTURE_CTRL: begin
        loc_rdata[`ISL_CAP_EN_BIT] = capture_en_reg;
        loc_rdata[`ISL_CAP_MODE]   = mode_reg;
      end
      `ISL_REG_CLOSE_TMO:   loc_rdata = close_timeout_reg;
      `ISL_REG_IRQ_STATUS:  loc_rdata[IRQ_N-1:0] = irq_status;
      `ISL_REG_IRQ_ENABLE:  loc_rdata[IRQ_N-1:0] = irq_enable_reg;
      `ISL_REG_MERGE_LATE:  loc_rdata = merge_late_count;
      `ISL_REG_ROLE_STATUS: loc_rdata[3:0] = {pair_conflict, pair_valid};
      default: begin
        if (bld_area && bld_index < BLD_COUNT[2:0]) begin
          loc_rdata = bld_padded[bld_slot*CNT+:CNT];
        end else if (pk_area) begin
          loc_rdata = pk_counters[pk_index*CNT+:CNT];
        end else begin
          loc_rdata = shadow_rdata;
          loc_error = !shadow_hit;
        end
      end
    endcase
  end

endmodule
