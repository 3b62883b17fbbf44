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
  localparam NS_W = `ISL_NS_W;
  localparam FRAC_W = `ISL_FRAC_W;
  localparam AW = `ISL_RB_WORD_AW;
  localparam PTR_W = `ISL_BLD_PTR_W;
  localparam LEN_W = `ISL_LEN_W;
  localparam RLEN_W = `ISL_REC_LEN_W;
  localparam CNT_W = `ISL_CNT_W;
  localparam IDLE_W = 12;
  localparam DQ_DEPTH = 4;
  localparam DQ_AW = 2;

  localparam [1:0] PORT_ID = PORT;
  localparam [RLEN_W-1:0] HDR_WORDS = `ISL_BLD_HDR_WORDS;
  localparam [PTR_W-1:0] HDR_STEP = `ISL_BLD_HDR_WORDS;
  localparam [AW-1:0] HDR_ADDR_STEP = `ISL_BLD_HDR_WORDS;
  localparam [IDLE_W-1:0] IDLE_LIMIT = MAX_IDLE;
  localparam [PTR_W-1:0] KEEP_BASE = `ISL_BLD_BUF_WORDS - `ISL_BLD_RESERVE_WORDS;
  localparam [PTR_W-1:0] LINE_LIMIT = `ISL_BLD_BUF_WORDS - `ISL_BLD_RESERVE_WORDS - `ISL_BLD_HDR_WORDS;

  // =========================================================================
  // Input stage
  // =========================================================================
  reg                    in_valid_reg;
  reg  [ `ISL_RXE_W-1:0] in_entry_reg;
  reg                    in_src_reset_reg;
  reg                    cmp_hi_gt_reg;
  reg                    cmp_hi_eq_reg;
  reg                    cmp_lo_ge_reg;
  reg                    cmp_ok_reg;
  reg  [      LEN_W-1:0] pre_snap_reg;
  reg  [     RLEN_W-1:0] pre_need_reg;
  reg  [      PTR_W-1:0] pre_keep_limit_reg;
  reg                    pre_filter_en_reg;
  reg  [`ISL_FILT_W-1:0] pre_filter_mask_reg;
  reg  [       NS_W-1:0] cfg_key_reg;
  wire [       NS_W-1:0] entry_ns;
  wire [      LEN_W-1:0] snap_clamped;
  wire [      LEN_W-1:0] snap_round;

  assign s_rx_ready   = rst_n;
  assign entry_ns     = s_rx_entry[`ISL_RXE_PAYLOAD];
  assign snap_clamped = (cfg_snap_len > `ISL_BLD_SNAP_MAX) ? `ISL_BLD_SNAP_MAX : cfg_snap_len;
  assign snap_round   = snap_clamped + 14'd7;

  // The key compare is split in halves here and joined in the next stage.
  // A START compared in the cycle of an apply is marked so that it does not
  // adopt against the old key.
  // A first-octet time far ahead of core time comes from a port time that has
  // not been acquired since a core reset. It is replaced and the record is
  // marked time-unlocked, so it cannot stall the record lane.
  reg  [`ISL_NS_W-1:0] future_bound_reg;
  reg                  future_hi_gt_reg;
  reg                  future_hi_eq_reg;
  reg                  future_lo_gt_reg;
  wire                 in_future;

  always @(posedge clk) begin
    future_bound_reg <= core_time[TW-1:FRAC_W] + `ISL_BLD_FUTURE_NS;
    future_hi_gt_reg <= entry_ns[63:32] > future_bound_reg[63:32];
    future_hi_eq_reg <= entry_ns[63:32] == future_bound_reg[63:32];
    future_lo_gt_reg <= entry_ns[31:0] > future_bound_reg[31:0];
  end

  assign in_future = future_hi_gt_reg || (future_hi_eq_reg && future_lo_gt_reg);

  // A time below the port's previous START or line event comes from a port
  // time that restarted after a port reset, and is replaced in the same way.
  // Both compares see the time that the entry ahead takes in this cycle, so
  // back-to-back items are ordered too.
  reg  [TW-1:0] last_time_reg;
  wire [TW-1:0] last_time_next;
  wire [  41:0] entry_ctrl;
  wire [TW-1:0] entry_time;
  reg           past_hi_lt_reg;
  reg           past_hi_eq_reg;
  reg           past_mid_lt_reg;
  reg           past_mid_eq_reg;
  reg           past_lo_lt_reg;
  wire          in_past;

  assign entry_ctrl = s_rx_entry[`ISL_RXE_CTRL];
  assign entry_time = {entry_ns, entry_ctrl[`ISL_RXS_FRAC]};

  always @(posedge clk) begin
    past_hi_lt_reg  <= entry_time[79:48] < last_time_next[79:48];
    past_hi_eq_reg  <= entry_time[79:48] == last_time_next[79:48];
    past_mid_lt_reg <= entry_time[47:16] < last_time_next[47:16];
    past_mid_eq_reg <= entry_time[47:16] == last_time_next[47:16];
    past_lo_lt_reg  <= entry_time[15:0] < last_time_next[15:0];
  end

  assign in_past = past_hi_lt_reg || (past_hi_eq_reg && (past_mid_lt_reg ||
                                                         (past_mid_eq_reg && past_lo_lt_reg)));

  // -------------------------------------------------------------------------
  // Replacement time
  // -------------------------------------------------------------------------
  // Core time less the pipeline allowance and the port's latency
  // compensation, floored at 0, is raised to the last item's time. The
  // subtraction and the clamp compare take a stage each, so an entry
  // presented in cycle n is given core time of cycle n-1.
  localparam [32:0] PIPE_OFFSET = {1'b0, `ISL_BLD_PIPE_NS, 16'd0};

  reg  [  32:0] repl_offset_reg;
  reg  [TW-1:0] repl_base_reg;
  reg  [TW-1:0] repl_hold_reg;
  reg           clamp_hi_lt_reg;
  reg           clamp_hi_eq_reg;
  reg           clamp_mid_lt_reg;
  reg           clamp_mid_eq_reg;
  reg           clamp_lo_lt_reg;
  wire [  32:0] repl_low;
  wire [   1:0] repl_borrow;
  wire [  48:0] core_high;
  wire [  48:0] core_high_dec1;
  wire [  48:0] core_high_dec2;
  wire [  48:0] repl_high;
  wire          repl_clamp;
  wire [TW-1:0] repl_time;

  // The high part is decremented alongside the low subtraction and picked
  // by its borrow, to keep the stage to one 32-bit subtraction.
  assign repl_low = {1'b0, core_time[31:0]} - {1'b0, repl_offset_reg[31:0]};
  assign repl_borrow = {1'b0, repl_offset_reg[32]} + {1'b0, repl_low[32]};
  assign core_high = {1'b0, core_time[TW-1:32]};
  assign core_high_dec1 = core_high - 49'd1;
  assign core_high_dec2 = core_high - 49'd2;
  assign repl_high      = (repl_borrow == 2'd0) ? core_high :
                          (repl_borrow == 2'd1) ? core_high_dec1 : core_high_dec2;

  always @(posedge clk) begin
    repl_offset_reg  <= PIPE_OFFSET + {1'b0, cfg_latcomp};
    repl_base_reg    <= repl_high[48] ? {TW{1'b0}} : {repl_high[47:0], repl_low[31:0]};
    repl_hold_reg    <= repl_base_reg;
    clamp_hi_lt_reg  <= repl_base_reg[79:48] < last_time_next[79:48];
    clamp_hi_eq_reg  <= repl_base_reg[79:48] == last_time_next[79:48];
    clamp_mid_lt_reg <= repl_base_reg[47:16] < last_time_next[47:16];
    clamp_mid_eq_reg <= repl_base_reg[47:16] == last_time_next[47:16];
    clamp_lo_lt_reg  <= repl_base_reg[15:0] < last_time_next[15:0];
  end

  assign repl_clamp = clamp_hi_lt_reg ||
      (clamp_hi_eq_reg && (clamp_mid_lt_reg || (clamp_mid_eq_reg && clamp_lo_lt_reg)));
  assign repl_time = repl_clamp ? last_time_reg : repl_hold_reg;

  always @(posedge clk) begin
    in_entry_reg        <= s_rx_entry;
    cmp_hi_gt_reg       <= entry_ns[63:32] > cfg_key_reg[63:32];
    cmp_hi_eq_reg       <= entry_ns[63:32] == cfg_key_reg[63:32];
    cmp_lo_ge_reg       <= entry_ns[31:0] >= cfg_key_reg[31:0];
    cmp_ok_reg          <= !cfg_apply;
    pre_snap_reg        <= snap_clamped;
    pre_need_reg        <= HDR_WORDS + snap_round[LEN_W-1:3];
    pre_keep_limit_reg  <= KEEP_BASE - {2'd0, pre_need_reg};
    pre_filter_en_reg   <= cfg_filter_en;
    pre_filter_mask_reg <= cfg_filter_mask;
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
  wire [       1:0] in_type;
  wire [      63:0] in_payload;
  wire [      41:0] in_ctrl;
  wire              is_start;
  wire              is_data;
  wire              is_line;
  wire [       3:0] data_nbytes;
  wire              data_last;
  wire [FRAC_W-1:0] in_frac;
  wire              in_replace;
  wire [    TW-1:0] in_time;

  assign in_type        = in_entry_reg[`ISL_RXE_TYPE];
  assign in_payload     = in_entry_reg[`ISL_RXE_PAYLOAD];
  assign in_ctrl        = in_entry_reg[`ISL_RXE_CTRL];
  assign is_start       = in_valid_reg && in_type == `ISL_RXT_START;
  assign is_data        = in_valid_reg && in_type == `ISL_RXT_DATA;
  assign is_line        = in_valid_reg && in_type == `ISL_RXT_LINE;
  assign data_nbytes    = in_ctrl[`ISL_RXD_NBYTES];
  assign data_last      = in_ctrl[`ISL_RXD_LAST];
  assign in_frac        = in_ctrl[`ISL_RXS_FRAC];
  assign in_replace     = in_future || in_past;
  assign in_time        = in_replace ? repl_time : {in_payload, in_frac};

  assign last_time_next = (is_start || is_line) ? in_time : last_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_time_reg <= {TW{1'b0}};
    end else begin
      last_time_reg <= last_time_next;
    end
  end

  // =========================================================================
  // Record state
  // =========================================================================
  reg                    open_reg;
  reg                    open_next;
  reg                    keep_reg;
  reg                    keep_next;
  reg  [      PTR_W-1:0] start_ptr_reg;
  reg  [      PTR_W-1:0] start_ptr_next;
  reg  [      PTR_W-1:0] head_ptr_reg;
  reg  [      PTR_W-1:0] head_ptr_next;
  reg  [      PTR_W-1:0] tail_ptr_reg;
  reg  [      PTR_W-1:0] tail_ptr_next;
  reg  [         TW-1:0] rec_time_reg;
  reg  [         TW-1:0] rec_time_next;
  reg  [          26:16] rec_ctrl_reg;
  reg  [          26:16] rec_ctrl_next;
  reg  [      CNT_W-1:0] rec_seq_reg;
  reg  [      CNT_W-1:0] rec_seq_next;
  reg  [      CNT_W-1:0] seq_count_reg;
  reg  [      CNT_W-1:0] seq_count_next;
  reg  [      LEN_W-1:0] snap_left_reg;
  reg  [      LEN_W-1:0] snap_left_next;
  reg  [      LEN_W-1:0] caplen_reg;
  reg  [      LEN_W-1:0] caplen_next;
  reg  [      LEN_W-1:0] wirelen_reg;
  reg  [      LEN_W-1:0] wirelen_next;
  reg  [     RLEN_W-1:0] words_reg;
  reg  [     RLEN_W-1:0] words_next;
  reg  [     IDLE_W-1:0] idle_reg;
  reg  [     IDLE_W-1:0] idle_next;

  // Configuration in effect
  reg  [      LEN_W-1:0] snap_reg;
  reg  [      LEN_W-1:0] snap_next;
  reg  [     RLEN_W-1:0] need_reg;
  reg  [     RLEN_W-1:0] need_next;
  reg                    filter_en_reg;
  reg                    filter_en_next;
  reg  [`ISL_FILT_W-1:0] filter_mask_reg;
  reg  [`ISL_FILT_W-1:0] filter_mask_next;
  reg                    cfg_pending_reg;
  reg                    cfg_pending_next;

  // Pending drop marker
  reg                    mk_pending_reg;
  reg                    mk_pending_next;
  reg  [      CNT_W-1:0] mk_records_reg;
  reg  [      CNT_W-1:0] mk_records_next;
  reg  [      CNT_W-1:0] mk_octets_reg;
  reg  [      CNT_W-1:0] mk_octets_next;
  reg  [      CNT_W-1:0] mk_first_seq_reg;
  reg  [      CNT_W-1:0] mk_first_seq_next;
  reg  [       NS_W-1:0] mk_first_ns_reg;
  reg  [       NS_W-1:0] mk_first_ns_next;
  reg  [         TW-1:0] mk_last_time_reg;
  reg  [         TW-1:0] mk_last_time_next;
  reg  [            1:0] mk_settle_reg;
  reg  [            1:0] mk_settle_next;
  reg  [           32:0] mk_span_low_reg;
  reg  [           31:0] mk_span_reg;

  // Header stage
  reg                    p2_valid_reg;
  reg                    p2_valid_next;
  reg  [          255:0] p2_header_reg;
  reg  [          255:0] p2_header_next;
  reg  [         TW-1:0] p2_time_reg;
  reg  [         TW-1:0] p2_time_next;
  reg  [         AW-1:0] p2_addr_reg;
  reg  [         AW-1:0] p2_addr_next;
  reg  [     RLEN_W-1:0] p2_len_reg;
  reg  [     RLEN_W-1:0] p2_len_next;

  // Counters
  reg  [      CNT_W-1:0] cnt_records_reg;
  reg  [      CNT_W-1:0] cnt_records_next;
  reg  [      CNT_W-1:0] cnt_drops_reg;
  reg  [      CNT_W-1:0] cnt_drops_next;
  reg  [      CNT_W-1:0] cnt_drop_oct_reg;
  reg  [      CNT_W-1:0] cnt_drop_oct_next;
  reg  [      LEN_W-1:0] drop_oct_add_reg;
  reg  [      LEN_W-1:0] drop_oct_add_next;
  reg  [      CNT_W-1:0] cnt_filtered_reg;
  reg  [      CNT_W-1:0] cnt_filtered_next;
  reg  [      CNT_W-1:0] cnt_trunc_reg;
  reg  [      CNT_W-1:0] cnt_trunc_next;

  // Descriptor queue
  reg  [         TW-1:0] dq_time_reg       [0:DQ_DEPTH-1];
  reg  [         AW-1:0] dq_addr_reg       [0:DQ_DEPTH-1];
  reg  [     RLEN_W-1:0] dq_len_reg        [0:DQ_DEPTH-1];
  reg  [       POOL-1:0] dq_mask_reg       [0:DQ_DEPTH-1];
  reg  [       POOL-1:0] dq_mask_next      [0:DQ_DEPTH-1];
  reg  [      DQ_AW-1:0] dq_read_reg;
  reg  [      DQ_AW-1:0] dq_write_reg;
  reg  [        DQ_AW:0] dq_count_reg;

  // Buffer interface
  reg                    buf_begin;
  reg                    buf_word;
  reg  [           63:0] buf_word_data;
  reg                    buf_close;
  reg                    buf_close_keep;
  reg  [         AW-1:0] buf_close_next;
  wire [       POOL-1:0] buf_pend_mask;
  wire [       POOL-1:0] buf_retired;
  wire                   buf_pool_short;

  // =========================================================================
  // Space and adoption
  // =========================================================================
  reg  [      PTR_W-1:0] keep_limit_reg;
  reg  [      PTR_W-1:0] marker_limit_reg;
  wire [      PTR_W-1:0] used_lines;
  wire                   key_reached;
  wire                   adopt;
  wire [      LEN_W-1:0] snap_use;
  wire                   desc_full;
  wire                   start_fits;
  wire                   line_fits;
  wire                   marker_fits;

  // Words from the start of the oldest unfreed line to the next free word.
  // Each space rule compares it with a limit held in a register.
  assign used_lines = head_ptr_reg - {tail_ptr_reg[PTR_W-1:3], 3'd0};

  assign key_reached = cmp_ok_reg && (cmp_hi_gt_reg || (cmp_hi_eq_reg && cmp_lo_ge_reg));
  assign adopt = is_start && cfg_pending_reg && key_reached;
  assign snap_use = adopt ? pre_snap_reg : snap_reg;
  assign desc_full = dq_count_reg + {{DQ_AW{1'b0}}, p2_valid_reg} >= DQ_DEPTH;
  assign start_fits = !mk_pending_reg && !buf_pool_short &&
      used_lines <= (adopt ? pre_keep_limit_reg : keep_limit_reg);
  assign line_fits = !mk_pending_reg && !buf_pool_short && !desc_full && used_lines <= LINE_LIMIT;
  assign marker_fits = mk_pending_reg && mk_settle_reg == 2'd0 && !buf_pool_short && !desc_full &&
      used_lines <= marker_limit_reg;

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
  // Record control
  // =========================================================================
  reg                   close_now;
  reg                   close_trunc;
  reg [ `ISL_CHK_W-1:0] close_chk;
  reg                   close_code_err;
  reg                   close_giant;
  reg                   close_runt;
  reg [`ISL_FILT_W-1:0] close_classes;
  reg                   drop_now;
  reg [         TW-1:0] drop_time;
  reg [      LEN_W-1:0] drop_octets;
  reg [      CNT_W-1:0] drop_seq;
  reg [         AW-1:0] end_addr;
  reg [      LEN_W-1:0] record_octets;
  reg [      CNT_W-1:0] marker_octets;

  always @* begin
    open_next         = open_reg;
    keep_next         = keep_reg;
    start_ptr_next    = start_ptr_reg;
    head_ptr_next     = head_ptr_reg;
    tail_ptr_next     = tail_ptr_reg;
    rec_time_next     = rec_time_reg;
    rec_ctrl_next     = rec_ctrl_reg;
    rec_seq_next      = rec_seq_reg;
    seq_count_next    = seq_count_reg;
    snap_left_next    = snap_left_reg;
    caplen_next       = caplen_reg;
    wirelen_next      = wirelen_reg;
    words_next        = words_reg;
    idle_next         = idle_reg;
    snap_next         = snap_reg;
    need_next         = need_reg;
    filter_en_next    = filter_en_reg;
    filter_mask_next  = filter_mask_reg;
    cfg_pending_next  = cfg_pending_reg;
    mk_pending_next   = mk_pending_reg;
    mk_records_next   = mk_records_reg;
    mk_octets_next    = mk_octets_reg;
    mk_first_seq_next = mk_first_seq_reg;
    mk_first_ns_next  = mk_first_ns_reg;
    mk_last_time_next = mk_last_time_reg;
    mk_settle_next    = (mk_settle_reg != 2'd0) ? mk_settle_reg - 1'b1 : 2'd0;
    p2_valid_next     = 1'b0;
    p2_header_next    = p2_header_reg;
    p2_time_next      = p2_time_reg;
    p2_addr_next      = p2_addr_reg;
    p2_len_next       = p2_len_reg;
    cnt_drops_next    = cnt_drops_reg;
    drop_oct_add_next = {LEN_W{1'b0}};
    cnt_filtered_next = cnt_filtered_reg;
    cnt_trunc_next    = cnt_trunc_reg;
    buf_begin         = 1'b0;
    buf_word          = 1'b0;
    buf_word_data     = masked_data;
    buf_close         = 1'b0;
    buf_close_keep    = 1'b0;
    buf_close_next    = start_ptr_reg[AW-1:0];
    close_now         = 1'b0;
    close_trunc       = 1'b0;
    close_chk         = in_ctrl[`ISL_RXD_CHK];
    close_code_err    = in_ctrl[`ISL_RXD_CODE_ERR];
    close_giant       = in_ctrl[`ISL_RXD_GIANT];
    close_runt        = in_ctrl[`ISL_RXD_RUNT];
    drop_now          = 1'b0;
    drop_time         = rec_time_reg;
    drop_octets       = wirelen_final;
    drop_seq          = rec_seq_reg;
    end_addr          = head_ptr_reg[AW-1:0];
    record_octets     = {words_final, 3'd0};

    // Releases from the packer
    if (s_rel_valid) begin
      tail_ptr_next = tail_ptr_reg + {2'd0, s_rel_len};
    end

    // Newly applied configuration
    if (cfg_apply) begin
      cfg_pending_next = 1'b1;
    end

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
      if (adopt) begin
        snap_next        = pre_snap_reg;
        need_next        = pre_need_reg;
        filter_en_next   = pre_filter_en_reg;
        filter_mask_next = pre_filter_mask_reg;
        cfg_pending_next = cfg_apply;
      end
      if (start_fits) begin
        buf_begin      = 1'b1;
        start_ptr_next = head_ptr_reg;
        head_ptr_next  = head_ptr_reg + HDR_STEP;
      end else begin
        drop_now    = 1'b1;
        drop_time   = in_time;
        drop_octets = {LEN_W{1'b0}};
        drop_seq    = seq_count_reg;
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
      if (data_last) begin
        close_now = 1'b1;
      end
    end

    // -------------------------------------------------------------------
    // Truncation
    // -------------------------------------------------------------------
    if (!in_valid_reg && open_reg) begin
      if (idle_reg != {IDLE_W{1'b1}}) begin
        idle_next = idle_reg + 1'b1;
      end
      if (in_src_reset_reg || idle_reg >= IDLE_LIMIT) begin
        close_now      = 1'b1;
        close_trunc    = 1'b1;
        close_chk      = `ISL_CHK_NONE;
        close_code_err = 1'b0;
        close_giant    = 1'b0;
        close_runt     = 1'b0;
      end
    end

    // -------------------------------------------------------------------
    // End of an mPacket
    // -------------------------------------------------------------------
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

    if (close_now) begin
      open_next = 1'b0;
      if (close_trunc) begin
        cnt_trunc_next = cnt_trunc_reg + 1'b1;
      end
      if (!keep_reg) begin
        mk_octets_next    = mk_octets_reg + {18'd0, wirelen_final};
        drop_oct_add_next = wirelen_final;
      end else if (filter_en_reg && (close_classes & filter_mask_reg) == {`ISL_FILT_W{1'b0}}) begin
        cnt_filtered_next = cnt_filtered_reg + 1'b1;
        buf_close         = 1'b1;
        head_ptr_next     = start_ptr_reg;
      end else if (desc_full) begin
        drop_now      = 1'b1;
        buf_close     = 1'b1;
        head_ptr_next = start_ptr_reg;
      end else begin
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
    if (is_line) begin
      if (line_fits) begin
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
      end else begin
        drop_now    = 1'b1;
        drop_time   = in_time;
        drop_octets = {LEN_W{1'b0}};
        drop_seq    = seq_count_reg;
      end
    end

    // -------------------------------------------------------------------
    // Drops and the marker
    // -------------------------------------------------------------------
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

    // The marker goes out in a cycle with no mPacket in progress, or in
    // the cycle that ends a dropped one, so that back-to-back traffic
    // cannot hold it back.
    marker_octets = mk_octets_reg;
    if (close_now && !keep_reg) begin
      marker_octets = mk_octets_next;
    end
    if (((!in_valid_reg && !open_reg) || (close_now && !keep_reg)) && marker_fits) begin
      buf_begin = 1'b1;
      buf_close = 1'b1;
      buf_close_keep = 1'b1;
      buf_close_next = head_ptr_reg[AW-1:0] + HDR_ADDR_STEP;
      head_ptr_next = head_ptr_reg + HDR_STEP;
      mk_pending_next = 1'b0;
      p2_valid_next = 1'b1;
      p2_time_next = mk_last_time_reg;
      p2_addr_next = head_ptr_reg[AW-1:0];
      p2_len_next = HDR_WORDS;
      p2_header_next = {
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

  always @* begin
    for (entry = 0; entry < DQ_DEPTH; entry = entry + 1) begin
      dq_mask_next[entry] = dq_mask_reg[entry] & ~buf_retired;
    end
    if (p2_valid_reg) begin
      dq_mask_next[dq_write_reg] = buf_pend_mask;
    end
    cnt_records_next = dq_pop ? cnt_records_reg + 1'b1 : cnt_records_reg;
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DQ_DEPTH; entry = entry + 1) begin
      dq_mask_reg[entry] <= dq_mask_next[entry];
    end
    if (p2_valid_reg) begin
      dq_time_reg[dq_write_reg] <= p2_time_reg;
      dq_addr_reg[dq_write_reg] <= p2_addr_reg;
      dq_len_reg[dq_write_reg]  <= p2_len_reg;
    end
    if (!rst_n) begin
      dq_read_reg  <= {DQ_AW{1'b0}};
      dq_write_reg <= {DQ_AW{1'b0}};
      dq_count_reg <= {(DQ_AW + 1) {1'b0}};
    end else begin
      dq_read_reg  <= dq_read_reg + {{(DQ_AW - 1) {1'b0}}, dq_pop};
      dq_write_reg <= dq_write_reg + {{(DQ_AW - 1) {1'b0}}, p2_valid_reg};
      dq_count_reg <= dq_count_reg + {{DQ_AW{1'b0}}, p2_valid_reg} - {{DQ_AW{1'b0}}, dq_pop};
    end
  end

  // =========================================================================
  // Watermark
  // =========================================================================
  assign wm_busy = dq_count_reg != {(DQ_AW + 1) {1'b0}} || p2_valid_reg || mk_pending_reg ||
                     open_reg || is_start || is_line;
  assign wm_time = (dq_count_reg != {(DQ_AW + 1) {1'b0}}) ? dq_time_reg[dq_head] :
                     p2_valid_reg ? p2_time_reg :
                     mk_pending_reg ? mk_last_time_reg :
                     open_reg ? rec_time_reg : in_time;

  // =========================================================================
  // Registers
  // =========================================================================
  always @(posedge clk) begin
    start_ptr_reg    <= start_ptr_next;
    rec_time_reg     <= rec_time_next;
    rec_ctrl_reg     <= rec_ctrl_next;
    rec_seq_reg      <= rec_seq_next;
    snap_left_reg    <= snap_left_next;
    caplen_reg       <= caplen_next;
    wirelen_reg      <= wirelen_next;
    words_reg        <= words_next;
    mk_records_reg   <= mk_records_next;
    mk_octets_reg    <= mk_octets_next;
    mk_first_seq_reg <= mk_first_seq_next;
    mk_first_ns_reg  <= mk_first_ns_next;
    mk_last_time_reg <= mk_last_time_next;
    p2_header_reg    <= p2_header_next;
    p2_time_reg      <= p2_time_next;
    p2_addr_reg      <= p2_addr_next;
    p2_len_reg       <= p2_len_next;
    if (cfg_apply) begin
      cfg_key_reg <= cfg_key;
    end
    if (!rst_n) begin
      open_reg         <= 1'b0;
      keep_reg         <= 1'b0;
      head_ptr_reg     <= {PTR_W{1'b0}};
      tail_ptr_reg     <= {PTR_W{1'b0}};
      seq_count_reg    <= {CNT_W{1'b0}};
      idle_reg         <= {IDLE_W{1'b0}};
      cfg_pending_reg  <= 1'b1;
      cfg_key_reg      <= {NS_W{1'b0}};
      snap_reg         <= pre_snap_reg;
      need_reg         <= pre_need_reg;
      filter_en_reg    <= pre_filter_en_reg;
      filter_mask_reg  <= pre_filter_mask_reg;
      keep_limit_reg   <= pre_keep_limit_reg;
      marker_limit_reg <= pre_keep_limit_reg - `ISL_BLD_RESERVE_WORDS;
      mk_pending_reg   <= 1'b0;
      mk_settle_reg    <= 2'd0;
      p2_valid_reg     <= 1'b0;
      cnt_records_reg  <= {CNT_W{1'b0}};
      cnt_drops_reg    <= {CNT_W{1'b0}};
      cnt_drop_oct_reg <= {CNT_W{1'b0}};
      drop_oct_add_reg <= {LEN_W{1'b0}};
      cnt_filtered_reg <= {CNT_W{1'b0}};
      cnt_trunc_reg    <= {CNT_W{1'b0}};
    end else begin
      open_reg         <= open_next;
      keep_reg         <= keep_next;
      head_ptr_reg     <= head_ptr_next;
      tail_ptr_reg     <= tail_ptr_next;
      seq_count_reg    <= seq_count_next;
      idle_reg         <= idle_next;
      cfg_pending_reg  <= cfg_pending_next;
      snap_reg         <= snap_next;
      need_reg         <= need_next;
      filter_en_reg    <= filter_en_next;
      filter_mask_reg  <= filter_mask_next;
      keep_limit_reg   <= KEEP_BASE - {2'd0, need_next};
      marker_limit_reg <= KEEP_BASE - `ISL_BLD_RESERVE_WORDS - {2'd0, need_next};
      mk_pending_reg   <= mk_pending_next;
      mk_settle_reg    <= mk_settle_next;
      p2_valid_reg     <= p2_valid_next;
      cnt_records_reg  <= cnt_records_next;
      cnt_drops_reg    <= cnt_drops_next;
      cnt_drop_oct_reg <= cnt_drop_oct_next;
      drop_oct_add_reg <= drop_oct_add_next;
      cnt_filtered_reg <= cnt_filtered_next;
      cnt_trunc_reg    <= cnt_trunc_next;
    end
  end

  assign counters = {
    cnt_trunc_reg, cnt_filtered_reg, cnt_drop_oct_reg, cnt_drops_reg, cnt_records_reg
  };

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
  wire unused_inputs = &{
    1'b0, in_ctrl[41:24], in_ctrl[`ISL_RXS_PREEMPT], snap_round[2:0], entry_ctrl[41:FRAC_W]
  };

endmodule
