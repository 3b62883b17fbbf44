// =============================================================================
// isl_dma_regs.v : DMA registers, descriptor ring and interrupt
// =============================================================================

`include "isl_defs.vh"
`include "isl_dma.vh"

module isl_dma_regs (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [                    31:0] core_ns,
    input  wire                            rb_valid,
    input  wire                            rb_write,
    input  wire [     `ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [     `ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                            rb_ack,
    output wire [     `ISL_REG_DATA_W-1:0] rb_rdata,
    output wire [        `ISL_BUFSZ_W-1:0] cfg_buf_size,
    output wire                            ctrl_overwrite,
    output wire                            dma_running,
    output wire                            error,
    output wire                            halted,
    output wire [                    63:6] cmpl_base,
    output wire [`ISL_DMA_CMPL_SIZE_W-1:0] cmpl_size,
    output wire [ `ISL_DMA_CMPL_CNT_W-1:0] cmpl_cons,
    output wire                            clear,
    output wire                            desc_valid,
    output wire [     `ISL_DMA_PAGE_W-1:0] desc_page,
    output wire [      `ISL_DMA_DESC_AW:0] desc_count,
    input  wire                            desc_take,
    input  wire                            desc_rewind,
    input  wire [      `ISL_DMA_DESC_AW:0] desc_rewind_count,
    input  wire                            error_set,
    input  wire [                     1:0] error_resp,
    input  wire                            error_cmpl,
    input  wire                            halt_set,
    input  wire                            idle,
    input  wire                            buf_open,
    input  wire [ `ISL_DMA_CMPL_CNT_W-1:0] cmpl_prod,
    input  wire                            mod_valid,
    input  wire [                     4:0] mod_count,
    output wire                            irq
);

  localparam AW = `ISL_DMA_DESC_AW;
  localparam PW = `ISL_DMA_PAGE_W;
  localparam CW = `ISL_DMA_CMPL_CNT_W;
  localparam SW = `ISL_DMA_CMPL_SIZE_W;
  localparam BSW = `ISL_BUFSZ_W;

  // =========================================================================
  // Register bus
  // =========================================================================
  reg ack_reg;
  reg [31:0] rdata_reg;
  reg [31:0] read_value;
  reg [31:0] rdata_next;

  wire access = rb_valid && !ack_reg;
  wire ack_next = access;
  wire wr = access && rb_write;
  wire [11:0] offset = {rb_addr[11:2], 2'b00};
  wire unused_addr = &{1'b0, rb_addr[`ISL_REG_ADDR_W-1:12], rb_addr[1:0]};

  wire wr_ctrl = wr && (offset == `ISL_DMA_CTRL);
  wire wr_buf_size = wr && (offset == `ISL_DMA_BUF_SIZE);
  wire wr_index = wr && (offset == `ISL_DMA_DESC_INDEX);
  wire wr_addr_lo = wr && (offset == `ISL_DMA_DESC_ADDR_LO);
  wire wr_addr_hi = wr && (offset == `ISL_DMA_DESC_ADDR_HI);
  wire wr_cmd = wr && (offset == `ISL_DMA_DESC_CMD);
  wire wr_prod = wr && (offset == `ISL_DMA_DESC_PROD);
  wire wr_base_lo = wr && (offset == `ISL_DMA_CMPL_BASE_LO);
  wire wr_base_hi = wr && (offset == `ISL_DMA_CMPL_BASE_HI);
  wire wr_size = wr && (offset == `ISL_DMA_CMPL_SIZE);
  wire wr_ccons = wr && (offset == `ISL_DMA_CMPL_CONS);
  wire wr_irq_st = wr && (offset == `ISL_DMA_IRQ_STATUS);
  wire wr_irq_en = wr && (offset == `ISL_DMA_IRQ_ENABLE);
  wire wr_irq_count = wr && (offset == `ISL_DMA_IRQ_COUNT);
  wire wr_irq_timer = wr && (offset == `ISL_DMA_IRQ_TIMER);

  // =========================================================================
  // Control and status
  // =========================================================================
  reg run_reg;
  reg run_next;
  reg overwrite_reg;
  reg overwrite_next;
  reg error_reg;
  reg error_next;
  reg [1:0] resp_reg;
  reg [1:0] resp_next;
  reg ecmpl_reg;
  reg ecmpl_next;
  reg halted_reg;
  reg halted_next;
  reg [BSW-1:0] buf_size_reg;
  reg [BSW-1:0] buf_size_next;
  reg [63:6] base_reg;
  reg [63:6] base_next;
  reg [SW-1:0] size_reg;
  reg [SW-1:0] size_next;
  reg [CW-1:0] ccons_reg;
  reg [CW-1:0] ccons_next;

  // With RUN clear, IDLE also waits for the packer's open buffer and its
  // close, because records placed before the stop may not be committed yet.
  wire idle_status = idle && (run_reg || !buf_open);
  wire stopped = (!run_reg && idle_status) || halted_reg;
  wire restart_cmd = wr_ctrl && rb_wdata[`ISL_DMA_CTRL_RESTART] && halted_reg;
  wire clear_cmd = wr_ctrl && rb_wdata[`ISL_DMA_CTRL_CLEAR] && stopped;

  wire buf_size_ok = (rb_wdata[31:BSW] == 0) && (rb_wdata[BSW-1:0] != 0)
                     && (rb_wdata[BSW-1:0] <= 9'd256);
  wire size_ok     = (rb_wdata[31:SW] == 0) && (rb_wdata[SW-1:0] > 1)
                     && ((rb_wdata[SW-1:0] & (rb_wdata[SW-1:0] - 1'b1)) == 0);

  always @* begin
    run_next       = run_reg;
    overwrite_next = overwrite_reg;
    error_next     = error_reg;
    resp_next      = resp_reg;
    ecmpl_next     = ecmpl_reg;
    halted_next    = halted_reg;
    buf_size_next  = buf_size_reg;
    base_next      = base_reg;
    size_next      = size_reg;
    ccons_next     = ccons_reg;

    if (wr_ctrl) begin
      run_next       = rb_wdata[`ISL_DMA_CTRL_RUN];
      overwrite_next = rb_wdata[`ISL_DMA_CTRL_OVERWRITE];
    end

    if (restart_cmd) begin
      error_next  = 1'b0;
      ecmpl_next  = 1'b0;
      halted_next = 1'b0;
      resp_next   = 2'b00;
    end

    if (error_set && !error_reg) begin
      error_next = 1'b1;
      resp_next  = error_resp;
      ecmpl_next = error_cmpl;
    end

    if (halt_set) begin
      halted_next = 1'b1;
    end

    if (wr_buf_size && stopped && buf_size_ok) begin
      buf_size_next = rb_wdata[BSW-1:0];
    end
    if (wr_base_lo && stopped) begin
      base_next[31:6] = rb_wdata[31:6];
    end
    if (wr_base_hi && stopped) begin
      base_next[63:32] = rb_wdata;
    end
    if (wr_size && stopped && size_ok) begin
      size_next = rb_wdata[SW-1:0];
    end

    if (clear_cmd) begin
      ccons_next = {CW{1'b0}};
    end else if (wr_ccons) begin
      ccons_next = rb_wdata[CW-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg       <= 1'b0;
      overwrite_reg <= 1'b0;
      error_reg     <= 1'b0;
      resp_reg      <= 2'b00;
      ecmpl_reg     <= 1'b0;
      halted_reg    <= 1'b0;
      buf_size_reg  <= `ISL_DMA_BUF_SIZE_RESET;
      base_reg      <= {58{1'b0}};
      size_reg      <= `ISL_DMA_CMPL_SIZE_RESET;
      ccons_reg     <= {CW{1'b0}};
    end else begin
      run_reg       <= run_next;
      overwrite_reg <= overwrite_next;
      error_reg     <= error_next;
      resp_reg      <= resp_next;
      ecmpl_reg     <= ecmpl_next;
      halted_reg    <= halted_next;
      buf_size_reg  <= buf_size_next;
      base_reg      <= base_next;
      size_reg      <= size_next;
      ccons_reg     <= ccons_next;
    end
  end

  // =========================================================================
  // Descriptor ring
  // =========================================================================
  reg  [AW-1:0] index_reg;
  reg  [AW-1:0] index_next;
  reg  [PW-1:0] addr_reg;
  reg  [PW-1:0] addr_next;
  reg           busy_reg;
  reg           busy_next;
  reg           cmd_write_reg;
  reg           cmd_write_next;
  reg           sw_read_reg;
  reg           sw_read_next;
  reg  [  AW:0] prod_reg;
  reg  [  AW:0] prod_next;
  reg  [  AW:0] cons_reg;
  reg  [  AW:0] cons_next;
  reg           fetch_valid_reg;
  reg           fetch_valid_next;
  reg           fetch_wait_reg;
  reg           fetch_wait_next;
  reg  [AW-1:0] fetch_index_reg;
  reg  [AW-1:0] fetch_index_next;
  reg  [PW-1:0] fetch_page_reg;
  reg  [PW-1:0] fetch_page_next;

  wire [PW-1:0] ram_rdata;
  wire          fetch_current = fetch_valid_reg && (fetch_index_reg == cons_reg[AW-1:0]);
  wire          fetch_read = !fetch_current && !fetch_wait_reg && !desc_take;
  wire          cmd_go = busy_reg && !sw_read_reg && !fetch_read;
  wire          ram_en = fetch_read || cmd_go;
  wire          ram_we = cmd_go && cmd_write_reg;
  wire [AW-1:0] ram_addr = fetch_read ? cons_reg[AW-1:0] : index_reg;
  wire          cmd_hits_fetch = cmd_go && cmd_write_reg && (index_reg == fetch_index_reg);

  isl_ram_sp #(
      .DEPTH (`ISL_DMA_DESC_N),
      .WIDTH (PW),
      .ADDR_W(AW)
  ) u_ring (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(addr_reg),
      .rdata(ram_rdata)
  );

  always @* begin
    index_next       = index_reg;
    addr_next        = addr_reg;
    busy_next        = busy_reg;
    cmd_write_next   = cmd_write_reg;
    sw_read_next     = 1'b0;
    prod_next        = prod_reg;
    cons_next        = cons_reg;
    fetch_valid_next = fetch_valid_reg;
    fetch_wait_next  = fetch_read;
    fetch_index_next = fetch_index_reg;
    fetch_page_next  = fetch_page_reg;

    // Software window
    if (!busy_reg) begin
      if (wr_index) begin
        index_next = rb_wdata[AW-1:0];
      end
      if (wr_addr_lo) begin
        addr_next[19:0] = rb_wdata[31:12];
      end
      if (wr_addr_hi) begin
        addr_next[PW-1:20] = rb_wdata;
      end
      if (wr_cmd && (rb_wdata[`ISL_DMA_CMD_WRITE] || rb_wdata[`ISL_DMA_CMD_READ])) begin
        busy_next      = 1'b1;
        cmd_write_next = rb_wdata[`ISL_DMA_CMD_WRITE];
      end
    end
    if (cmd_go) begin
      if (cmd_write_reg) begin
        busy_next = 1'b0;
      end else begin
        sw_read_next = 1'b1;
      end
    end
    if (sw_read_reg) begin
      addr_next = ram_rdata;
      busy_next = 1'b0;
    end

    // Prefetch of the descriptor at the consumer index
    if (fetch_wait_reg) begin
      fetch_valid_next = 1'b1;
      fetch_page_next  = ram_rdata;
    end
    if (fetch_read) begin
      fetch_index_next = cons_reg[AW-1:0];
    end
    if (desc_take || cmd_hits_fetch || clear_cmd) begin
      fetch_valid_next = 1'b0;
    end

    // Indices
    if (wr_prod) begin
      prod_next = rb_wdata[AW:0];
    end
    if (desc_take) begin
      cons_next = cons_reg + 1'b1;
    end
    if (desc_rewind) begin
      cons_next = desc_rewind_count;
    end
    if (clear_cmd) begin
      prod_next = {(AW + 1) {1'b0}};
      cons_next = {(AW + 1) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg       <= {AW{1'b0}};
      addr_reg        <= {PW{1'b0}};
      busy_reg        <= 1'b0;
      cmd_write_reg   <= 1'b0;
      sw_read_reg     <= 1'b0;
      prod_reg        <= {(AW + 1) {1'b0}};
      cons_reg        <= {(AW + 1) {1'b0}};
      fetch_valid_reg <= 1'b0;
      fetch_wait_reg  <= 1'b0;
      fetch_index_reg <= {AW{1'b0}};
    end else begin
      index_reg       <= index_next;
      addr_reg        <= addr_next;
      busy_reg        <= busy_next;
      cmd_write_reg   <= cmd_write_next;
      sw_read_reg     <= sw_read_next;
      prod_reg        <= prod_next;
      cons_reg        <= cons_next;
      fetch_valid_reg <= fetch_valid_next;
      fetch_wait_reg  <= fetch_wait_next;
      fetch_index_reg <= fetch_index_next;
    end
  end

  always @(posedge clk) begin
    fetch_page_reg <= fetch_page_next;
  end

  assign desc_valid = fetch_current && !fetch_wait_reg && (overwrite_reg || (prod_reg != cons_reg));
  assign desc_page = fetch_page_reg;
  assign desc_count = cons_reg;

  // =========================================================================
  // Interrupt and moderation
  // =========================================================================
  reg  [ 1:0] irq_status_reg;
  reg  [ 1:0] irq_status_next;
  reg  [ 1:0] irq_enable_reg;
  reg  [ 1:0] irq_enable_next;
  reg  [15:0] irq_count_reg;
  reg  [15:0] irq_count_next;
  reg  [30:0] irq_timer_reg;
  reg  [30:0] irq_timer_next;
  reg  [15:0] mod_reg;
  reg  [15:0] mod_next;
  reg         armed_reg;
  reg         armed_next;
  reg  [31:0] start_reg;
  reg  [31:0] start_next;
  reg  [31:0] elapsed_reg;
  reg  [31:0] elapsed_next;
  reg         elapsed_valid_reg;
  reg         elapsed_valid_next;
  reg         expired_reg;
  reg         expired_next;
  reg         irq_reg;
  reg         irq_next;

  wire [16:0] mod_sum = {1'b0, mod_reg} + {12'd0, mod_count};
  wire [15:0] threshold = (irq_count_reg == 16'd0) ? 16'd1 : irq_count_reg;
  wire        count_hit = mod_valid && (mod_sum >= {1'b0, threshold});
  wire        timer_hit = expired_reg && armed_reg;
  wire        fire = count_hit || timer_hit;
  wire        arm = mod_valid && !fire && !armed_reg;

  always @* begin
    irq_status_next = irq_status_reg;
    irq_enable_next = irq_enable_reg;
    irq_count_next  = irq_count_reg;
    irq_timer_next  = irq_timer_reg;
    mod_next        = mod_reg;
    armed_next      = armed_reg;
    start_next      = start_reg;

    if (wr_irq_st) begin
      irq_status_next = irq_status_reg & ~rb_wdata[1:0];
    end
    if (wr_irq_en) begin
      irq_enable_next = rb_wdata[1:0];
    end
    if (wr_irq_count) begin
      irq_count_next = rb_wdata[15:0];
    end
    if (wr_irq_timer) begin
      irq_timer_next = rb_wdata[30:0];
    end

    if (fire || clear_cmd) begin
      mod_next   = 16'd0;
      armed_next = 1'b0;
    end else if (mod_valid) begin
      mod_next = mod_sum[15:0];
    end
    if (arm) begin
      armed_next = 1'b1;
      start_next = core_ns;
    end

    if (fire) begin
      irq_status_next[`ISL_DMA_IRQ_CMPL] = 1'b1;
    end
    if (error_set && !error_reg) begin
      irq_status_next[`ISL_DMA_IRQ_ERROR] = 1'b1;
    end

    // Timer compare, two stages
    elapsed_next = core_ns - start_reg;
    elapsed_valid_next = armed_reg && !arm && !fire;
    expired_next       = elapsed_valid_reg && armed_reg && !fire && !clear_cmd
                       && (irq_timer_reg != 31'd0) && (elapsed_reg >= {1'b0, irq_timer_reg});

    irq_next = |(irq_status_next & irq_enable_next);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg    <= 2'b00;
      irq_enable_reg    <= 2'b00;
      irq_count_reg     <= `ISL_DMA_IRQ_COUNT_RESET;
      irq_timer_reg     <= 31'd0;
      mod_reg           <= 16'd0;
      armed_reg         <= 1'b0;
      start_reg         <= 32'd0;
      elapsed_reg       <= 32'd0;
      elapsed_valid_reg <= 1'b0;
      expired_reg       <= 1'b0;
      irq_reg           <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_count_reg <= irq_count_next;
      irq_timer_reg <= irq_timer_next;
      mod_reg <= mod_next;
      armed_reg <= armed_next;
      start_reg <= start_next;
      elapsed_reg <= elapsed_next;
      elapsed_valid_reg <= elapsed_valid_next;
      expired_reg <= expired_next;
      irq_reg <= irq_next;
    end
  end

  // =========================================================================
  // Read data
  // =========================================================================
  always @* begin
    read_value = 32'd0;
    case (offset)
      `ISL_DMA_CTRL: begin
        read_value[`ISL_DMA_CTRL_RUN]       = run_reg;
        read_value[`ISL_DMA_CTRL_OVERWRITE] = overwrite_reg;
      end
      `ISL_DMA_STATUS: begin
        read_value[`ISL_DMA_ST_RUNNING]    = run_reg && !error_reg;
        read_value[`ISL_DMA_ST_ERROR]      = error_reg;
        read_value[`ISL_DMA_ST_RESP]       = resp_reg;
        read_value[`ISL_DMA_ST_ERROR_CMPL] = ecmpl_reg;
        read_value[`ISL_DMA_ST_IDLE]       = idle_status;
        read_value[`ISL_DMA_ST_HALTED]     = halted_reg;
      end
      `ISL_DMA_BUF_SIZE:     read_value[BSW-1:0] = buf_size_reg;
      `ISL_DMA_DESC_INDEX:   read_value[AW-1:0] = index_reg;
      `ISL_DMA_DESC_ADDR_LO: read_value[31:12] = addr_reg[19:0];
      `ISL_DMA_DESC_ADDR_HI: read_value = addr_reg[PW-1:20];
      `ISL_DMA_DESC_CMD:     read_value[`ISL_DMA_CMD_BUSY] = busy_reg;
      `ISL_DMA_DESC_PROD:    read_value[AW:0] = prod_reg;
      `ISL_DMA_DESC_CONS:    read_value[AW:0] = cons_reg;
      `ISL_DMA_CMPL_BASE_LO: read_value[31:6] = base_reg[31:6];
      `ISL_DMA_CMPL_BASE_HI: read_value = base_reg[63:32];
      `ISL_DMA_CMPL_SIZE:    read_value[SW-1:0] = size_reg;
      `ISL_DMA_CMPL_PROD:    read_value[CW-1:0] = cmpl_prod;
      `ISL_DMA_CMPL_CONS:    read_value[CW-1:0] = ccons_reg;
      `ISL_DMA_IRQ_STATUS:   read_value[1:0] = irq_status_reg;
      `ISL_DMA_IRQ_ENABLE:   read_value[1:0] = irq_enable_reg;
      `ISL_DMA_IRQ_COUNT:    read_value[15:0] = irq_count_reg;
      `ISL_DMA_IRQ_TIMER:    read_value[30:0] = irq_timer_reg;
      default:               read_value = 32'd0;
    endcase
    rdata_next = (access && !rb_write) ? read_value : 32'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      rdata_reg <= 32'd0;
    end else begin
      ack_reg   <= ack_next;
      rdata_reg <= rdata_next;
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign rb_ack         = ack_reg;
  assign rb_rdata       = rdata_reg;
  assign cfg_buf_size   = buf_size_reg;
  assign ctrl_overwrite = overwrite_reg;
  assign dma_running    = run_reg && !error_reg;
  assign error          = error_reg;
  assign halted         = halted_reg;
  assign cmpl_base      = base_reg;
  assign cmpl_size      = size_reg;
  assign cmpl_cons      = ccons_reg;
  assign clear          = clear_cmd;
  assign irq            = irq_reg;

endmodule
