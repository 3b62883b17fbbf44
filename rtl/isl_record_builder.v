// =============================================================================
// isl_record_builder.v : per-port record builder and record buffer
// =============================================================================

`include "isl_defs.vh"
`include "isl_record_builder.vh"

module isl_record_builder #(
    parameter PORT     = 0,
    parameter MAX_IDLE = `ISL_BLD_MAX_IDLE,
    parameter POOL     = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ISL_TIME_W-1:0] core_time,

    // Configuration
    input wire [`ISL_LATCOMP_W-1:0] cfg_latcomp,
    input wire                      cfg_apply,
    input wire [    `ISL_LEN_W-1:0] cfg_snap_len,
    input wire                      cfg_filter_en,
    input wire [   `ISL_FILT_W-1:0] cfg_filter_mask,
    input wire [     `ISL_CMPS-1:0] cfg_filter_cmp,

    // Receive entries
    input  wire                  s_rx_valid,
    output wire                  s_rx_ready,
    input  wire [`ISL_RXE_W-1:0] s_rx_entry,
    input  wire                  s_rx_src_reset,

    // Analysis results of each mPacket
    input wire                 ph_valid,
    input wire [`ISL_PH_W-1:0] ph_data,
    input wire                 pg_valid,
    input wire [`ISL_PG_W-1:0] pg_data,
    input wire                 pt_valid,
    input wire [`ISL_PT_W-1:0] pt_data,

    // Descriptors and watermark
    output wire                       m_desc_valid,
    input  wire                       m_desc_ready,
    output wire [    `ISL_TIME_W-1:0] m_desc_time,
    output wire [`ISL_RB_WORD_AW-1:0] m_desc_addr,
    output wire [ `ISL_REC_LEN_W-1:0] m_desc_len,
    output wire                       wm_busy,
    output wire [    `ISL_TIME_W-1:0] wm_time,

    // Packer reads and releases
    input  wire                       s_rd_valid,
    output wire                       s_rd_ready,
    input  wire [`ISL_RB_LINE_AW-1:0] s_rd_addr,
    output wire                       m_rd_valid,
    output wire [ `ISL_RB_LINE_W-1:0] m_rd_data,
    input  wire                       s_rel_valid,
    input  wire [ `ISL_REC_LEN_W-1:0] s_rel_len,

    // Status
    output wire [`ISL_BLD_CNT_N*`ISL_CNT_W-1:0] counters
);

  localparam TW = `ISL_TIME_W;
  localparam FRAC_W = `ISL_FRAC_W;
  localparam AW = `ISL_RB_WORD_AW;
  localparam PTR_W = `ISL_BLD_PTR_W;
  localparam LEN_W = `ISL_LEN_W;
  localparam RLEN_W = `ISL_REC_LEN_W;
  localparam CNT_W = `ISL_CNT_W;
  localparam IDLE_W = 12;

  localparam [RLEN_W-1:0] HDR_WORDS = `ISL_BLD_HDR_WORDS;
  localparam [PTR_W-1:0] HDR_STEP = `ISL_BLD_HDR_WORDS;
  localparam [AW-1:0] HDR_ADDR_STEP = `ISL_BLD_HDR_WORDS;
  localparam [IDLE_W-1:0] IDLE_LIMIT = MAX_IDLE;

  // =========================================================================
  // Entries delayed to the analysis results
  // =========================================================================
  wire                  in_valid;
  wire [`ISL_RXE_W-1:0] in_entry;
  wire                  in_src_reset;
  wire [        TW-1:0] pre_time;
  wire                  line_busy;
  wire [        TW-1:0] line_time;

  isl_record_delay u_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time),
      .cfg_latcomp   (cfg_latcomp),
      .s_rx_valid    (s_rx_valid),
      .s_rx_ready    (s_rx_ready),
      .s_rx_entry    (s_rx_entry),
      .s_rx_src_reset(s_rx_src_reset),
      .m_valid       (in_valid),
      .m_entry       (in_entry),
      .m_src_reset   (in_src_reset),
      .m_pre_time    (pre_time),
      .wm_busy       (line_busy),
      .wm_time       (line_time)
  );

  // -------------------------------------------------------------------------
  // Entry fields
  // -------------------------------------------------------------------------
  wire [            1:0] in_type;
  wire [           63:0] in_payload;
  wire [           41:0] in_ctrl;
  wire                   is_start;
  wire                   is_data;
  wire                   is_line;
  wire [     FRAC_W-1:0] in_frac;
  wire [         TW-1:0] in_time;
  wire [      LEN_W-1:0] snap_use;
  wire [     RLEN_W-1:0] need_next;
  wire [      PTR_W-1:0] pre_keep_limit;
  wire                   filter_en;
  wire [`ISL_FILT_W-1:0] filter_mask;
  wire [  `ISL_CMPS-1:0] filter_cmp;

  assign in_type    = in_entry[`ISL_RXE_TYPE];
  assign in_payload = in_entry[`ISL_RXE_PAYLOAD];
  assign in_ctrl    = in_entry[`ISL_RXE_CTRL];
  assign is_start   = in_valid && in_type == `ISL_RXT_START;
  assign is_data    = in_valid && in_type == `ISL_RXT_DATA;
  assign is_line    = in_valid && in_type == `ISL_RXT_LINE;
  assign in_frac    = in_ctrl[`ISL_RXS_FRAC];
  assign in_time    = {in_payload, in_frac};

  // -------------------------------------------------------------------------
  // Configuration in effect and analysis results
  // -------------------------------------------------------------------------
  isl_record_config u_config (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_apply      (cfg_apply),
      .cfg_snap_len   (cfg_snap_len),
      .cfg_filter_en  (cfg_filter_en),
      .cfg_filter_mask(cfg_filter_mask),
      .cfg_filter_cmp (cfg_filter_cmp),
      .take_entry     (s_rx_entry),
      .item_start     (is_start),
      .snap_use       (snap_use),
      .need_next      (need_next),
      .pre_keep_limit (pre_keep_limit),
      .filter_en      (filter_en),
      .filter_mask    (filter_mask),
      .filter_cmp     (filter_cmp)
  );

  // =========================================================================
  // Record state
  // =========================================================================
  reg               open_reg;
  reg               open_next;
  reg               keep_reg;
  reg               keep_next;
  reg  [ PTR_W-1:0] start_ptr_reg;
  reg  [ PTR_W-1:0] start_ptr_next;
  reg  [ PTR_W-1:0] head_ptr_reg;
  reg  [ PTR_W-1:0] head_ptr_next;
  reg  [    TW-1:0] rec_time_reg;
  reg  [    TW-1:0] rec_time_next;
  reg  [     26:16] rec_ctrl_reg;
  reg  [     26:16] rec_ctrl_next;
  reg  [ CNT_W-1:0] rec_seq_reg;
  reg  [ CNT_W-1:0] rec_seq_next;
  reg  [ CNT_W-1:0] seq_count_reg;
  reg  [ CNT_W-1:0] seq_count_next;
  reg  [ LEN_W-1:0] snap_left_reg;
  reg  [ LEN_W-1:0] snap_left_next;
  reg  [ LEN_W-1:0] caplen_reg;
  reg  [ LEN_W-1:0] caplen_next;
  reg  [ LEN_W-1:0] wirelen_reg;
  reg  [ LEN_W-1:0] wirelen_next;
  reg  [RLEN_W-1:0] words_reg;
  reg  [RLEN_W-1:0] words_next;
  reg  [IDLE_W-1:0] idle_reg;
  reg  [IDLE_W-1:0] idle_next;

  // Header stage
  reg               p2_valid_reg;
  reg               p2_valid_next;
  reg  [     255:0] p2_header_reg;
  reg  [     255:0] p2_header_next;
  reg  [    TW-1:0] p2_time_reg;
  reg  [    TW-1:0] p2_time_next;
  reg  [    AW-1:0] p2_addr_reg;
  reg  [    AW-1:0] p2_addr_next;
  reg  [RLEN_W-1:0] p2_len_reg;
  reg  [RLEN_W-1:0] p2_len_next;

  // Counters
  reg  [ CNT_W-1:0] cnt_filtered_reg;
  reg  [ CNT_W-1:0] cnt_filtered_next;
  reg  [ CNT_W-1:0] cnt_trunc_reg;
  reg  [ CNT_W-1:0] cnt_trunc_next;
  wire [ CNT_W-1:0] cnt_records;
  wire [ CNT_W-1:0] cnt_drops;
  wire [ CNT_W-1:0] cnt_drop_octets;

  // Buffer interface
  reg               buf_begin;
  reg               buf_word;
  reg  [      63:0] buf_word_data;
  reg               buf_close;
  reg               buf_close_keep;
  reg  [    AW-1:0] buf_close_next;
  wire [  POOL-1:0] buf_pend_mask;
  wire [  POOL-1:0] buf_retired;
  wire              buf_pool_short;
  wire [  POOL-1:0] buf_wait_mask;

  // =========================================================================
  // Space
  // =========================================================================
  wire              desc_full;
  wire              desc_queued;
  wire              start_fits;
  wire              line_fits;
  wire              marker_send;
  wire              marker_pending;
  wire [    TW-1:0] marker_time;
  wire [     255:0] marker_header;
  wire              close_drop;
  wire              marker_slot;

  // =========================================================================
  // Data word, end status and analysis results
  // =========================================================================
  wire [       3:0] write_octets;
  wire [      63:0] masked_data;
  wire [ LEN_W-1:0] wirelen_final;
  wire [ LEN_W-1:0] caplen_final;
  wire [RLEN_W-1:0] words_final;
  wire              close_now;
  wire              close_trunc;
  wire              close_filtered;
  wire [     255:0] frame_header;
  wire [     255:0] line_header;

  isl_record_close #(
      .PORT(PORT)
  ) u_close (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_src_reset  (in_src_reset),
      .in_payload    (in_payload),
      .in_ctrl       (in_ctrl),
      .in_time       (in_time),
      .is_data       (is_data),
      .open          (open_reg),
      .keep          (keep_reg),
      .idle_done     (idle_reg >= IDLE_LIMIT),
      .rec_ctrl      (rec_ctrl_reg),
      .rec_time      (rec_time_reg),
      .rec_seq       (rec_seq_reg),
      .snap_left     (snap_left_reg),
      .wirelen       (wirelen_reg),
      .caplen        (caplen_reg),
      .words         (words_reg),
      .filter_en     (filter_en),
      .filter_mask   (filter_mask),
      .filter_cmp    (filter_cmp),
      .ph_valid      (ph_valid),
      .ph_data       (ph_data),
      .pg_valid      (pg_valid),
      .pg_data       (pg_data),
      .pt_valid      (pt_valid),
      .pt_data       (pt_data),
      .write_octets  (write_octets),
      .masked_data   (masked_data),
      .wirelen_final (wirelen_final),
      .caplen_final  (caplen_final),
      .words_final   (words_final),
      .close_now     (close_now),
      .close_trunc   (close_trunc),
      .close_filtered(close_filtered),
      .frame_header  (frame_header),
      .line_header   (line_header)
  );

  // =========================================================================
  // Drops
  // =========================================================================
  // Drops are decided in a block of their own, ahead of record control. The
  // marker logic reads them and record control reads the marker, so one
  // block would form a false combinational loop.
  reg             drop_now;
  reg [   TW-1:0] drop_time;
  reg [LEN_W-1:0] drop_octets;
  reg [CNT_W-1:0] drop_seq;

  always @* begin
    drop_now    = 1'b0;
    drop_time   = rec_time_reg;
    drop_octets = wirelen_final;
    drop_seq    = rec_seq_reg;

    // START without space
    if (is_start && !start_fits) begin
      drop_now    = 1'b1;
      drop_time   = in_time;
      drop_octets = {LEN_W{1'b0}};
      drop_seq    = seq_count_reg;
    end

    // Kept record without a descriptor slot
    if (close_now && keep_reg && !close_filtered && desc_full) begin
      drop_now = 1'b1;
    end

    // Line event without space
    if (is_line && !line_fits) begin
      drop_now    = 1'b1;
      drop_time   = in_time;
      drop_octets = {LEN_W{1'b0}};
      drop_seq    = seq_count_reg;
    end
  end

  assign close_drop  = close_now && !keep_reg;
  assign marker_slot = (!in_valid && !open_reg) || close_drop;

  isl_record_space #(
      .PORT(PORT),
      .POOL(POOL)
  ) u_space (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_ptr       (head_ptr_reg),
      .s_rel_valid    (s_rel_valid),
      .s_rel_len      (s_rel_len),
      .pool_short     (buf_pool_short),
      .adopt          (is_start),
      .pre_keep_limit (pre_keep_limit),
      .need_next      (need_next),
      .drop_now       (drop_now),
      .drop_time      (drop_time),
      .drop_octets    (drop_octets),
      .drop_seq       (drop_seq),
      .close_drop     (close_drop),
      .close_octets   (wirelen_final),
      .marker_slot    (marker_slot),
      .start_fits     (start_fits),
      .line_fits      (line_fits),
      .desc_full      (desc_full),
      .marker_send    (marker_send),
      .marker_pending (marker_pending),
      .marker_time    (marker_time),
      .marker_header  (marker_header),
      .patch_valid    (p2_valid_reg),
      .patch_time     (p2_time_reg),
      .patch_addr     (p2_addr_reg),
      .patch_len      (p2_len_reg),
      .pend_mask      (buf_pend_mask),
      .retired        (buf_retired),
      .wait_mask      (buf_wait_mask),
      .m_desc_valid   (m_desc_valid),
      .m_desc_ready   (m_desc_ready),
      .m_desc_time    (m_desc_time),
      .m_desc_addr    (m_desc_addr),
      .m_desc_len     (m_desc_len),
      .desc_queued    (desc_queued),
      .cnt_records    (cnt_records),
      .cnt_drops      (cnt_drops),
      .cnt_drop_octets(cnt_drop_octets)
  );

  // =========================================================================
  // Record control
  // =========================================================================
  reg [AW-1:0] end_addr;

  always @* begin
    open_next         = open_reg;
    keep_next         = keep_reg;
    start_ptr_next    = start_ptr_reg;
    head_ptr_next     = head_ptr_reg;
    rec_time_next     = rec_time_reg;
    rec_ctrl_next     = rec_ctrl_reg;
    rec_seq_next      = rec_seq_reg;
    seq_count_next    = seq_count_reg;
    snap_left_next    = snap_left_reg;
    caplen_next       = caplen_reg;
    wirelen_next      = wirelen_reg;
    words_next        = words_reg;
    idle_next         = idle_reg;
    p2_valid_next     = 1'b0;
    p2_header_next    = p2_header_reg;
    p2_time_next      = p2_time_reg;
    p2_addr_next      = p2_addr_reg;
    p2_len_next       = p2_len_reg;
    cnt_filtered_next = cnt_filtered_reg;
    cnt_trunc_next    = cnt_trunc_reg;
    buf_begin         = 1'b0;
    buf_word          = 1'b0;
    buf_word_data     = masked_data;
    buf_close         = 1'b0;
    buf_close_keep    = 1'b0;
    buf_close_next    = start_ptr_reg[AW-1:0];
    end_addr          = head_ptr_reg[AW-1:0];

    // -------------------------------------------------------------------
    // START
    // -------------------------------------------------------------------
    if (is_start) begin
      seq_count_next = seq_count_reg + 1'b1;
      rec_seq_next   = seq_count_reg;
      rec_time_next  = in_time;
      rec_ctrl_next  = in_ctrl[26:16];
      snap_left_next = snap_use;
      caplen_next    = {LEN_W{1'b0}};
      wirelen_next   = {LEN_W{1'b0}};
      words_next     = HDR_WORDS;
      idle_next      = {IDLE_W{1'b0}};
      open_next      = 1'b1;
      keep_next      = start_fits;
      if (start_fits) begin
        buf_begin      = 1'b1;
        start_ptr_next = head_ptr_reg;
        head_ptr_next  = head_ptr_reg + HDR_STEP;
      end
    end

    // -------------------------------------------------------------------
    // DATA
    // -------------------------------------------------------------------
    if (is_data && open_reg) begin
      idle_next    = {IDLE_W{1'b0}};
      wirelen_next = wirelen_final;
      if (write_octets != 4'd0) begin
        buf_word       = 1'b1;
        head_ptr_next  = head_ptr_reg + 1'b1;
        end_addr       = head_ptr_reg[AW-1:0] + 1'b1;
        words_next     = words_final;
        caplen_next    = caplen_final;
        snap_left_next = snap_left_reg - {10'd0, write_octets};
      end
    end

    // Idle count
    if (!in_valid && open_reg && idle_reg != {IDLE_W{1'b1}}) begin
      idle_next = idle_reg + 1'b1;
    end

    // -------------------------------------------------------------------
    // End of an mPacket
    // -------------------------------------------------------------------
    if (close_now) begin
      open_next = 1'b0;
      if (close_trunc) begin
        cnt_trunc_next = cnt_trunc_reg + 1'b1;
      end
      if (keep_reg && close_filtered) begin
        cnt_filtered_next = cnt_filtered_reg + 1'b1;
        buf_close         = 1'b1;
        head_ptr_next     = start_ptr_reg;
      end else if (keep_reg && desc_full) begin
        buf_close     = 1'b1;
        head_ptr_next = start_ptr_reg;
      end else if (keep_reg) begin
        buf_close = 1'b1;
        buf_close_keep = 1'b1;
        buf_close_next = end_addr;
        p2_valid_next = 1'b1;
        p2_time_next = rec_time_reg;
        p2_addr_next = start_ptr_reg[AW-1:0];
        p2_len_next = words_final;
        p2_header_next = frame_header;
      end
    end

    // -------------------------------------------------------------------
    // Line event
    // -------------------------------------------------------------------
    if (is_line && line_fits) begin
      buf_begin = 1'b1;
      buf_close = 1'b1;
      buf_close_keep = 1'b1;
      buf_close_next = head_ptr_reg[AW-1:0] + HDR_ADDR_STEP;
      head_ptr_next = head_ptr_reg + HDR_STEP;
      p2_valid_next = 1'b1;
      p2_time_next = in_time;
      p2_addr_next = head_ptr_reg[AW-1:0];
      p2_len_next = HDR_WORDS;
      p2_header_next = line_header;
    end

    // -------------------------------------------------------------------
    // Drop marker
    // -------------------------------------------------------------------
    if (marker_send) begin
      buf_begin = 1'b1;
      buf_close = 1'b1;
      buf_close_keep = 1'b1;
      buf_close_next = head_ptr_reg[AW-1:0] + HDR_ADDR_STEP;
      head_ptr_next = head_ptr_reg + HDR_STEP;
      p2_valid_next = 1'b1;
      p2_time_next = marker_time;
      p2_addr_next = head_ptr_reg[AW-1:0];
      p2_len_next = HDR_WORDS;
      p2_header_next = marker_header;
    end
  end

  // =========================================================================
  // Watermark
  // =========================================================================
  // Items still in the delay line are later than everything the builder holds
  assign wm_busy = desc_queued || p2_valid_reg || marker_pending || open_reg || is_start || is_line ||
      line_busy;
  assign wm_time = desc_queued ? m_desc_time :
                     p2_valid_reg ? p2_time_reg :
                     marker_pending ? marker_time :
                     open_reg ? rec_time_reg :
                     (is_start || is_line) ? in_time : line_time;

  // =========================================================================
  // Registers
  // =========================================================================
  always @(posedge clk) begin
    start_ptr_reg <= start_ptr_next;
    rec_time_reg  <= rec_time_next;
    rec_ctrl_reg  <= rec_ctrl_next;
    rec_seq_reg   <= rec_seq_next;
    snap_left_reg <= snap_left_next;
    caplen_reg    <= caplen_next;
    wirelen_reg   <= wirelen_next;
    words_reg     <= words_next;
    p2_header_reg <= p2_header_next;
    p2_time_reg   <= p2_time_next;
    p2_addr_reg   <= p2_addr_next;
    p2_len_reg    <= p2_len_next;
    if (!rst_n) begin
      open_reg         <= 1'b0;
      keep_reg         <= 1'b0;
      head_ptr_reg     <= {PTR_W{1'b0}};
      seq_count_reg    <= {CNT_W{1'b0}};
      idle_reg         <= {IDLE_W{1'b0}};
      p2_valid_reg     <= 1'b0;
      cnt_filtered_reg <= {CNT_W{1'b0}};
      cnt_trunc_reg    <= {CNT_W{1'b0}};
    end else begin
      open_reg         <= open_next;
      keep_reg         <= keep_next;
      head_ptr_reg     <= head_ptr_next;
      seq_count_reg    <= seq_count_next;
      idle_reg         <= idle_next;
      p2_valid_reg     <= p2_valid_next;
      cnt_filtered_reg <= cnt_filtered_next;
      cnt_trunc_reg    <= cnt_trunc_next;
    end
  end

  assign counters = {cnt_trunc_reg, cnt_filtered_reg, cnt_drop_octets, cnt_drops, cnt_records};

  // =========================================================================
  // Record buffer
  // =========================================================================
  isl_record_buffer #(
      .POOL(POOL)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .begin_valid(buf_begin),
      .begin_addr (head_ptr_reg[AW-1:0]),
      .word_valid (buf_word),
      .word_addr  (head_ptr_reg[AW-1:0]),
      .word_data  (buf_word_data),
      .close_valid(buf_close),
      .close_keep (buf_close_keep),
      .close_next (buf_close_next),
      .patch_valid(p2_valid_reg),
      .patch_words(p2_header_reg),
      .pend_mask  (buf_pend_mask),
      .retired    (buf_retired),
      .pool_short (buf_pool_short),
      .wait_mask  (buf_wait_mask),
      .s_rd_valid (s_rd_valid),
      .s_rd_ready (s_rd_ready),
      .s_rd_addr  (s_rd_addr),
      .m_rd_valid (m_rd_valid),
      .m_rd_data  (m_rd_data)
  );

  // Entry fields for other units
  wire unused_inputs = &{1'b0, in_ctrl[41:24], in_ctrl[`ISL_RXS_PREEMPT], pre_time, in_entry[`ISL_RXE_TAG]};

endmodule
