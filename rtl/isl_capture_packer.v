// =============================================================================
// isl_capture_packer.v : record packing into staging and host buffers
// =============================================================================

`include "isl_defs.vh"
`include "isl_capture_packer.vh"

module isl_capture_packer (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [               `ISL_TIME_W-1:0] core_time,
    // configuration
    input  wire                                  cfg_capture_en,
    input  wire [                           1:0] cfg_mode,
    input  wire [                          31:0] cfg_close_timeout,
    input  wire [              `ISL_BUFSZ_W-1:0] cfg_buf_size,
    // record lane
    input  wire                                  s_item_valid,
    output wire                                  s_item_ready,
    input  wire [               `ISL_ITEM_W-1:0] s_item_kind,
    input  wire [               `ISL_PORT_W-1:0] s_item_port,
    input  wire [               `ISL_TIME_W-1:0] s_item_time,
    input  wire [           `ISL_RB_WORD_AW-1:0] s_item_addr,
    input  wire [            `ISL_REC_LEN_W-1:0] s_item_len,
    input  wire                                  s_item_late,
    // record buffers
    output wire [                `ISL_PORTS-1:0] m_rd_valid,
    input  wire [                `ISL_PORTS-1:0] m_rd_ready,
    output wire [`ISL_PORTS*`ISL_RB_LINE_AW-1:0] m_rd_addr,
    input  wire [                `ISL_PORTS-1:0] s_rd_valid,
    input  wire [ `ISL_PORTS*`ISL_RB_LINE_W-1:0] s_rd_data,
    output wire [                `ISL_PORTS-1:0] m_rel_valid,
    output wire [ `ISL_PORTS*`ISL_REC_LEN_W-1:0] m_rel_len,
    // time steps
    input  wire [              `ISL_EPOCH_W-1:0] step_epoch,
    input  wire [               `ISL_TIME_W-1:0] step_offset,
    output wire                                  step_ack,
    // trigger notices
    input  wire                                  s_trig_valid,
    input  wire [                           1:0] s_trig_seq,
    input  wire [               `ISL_TIME_W-1:0] s_trig_event_time,
    input  wire [               `ISL_TIME_W-1:0] s_trig_fire_time,
    input  wire                                  s_trig_late,
    input  wire                                  s_trig_stop,
    input  wire [                          31:0] cfg_post_count,
    // waiting notice against the record lane
    output wire                                  notice_valid,
    output wire [               `ISL_TIME_W-1:0] notice_time,
    input  wire                                  notice_passed,
    // DMA
    input  wire                                  s_stg_rd_valid,
    output wire                                  s_stg_rd_ready,
    input  wire [            `ISL_STG_PTR_W-2:0] s_stg_rd_line,
    output wire                                  m_stg_rd_valid,
    output wire [           `ISL_STG_LINE_W-1:0] m_stg_rd_data,
    output wire [            `ISL_STG_PTR_W-1:0] stg_commit_ptr,
    input  wire [            `ISL_STG_PTR_W-1:0] stg_free_ptr,
    output wire                                  m_buf_valid,
    input  wire                                  m_buf_ready,
    output wire [            `ISL_STG_PTR_W-1:0] m_buf_lines,
    output wire [          `ISL_BUF_BYTES_W-1:0] m_buf_bytes,
    output wire [                `ISL_CNT_W-1:0] m_buf_records,
    output wire [                 `ISL_NS_W-1:0] m_buf_first,
    output wire [                 `ISL_NS_W-1:0] m_buf_last,
    output wire [                           3:0] m_buf_flags,
    input  wire                                  dma_running,
    input  wire                                  dma_buf_done,
    input  wire                                  dma_error,
    output wire                                  buf_open,
    // status
    output wire [  `ISL_PK_CNT_N*`ISL_CNT_W-1:0] counters
);

  // =========================================================================
  // Widths
  // =========================================================================
  localparam TW = `ISL_TIME_W;
  localparam NSW = `ISL_NS_W;
  localparam FW = `ISL_FRAC_W;
  localparam EW = `ISL_EPOCH_W;
  localparam LENW = `ISL_REC_LEN_W;
  localparam PW = `ISL_STG_PTR_W;
  localparam POSW = PW + 3;
  localparam USEW = 18;
  localparam CW = `ISL_CNT_W;
  localparam OW = `ISL_PKOP_W;
  localparam DW = OW - `ISL_PKOP_DATA_LSB;
  localparam WORD = 64;
  localparam TAGW = `ISL_PK_BUF_TAG_W;

  localparam [LENW-1:0] MARKER_WORDS = `ISL_PK_MARKER_WORDS;

  // Planner actions
  localparam [2:0] ACT_NONE = 3'd0;
  localparam [2:0] ACT_PAD = 3'd1;
  localparam [2:0] ACT_CLOSE = 3'd2;
  localparam [2:0] ACT_MARKER = 3'd3;
  localparam [2:0] ACT_PLACE = 3'd4;
  localparam [2:0] ACT_DROP = 3'd5;

  // =========================================================================
  // Intake
  // =========================================================================
  wire            c_valid;
  wire            c_take;
  wire [     1:0] c_kind;
  wire [     1:0] c_port;
  wire [    11:0] c_addr;
  wire [LENW-1:0] c_len;
  wire            c_late;
  wire [     1:0] c_flags;
  wire [  EW-1:0] c_epoch;
  wire [  TW-1:0] c_linear;
  wire [  TW-1:0] c_aux;
  wire [  EW-1:0] c_aux_epoch;
  wire [    31:0] c_delay;
  wire [ NSW-1:0] c_delta;
  wire [  EW-1:0] epoch;
  wire [    31:0] stop_count;
  wire            trig_lost;

  isl_pk_intake u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_capture_en   (cfg_capture_en),
      .cfg_mode         (cfg_mode),
      .cfg_post_count   (cfg_post_count),
      .s_item_valid     (s_item_valid),
      .s_item_ready     (s_item_ready),
      .s_item_kind      (s_item_kind),
      .s_item_port      (s_item_port),
      .s_item_time      (s_item_time),
      .s_item_addr      (s_item_addr),
      .s_item_len       (s_item_len),
      .s_item_late      (s_item_late),
      .step_epoch       (step_epoch),
      .step_offset      (step_offset),
      .step_ack         (step_ack),
      .s_trig_valid     (s_trig_valid),
      .s_trig_seq       (s_trig_seq),
      .s_trig_event_time(s_trig_event_time),
      .s_trig_fire_time (s_trig_fire_time),
      .s_trig_late      (s_trig_late),
      .s_trig_stop      (s_trig_stop),
      .notice_valid     (notice_valid),
      .notice_time      (notice_time),
      .notice_passed    (notice_passed),
      .m_item_valid     (c_valid),
      .m_item_ready     (c_take),
      .m_item_kind      (c_kind),
      .m_item_port      (c_port),
      .m_item_addr      (c_addr),
      .m_item_len       (c_len),
      .m_item_late      (c_late),
      .m_item_flags     (c_flags),
      .m_item_epoch     (c_epoch),
      .m_item_linear    (c_linear),
      .m_item_aux       (c_aux),
      .m_item_aux_epoch (c_aux_epoch),
      .m_item_delay     (c_delay),
      .m_item_delta     (c_delta),
      .epoch            (epoch),
      .stop_count       (stop_count),
      .trig_lost        (trig_lost)
  );

  // =========================================================================
  // Planner state
  // =========================================================================
  reg [POSW-1:0] pos_reg;
  reg [USEW-1:0] used_reg;
  reg [CW-1:0] buf_records_reg;
  reg [NSW-1:0] buf_first_reg;
  reg [NSW-1:0] buf_last_reg;
  reg [CW-1:0] timer_reg;
  reg timer_expired_reg;
  reg [NSW-1:0] last_placed_reg;
  reg err_reg;
  reg stop_close_reg;
  reg [PW-1:0] free_reg;

  reg [CW-1:0] mk_count_reg;
  reg [CW-1:0] mk_octets_reg;
  reg [CW-1:0] mk_extra_count_reg;
  reg [CW-1:0] mk_extra_octets_reg;
  reg [NSW-1:0] mk_first_reg;
  reg [TW-1:0] mk_last_reg;
  reg [EW-1:0] mk_epoch_reg;
  reg [3:0] mk_source_reg;

  wire nb_full;
  wire [TAGW-1:0] open_tag;

  localparam WAITW = `ISL_PK_CLOSE_WAIT_W;
  localparam [WAITW-1:0] WAIT_LAST = `ISL_PK_CLOSE_WAIT - 1;

  reg trig_stopped_reg;
  reg close_owed_reg;
  reg [WAITW-1:0] close_wait_reg;
  reg close_stuck_reg;

  reg [CW-1:0] cnt_records_reg;
  reg [CW-1:0] cnt_drops_reg;
  reg [CW-1:0] cnt_drop_octets_reg;
  reg [CW-1:0] cnt_markers_reg;

  wire op_ready;
  wire copier_write_idle;
  wire report_done;
  wire report_valid;
  wire report_kept;
  wire [TAGW-1:0] report_tag;
  wire probe_done;
  wire probe_valid;
  wire kept_done;
  wire kept_valid;
  wire [CW-1:0] probe_records;
  wire [CW-1:0] probe_octets;
  reg [2:0] probe_count_reg;
  reg [2:0] kept_count_reg;
  wire close_pending;
  wire [PW-1:0] commit_ptr;

  // =========================================================================
  // Planner decision
  // =========================================================================
  wire [USEW-1:0] capacity = {cfg_buf_size, 9'd0};
  wire open = (used_reg != {USEW{1'b0}});
  wire run = cfg_capture_en && dma_running && !err_reg && !trig_stopped_reg;
  wire mk_pending = (mk_count_reg != {CW{1'b0}});
  wire mk_at_start = mk_pending && (mk_source_reg != `ISL_DROP_STAGING);
  wire mk_staging = mk_pending && (mk_source_reg == `ISL_DROP_STAGING);
  wire probe_busy = (probe_count_reg != 3'd0);
  wire item_step = (c_kind == `ISL_ITEM_STEP);
  wire item_marker = (c_kind != `ISL_ITEM_RECORD);
  wire [LENW-1:0] item_words = item_marker ? MARKER_WORDS : c_len;
  wire item_probe = !item_marker && (c_len == MARKER_WORDS);
  wire [13:0] item_octets = {item_words, 3'd0};
  wire [PW-1:0] alloc_line = pos_reg[POSW-1:3] + {{(PW - 1) {1'b0}}, (pos_reg[2:0] != 3'd0)};
  wire [PW-1:0] lines_used = alloc_line - free_reg;
  // One line stays free for a drop marker, and the limit of 4,095 lines keeps
  // the row being written clear of a line from the previous lap not yet freed.
  wire [      PW:0]     lines_after = {1'b0, lines_used} + {5'd0, item_words[LENW-1:3]}
                                        + {{PW{1'b0}}, (item_words[2:0] != 3'd0)}
                                        + (mk_pending ? 14'd2 : 14'd1);
  wire staging_fit = (lines_after <= `ISL_PK_STG_LIMIT);
  wire marker_admit = ({1'b0, lines_used} + 14'd2 <= `ISL_PK_STG_LIMIT);
  wire marker_line = ({1'b0, lines_used} + 14'd1 <= `ISL_PK_STG_LIMIT);
  wire too_big = ({{(USEW - LENW) {1'b0}}, item_words} > capacity);
  wire [USEW-1:0] used_item = used_reg + {{(USEW - LENW) {1'b0}}, item_words};
  wire [USEW-1:0] used_marker = used_reg + {{(USEW - LENW) {1'b0}}, MARKER_WORDS};
  wire pad_needed = (pos_reg[2:0] != 3'd0);
  wire [2:0] pad_words = 3'd0 - pos_reg[2:0];

  // Only one close is in flight to the DMA, so a close never blocks the
  // copier behind it. A record that needs a close is dropped when the close
  // table is full or the close in flight has waited too long, to keep the
  // lane moving while host memory is stopped.
  wire can_close = !nb_full && !close_owed_reg;
  wire close_blocked = nb_full || close_stuck_reg;
  // A staging marker goes into the line kept for it just before a timer
  // close, and closes a buffer that has no room left for it.
  wire marker_fits = (used_marker <= capacity);
  wire close_due = open && (stop_close_reg || timer_expired_reg || used_reg == capacity ||
                            (mk_staging && !marker_fits));
  wire timer_marker = mk_staging && timer_expired_reg && !stop_close_reg && marker_fits && marker_line &&
      can_close;
  wire [USEW-1:0] used_both = used_item + {{(USEW - LENW) {1'b0}}, MARKER_WORDS};
  wire item_needs_close = mk_pending ? (used_both > capacity) : (used_item > capacity);

  reg [2:0] action;
  reg close_flag_timer;
  reg close_flag_stop;

  always @* begin
    action           = ACT_NONE;
    close_flag_timer = 1'b0;
    close_flag_stop  = 1'b0;
    if (err_reg) begin
      if (c_valid) begin
        action = ACT_DROP;
      end
    end else if (!run) begin
      if (open && can_close) begin
        action          = pad_needed ? ACT_PAD : ACT_CLOSE;
        close_flag_stop = 1'b1;
      end else if (c_valid) begin
        action = ACT_DROP;
      end
    end else if (close_due) begin
      if (timer_marker) begin
        if (!probe_busy) begin
          action = ACT_MARKER;
        end
      end else if (can_close) begin
        action           = pad_needed ? ACT_PAD : ACT_CLOSE;
        close_flag_stop  = stop_close_reg;
        close_flag_timer = !stop_close_reg && timer_expired_reg;
      end else if (c_valid && close_blocked) begin
        action = ACT_DROP;
      end
    end else if (mk_pending && !open && (mk_at_start || marker_admit)) begin
      if (!probe_busy) begin
        action = ACT_MARKER;
      end
    end else if (c_valid) begin
      if (too_big || !staging_fit) begin
        action = ACT_DROP;
      end else if (item_needs_close && !can_close) begin
        if (close_blocked) begin
          action = ACT_DROP;
        end
      end else if (mk_pending && used_marker > capacity) begin
        action = pad_needed ? ACT_PAD : ACT_CLOSE;
      end else if (mk_pending) begin
        if (!probe_busy) begin
          action = ACT_MARKER;
        end
      end else if (used_item > capacity) begin
        action = pad_needed ? ACT_PAD : ACT_CLOSE;
      end else begin
        action = ACT_PLACE;
      end
    end
  end

  // =========================================================================
  // Operations
  // =========================================================================
  reg [WORD-1:0] word0;
  reg [WORD-1:0] word1;
  reg [WORD-1:0] word2;
  reg [WORD-1:0] word3;
  reg [  DW-1:0] op_payload;
  reg [     1:0] op_kind;
  reg [LENW-1:0] op_len;
  reg            op_valid;
  reg [ NSW-1:0] place_ns;

  always @* begin
    word0      = {WORD{1'b0}};
    word1      = {WORD{1'b0}};
    word2      = {WORD{1'b0}};
    word3      = {WORD{1'b0}};
    op_payload = {DW{1'b0}};
    op_kind    = `ISL_PKOP_SYNTH;
    op_len     = MARKER_WORDS;
    op_valid   = 1'b0;
    place_ns   = c_linear[TW-1:FW];

    case (action)
      ACT_PAD: begin
        op_valid            = 1'b1;
        op_len              = {{(LENW - 3) {1'b0}}, pad_words};
        word0[`ISL_H0_LEN]  = {10'd0, pad_words, 3'd0};
        word0[`ISL_H0_TYPE] = `ISL_REC_PAD;
      end
      ACT_CLOSE: begin
        op_valid                      = 1'b1;
        op_kind                       = `ISL_PKOP_CLOSE;
        op_payload[`ISL_PKCL_LINES]   = used_reg[USEW-1:3];
        op_payload[`ISL_PKCL_RECORDS] = buf_records_reg;
        op_payload[`ISL_PKCL_FIRST]   = buf_first_reg;
        op_payload[`ISL_PKCL_LAST]    = buf_last_reg;
        op_payload[`ISL_PKCL_FLAGS]   = {2'b00, close_flag_stop, close_flag_timer};
      end
      ACT_MARKER: begin
        op_valid = 1'b1;
        place_ns = mk_last_reg[TW-1:FW];
        word0[`ISL_H0_LEN] = `ISL_PK_MARKER_OCTETS;
        word0[`ISL_H0_TYPE] = `ISL_REC_DROP;
        word0[`ISL_H0_EPOCH] = mk_epoch_reg;
        word0[`ISL_H0_SOURCE] = mk_source_reg;
        word0[`ISL_H0_FRAC] = mk_last_reg[FW-1:0];
        word1 = mk_last_reg[TW-1:FW];
        word2 = {mk_octets_reg + mk_extra_octets_reg, mk_count_reg + mk_extra_count_reg};
        word3 = mk_first_reg;
      end
      ACT_PLACE: begin
        op_valid = 1'b1;
        if (item_step) begin
          word0[`ISL_H0_LEN]   = `ISL_PK_MARKER_OCTETS;
          word0[`ISL_H0_TYPE]  = `ISL_REC_STEP;
          word0[`ISL_H0_EPOCH] = c_epoch;
          word0[`ISL_H0_FRAC]  = c_linear[FW-1:0];
          word1                = c_linear[TW-1:FW];
          word2                = c_delta;
        end else if (c_kind == `ISL_PK_ITEM_TRIGGER) begin
          word0[`ISL_H0_LEN]       = `ISL_PK_MARKER_OCTETS;
          word0[`ISL_H0_TYPE]      = `ISL_REC_TRIGGER;
          word0[`ISL_H0_PORT]      = c_port;
          word0[`ISL_H0_EPOCH]     = c_epoch;
          word0[`ISL_H0_LATE]      = c_late;
          word0[`ISL_H0_FRAC]      = c_linear[FW-1:0];
          word1                    = c_linear[TW-1:FW];
          word2                    = c_aux[TW-1:FW];
          word3[`ISL_PK_TR3_FLAGS] = c_flags;
          word3[`ISL_PK_TR3_EPOCH] = c_aux_epoch;
          word3[`ISL_PK_TR3_FRAC]  = c_aux[FW-1:0];
          word3[`ISL_PK_TR3_DELAY] = c_delay;
        end else if (c_kind == `ISL_PK_ITEM_STOPPED) begin
          word0[`ISL_H0_LEN]       = `ISL_PK_MARKER_OCTETS;
          word0[`ISL_H0_TYPE]      = `ISL_REC_STOPPED;
          word0[`ISL_H0_PORT]      = c_port;
          word0[`ISL_H0_EPOCH]     = c_epoch;
          word0[`ISL_H0_FRAC]      = c_linear[FW-1:0];
          word1                    = c_linear[TW-1:FW];
          word2[`ISL_PK_ST2_COUNT] = stop_count;
          word2[`ISL_PK_ST2_EPOCH] = c_aux_epoch;
          word3                    = c_aux[TW-1:FW];
        end else begin
          op_kind                     = `ISL_PKOP_COPY;
          op_len                      = c_len;
          op_payload[`ISL_PKCP_NS]    = c_linear[TW-1:FW];
          op_payload[`ISL_PKCP_FRAC]  = c_linear[FW-1:0];
          op_payload[`ISL_PKCP_EPOCH] = c_epoch;
          op_payload[`ISL_PKCP_LATE]  = c_late;
          op_payload[`ISL_PKCP_PROBE] = item_probe;
          op_payload[`ISL_PKCP_TAG]   = open_tag;
        end
      end
      ACT_DROP: begin
        op_valid                    = !item_marker;
        op_kind                     = `ISL_PKOP_DROP;
        op_len                      = c_len;
        op_payload[`ISL_PKDR_PROBE] = item_probe;
      end
      default: begin
      end
    endcase

    if (op_kind == `ISL_PKOP_SYNTH) begin
      op_payload[4*WORD-1:0] = {word3, word2, word1, word0};
    end
  end

  wire          err_start;
  wire          op_push = op_valid && op_ready && !err_start;
  wire          act_go = op_push || (action == ACT_DROP && item_marker && !err_start);
  wire          close_go = act_go && (action == ACT_CLOSE);
  wire [OW-1:0] op_data = {op_payload, op_len, c_addr, c_port, op_kind};

  assign c_take = act_go && (action == ACT_PLACE || action == ACT_DROP);

  // =========================================================================
  // Error recovery
  // =========================================================================
  wire err_any;
  wire [CW-1:0] err_records;
  wire [CW-1:0] err_octets;
  wire [CW-1:0] err_new_records;
  wire [CW-1:0] err_new_octets;
  wire err_outstanding;
  wire [NSW-1:0] closed_first;
  wire [NSW-1:0] err_first = err_outstanding ? closed_first : buf_first_reg;

  // A placed drop marker weighs what it counts, every other record one
  // record of its own octets.
  wire place_go = act_go && (action == ACT_MARKER || action == ACT_PLACE);
  wire [CW-1:0] marker_records = mk_count_reg + mk_extra_count_reg;
  wire [CW-1:0] marker_octets = mk_octets_reg + mk_extra_octets_reg;

  // Counts of a placed builder marker go to its buffer, or after an error to
  // the DMA error marker, as its buffer is lost by then.
  wire kept_lost = kept_valid && (err_reg || err_start);

  isl_pk_ledger u_ledger (
      .clk                 (clk),
      .rst_n               (rst_n),
      .place_valid         (place_go),
      .place_own           (action == ACT_MARKER),
      .place_marker_records(marker_records),
      .place_marker_octets (marker_octets),
      .place_item_octets   ({{(CW - 14) {1'b0}}, item_octets}),
      .close_valid         (close_go),
      .close_first         (buf_first_reg),
      .s_kept_valid        (kept_valid && !kept_lost),
      .s_kept_tag          (report_tag),
      .s_kept_records      (probe_records),
      .s_kept_octets       (probe_octets),
      .dma_buf_done        (dma_buf_done),
      .error_start         (err_start),
      .open_tag            (open_tag),
      .full                (nb_full),
      .lost_any            (err_any),
      .lost_records        (err_records),
      .lost_octets         (err_octets),
      .lost_new_records    (err_new_records),
      .lost_new_octets     (err_new_octets),
      .lost_closed         (err_outstanding),
      .lost_first          (closed_first)
  );

  assign err_start = dma_error && !err_reg;
  wire recovered = err_reg && copier_write_idle && !close_pending && (stg_free_ptr == commit_ptr) &&
      (kept_count_reg == 3'd0);

  // Close in flight to the DMA, from its decision until the DMA takes it
  wire close_gone = (m_buf_valid && m_buf_ready) || recovered;
  wire owed_next = close_go || (close_owed_reg && !close_gone);

  // =========================================================================
  // Planner update
  // =========================================================================
  wire [CW-1:0] drop_octets = {{(CW - 14) {1'b0}}, item_octets};
  wire [3:0] drop_source = err_reg ?
  `ISL_DROP_DMA_ERROR
  : (!run ? `ISL_DROP_STOPPED : `ISL_DROP_STAGING);

  function [3:0] merge_source;
    input [3:0] older;
    input [3:0] newer;
    begin
      if (older == `ISL_DROP_DMA_ERROR || newer == `ISL_DROP_DMA_ERROR) begin
        merge_source = `ISL_DROP_DMA_ERROR;
      end else if (older == `ISL_DROP_STOPPED || newer == `ISL_DROP_STOPPED) begin
        merge_source = `ISL_DROP_STOPPED;
      end else begin
        merge_source = newer;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg             <= {POSW{1'b0}};
      used_reg            <= {USEW{1'b0}};
      buf_records_reg     <= {CW{1'b0}};
      timer_reg           <= {CW{1'b0}};
      timer_expired_reg   <= 1'b0;
      err_reg             <= 1'b0;
      stop_close_reg      <= 1'b0;
      free_reg            <= {PW{1'b0}};
      mk_count_reg        <= {CW{1'b0}};
      mk_octets_reg       <= {CW{1'b0}};
      mk_extra_count_reg  <= {CW{1'b0}};
      mk_extra_octets_reg <= {CW{1'b0}};
      probe_count_reg     <= 3'd0;
      kept_count_reg      <= 3'd0;
      mk_source_reg       <= `ISL_DROP_STAGING;
      close_owed_reg      <= 1'b0;
      close_wait_reg      <= {WAITW{1'b0}};
      close_stuck_reg     <= 1'b0;
      trig_stopped_reg    <= 1'b0;
      cnt_records_reg     <= {CW{1'b0}};
      cnt_markers_reg     <= {CW{1'b0}};
    end else begin
      free_reg <= stg_free_ptr;

      // Dropped builder markers add what they count once the copier has read
      // them, and no marker is placed until then.
      probe_count_reg <= probe_count_reg + {2'b00, act_go && action == ACT_DROP && item_probe}
                         - {2'b00, probe_done};
      kept_count_reg <= kept_count_reg + {2'b00, act_go && action == ACT_PLACE && item_probe}
                        - {2'b00, kept_done};
      if (act_go && action == ACT_MARKER) begin
        mk_extra_count_reg  <= {CW{1'b0}};
        mk_extra_octets_reg <= {CW{1'b0}};
      end else if (probe_valid || kept_lost) begin
        mk_extra_count_reg  <= mk_extra_count_reg + probe_records;
        mk_extra_octets_reg <= mk_extra_octets_reg + probe_octets;
      end

      // a decided STOPPED marker stops capture until the enable is cleared
      if (!cfg_capture_en) begin
        trig_stopped_reg <= 1'b0;
      end else if (c_take && c_kind == `ISL_PK_ITEM_STOPPED) begin
        trig_stopped_reg <= 1'b1;
      end

      close_owed_reg <= owed_next;
      if (!close_owed_reg) begin
        close_wait_reg  <= {WAITW{1'b0}};
        close_stuck_reg <= 1'b0;
      end else if (!close_stuck_reg) begin
        close_wait_reg  <= close_wait_reg + 1'b1;
        close_stuck_reg <= (close_wait_reg == WAIT_LAST);
      end

      // close timer
      if (!open) begin
        timer_reg         <= {CW{1'b0}};
        timer_expired_reg <= 1'b0;
      end else begin
        timer_reg <= timer_reg + 1'b1;
        timer_expired_reg <= (cfg_close_timeout != {CW{1'b0}}) && (timer_reg >= cfg_close_timeout);
      end

      // A stop can end before its close gets into a full operation queue,
      // so the close stays owed until it is queued.
      if (err_start || close_go) begin
        stop_close_reg <= 1'b0;
      end else if (!run && !err_reg && open) begin
        stop_close_reg <= 1'b1;
      end

      if (err_start) begin
        // everything not done is lost
        err_reg         <= 1'b1;
        used_reg        <= {USEW{1'b0}};
        buf_records_reg <= {CW{1'b0}};
        if (err_any) begin
          mk_count_reg  <= mk_count_reg + err_records;
          mk_octets_reg <= mk_octets_reg + err_octets;
          mk_source_reg <= `ISL_DROP_DMA_ERROR;
          mk_epoch_reg  <= epoch;
          if (err_outstanding || open) begin
            mk_first_reg <= err_first;
          end
          if (!mk_pending) begin
            mk_last_reg <= {last_placed_reg, {FW{1'b0}}};
          end
        end
      end else begin
        if (recovered) begin
          err_reg <= 1'b0;
          pos_reg <= {commit_ptr, 3'd0};
        end

        if (act_go) begin
          case (action)
            ACT_PAD: begin
              pos_reg  <= pos_reg + {{(POSW - 3) {1'b0}}, pad_words};
              used_reg <= used_reg + {{(USEW - 3) {1'b0}}, pad_words};
            end
            ACT_CLOSE: begin
              used_reg        <= {USEW{1'b0}};
              buf_records_reg <= {CW{1'b0}};
            end
            ACT_MARKER, ACT_PLACE: begin
              pos_reg         <= pos_reg + {{(POSW - LENW) {1'b0}},
                                                          (action == ACT_MARKER) ? MARKER_WORDS : item_words};
              used_reg <= (action == ACT_MARKER) ? used_marker : used_item;
              buf_records_reg <= buf_records_reg + 1'b1;
              if (!open) begin
                buf_first_reg <= place_ns;
              end
              buf_last_reg    <= place_ns;
              last_placed_reg <= place_ns;
              cnt_records_reg <= cnt_records_reg + 1'b1;
              if (action == ACT_MARKER || item_marker) begin
                cnt_markers_reg <= cnt_markers_reg + 1'b1;
              end
              if (action == ACT_MARKER) begin
                mk_count_reg  <= {CW{1'b0}};
                mk_octets_reg <= {CW{1'b0}};
                mk_source_reg <= `ISL_DROP_STAGING;
              end
            end
            ACT_DROP: begin
              mk_count_reg  <= mk_count_reg + 1'b1;
              mk_octets_reg <= mk_octets_reg + drop_octets;
              mk_source_reg <= mk_pending ? merge_source(mk_source_reg, drop_source) : drop_source;
              mk_last_reg   <= c_linear;
              mk_epoch_reg  <= c_epoch;
              if (!mk_pending) begin
                mk_first_reg <= c_linear[TW-1:FW];
              end
            end
            default: begin
            end
          endcase
        end

        // a pending staging marker takes the stop source
        if (!run && !err_reg && mk_pending && !(act_go && action == ACT_DROP)) begin
          mk_source_reg <= merge_source(mk_source_reg, `ISL_DROP_STOPPED);
        end
      end
    end
  end

  // =========================================================================
  // Drop counters
  // =========================================================================
  // The records that the packer's own markers count are in the drop
  // counters already, so an error adds only the rest of what it loses.
  wire drop_counted = act_go && action == ACT_DROP;
  // An error that loses no record loses no octets, and no drop is decided
  // in its cycle.
  wire [CW-1:0] drops_add = err_start ? err_new_records : {{(CW - 1) {1'b0}}, drop_counted};
  wire [CW-1:0] drop_octets_add = err_start ? err_new_octets : (drop_counted ? drop_octets : {CW{1'b0}});

  // The increments are registered before they are added, which keeps the
  // queue and error logic that forms them out of the counter's carry path.
  reg [CW-1:0] drops_inc_reg;
  reg [CW-1:0] drop_octets_inc_reg;
  reg trig_lost_reg;
  reg [CW-1:0] probe_drops_reg;
  reg [CW-1:0] probe_drop_octets_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drops_inc_reg         <= {CW{1'b0}};
      drop_octets_inc_reg   <= {CW{1'b0}};
      trig_lost_reg         <= 1'b0;
      probe_drops_reg       <= {CW{1'b0}};
      probe_drop_octets_reg <= {CW{1'b0}};
      cnt_drops_reg         <= {CW{1'b0}};
      cnt_drop_octets_reg   <= {CW{1'b0}};
    end else begin
      drops_inc_reg <= drops_add;
      drop_octets_inc_reg <= drop_octets_add;
      trig_lost_reg <= trig_lost;
      probe_drops_reg <= (probe_valid || kept_lost) ? probe_records : {CW{1'b0}};
      probe_drop_octets_reg <= (probe_valid || kept_lost) ? probe_octets : {CW{1'b0}};
      cnt_drops_reg         <= cnt_drops_reg + drops_inc_reg + probe_drops_reg
                               + {{(CW - 1) {1'b0}}, trig_lost_reg};
      cnt_drop_octets_reg   <= cnt_drop_octets_reg + drop_octets_inc_reg + probe_drop_octets_reg
                               + (trig_lost_reg ? `ISL_PK_MARKER_OCTETS : {CW{1'b0}});
    end
  end

  // =========================================================================
  // Copier and staging
  // =========================================================================
  wire                       line_valid;
  wire                       line_ready;
  wire [`ISL_STG_LINE_W-1:0] line_data;
  wire                       line_end;

  isl_record_copier u_copier (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_op_valid     (op_valid && !err_start),
      .s_op_ready     (op_ready),
      .s_op_data      (op_data),
      .close_discard  (err_reg),
      .restart        (recovered),
      .write_idle     (copier_write_idle),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_addr      (m_rd_addr),
      .s_rd_valid     (s_rd_valid),
      .s_rd_data      (s_rd_data),
      .m_rel_valid    (m_rel_valid),
      .m_rel_len      (m_rel_len),
      .m_probe_done   (report_done),
      .m_probe_valid  (report_valid),
      .m_probe_kept   (report_kept),
      .m_probe_tag    (report_tag),
      .m_probe_records(probe_records),
      .m_probe_octets (probe_octets),
      .m_line_valid   (line_valid),
      .m_line_ready   (line_ready),
      .m_line_data    (line_data),
      .m_line_end     (line_end),
      .m_buf_valid    (m_buf_valid),
      .m_buf_ready    (m_buf_ready),
      .m_buf_lines    (m_buf_lines),
      .m_buf_bytes    (m_buf_bytes),
      .m_buf_records  (m_buf_records),
      .m_buf_first    (m_buf_first),
      .m_buf_last     (m_buf_last),
      .m_buf_flags    (m_buf_flags)
  );

  assign close_pending = m_buf_valid;
  assign probe_done    = report_done && !report_kept;
  assign probe_valid   = report_valid && !report_kept;
  assign kept_done     = report_done && report_kept;
  assign kept_valid    = report_valid && report_kept;

  isl_staging u_staging (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_line_valid  (line_valid),
      .s_line_ready  (line_ready),
      .s_line_data   (line_data),
      .s_line_end    (line_end),
      .restart       (recovered),
      .restart_line  (commit_ptr),
      .close_pending (close_pending),
      .commit_freeze (err_reg),
      .s_stg_rd_valid(s_stg_rd_valid),
      .s_stg_rd_ready(s_stg_rd_ready),
      .s_stg_rd_line (s_stg_rd_line),
      .m_stg_rd_valid(m_stg_rd_valid),
      .m_stg_rd_data (m_stg_rd_data),
      .stg_commit_ptr(commit_ptr)
  );

  assign stg_commit_ptr = commit_ptr;

  // Record times come with the lane items.
  wire unused_inputs = &{1'b0, core_time};

  // =========================================================================
  // Open buffer toward the DMA
  // =========================================================================
  // The flag is loaded from the next state of used_reg and close_owed_reg,
  // not from the registers, so it rises with the first placed record and
  // falls with the close handshake, with no cycle of lag. It drives the port
  // straight from the flop because the DMA is laid out as a separate unit.
  reg  buf_open_reg;

  wire fill_go = act_go && (action == ACT_PAD || action == ACT_MARKER || action == ACT_PLACE);
  wire open_next = !err_start && (fill_go || (open && !close_go));

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_open_reg <= 1'b0;
    end else begin
      buf_open_reg <= open_next || owed_next;
    end
  end

  assign buf_open = buf_open_reg;

  // =========================================================================
  // Status
  // =========================================================================
  assign counters[`ISL_PK_CNT_RECORDS*CW+:CW]  = cnt_records_reg;
  assign counters[`ISL_PK_CNT_DROPS*CW+:CW]    = cnt_drops_reg;
  assign counters[`ISL_PK_CNT_DROP_OCT*CW+:CW] = cnt_drop_octets_reg;
  assign counters[`ISL_PK_CNT_MARKERS*CW+:CW]  = cnt_markers_reg;

endmodule
