// =============================================================================
// isl_dma_burst.v : DMA buffer queue and data bursts
// =============================================================================

`include "isl_defs.vh"
`include "isl_dma.vh"

module isl_dma_burst (
    input wire clk,
    input wire rst_n,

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

    // Control
    input  wire                       error,
    input  wire                       halted,
    input  wire                       flush,
    input  wire                       desc_valid,
    input  wire [`ISL_DMA_PAGE_W-1:0] desc_page,
    input  wire [ `ISL_DMA_DESC_AW:0] desc_count,
    output wire                       desc_take,

    // Data write address
    output wire                       m_aw_valid,
    input  wire                       m_aw_ready,
    output wire [`ISL_AXI_ADDR_W-1:0] m_aw_addr,
    output wire [                7:0] m_aw_len,

    // Lines toward the write channel
    output wire                       m_line_valid,
    input  wire                       m_line_ready,
    output wire [`ISL_STG_LINE_W-1:0] m_line_data,
    input  wire                       data_beat_done,

    // Data write responses
    input  wire b_valid,
    input  wire b_error,
    output wire error_set,

    // Buffer queue toward the completion engine
    output wire [    `ISL_DMA_SLOT_W:0] ack_ptr,
    input  wire [    `ISL_DMA_SLOT_W:0] free_slot_ptr,
    output wire                         err_entry,
    output wire [  `ISL_DMA_SLOT_W-1:0] err_slot,
    output wire [`ISL_DMA_BURSTS_W-1:0] err_bursts,
    input  wire [  `ISL_DMA_SLOT_W-1:0] rd_slot_a,
    output wire [ `ISL_DMA_ENTRY_W-1:0] rd_fields_a,
    input  wire [  `ISL_DMA_SLOT_W-1:0] rd_slot_b,
    output wire [ `ISL_DMA_ENTRY_W-1:0] rd_fields_b,
    input  wire [  `ISL_DMA_SLOT_W-1:0] rd_slot_c,
    output wire [   `ISL_DMA_DESC_AW:0] rd_count_c,

    // State
    output wire data_busy,
    output wire queue_empty
);

  localparam PTR_W = `ISL_STG_PTR_W;
  localparam SLOTS = `ISL_DMA_SLOTS;
  localparam SLOT_W = `ISL_DMA_SLOT_W;
  localparam LINES_W = `ISL_DMA_BUF_LINES_W;
  localparam BURSTS_W = `ISL_DMA_BURSTS_W;
  localparam PW = `ISL_DMA_PAGE_W;
  localparam DCW = `ISL_DMA_DESC_AW + 1;
  localparam OUT_MAX = `ISL_DMA_DATA_OUT_MAX;
  localparam LINE_W = `ISL_STG_LINE_W;
  localparam FIFO_N = 8;
  localparam FIFO_AW = 3;
  localparam PAGE = `ISL_DMA_PAGE_LINES;

  // =========================================================================
  // Per-buffer storage
  // =========================================================================
  // Times and the other close fields are kept in separate arrays so that no
  // flop array exceeds 4,096 bits.
  reg [DCW-1:0] slot_count[0:SLOTS-1];
  reg [`ISL_BUF_BYTES_W-1:0] slot_bytes[0:SLOTS-1];
  reg [`ISL_CNT_W-1:0] slot_records[0:SLOTS-1];
  reg [3:0] slot_flags[0:SLOTS-1];
  reg [2*`ISL_NS_W-1:0] slot_times[0:SLOTS-1];
  reg [BURSTS_W-1:0] slot_bursts[0:SLOTS-1];
  reg [BURSTS_W-1:0] slot_acked[0:SLOTS-1];

  // =========================================================================
  // Current buffer
  // =========================================================================
  reg [SLOT_W:0] tail_reg;
  reg [SLOT_W:0] tail_next;
  reg [SLOT_W:0] ack_reg;
  reg [SLOT_W:0] ack_next;
  reg has_desc_reg;
  reg has_desc_next;
  reg closed_reg;
  reg closed_next;
  reg [LINES_W-1:0] issued_reg;
  reg [LINES_W-1:0] issued_next;
  reg [PTR_W-1:0] remain_reg;
  reg [PTR_W-1:0] remain_next;
  reg [BURSTS_W-1:0] bursts_reg;
  reg [BURSTS_W-1:0] bursts_next;
  reg [PW-1:0] page_reg;
  reg [PW-1:0] page_next;

  reg [PTR_W-1:0] issue_ptr_reg;
  reg [PTR_W-1:0] issue_ptr_next;
  reg [PTR_W-1:0] free_ptr_reg;
  reg [PTR_W-1:0] free_ptr_next;

  reg aw_valid_reg;
  reg aw_valid_next;
  reg [PW-1:0] aw_page_reg;
  reg [PW-1:0] aw_page_next;
  reg [6:0] aw_lines_reg;
  reg [6:0] aw_lines_next;

  reg data_err_reg;
  reg data_err_next;
  reg err_passed_reg;
  reg err_passed_next;
  reg [SLOT_W-1:0] err_slot_reg;
  reg [SLOT_W-1:0] err_slot_next;
  reg [BURSTS_W-1:0] err_bursts_reg;
  reg [BURSTS_W-1:0] err_bursts_next;

  // Outstanding data bursts, slot of each
  reg [SLOT_W-1:0] out_slot_reg[0:OUT_MAX-1];
  reg [3:0] out_wr_reg;
  reg [3:0] out_rd_reg;
  reg [4:0] out_count_reg;
  reg [4:0] out_count_next;

  wire [SLOT_W-1:0] tail_slot = tail_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] ack_slot = ack_reg[SLOT_W-1:0];
  wire                 queue_full = (tail_reg[SLOT_W] != free_slot_ptr[SLOT_W])
                                   && (tail_slot == free_slot_ptr[SLOT_W-1:0]);

  // =========================================================================
  // Close and burst decisions
  // =========================================================================
  wire [PTR_W-1:0] avail = stg_commit_ptr - issue_ptr_reg;
  // The close's line count is only 13 bits wide, so the lines still to issue are
  // taken modulo 8,192. Staging holds fewer lines than that, so it is exact.
  wire [PTR_W-1:0] close_rem = s_buf_lines - issued_reg[PTR_W-1:0];
  wire close_take = s_buf_valid && !error && !halted && !queue_full && !closed_reg;
  wire b_bad = b_valid && b_error;

  wire [6:0] want = (closed_reg && (remain_reg < PAGE)) ? remain_reg[6:0] : 7'd64;
  wire lines_ok = (avail >= {{(PTR_W - 7) {1'b0}}, want});
  wire need_more = !closed_reg || (remain_reg != 0);
  wire             issue      = !close_take && !error && !b_bad && !halted && !queue_full
                               && !aw_valid_reg && (out_count_reg < OUT_MAX)
                               && need_more && lines_ok && (has_desc_reg || desc_valid);
  wire [PW-1:0] burst_page = has_desc_reg ? page_reg : desc_page;
  wire seal_close = close_take && (close_rem == 0);
  wire seal_issue = issue && closed_reg && (remain_reg == {{(PTR_W - 7) {1'b0}}, want});
  wire b_take = b_valid;
  wire [SLOT_W-1:0] b_slot = out_slot_reg[out_rd_reg];
  wire first_err = b_bad && !error && !data_err_reg;

  // Ack stage: a buffer is done when sealed and every burst acknowledged
  wire ack_sealed = (ack_reg != tail_reg);
  wire ack_done = ack_sealed && (slot_acked[ack_slot] == slot_bursts[ack_slot]);
  wire ack_err = data_err_reg && !err_passed_reg && (ack_slot == err_slot_reg);
  wire ack_adv = ack_err || (ack_done && !err_passed_reg);

  always @* begin
    tail_next       = tail_reg;
    ack_next        = ack_reg;
    has_desc_next   = has_desc_reg;
    closed_next     = closed_reg;
    issued_next     = issued_reg;
    remain_next     = remain_reg;
    bursts_next     = bursts_reg;
    page_next       = page_reg;
    issue_ptr_next  = issue_ptr_reg;
    free_ptr_next   = free_ptr_reg + {{(PTR_W - 1) {1'b0}}, data_beat_done};
    aw_valid_next   = aw_valid_reg && !m_aw_ready;
    aw_page_next    = aw_page_reg;
    aw_lines_next   = aw_lines_reg;
    data_err_next   = data_err_reg;
    err_passed_next = err_passed_reg;
    err_slot_next   = err_slot_reg;
    err_bursts_next = err_bursts_reg;
    out_count_next  = out_count_reg + {4'd0, issue} - {4'd0, b_take};

    // Close
    if (close_take) begin
      closed_next = 1'b1;
      remain_next = close_rem;
    end

    // Burst issue
    if (issue) begin
      aw_valid_next  = 1'b1;
      aw_page_next   = burst_page;
      aw_lines_next  = want;
      has_desc_next  = 1'b1;
      page_next      = burst_page + 1'b1;
      issued_next    = issued_reg + {{(LINES_W - 7) {1'b0}}, want};
      issue_ptr_next = issue_ptr_reg + {{(PTR_W - 7) {1'b0}}, want};
      bursts_next    = bursts_reg + 1'b1;
      if (closed_reg) begin
        remain_next = remain_reg - {{(PTR_W - 7) {1'b0}}, want};
      end
    end

    // Seal: every line issued and the close known
    if (seal_close || seal_issue) begin
      tail_next     = tail_reg + 1'b1;
      has_desc_next = 1'b0;
      closed_next   = 1'b0;
      issued_next   = {LINES_W{1'b0}};
      remain_next   = {PTR_W{1'b0}};
      bursts_next   = {BURSTS_W{1'b0}};
    end

    // First error response
    if (first_err) begin
      data_err_next   = 1'b1;
      err_slot_next   = b_slot;
      err_bursts_next = slot_acked[b_slot];
    end

    // Ack stage
    if (ack_adv) begin
      ack_next = ack_reg + 1'b1;
    end
    if (ack_err) begin
      err_passed_next = 1'b1;
      if (!ack_sealed) begin
        tail_next     = tail_reg + 1'b1;
        has_desc_next = 1'b0;
        closed_next   = 1'b0;
        issued_next   = {LINES_W{1'b0}};
        remain_next   = {PTR_W{1'b0}};
        bursts_next   = {BURSTS_W{1'b0}};
      end
    end

    // Halted: every committed line is freed unsent
    if (halted) begin
      issue_ptr_next = stg_commit_ptr;
      free_ptr_next  = stg_commit_ptr;
    end

    if (flush) begin
      tail_next       = {(SLOT_W + 1) {1'b0}};
      ack_next        = {(SLOT_W + 1) {1'b0}};
      has_desc_next   = 1'b0;
      closed_next     = 1'b0;
      issued_next     = {LINES_W{1'b0}};
      remain_next     = {PTR_W{1'b0}};
      bursts_next     = {BURSTS_W{1'b0}};
      data_err_next   = 1'b0;
      err_passed_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg       <= {(SLOT_W + 1) {1'b0}};
      ack_reg        <= {(SLOT_W + 1) {1'b0}};
      has_desc_reg   <= 1'b0;
      closed_reg     <= 1'b0;
      issued_reg     <= {LINES_W{1'b0}};
      remain_reg     <= {PTR_W{1'b0}};
      bursts_reg     <= {BURSTS_W{1'b0}};
      issue_ptr_reg  <= stg_commit_ptr;
      free_ptr_reg   <= stg_commit_ptr;
      aw_valid_reg   <= 1'b0;
      data_err_reg   <= 1'b0;
      err_passed_reg <= 1'b0;
      err_slot_reg   <= {SLOT_W{1'b0}};
      err_bursts_reg <= {BURSTS_W{1'b0}};
      out_count_reg  <= 5'd0;
    end else begin
      tail_reg       <= tail_next;
      ack_reg        <= ack_next;
      has_desc_reg   <= has_desc_next;
      closed_reg     <= closed_next;
      issued_reg     <= issued_next;
      remain_reg     <= remain_next;
      bursts_reg     <= bursts_next;
      issue_ptr_reg  <= issue_ptr_next;
      free_ptr_reg   <= free_ptr_next;
      aw_valid_reg   <= aw_valid_next;
      data_err_reg   <= data_err_next;
      err_passed_reg <= err_passed_next;
      err_slot_reg   <= err_slot_next;
      err_bursts_reg <= err_bursts_next;
      out_count_reg  <= out_count_next;
    end
  end

  always @(posedge clk) begin
    page_reg     <= page_next;
    aw_page_reg  <= aw_page_next;
    aw_lines_reg <= aw_lines_next;
  end

  // =========================================================================
  // Slot arrays
  // =========================================================================
  integer slot;

  always @(posedge clk) begin
    if (issue && !has_desc_reg) begin
      slot_count[tail_slot] <= desc_count;
    end
    if (close_take) begin
      slot_bytes[tail_slot]   <= s_buf_bytes;
      slot_records[tail_slot] <= s_buf_records;
      slot_flags[tail_slot]   <= s_buf_flags;
      slot_times[tail_slot]   <= {s_buf_last, s_buf_first};
    end
    if (seal_close) begin
      slot_bursts[tail_slot] <= bursts_reg;
    end else if (seal_issue) begin
      slot_bursts[tail_slot] <= bursts_reg + 1'b1;
    end
  end

  // The slot after a new tail may still hold an old buffer that the ack
  // stage has passed, so its counter is cleared when the tail moves on.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_acked[slot] <= {BURSTS_W{1'b0}};
      end
    end else begin
      if (b_take) begin
        slot_acked[b_slot] <= slot_acked[b_slot] + 1'b1;
      end
      if (tail_next != tail_reg) begin
        slot_acked[tail_next[SLOT_W-1:0]] <= {BURSTS_W{1'b0}};
      end
    end
  end

  // Outstanding queue
  reg [3:0] out_wr_next;
  reg [3:0] out_rd_next;

  always @* begin
    out_wr_next = out_wr_reg + {3'd0, issue};
    out_rd_next = out_rd_reg + {3'd0, b_take};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_wr_reg <= 4'd0;
      out_rd_reg <= 4'd0;
    end else begin
      out_wr_reg <= out_wr_next;
      out_rd_reg <= out_rd_next;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      out_slot_reg[out_wr_reg] <= tail_slot;
    end
  end

  // =========================================================================
  // Staging reads and line FIFO
  // =========================================================================
  reg  [ PTR_W-1:0] rd_ptr_reg;
  reg  [ PTR_W-1:0] rd_ptr_next;
  reg  [      10:0] credit_reg;
  reg  [      10:0] credit_next;
  reg  [ FIFO_AW:0] reserved_reg;
  reg  [ FIFO_AW:0] reserved_next;
  reg  [ FIFO_AW:0] fifo_wr_reg;
  reg  [ FIFO_AW:0] fifo_wr_next;
  reg  [ FIFO_AW:0] fifo_rd_reg;
  reg  [ FIFO_AW:0] fifo_rd_next;
  reg  [LINE_W-1:0] fifo_mem                                                  [0:FIFO_N-1];

  wire              rd_req = (credit_reg != 11'd0) && (reserved_reg < FIFO_N);
  wire              rd_fire = rd_req && m_stg_rd_ready;
  wire              pop = m_line_valid && m_line_ready;

  always @* begin
    rd_ptr_next   = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, rd_fire};
    credit_next   = credit_reg + (issue ? {4'd0, want} : 11'd0) - {10'd0, rd_fire};
    reserved_next = reserved_reg + {{FIFO_AW{1'b0}}, rd_fire} - {{FIFO_AW{1'b0}}, pop};
    fifo_wr_next  = fifo_wr_reg + {{FIFO_AW{1'b0}}, s_stg_rd_valid};
    fifo_rd_next  = fifo_rd_reg + {{FIFO_AW{1'b0}}, pop};
    if (halted) begin
      rd_ptr_next = stg_commit_ptr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg   <= stg_commit_ptr;
      credit_reg   <= 11'd0;
      reserved_reg <= {(FIFO_AW + 1) {1'b0}};
      fifo_wr_reg  <= {(FIFO_AW + 1) {1'b0}};
      fifo_rd_reg  <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      rd_ptr_reg   <= rd_ptr_next;
      credit_reg   <= credit_next;
      reserved_reg <= reserved_next;
      fifo_wr_reg  <= fifo_wr_next;
      fifo_rd_reg  <= fifo_rd_next;
    end
  end

  always @(posedge clk) begin
    if (s_stg_rd_valid) begin
      fifo_mem[fifo_wr_reg[FIFO_AW-1:0]] <= s_stg_rd_data;
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  wire [`ISL_DMA_ENTRY_W-1:0] fields_a;
  wire [`ISL_DMA_ENTRY_W-1:0] fields_b;

  // Close fields in entry positions, flags in the close field bits
  assign fields_a = {
    32'd0,
    1'b0,
    18'd0,
    slot_flags[rd_slot_a],
    1'b0,
    slot_count[rd_slot_a][7:0],
    slot_times[rd_slot_a],
    slot_records[rd_slot_a],
    11'd0,
    slot_bytes[rd_slot_a]
  };
  assign fields_b = {
    32'd0,
    1'b0,
    18'd0,
    slot_flags[rd_slot_b],
    1'b0,
    slot_count[rd_slot_b][7:0],
    slot_times[rd_slot_b],
    slot_records[rd_slot_b],
    11'd0,
    slot_bytes[rd_slot_b]
  };

  assign m_stg_rd_valid = rd_req;
  assign m_stg_rd_line = rd_ptr_reg[PTR_W-2:0];
  assign stg_free_ptr = free_ptr_reg;
  assign s_buf_ready = rst_n && (halted || close_take);
  assign desc_take = issue && !has_desc_reg;
  assign m_aw_valid = aw_valid_reg;
  assign m_aw_addr = {aw_page_reg, 12'h000};
  assign m_aw_len = {1'b0, aw_lines_reg} - 8'd1;
  assign m_line_valid = (fifo_wr_reg != fifo_rd_reg);
  assign m_line_data = fifo_mem[fifo_rd_reg[FIFO_AW-1:0]];
  assign error_set = first_err;
  assign ack_ptr = ack_reg;
  assign err_entry = data_err_reg && err_passed_reg;
  assign err_slot = err_slot_reg;
  assign err_bursts = err_bursts_reg;
  assign rd_fields_a = fields_a;
  assign rd_fields_b = fields_b;
  assign rd_count_c = slot_count[rd_slot_c];
  assign data_busy      = (out_count_reg != 5'd0) || aw_valid_reg || (credit_reg != 11'd0)
                          || (reserved_reg != 0);
  assign queue_empty    = (tail_reg == free_slot_ptr) && !has_desc_reg && !closed_reg
                          && (issued_reg == {LINES_W{1'b0}})
                          && (free_ptr_reg == stg_commit_ptr);

endmodule
