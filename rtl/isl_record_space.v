// =============================================================================
// isl_record_space.v : record space, drop marker and descriptor queue
// =============================================================================

`include "isl_defs.vh"
`include "isl_record_builder.vh"

module isl_record_space #(
    parameter PORT = 0,
    parameter POOL = 8
) (
    input wire clk,
    input wire rst_n,

    // Buffer pointers and releases
    input wire [`ISL_BLD_PTR_W-1:0] head_ptr,
    input wire                      s_rel_valid,
    input wire [`ISL_REC_LEN_W-1:0] s_rel_len,
    input wire                      pool_short,
    input wire                      adopt,
    input wire [`ISL_BLD_PTR_W-1:0] pre_keep_limit,
    input wire [`ISL_REC_LEN_W-1:0] need_next,

    // Drops and record ends
    input wire                   drop_now,
    input wire [`ISL_TIME_W-1:0] drop_time,
    input wire [ `ISL_LEN_W-1:0] drop_octets,
    input wire [ `ISL_CNT_W-1:0] drop_seq,
    input wire                   close_drop,
    input wire [ `ISL_LEN_W-1:0] close_octets,
    input wire                   marker_slot,

    // Space rules and the marker
    output wire                   start_fits,
    output wire                   line_fits,
    output wire                   desc_full,
    output wire                   marker_send,
    output wire                   marker_pending,
    output wire [`ISL_TIME_W-1:0] marker_time,
    output reg  [          255:0] marker_header,

    // Header stage and descriptors
    input  wire                       patch_valid,
    input  wire [    `ISL_TIME_W-1:0] patch_time,
    input  wire [`ISL_RB_WORD_AW-1:0] patch_addr,
    input  wire [ `ISL_REC_LEN_W-1:0] patch_len,
    input  wire [           POOL-1:0] pend_mask,
    input  wire [           POOL-1:0] retired,
    output wire [           POOL-1:0] wait_mask,
    output wire                       m_desc_valid,
    input  wire                       m_desc_ready,
    output wire [    `ISL_TIME_W-1:0] m_desc_time,
    output wire [`ISL_RB_WORD_AW-1:0] m_desc_addr,
    output wire [ `ISL_REC_LEN_W-1:0] m_desc_len,
    output wire                       desc_queued,

    // Counters
    output wire [`ISL_CNT_W-1:0] cnt_records,
    output wire [`ISL_CNT_W-1:0] cnt_drops,
    output wire [`ISL_CNT_W-1:0] cnt_drop_octets
);

  localparam TW = `ISL_TIME_W;
  localparam NS_W = `ISL_NS_W;
  localparam FRAC_W = `ISL_FRAC_W;
  localparam AW = `ISL_RB_WORD_AW;
  localparam PTR_W = `ISL_BLD_PTR_W;
  localparam LEN_W = `ISL_LEN_W;
  localparam RLEN_W = `ISL_REC_LEN_W;
  localparam CNT_W = `ISL_CNT_W;
  localparam DQ_DEPTH = 4;
  localparam DQ_AW = 2;

  localparam [1:0] PORT_ID = PORT;
  localparam [PTR_W-1:0] KEEP_BASE = `ISL_BLD_BUF_WORDS - `ISL_BLD_RESERVE_WORDS;
  localparam [PTR_W-1:0] LINE_LIMIT = `ISL_BLD_BUF_WORDS - `ISL_BLD_RESERVE_WORDS - `ISL_BLD_HDR_WORDS;

  // Pending drop marker
  reg               mk_pending_reg;
  reg               mk_pending_next;
  reg  [ CNT_W-1:0] mk_records_reg;
  reg  [ CNT_W-1:0] mk_records_next;
  reg  [ CNT_W-1:0] mk_octets_reg;
  reg  [ CNT_W-1:0] mk_octets_next;
  reg  [ CNT_W-1:0] mk_first_seq_reg;
  reg  [ CNT_W-1:0] mk_first_seq_next;
  reg  [  NS_W-1:0] mk_first_ns_reg;
  reg  [  NS_W-1:0] mk_first_ns_next;
  reg  [    TW-1:0] mk_last_time_reg;
  reg  [    TW-1:0] mk_last_time_next;
  reg  [       1:0] mk_settle_reg;
  reg  [       1:0] mk_settle_next;
  reg  [      32:0] mk_span_low_reg;
  reg  [      31:0] mk_span_reg;
  reg  [ CNT_W-1:0] marker_octets;

  // Drop counters
  reg  [ CNT_W-1:0] cnt_drops_reg;
  reg  [ CNT_W-1:0] cnt_drops_next;
  reg  [ CNT_W-1:0] cnt_drop_oct_reg;
  reg  [ CNT_W-1:0] cnt_drop_oct_next;
  reg  [ LEN_W-1:0] drop_oct_add_reg;
  reg  [ LEN_W-1:0] drop_oct_add_next;

  // Descriptor queue
  reg  [    TW-1:0] dq_time_reg       [0:DQ_DEPTH-1];
  reg  [    AW-1:0] dq_addr_reg       [0:DQ_DEPTH-1];
  reg  [RLEN_W-1:0] dq_len_reg        [0:DQ_DEPTH-1];
  reg  [  POOL-1:0] dq_mask_reg       [0:DQ_DEPTH-1];
  reg  [  POOL-1:0] dq_mask_next      [0:DQ_DEPTH-1];
  reg  [ DQ_AW-1:0] dq_read_reg;
  reg  [ DQ_AW-1:0] dq_write_reg;
  reg  [   DQ_AW:0] dq_count_reg;
  reg  [ CNT_W-1:0] cnt_records_reg;
  reg  [ CNT_W-1:0] cnt_records_next;

  // =========================================================================
  // Space rules
  // =========================================================================
  reg  [ PTR_W-1:0] tail_ptr_reg;
  reg  [ PTR_W-1:0] keep_limit_reg;
  reg  [ PTR_W-1:0] marker_limit_reg;
  wire [ PTR_W-1:0] used_lines;
  wire              marker_fits;

  // Words from the start of the oldest unfreed line to the next free word.
  // Each space rule compares it with a limit held in a register.
  assign used_lines = head_ptr - {tail_ptr_reg[PTR_W-1:3], 3'd0};

  assign desc_full = dq_count_reg + {{DQ_AW{1'b0}}, patch_valid} >= DQ_DEPTH;
  assign start_fits = !mk_pending_reg && !pool_short &&
      used_lines <= (adopt ? pre_keep_limit : keep_limit_reg);
  assign line_fits = !mk_pending_reg && !pool_short && !desc_full && used_lines <= LINE_LIMIT;
  assign marker_fits = mk_pending_reg && mk_settle_reg == 2'd0 && !pool_short && !desc_full &&
      used_lines <= marker_limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_ptr_reg     <= {PTR_W{1'b0}};
      keep_limit_reg   <= pre_keep_limit;
      marker_limit_reg <= pre_keep_limit - `ISL_BLD_RESERVE_WORDS;
    end else begin
      if (s_rel_valid) begin
        tail_ptr_reg <= tail_ptr_reg + {2'd0, s_rel_len};
      end
      keep_limit_reg   <= KEEP_BASE - {2'd0, need_next};
      marker_limit_reg <= KEEP_BASE - `ISL_BLD_RESERVE_WORDS - {2'd0, need_next};
    end
  end

  // =========================================================================
  // Drops and the marker
  // =========================================================================
  // The marker goes out in a cycle with no mPacket in progress, or in the
  // cycle that ends a dropped one, so that back-to-back traffic cannot hold
  // it back.
  assign marker_send    = marker_slot && marker_fits;
  assign marker_pending = mk_pending_reg;
  assign marker_time    = mk_last_time_reg;

  always @* begin
    mk_pending_next   = mk_pending_reg;
    mk_records_next   = mk_records_reg;
    mk_octets_next    = mk_octets_reg;
    mk_first_seq_next = mk_first_seq_reg;
    mk_first_ns_next  = mk_first_ns_reg;
    mk_last_time_next = mk_last_time_reg;
    mk_settle_next    = (mk_settle_reg != 2'd0) ? mk_settle_reg - 1'b1 : 2'd0;
    cnt_drops_next    = cnt_drops_reg;
    drop_oct_add_next = {LEN_W{1'b0}};

    // Dropped mPacket ends
    if (close_drop) begin
      mk_octets_next    = mk_octets_reg + {18'd0, close_octets};
      drop_oct_add_next = close_octets;
    end

    // Dropped records
    if (drop_now) begin
      cnt_drops_next    = cnt_drops_reg + 1'b1;
      drop_oct_add_next = drop_octets;
      mk_pending_next   = 1'b1;
      mk_settle_next    = 2'd2;
      mk_last_time_next = drop_time;
      mk_records_next   = mk_records_reg + 1'b1;
      mk_octets_next    = mk_octets_reg + {18'd0, drop_octets};
      if (!mk_pending_reg) begin
        mk_records_next   = {{(CNT_W - 1) {1'b0}}, 1'b1};
        mk_octets_next    = {18'd0, drop_octets};
        mk_first_seq_next = drop_seq;
        mk_first_ns_next  = drop_time[TW-1:FRAC_W];
      end
    end

    // Marker record
    marker_octets = mk_octets_reg;
    if (close_drop) begin
      marker_octets = mk_octets_next;
    end
    if (marker_send) begin
      mk_pending_next = 1'b0;
    end
    marker_header = {
      mk_span_reg,
      mk_first_seq_reg,
      marker_octets,
      mk_records_reg,
      mk_last_time_reg[TW-1:FRAC_W],
      mk_last_time_reg[FRAC_W-1:0],
      16'd0,
      `ISL_DROP_RECBUF,
      6'd0,
      PORT_ID,
      `ISL_REC_DROP,
      16'd32
    };
  end

  // Drop span, ns from the first to the last dropped record, in two steps
  always @(posedge clk) begin
    mk_span_low_reg <= {1'b0, mk_last_time_reg[FRAC_W+31:FRAC_W]} - {1'b0, mk_first_ns_reg[31:0]};
    mk_span_reg     <= (mk_last_time_reg[TW-1:FRAC_W+32] != mk_first_ns_reg[63:32] + {31'd0, mk_span_low_reg[32]}) ?
                           32'hFFFF_FFFF : mk_span_low_reg[31:0];
  end

  // Dropped octets reach their counter one cycle late, off the end path
  always @* begin
    cnt_drop_oct_next = cnt_drop_oct_reg + {18'd0, drop_oct_add_reg};
  end

  always @(posedge clk) begin
    mk_records_reg   <= mk_records_next;
    mk_octets_reg    <= mk_octets_next;
    mk_first_seq_reg <= mk_first_seq_next;
    mk_first_ns_reg  <= mk_first_ns_next;
    mk_last_time_reg <= mk_last_time_next;
    if (!rst_n) begin
      mk_pending_reg   <= 1'b0;
      mk_settle_reg    <= 2'd0;
      cnt_drops_reg    <= {CNT_W{1'b0}};
      cnt_drop_oct_reg <= {CNT_W{1'b0}};
      drop_oct_add_reg <= {LEN_W{1'b0}};
    end else begin
      mk_pending_reg   <= mk_pending_next;
      mk_settle_reg    <= mk_settle_next;
      cnt_drops_reg    <= cnt_drops_next;
      cnt_drop_oct_reg <= cnt_drop_oct_next;
      drop_oct_add_reg <= drop_oct_add_next;
    end
  end

  // =========================================================================
  // Descriptor queue
  // =========================================================================
  wire                dq_pop;
  wire    [DQ_AW-1:0] dq_head;
  integer             entry;

  assign dq_head = dq_read_reg;
  assign m_desc_valid = dq_count_reg != {(DQ_AW + 1) {1'b0}} &&
                          dq_mask_reg[dq_head] == {POOL{1'b0}};
  assign m_desc_time = dq_time_reg[dq_head];
  assign m_desc_addr = dq_addr_reg[dq_head];
  assign m_desc_len = dq_len_reg[dq_head];
  assign dq_pop = m_desc_valid && m_desc_ready;
  assign desc_queued = dq_count_reg != {(DQ_AW + 1) {1'b0}};

  // Lines of the oldest descriptor, urgent once another waits behind it
  assign wait_mask = (dq_count_reg > 3'd1) ? dq_mask_reg[dq_head] : {POOL{1'b0}};

  always @* begin
    for (entry = 0; entry < DQ_DEPTH; entry = entry + 1) begin
      dq_mask_next[entry] = dq_mask_reg[entry] & ~retired;
    end
    if (patch_valid) begin
      dq_mask_next[dq_write_reg] = pend_mask;
    end
    cnt_records_next = dq_pop ? cnt_records_reg + 1'b1 : cnt_records_reg;
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DQ_DEPTH; entry = entry + 1) begin
      dq_mask_reg[entry] <= dq_mask_next[entry];
    end
    if (patch_valid) begin
      dq_time_reg[dq_write_reg] <= patch_time;
      dq_addr_reg[dq_write_reg] <= patch_addr;
      dq_len_reg[dq_write_reg]  <= patch_len;
    end
    if (!rst_n) begin
      dq_read_reg     <= {DQ_AW{1'b0}};
      dq_write_reg    <= {DQ_AW{1'b0}};
      dq_count_reg    <= {(DQ_AW + 1) {1'b0}};
      cnt_records_reg <= {CNT_W{1'b0}};
    end else begin
      dq_read_reg     <= dq_read_reg + {{(DQ_AW - 1) {1'b0}}, dq_pop};
      dq_write_reg    <= dq_write_reg + {{(DQ_AW - 1) {1'b0}}, patch_valid};
      dq_count_reg    <= dq_count_reg + {{DQ_AW{1'b0}}, patch_valid} - {{DQ_AW{1'b0}}, dq_pop};
      cnt_records_reg <= cnt_records_next;
    end
  end

  assign cnt_records     = cnt_records_reg;
  assign cnt_drops       = cnt_drops_reg;
  assign cnt_drop_octets = cnt_drop_oct_reg;

endmodule
