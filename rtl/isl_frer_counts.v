// =============================================================================
// isl_frer_counts.v : FRER counter pipeline beside the event lane
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module isl_frer_counts (
    input wire clk,
    input wire rst_n,

    // Count requests of stage C2, slot 5 the command
    input wire [               `ISL_FRER_CQ_SLOTS-1:0] s_rq_valid,
    input wire [`ISL_FRER_CQ_SLOTS*`ISL_FRER_CQ_W-1:0] s_rq_data,

    // Room for the requests of admitted batches
    input  wire [`ISL_FRER_CQ_CLAIM_W-1:0] s_claim,
    output reg  [ `ISL_FRER_CQ_ROOM_W-1:0] m_room,

    // Snapshot key
    input  wire                 snap_valid,
    input  wire [`ISL_NS_W-1:0] snap_key,
    output reg                  m_key_valid,
    output reg  [`ISL_NS_W-1:0] m_key,

    // Command results
    output reg                                       m_done,
    output reg                                       m_read_valid,
    output reg [                      `ISL_NS_W-1:0] m_read_updated,
    output reg [`ISL_FRER_CNT_N*`ISL_FRER_CNT_W-1:0] m_read_counters,

    // Status
    output reg                            m_init,
    output wire [ `ISL_FRER_CQ_CNT_W-1:0] m_queue_used,
    output reg  [`ISL_FRER_CWB_CNT_W-1:0] m_wb_used
);

  localparam AW = `ISL_FRER_AW;
  localparam CTW = `ISL_FRER_CT_W;
  localparam QW = `ISL_FRER_CQ_W;
  localparam OW = `ISL_FRER_CQ_OP_W;
  localparam NW = `ISL_NS_W;
  localparam RMW = `ISL_FRER_CQ_ROOM_W;
  localparam CLW = `ISL_FRER_CQ_CLAIM_W;
  localparam WBCW = `ISL_FRER_CWB_CNT_W;
  localparam [RMW-1:0] QUEUE_DEPTH = `ISL_FRER_CQ_DEPTH;
  localparam [WBCW+1:0] WB_DEPTH = `ISL_FRER_CWB_DEPTH;

  // =========================================================================
  // Clearing walk
  // =========================================================================
  reg  [AW:0] walk_reg;
  wire        walking = !walk_reg[AW];

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg <= {(AW + 1) {1'b0}};
      m_init   <= 1'b1;
    end else begin
      if (walking) begin
        walk_reg <= walk_reg + 1'b1;
      end
      m_init <= walking && (walk_reg[AW-1:0] != {AW{1'b1}});
    end
  end

  // =========================================================================
  // Request queue
  // =========================================================================
  wire          queue_valid;
  wire [QW-1:0] queue_head;
  wire          queue_overflow;
  wire          issue;

  isl_frer_cnt_queue u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_rq_valid),
      .s_data  (s_rq_data),
      .m_valid (queue_valid),
      .m_data  (queue_head),
      .m_pop   (issue),
      .overflow(queue_overflow),
      .used    (m_queue_used)
  );

  // Places not yet promised to a batch. A claim holds its places from the
  // cycle its batch is admitted until the request is issued, so requests
  // still in the verdict stages and in the intake register are all counted.
  always @(posedge clk) begin
    if (!rst_n) begin
      m_room <= QUEUE_DEPTH;
    end else begin
      m_room <= m_room - {{(RMW - CLW) {1'b0}}, s_claim} + {{(RMW - 1) {1'b0}}, issue};
    end
  end

  // =========================================================================
  // Stage registers
  // =========================================================================
  // rd: issued, memory read in flight. c: counting. w: finished row, which
  // enters the write-back buffer at the end of its cycle.
  reg rd_valid_reg;
  reg [QW-1:0] rd_request_reg;

  reg c_valid_reg;
  reg [QW-1:0] c_request_reg;
  reg [CTW-1:0] c_row_reg;
  reg c_forward_reg;

  reg w_valid_reg;
  reg [AW-1:0] w_handle_reg;
  reg [CTW-1:0] w_row_reg;

  wire [OW-1:0] head_op = queue_head[`ISL_FRER_CQ_OP];
  wire [OW-1:0] rd_op = rd_request_reg[`ISL_FRER_CQ_OP];
  wire [OW-1:0] c_op = c_request_reg[`ISL_FRER_CQ_OP];
  wire [AW-1:0] head_handle = queue_head[`ISL_FRER_CQ_HANDLE];
  wire [AW-1:0] rd_handle = rd_request_reg[`ISL_FRER_CQ_HANDLE];
  wire [AW-1:0] c_handle = c_request_reg[`ISL_FRER_CQ_HANDLE];

  // Counted frame ends and CLEAR write their row back
  wire rd_writes = rd_valid_reg && ((rd_op == `ISL_FRER_CQ_OP_COUNT) ||
                                    (rd_op == `ISL_FRER_CQ_OP_CLEAR));
  wire c_writes = c_valid_reg && ((c_op == `ISL_FRER_CQ_OP_COUNT) ||
                                  (c_op == `ISL_FRER_CQ_OP_CLEAR));
  wire head_reads = (head_op == `ISL_FRER_CQ_OP_COUNT) || (head_op == `ISL_FRER_CQ_OP_READ);

  // =========================================================================
  // Issue
  // =========================================================================
  wire [WBCW-1:0] wb_used;
  wire wb_head_valid;
  wire [AW-1:0] wb_head_handle;
  wire [CTW-1:0] wb_head_row;
  wire wb_hit;
  wire [CTW-1:0] wb_row;
  wire wb_overflow;

  // Every row that can still enter the buffer holds a place there, so the
  // buffer never overflows although drains wait for cycles with no issue.
  wire [WBCW+1:0] wb_claim = {2'b00, wb_used} + {{(WBCW + 1) {1'b0}}, rd_writes} +
                             {{(WBCW + 1) {1'b0}}, c_writes} + {{(WBCW + 1) {1'b0}}, w_valid_reg};

  assign issue = queue_valid && !walking && (wb_claim < WB_DEPTH);
  wire           drain = !issue && !walking && wb_head_valid;

  // =========================================================================
  // Counter memory
  // =========================================================================
  wire           mem_en = (issue && head_reads) || drain || walking;
  wire           mem_we = drain || walking;
  wire [ AW-1:0] mem_addr = walking ? walk_reg[AW-1:0] : drain ? wb_head_handle : head_handle;
  wire [CTW-1:0] mem_wdata = walking ? {CTW{1'b0}} : wb_head_row;
  wire [CTW-1:0] mem_rdata;

  isl_ram_sp #(
      .DEPTH (`ISL_FRER_STREAMS),
      .WIDTH (CTW),
      .ADDR_W(AW)
  ) u_ram (
      .clk  (clk),
      .en   (mem_en),
      .we   (mem_we),
      .addr (mem_addr),
      .wdata(mem_wdata),
      .rdata(mem_rdata)
  );

  // =========================================================================
  // Write-back buffer
  // =========================================================================
  isl_frer_cnt_wb u_wb (
      .clk        (clk),
      .rst_n      (rst_n),
      .ins_valid  (w_valid_reg),
      .ins_handle (w_handle_reg),
      .ins_row    (w_row_reg),
      .drain      (drain),
      .head_valid (wb_head_valid),
      .head_handle(wb_head_handle),
      .head_row   (wb_head_row),
      .look_handle(rd_handle),
      .look_hit   (wb_hit),
      .look_row   (wb_row),
      .used       (wb_used),
      .overflow   (wb_overflow)
  );

  // =========================================================================
  // Stage rd: youngest earlier update
  // =========================================================================
  // The request in stage c is one issue ahead and is taken in the next stage
  // from w. The request in w is two ahead, and every older one has entered
  // the buffer or, through it, the memory.
  wire w_match = w_valid_reg && (w_handle_reg == rd_handle);
  wire c_match = c_writes && (c_handle == rd_handle);
  wire [CTW-1:0] rd_row = w_match ? w_row_reg : wb_hit ? wb_row : mem_rdata;

  // =========================================================================
  // Stage c: counts and snapshot
  // =========================================================================
  wire [CTW-1:0] c_row_in = c_forward_reg ? w_row_reg : c_row_reg;
  wire [CTW-1:0] c_row_next;
  wire [`ISL_FRER_CNT_N*`ISL_FRER_CNT_W-1:0] c_view;

  isl_frer_cnt_add u_add (
      .request  (c_request_reg),
      .row_in   (c_row_in),
      .key_valid(m_key_valid),
      .key      (m_key),
      .row_out  (c_row_next),
      .view     (c_view)
  );

  // =========================================================================
  // Registers
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      c_valid_reg  <= 1'b0;
      w_valid_reg  <= 1'b0;
      m_done       <= 1'b0;
      m_read_valid <= 1'b0;
      m_key_valid  <= 1'b0;
      m_key        <= {NW{1'b0}};
      m_wb_used    <= {WBCW{1'b0}};
    end else begin
      rd_valid_reg <= issue;
      c_valid_reg  <= rd_valid_reg;
      w_valid_reg  <= c_writes;
      m_done       <= c_valid_reg && (c_op != `ISL_FRER_CQ_OP_COUNT);
      m_read_valid <= c_valid_reg && (c_op == `ISL_FRER_CQ_OP_READ);
      if (snap_valid) begin
        m_key_valid <= 1'b1;
        m_key       <= snap_key;
      end
      m_wb_used <= wb_used;
    end
  end

  always @(posedge clk) begin
    rd_request_reg  <= queue_head;
    c_request_reg   <= rd_request_reg;
    c_row_reg       <= rd_row;
    c_forward_reg   <= c_match;
    w_handle_reg    <= c_handle;
    w_row_reg       <= c_row_next;
    m_read_updated  <= c_row_in[`ISL_FRER_CT_UPD];
    m_read_counters <= c_view;
  end

  wire unused = &{1'b0, queue_overflow, wb_overflow};

endmodule
