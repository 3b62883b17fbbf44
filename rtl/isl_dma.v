// =============================================================================
// isl_dma.v : DMA from staging to host ring
// =============================================================================

`include "isl_defs.vh"
`include "isl_dma.vh"

module isl_dma (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ISL_TIME_W-1:0] core_time,

    // Register bus
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,
    output wire [   `ISL_BUFSZ_W-1:0] cfg_buf_size,

    // Staging
    output wire                       m_stg_rd_valid,
    input  wire                       m_stg_rd_ready,
    output wire [ `ISL_STG_PTR_W-2:0] m_stg_rd_line,
    input  wire                       s_stg_rd_valid,
    input  wire [`ISL_STG_LINE_W-1:0] s_stg_rd_data,
    input  wire [ `ISL_STG_PTR_W-1:0] stg_commit_ptr,
    output wire [ `ISL_STG_PTR_W-1:0] stg_free_ptr,

    // Buffer closes
    input  wire                        s_buf_valid,
    output wire                        s_buf_ready,
    input  wire [  `ISL_STG_PTR_W-1:0] s_buf_lines,
    input  wire [`ISL_BUF_BYTES_W-1:0] s_buf_bytes,
    input  wire [      `ISL_CNT_W-1:0] s_buf_records,
    input  wire [       `ISL_NS_W-1:0] s_buf_first,
    input  wire [       `ISL_NS_W-1:0] s_buf_last,
    input  wire [                 3:0] s_buf_flags,
    input  wire                        buf_open,

    // Status toward the packer
    output wire dma_running,
    output wire dma_buf_done,
    output wire dma_error,

    // AXI4 write master
    output wire [  `ISL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`ISL_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`ISL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ISL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `ISL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,

    output wire irq
);

  localparam SLOT_W = `ISL_DMA_SLOT_W;
  localparam DCW = `ISL_DMA_DESC_AW + 1;

  // =========================================================================
  // Wiring
  // =========================================================================
  wire overwrite;
  wire error;
  wire halted;
  wire [63:6] cmpl_base;
  wire [`ISL_DMA_CMPL_SIZE_W-1:0] cmpl_size;
  wire [`ISL_DMA_CMPL_CNT_W-1:0] cmpl_cons;
  wire [`ISL_DMA_CMPL_CNT_W-1:0] cmpl_prod;
  wire clear;
  wire desc_valid;
  wire [`ISL_DMA_PAGE_W-1:0] desc_page;
  wire [DCW-1:0] desc_count;
  wire desc_take;
  wire data_error_set;
  wire cmpl_error_set;
  wire cmpl_stopped;
  wire [DCW-1:0] cons_done;
  wire mod_valid;
  wire [4:0] mod_count;

  wire data_aw_valid;
  wire data_aw_ready;
  wire [`ISL_AXI_ADDR_W-1:0] data_aw_addr;
  wire [7:0] data_aw_len;
  wire cmpl_aw_valid;
  wire cmpl_aw_ready;
  wire [`ISL_AXI_ADDR_W-1:0] cmpl_aw_addr;
  wire [7:0] cmpl_aw_len;
  wire line_valid;
  wire line_ready;
  wire [`ISL_AXI_DATA_W-1:0] line_data;
  wire cmpl_w_valid;
  wire cmpl_w_ready;
  wire [`ISL_AXI_DATA_W-1:0] cmpl_w_data;
  wire [`ISL_AXI_STRB_W-1:0] cmpl_w_strb;
  wire data_beat_done;

  wire [SLOT_W:0] ack_ptr;
  wire [SLOT_W:0] free_slot_ptr;
  wire err_entry;
  wire [SLOT_W-1:0] err_slot;
  wire [`ISL_DMA_BURSTS_W-1:0] err_bursts;
  wire [SLOT_W-1:0] rd_slot_a;
  wire [`ISL_DMA_ENTRY_W-1:0] rd_fields_a;
  wire [SLOT_W-1:0] rd_slot_b;
  wire [`ISL_DMA_ENTRY_W-1:0] rd_fields_b;
  wire [SLOT_W-1:0] rd_slot_c;
  wire [DCW-1:0] rd_count_c;

  wire data_busy;
  wire queue_empty;
  wire cmpl_busy;
  wire all_planned;
  wire wr_idle;

  // Time is used only as a 32-bit nanosecond count
  wire [31:0] core_ns = core_time[47:16];
  wire unused_time = &{1'b0, core_time[`ISL_TIME_W-1:48], core_time[15:0]};

  // =========================================================================
  // Responses
  // =========================================================================
  reg bready_reg;
  wire bready_next = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg <= 1'b0;
    end else begin
      bready_reg <= bready_next;
    end
  end

  wire b_take = m_axi_bvalid && bready_reg;
  wire b_data = b_take && (m_axi_bid == `ISL_AXI_ID_DATA);
  wire b_cmpl = b_take && (m_axi_bid == `ISL_AXI_ID_CMPL);

  // =========================================================================
  // Error drain
  // =========================================================================
  // The stop is complete once nothing is owed on any channel and every
  // entry up to the failed buffer has been written, or completions stopped.
  reg halt_pulse_reg;

  wire halt_pulse_next = error && !halted && !halt_pulse_reg && !data_busy && wr_idle && !cmpl_busy
                    && (cmpl_stopped || (err_entry && all_planned));

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_pulse_reg <= 1'b0;
    end else begin
      halt_pulse_reg <= halt_pulse_next;
    end
  end

  // =========================================================================
  // Units
  // =========================================================================
  isl_dma_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_ns          (core_ns),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_ack           (rb_ack),
      .rb_rdata         (rb_rdata),
      .cfg_buf_size     (cfg_buf_size),
      .ctrl_overwrite   (overwrite),
      .dma_running      (dma_running),
      .error            (error),
      .halted           (halted),
      .cmpl_base        (cmpl_base),
      .cmpl_size        (cmpl_size),
      .cmpl_cons        (cmpl_cons),
      .clear            (clear),
      .desc_valid       (desc_valid),
      .desc_page        (desc_page),
      .desc_count       (desc_count),
      .desc_take        (desc_take),
      .desc_rewind      (halt_pulse_reg),
      .desc_rewind_count(cons_done),
      .error_set        (data_error_set || cmpl_error_set),
      .error_resp       (m_axi_bresp),
      .error_cmpl       (cmpl_error_set),
      .halt_set         (halt_pulse_reg),
      .idle             (queue_empty && !data_busy && wr_idle && !cmpl_busy),
      .buf_open         (buf_open),
      .cmpl_prod        (cmpl_prod),
      .mod_valid        (mod_valid),
      .mod_count        (mod_count),
      .irq              (irq)
  );

  isl_dma_burst u_burst (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_stg_rd_valid(m_stg_rd_valid),
      .m_stg_rd_ready(m_stg_rd_ready),
      .m_stg_rd_line (m_stg_rd_line),
      .s_stg_rd_valid(s_stg_rd_valid),
      .s_stg_rd_data (s_stg_rd_data),
      .stg_commit_ptr(stg_commit_ptr),
      .stg_free_ptr  (stg_free_ptr),
      .s_buf_valid   (s_buf_valid),
      .s_buf_ready   (s_buf_ready),
      .s_buf_lines   (s_buf_lines),
      .s_buf_bytes   (s_buf_bytes),
      .s_buf_records (s_buf_records),
      .s_buf_first   (s_buf_first),
      .s_buf_last    (s_buf_last),
      .s_buf_flags   (s_buf_flags),
      .error         (error),
      .halted        (halted),
      .flush         (halt_pulse_reg),
      .desc_valid    (desc_valid),
      .desc_page     (desc_page),
      .desc_count    (desc_count),
      .desc_take     (desc_take),
      .m_aw_valid    (data_aw_valid),
      .m_aw_ready    (data_aw_ready),
      .m_aw_addr     (data_aw_addr),
      .m_aw_len      (data_aw_len),
      .m_line_valid  (line_valid),
      .m_line_ready  (line_ready),
      .m_line_data   (line_data),
      .data_beat_done(data_beat_done),
      .b_valid       (b_data),
      .b_error       (m_axi_bresp[1]),
      .error_set     (data_error_set),
      .ack_ptr       (ack_ptr),
      .free_slot_ptr (free_slot_ptr),
      .err_entry     (err_entry),
      .err_slot      (err_slot),
      .err_bursts    (err_bursts),
      .rd_slot_a     (rd_slot_a),
      .rd_fields_a   (rd_fields_a),
      .rd_slot_b     (rd_slot_b),
      .rd_fields_b   (rd_fields_b),
      .rd_slot_c     (rd_slot_c),
      .rd_count_c    (rd_count_c),
      .data_busy     (data_busy),
      .queue_empty   (queue_empty)
  );

  isl_dma_cmpl u_cmpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .overwrite    (overwrite),
      .cmpl_base    (cmpl_base),
      .cmpl_size    (cmpl_size),
      .cmpl_cons    (cmpl_cons),
      .error        (error),
      .halted       (halted),
      .flush        (halt_pulse_reg),
      .clear        (clear),
      .ack_ptr      (ack_ptr),
      .free_slot_ptr(free_slot_ptr),
      .err_entry    (err_entry),
      .err_slot     (err_slot),
      .err_bursts   (err_bursts),
      .rd_slot_a    (rd_slot_a),
      .rd_fields_a  (rd_fields_a),
      .rd_slot_b    (rd_slot_b),
      .rd_fields_b  (rd_fields_b),
      .rd_slot_c    (rd_slot_c),
      .rd_count_c   (rd_count_c),
      .m_aw_valid   (cmpl_aw_valid),
      .m_aw_ready   (cmpl_aw_ready),
      .m_aw_addr    (cmpl_aw_addr),
      .m_aw_len     (cmpl_aw_len),
      .m_w_valid    (cmpl_w_valid),
      .m_w_ready    (cmpl_w_ready),
      .m_w_data     (cmpl_w_data),
      .m_w_strb     (cmpl_w_strb),
      .b_valid      (b_cmpl),
      .b_error      (m_axi_bresp[1]),
      .error_set    (cmpl_error_set),
      .stopped      (cmpl_stopped),
      .cmpl_prod    (cmpl_prod),
      .cons_done    (cons_done),
      .buf_done     (dma_buf_done),
      .mod_valid    (mod_valid),
      .mod_count    (mod_count),
      .busy         (cmpl_busy),
      .all_planned  (all_planned)
  );

  isl_dma_wr u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .error          (error || data_error_set || cmpl_error_set),
      .s_data_aw_valid(data_aw_valid),
      .s_data_aw_ready(data_aw_ready),
      .s_data_aw_addr (data_aw_addr),
      .s_data_aw_len  (data_aw_len),
      .s_cmpl_aw_valid(cmpl_aw_valid),
      .s_cmpl_aw_ready(cmpl_aw_ready),
      .s_cmpl_aw_addr (cmpl_aw_addr),
      .s_cmpl_aw_len  (cmpl_aw_len),
      .s_line_valid   (line_valid),
      .s_line_ready   (line_ready),
      .s_line_data    (line_data),
      .s_cmpl_w_valid (cmpl_w_valid),
      .s_cmpl_w_ready (cmpl_w_ready),
      .s_cmpl_w_data  (cmpl_w_data),
      .s_cmpl_w_strb  (cmpl_w_strb),
      .data_beat_done (data_beat_done),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .idle           (wr_idle)
  );

  // =========================================================================
  // Outputs
  // =========================================================================
  assign dma_error     = halt_pulse_reg;
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_bready  = bready_reg;

endmodule
