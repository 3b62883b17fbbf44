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
    input wire [     `ISL_NS_W-1:0] cfg_key,
    input wire [    `ISL_LEN_W-1:0] cfg_snap_len,
    input wire                      cfg_filter_en,
    input wire [   `ISL_FILT_W-1:0] cfg_filter_mask,

    // Receive entries
    input  wire                  s_rx_valid,
    output wire                  s_rx_ready,
    input  wire [`ISL_RXE_W-1:0] s_rx_entry,
    input  wire                  s_rx_src_reset,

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

  localparam [1:0] PORT_ID = PORT;
  localparam [RLEN_W-1:0] HDR_WORDS = `ISL_BLD_HDR_WORDS;
  localparam [PTR_W-1:0] HDR_STEP = `ISL_BLD_HDR_WORDS;
  localparam [AW-1:0] HDR_ADDR_STEP = `ISL_BLD_HDR_WORDS;
  localparam [IDLE_W-1:0] IDLE_LIMIT = MAX_IDLE;

  // =========================================================================
  // Input stage
  // =========================================================================
  reg                   in_valid_reg;
  reg  [`ISL_RXE_W-1:0] in_entry_reg;
  reg                   in_src_reset_reg;
  wire [          41:0] entry_ctrl;
  wire [        TW-1:0] entry_time;

  assign s_rx_ready = rst_n;
  assign entry_ctrl = s_rx_entry[`ISL_RXE_CTRL];
  assign entry_time = {s_rx_entry[`ISL_RXE_PAYLOAD], entry_ctrl[`ISL_RXS_FRAC]};

  always @(posedge clk) begin
    in_entry_reg <= s_rx_entry;
    if (!rst_n) begin
      in_valid_reg     <= 1'b0;
      in_src_reset_reg <= 1'b0;
    end else begin
      in_valid_reg     <= s_rx_valid;
      in_src_reset_reg <= s_rx_src_reset;
    end
  end

  // -------------------------------------------------------------------------
  // Entry fields
  // -------------------------------------------------------------------------
  wire [            1:0] in_type;
  wire [           63:0] in_payload;
  wire [           41:0] in_ctrl;
  wire                   is_start;
  wire                   is_data;
  wire                   is_line;
  wire [            3:0] data_nbytes;
  wire                   data_last;
  wire [     FRAC_W-1:0] in_frac;
  wire                   in_replace;
  wire [         TW-1:0] in_time;
  wire                   adopt;
  wire [      LEN_W-1:0] snap_use;
  wire [     RLEN_W-1:0] need_next;
  wire [      PTR_W-1:0] pre_keep_limit;
  wire                   filter_en;
  wire [`ISL_FILT_W-1:0] filter_mask;

  assign in_type     = in_entry_reg[`ISL_RXE_TYPE];
  assign in_payload  = in_entry_reg[`ISL_RXE_PAYLOAD];
  assign in_ctrl     = in_entry_reg[`ISL_RXE_CTRL];
  assign is_start    = in_valid_reg && in_type == `ISL_RXT_START;
  assign is_data     = in_valid_reg && in_type == `ISL_RXT_DATA;
  assign is_line     = in_valid_reg && in_type == `ISL_RXT_LINE;
  assign data_nbytes = in_ctrl[`ISL_RXD_NBYTES];
  assign data_last   = in_ctrl[`ISL_RXD_LAST];
  assign in_frac     = in_ctrl[`ISL_RXS_FRAC];

  // -------------------------------------------------------------------------
  // Item time and configuration in effect
  // -------------------------------------------------------------------------
  isl_record_time u_time (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_time      (core_time),
      .cfg_latcomp    (cfg_latcomp),
      .cfg_apply      (cfg_apply),
      .cfg_key        (cfg_key),
      .cfg_snap_len   (cfg_snap_len),
      .cfg_filter_en  (cfg_filter_en),
      .cfg_filter_mask(cfg_filter_mask),
      .entry_time     (entry_time),
      .item_start     (is_start),
      .item_valid     (is_start || is_line),
      .item_time      ({in_payload, in_frac}),
      .replace        (in_replace),
      .time_out       (in_time),
      .adopt          (adopt),
      .snap_use       (snap_use),
      .need_next      (need_next),
      .pre_keep_limit (pre_keep_limit),
      .filter_en      (filter_en),
      .filter_mask    (filter_mask)
  );

  // =========================================================================
  // Record state
  // =========================================================================
  reg                  open_reg;
  reg                  open_next;
  reg                  keep_reg;
  reg                  keep_next;
  reg     [ PTR_W-1:0] start_ptr_reg;
  reg     [ PTR_W-1:0] start_ptr_next;
  reg     [ PTR_W-1:0] head_ptr_reg;
  reg     [ PTR_W-1:0] head_ptr_next;
  reg     [    TW-1:0] rec_time_reg;
  reg     [    TW-1:0] rec_time_next;
  reg     [     26:16] rec_ctrl_reg;
  reg     [     26:16] rec_ctrl_next;
  reg     [ CNT_W-1:0] rec_seq_reg;
  reg     [ CNT_W-1:0] rec_seq_next;
  reg     [ CNT_W-1:0] seq_count_reg;
  reg     [ CNT_W-1:0] seq_count_next;
  reg     [ LEN_W-1:0] snap_left_reg;
  reg     [ LEN_W-1:0] snap_left_next;
  reg     [ LEN_W-1:0] caplen_reg;
  reg     [ LEN_W-1:0] caplen_next;
  reg     [ LEN_W-1:0] wirelen_reg;
  reg     [ LEN_W-1:0] wirelen_next;
  reg     [RLEN_W-1:0] words_reg;
  reg     [RLEN_W-1:0] words_next;
  reg     [IDLE_W-1:0] idle_reg;
  reg     [IDLE_W-1:0] idle_next;

  // Header stage
  reg                  p2_valid_reg;
  reg                  p2_valid_next;
  reg     [     255:0] p2_header_reg;
  reg     [     255:0] p2_header_next;
  reg     [    TW-1:0] p2_time_reg;
  reg     [    TW-1:0] p2_time_next;
  reg     [    AW-1:0] p2_addr_reg;
  reg     [    AW-1:0] p2_addr_next;
  reg     [RLEN_W-1:0] p2_len_reg;
  reg     [RLEN_W-1:0] p2_len_next;

  // Counters
  reg     [ CNT_W-1:0] cnt_filtered_reg;
  reg     [ CNT_W-1:0] cnt_filtered_next;
  reg     [ CNT_W-1:0] cnt_trunc_reg;
  reg     [ CNT_W-1:0] cnt_trunc_next;
  wire    [ CNT_W-1:0] cnt_records;
  wire    [ CNT_W-1:0] cnt_drops;
  wire    [ CNT_W-1:0] cnt_drop_octets;

  // Buffer interface
  reg                  buf_begin;
  reg                  buf_word;
  reg     [      63:0] buf_word_data;
  reg                  buf_close;
  reg                  buf_close_keep;
  reg     [    AW-1:0] buf_close_next;
  wire    [  POOL-1:0] buf_pend_mask;
  wire    [  POOL-1:0] buf_retired;
  wire                 buf_pool_short;

  // =========================================================================
  // Space
  // =========================================================================
  wire                 desc_full;
  wire                 desc_queued;
  wire                 start_fits;
  wire                 line_fits;
  wire                 marker_send;
  wire                 marker_pending;
  wire    [    TW-1:0] marker_time;
  wire    [     255:0] marker_header;
  wire                 close_drop;
  wire                 marker_slot;

  // =========================================================================
  // Data word and end status
  // =========================================================================
  reg     [       3:0] write_octets;
  reg     [      63:0] masked_data;
  reg     [ LEN_W-1:0] wirelen_sum;
  wire    [ LEN_W-1:0] wirelen_final;
  wire    [ LEN_W-1:0] caplen_final;
  wire    [RLEN_W-1:0] words_final;
  integer              octet;

  always @* begin
    write_octets = (snap_left_reg < {10'd0, data_nbytes}) ? snap_left_reg[3:0] : data_nbytes;
    if (!keep_reg) begin
      write_octets = 4'd0;
    end
    for (octet = 0; octet < 8; octet = octet + 1) begin
      masked_data[octet*8+:8] = (octet < write_octets) ? in_payload[octet*8+:8] : 8'd0;
    end
    wirelen_sum = wirelen_reg + {10'd0, data_nbytes};
    if (wirelen_sum < wirelen_reg) begin
      wirelen_sum = {LEN_W{1'b1}};
    end
  end

  assign wirelen_final = is_data ? wirelen_sum : wirelen_reg;
  assign caplen_final  = is_data ? caplen_reg + {10'd0, write_octets} : caplen_reg;
  assign words_final   = (is_data && write_octets != 4'd0) ? words_reg + 1'b1 : words_reg;

  // =========================================================================
  // Record ends and drops
  // =========================================================================
  // Ends and drops are decided in a block of their own, ahead of record
  // control. The marker logic reads them and record control reads the marker,
  // so one block would form a false combinational loop.
  reg                   close_now;
  reg                   close_trunc;
  reg [ `ISL_CHK_W-1:0] close_chk;
  reg                   close_code_err;
  reg                   close_giant;
  reg                   close_runt;
  reg [`ISL_FILT_W-1:0] close_classes;
  reg                   close_filtered;
  reg                   drop_now;
  reg [         TW-1:0] drop_time;
  reg [      LEN_W-1:0] drop_octets;
  reg [      CNT_W-1:0] drop_seq;

  always @* begin
    close_now      = 1'b0;
    close_trunc    = 1'b0;
    close_chk      = in_ctrl[`ISL_RXD_CHK];
    close_code_err = in_ctrl[`ISL_RXD_CODE_ERR];
    close_giant    = in_ctrl[`ISL_RXD_GIANT];
    close_runt     = in_ctrl[`ISL_RXD_RUNT];
    drop_now       = 1'b0;
    drop_time      = rec_time_reg;
    drop_octets    = wirelen_final;
    drop_seq       = rec_seq_reg;

    // START without space
    if (is_start && !start_fits) begin
      drop_now    = 1'b1;
      drop_time   = in_time;
      drop_octets = {LEN_W{1'b0}};
      drop_seq    = seq_count_reg;
    end

    // Last DATA entry
    if (is_data && open_reg && data_last) begin
      close_now = 1'b1;
    end

    // Truncation
    if (!in_valid_reg && open_reg && (in_src_reset_reg || idle_reg >= IDLE_LIMIT)) begin
      close_now      = 1'b1;
      close_trunc    = 1'b1;
      close_chk      = `ISL_CHK_NONE;
      close_code_err = 1'b0;
      close_giant    = 1'b0;
      close_runt     = 1'b0;
    end

    // Filter classes
    close_classes = {
      rec_ctrl_reg[`ISL_RXS_KIND] == `ISL_KIND_BAD_SMD,
      close_trunc,
      rec_ctrl_reg[`ISL_RXS_BAD_PRE],
      rec_ctrl_reg[`ISL_RXS_FRAG_BREAK],
      close_runt,
      close_giant,
      close_code_err,
      close_chk == `ISL_CHK_BAD
    };
    close_filtered = filter_en && (close_classes & filter_mask) == {`ISL_FILT_W{1'b0}};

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
  assign marker_slot = (!in_valid_reg && !open_reg) || close_drop;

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
      .adopt          (adopt),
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
  reg [   AW-1:0] end_addr;
  reg [LEN_W-1:0] record_octets;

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
    record_octets     = {words_final, 3'd0};

    // -------------------------------------------------------------------
    // START
    // -------------------------------------------------------------------
    if (is_start) begin
      seq_count_next = seq_count_reg + 1'b1;
      rec_seq_next   = seq_count_reg;
      rec_time_next  = in_time;
      rec_ctrl_next  = {in_ctrl[26], in_ctrl[25] | in_replace, in_ctrl[24:16]};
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
    if (!in_valid_reg && open_reg && idle_reg != {IDLE_W{1'b1}}) begin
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
        p2_header_next = {
          64'd0,
          rec_seq_reg,
          3'd0,
          close_trunc,
          rec_ctrl_reg[`ISL_RXS_BAD_PRE],
          rec_ctrl_reg[`ISL_RXS_FRAG_BREAK],
          close_runt,
          close_giant,
          close_code_err,
          rec_ctrl_reg[`ISL_RXS_FRAG],
          rec_ctrl_reg[`ISL_RXS_FRAME],
          rec_ctrl_reg[`ISL_RXS_KIND],
          close_chk,
          wirelen_final,
          rec_time_reg[TW-1:FRAC_W],
          rec_time_reg[FRAC_W-1:0],
          2'd0,
          caplen_final,
          4'd0,
          rec_ctrl_reg[`ISL_RXS_UNLOCKED],
          1'b0,
          4'd0,
          PORT_ID,
          `ISL_REC_FRAME,
          2'd0,
          record_octets
        };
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
      p2_header_next = {
        64'd0,
        32'd0,
        in_ctrl[`ISL_RXL_OS_DATA],
        6'd0,
        in_ctrl[`ISL_RXL_KIND],
        in_time[TW-1:FRAC_W],
        in_time[FRAC_W-1:0],
        26'd0,
        PORT_ID,
        `ISL_REC_LINE,
        16'd32
      };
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
  assign wm_busy = desc_queued || p2_valid_reg || marker_pending || open_reg || is_start || is_line;
  assign wm_time = desc_queued ? m_desc_time :
                     p2_valid_reg ? p2_time_reg :
                     marker_pending ? marker_time :
                     open_reg ? rec_time_reg : in_time;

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
      .s_rd_valid (s_rd_valid),
      .s_rd_ready (s_rd_ready),
      .s_rd_addr  (s_rd_addr),
      .m_rd_valid (m_rd_valid),
      .m_rd_data  (m_rd_data)
  );

  // Inputs kept for the port list of the top level
  wire unused_inputs = &{1'b0, in_ctrl[41:24], in_ctrl[`ISL_RXS_PREEMPT], entry_ctrl[41:FRAC_W]};

endmodule
