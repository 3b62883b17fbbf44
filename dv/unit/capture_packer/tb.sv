// =============================================================================
// tb.sv : capture packer unit testbench
// =============================================================================

`timescale 1ns / 1ps
`include "isl_defs.vh"

module tb;

    // =========================================================================
    // Constants
    // =========================================================================
    localparam P = `ISL_PORTS;
    localparam TW = `ISL_TIME_W;
    localparam RB_WORDS = 4096;
    localparam MIN_CHECKS = 20000;
    localparam CLOSE_TABLE = 64;
    localparam CLOSE_WAIT = 512;
    localparam NOTICE_QUEUE = 8;
    localparam WATCHDOG = 2000000;
    localparam T_PAD = 4'd15;
    localparam T_DROP = 4'd2;
    localparam T_STEP = 4'd3;
    localparam SRC_STAGING = 4'd1;
    localparam SRC_DMA_ERR = 4'd2;
    localparam SRC_STOPPED = 4'd3;

    // =========================================================================
    // Clock, reset and DUT signals
    // =========================================================================
    reg                          clk = 1'b0;
    reg                          rst_n = 1'b0;
    reg  [               TW-1:0] core_time = '0;
    reg                          cfg_capture_en = 1'b1;
    reg  [                  1:0] cfg_mode = 2'd0;
    reg  [                 31:0] cfg_close_timeout = 32'd0;
    reg  [     `ISL_BUFSZ_W-1:0] cfg_buf_size = 9'd1;

    reg                          item_valid = 1'b0;
    wire                         item_ready;
    reg  [                  1:0] item_kind = '0;
    reg  [                  1:0] item_port = '0;
    reg  [               TW-1:0] item_time = '0;
    reg  [                 11:0] item_addr = '0;
    reg  [                 10:0] item_len = '0;
    reg                          item_late = 1'b0;

    wire [                P-1:0] rd_valid;
    reg  [                P-1:0] rd_ready = '0;
    wire [P*`ISL_RB_LINE_AW-1:0] rd_addr;
    reg  [                P-1:0] rdata_valid = '0;
    reg  [ P*`ISL_RB_LINE_W-1:0] rdata = '0;
    wire [                P-1:0] rel_valid;
    wire [ P*`ISL_REC_LEN_W-1:0] rel_len;

    reg  [                  3:0] step_epoch = '0;
    reg  [               TW-1:0] step_offset = '0;
    wire                         step_ack;

    reg                          stg_rd_valid = 1'b0;
    wire                         stg_rd_ready;
    reg  [                 11:0] stg_rd_line = '0;
    wire                         stg_rdata_valid;
    wire [                511:0] stg_rdata;
    wire [                 12:0] stg_commit_ptr;
    reg  [                 12:0] stg_free_ptr = '0;

    wire                         buf_valid;
    reg                          buf_ready = 1'b0;
    wire [                 12:0] buf_lines;
    wire [                 20:0] buf_bytes;
    wire [                 31:0] buf_records;
    wire [                 63:0] buf_first;
    wire [                 63:0] buf_last;
    wire [                  3:0] buf_flags;

    reg                          trig_valid = 1'b0;
    reg  [                  1:0] trig_seq = '0;
    reg  [               TW-1:0] trig_event_time = '0;
    reg  [               TW-1:0] trig_fire_time = '0;
    reg                          trig_late = 1'b0;
    reg                          trig_stop = 1'b0;
    reg  [                 31:0] post_count = '0;
    wire                         notice_valid;
    wire [               TW-1:0] notice_time;
    reg                          notice_passed = 1'b0;

    reg                          dma_running = 1'b1;
    reg                          dma_buf_done = 1'b0;
    reg                          dma_error = 1'b0;
    wire                         buf_open;
    wire [ `ISL_PK_CNT_N*32-1:0] counters;

    always #1.28 clk = !clk;

    isl_capture_packer dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .core_time        (core_time),
        .cfg_capture_en   (cfg_capture_en),
        .cfg_mode         (cfg_mode),
        .cfg_close_timeout(cfg_close_timeout),
        .cfg_buf_size     (cfg_buf_size),
        .s_item_valid     (item_valid),
        .s_item_ready     (item_ready),
        .s_item_kind      (item_kind),
        .s_item_port      (item_port),
        .s_item_time      (item_time),
        .s_item_addr      (item_addr),
        .s_item_len       (item_len),
        .s_item_late      (item_late),
        .m_rd_valid       (rd_valid),
        .m_rd_ready       (rd_ready),
        .m_rd_addr        (rd_addr),
        .s_rd_valid       (rdata_valid),
        .s_rd_data        (rdata),
        .m_rel_valid      (rel_valid),
        .m_rel_len        (rel_len),
        .step_epoch       (step_epoch),
        .step_offset      (step_offset),
        .step_ack         (step_ack),
        .s_trig_valid     (trig_valid),
        .s_trig_seq       (trig_seq),
        .s_trig_event_time(trig_event_time),
        .s_trig_fire_time (trig_fire_time),
        .s_trig_late      (trig_late),
        .s_trig_stop      (trig_stop),
        .cfg_post_count   (post_count),
        .notice_valid     (notice_valid),
        .notice_time      (notice_time),
        .notice_passed    (notice_passed),
        .s_stg_rd_valid   (stg_rd_valid),
        .s_stg_rd_ready   (stg_rd_ready),
        .s_stg_rd_line    (stg_rd_line),
        .m_stg_rd_valid   (stg_rdata_valid),
        .m_stg_rd_data    (stg_rdata),
        .stg_commit_ptr   (stg_commit_ptr),
        .stg_free_ptr     (stg_free_ptr),
        .m_buf_valid      (buf_valid),
        .m_buf_ready      (buf_ready),
        .m_buf_lines      (buf_lines),
        .m_buf_bytes      (buf_bytes),
        .m_buf_records    (buf_records),
        .m_buf_first      (buf_first),
        .m_buf_last       (buf_last),
        .m_buf_flags      (buf_flags),
        .dma_running      (dma_running),
        .dma_buf_done     (dma_buf_done),
        .dma_error        (dma_error),
        .buf_open         (buf_open),
        .counters         (counters)
    );

    // =========================================================================
    // Check bookkeeping
    // =========================================================================
    longint unsigned cycle = 0;
    longint unsigned checks = 0;
    int              errors = 0;
    longint unsigned last_progress = 0;

    task automatic fail(input string what);
        errors++;
        $display("ERROR %0t: %s", $time, what);
        if (errors > 20) $fatal(1, "too many mismatches");
    endtask

    always @(posedge clk) begin
        cycle <= cycle + 1;
        core_time <= core_time + {64'd2, 16'h8F5C};
        if (cycle - last_progress > 200000) $fatal(1, "watchdog: no progress for 200000 cycles");
        if (cycle > WATCHDOG) $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG);
    end

    // =========================================================================
    // Reference model
    // =========================================================================
    // The model follows the host buffer rules: it places every record in the
    // order of the lane and predicts the word stream and the buffer closes.
    typedef struct {
        int unsigned     lines;
        int unsigned     records;
        longint unsigned first;
        longint unsigned last;
        bit [3:0]        flags;
    } close_t;

    // What a DMA error counts for a buffer: drop markers weigh what they
    // count, and the packer's own markers are kept apart because their
    // records are in PK_DROPS already.
    typedef struct {
        int unsigned     records;
        int unsigned     octets;
        int unsigned     own_records;
        int unsigned     own_octets;
        int unsigned     builder_markers;
        int unsigned     own_markers;
        longint unsigned first;
    } open_buf_t;

    bit              [  63:0] exp_words            [$];
    close_t                   exp_closes           [$];
    open_buf_t                m_done_q             [$];
    int unsigned              m_used;
    int unsigned              m_wpos;
    longint unsigned          m_abs_pos;
    int unsigned              m_buf_recs;
    int unsigned              m_buf_octs;
    int unsigned              m_buf_own_recs;
    int unsigned              m_buf_own_octs;
    int unsigned              m_buf_weight_recs;
    int unsigned              m_buf_builder_markers;
    int unsigned              m_buf_own_markers;
    int unsigned              m_lost_builder_markers = 0;
    int unsigned              m_lost_own_markers = 0;
    longint unsigned          m_buf_first;
    longint unsigned          m_buf_last;
    int unsigned              mk_count;
    int unsigned              mk_octets;
    longint unsigned          mk_first;
    bit              [TW-1:0] mk_last;
    bit              [   3:0] mk_epoch;
    bit              [   3:0] mk_src;
    bit              [   3:0] m_epoch;
    bit              [TW-1:0] m_offset;
    bit                       m_run;
    bit                       m_err;
    bit                       m_stg_check;
    longint unsigned          m_free_line;
    int unsigned              m_cnt_records;
    int unsigned              m_cnt_drops;
    int unsigned              m_cnt_drop_oct;
    int unsigned              m_cnt_markers;
    int unsigned              m_cap;
    int unsigned              m_builder_markers_dropped = 0;
    longint unsigned          last_closed_time;
    bit                       m_close_frozen;
    bit                       m_close_held;
    longint unsigned          lines_freed_base = 0;

    function automatic void model_reset();
        exp_words.delete();
        exp_closes.delete();
        m_done_q.delete();
        m_used = 0;
        m_wpos = 0;
        m_abs_pos = 0;
        m_buf_recs = 0;
        m_buf_octs = 0;
        m_buf_own_recs = 0;
        m_buf_own_octs = 0;
        m_buf_weight_recs = 0;
        m_buf_builder_markers = 0;
        m_buf_own_markers = 0;
        mk_count = 0;
        mk_octets = 0;
        mk_src = SRC_STAGING;
        m_epoch = 0;
        m_offset = '0;
        m_run = 1;
        m_err = 0;
        m_stg_check = 0;
        m_cnt_records = 0;
        m_cnt_drops = 0;
        m_cnt_drop_oct = 0;
        m_cnt_markers = 0;
        m_close_frozen = 0;
        m_close_held = 0;
        model_trig_reset();
    endfunction

    // A close cannot be made while the close table is full, or while the DMA
    // takes no close and one is already waiting for it.
    function automatic bit close_blocked();
        return m_done_q.size() >= CLOSE_TABLE || (m_close_frozen && m_close_held);
    endfunction

    function automatic void put_word(input bit [63:0] w);
        exp_words.push_back(w);
        m_wpos++;
        m_abs_pos++;
        m_used++;
    endfunction

    function automatic void model_close(input bit [3:0] flags);
        close_t    c;
        open_buf_t b;
        int        n;
        if (m_used == 0) return;
        if (m_wpos % 8 != 0) begin
            n = 8 - m_wpos % 8;
            put_word({44'd0, T_PAD, 16'(n * 8)});
            repeat (n - 1) put_word(64'd0);
        end
        m_closes_made++;
        c.lines   = m_used / 8;
        c.records = m_buf_recs;
        c.first   = m_buf_first;
        c.last    = m_buf_last;
        c.flags   = flags;
        exp_closes.push_back(c);
        b.records     = m_buf_weight_recs;
        b.octets      = m_buf_octs;
        b.own_records = m_buf_own_recs;
        b.own_octets  = m_buf_own_octs;
        b.builder_markers = m_buf_builder_markers;
        b.own_markers = m_buf_own_markers;
        b.first       = m_buf_first;
        m_done_q.push_back(b);
        if (m_close_frozen) m_close_held = 1;
        m_used            = 0;
        m_buf_recs        = 0;
        m_buf_octs        = 0;
        m_buf_own_recs    = 0;
        m_buf_own_octs    = 0;
        m_buf_weight_recs = 0;
        m_buf_builder_markers = 0;
        m_buf_own_markers = 0;
    endfunction

    // weight_recs and weight_octs: what a DMA error counts for the record
    function automatic void count_record(input longint unsigned t, input int unsigned weight_recs,
                                         input int unsigned weight_octs, input bit own = 0,
                                         input bit builder = 0);
        if (m_buf_recs == 0) m_buf_first = t;
        m_buf_last = t;
        m_buf_recs++;
        m_buf_weight_recs += weight_recs;
        m_buf_octs += weight_octs;
        if (own) begin
            m_buf_own_recs += weight_recs;
            m_buf_own_octs += weight_octs;
        end
        if (own) m_buf_own_markers++;
        if (builder) m_buf_builder_markers++;
        m_cnt_records++;
    endfunction

    function automatic void model_marker();
        if (m_used + 4 > m_cap) model_close(4'd0);
        put_word({mk_last[15:0], 16'd0, mk_src, 2'd0, mk_epoch, 2'd0, T_DROP, 16'd32});
        put_word(mk_last[79:16]);
        put_word({mk_octets, mk_count});
        put_word(mk_first);
        count_record(mk_last[79:16], mk_count, mk_octets, 1);
        m_cnt_markers++;
        mk_count  = 0;
        mk_octets = 0;
        mk_src    = SRC_STAGING;
        if (m_used == m_cap && !close_blocked()) model_close(4'd0);
    endfunction

    function automatic bit [3:0] merge_src(input bit [3:0] a, input bit [3:0] b);
        if (a == SRC_DMA_ERR || b == SRC_DMA_ERR) return SRC_DMA_ERR;
        if (a == SRC_STOPPED || b == SRC_STOPPED) return SRC_STOPPED;
        return b;
    endfunction

    // A dropped builder drop marker counts as what it counts itself.
    function automatic void model_drop(input bit [TW-1:0] lin, input bit [3:0] ep,
                                       input int unsigned words, input bit [3:0] src,
                                       input bit [63:0] w0 = '0, input bit [63:0] w2 = '0);
        int unsigned n_rec;
        int unsigned n_oct;
        n_rec = 1;
        n_oct = words * 8;
        if (words == 4 && w0[19:16] == T_DROP && w0[31:28] == 4'd0) begin
            n_rec = w2[31:0];
            n_oct = w2[63:32];
            m_builder_markers_dropped++;
        end
        if (mk_count == 0) begin
            mk_first = lin[79:16];
            mk_src   = src;
        end else begin
            mk_src = merge_src(mk_src, src);
        end
        mk_count += n_rec;
        mk_octets += n_oct;
        mk_last  = lin;
        mk_epoch = ep;
        m_cnt_drops += n_rec;
        m_cnt_drop_oct += n_oct;
        model_marker_rules();
    endfunction

    function automatic bit staging_fits(input int unsigned words);
        longint unsigned used_lines;
        if (!m_stg_check) return 1;
        used_lines = (m_abs_pos + 7) / 8 - m_free_line;
        return used_lines + (words + 7) / 8 + 1 + (mk_count != 0) <= 4095;
    endfunction

    // Staging admits a marker on its own, or holds the line kept for one
    function automatic bit marker_admits(input int unsigned reserve);
        longint unsigned used_lines;
        if (!m_stg_check) return 1;
        used_lines = (m_abs_pos + 7) / 8 - m_free_line;
        return used_lines + 1 + reserve <= 4095;
    endfunction

    function automatic bit staging_marker_pending();
        return mk_count != 0 && mk_src == SRC_STAGING && m_run && !m_err && !m_trig_stopped;
    endfunction

    // A pending staging marker closes a buffer it does not fit in, and opens
    // the next one as soon as staging admits it.
    bit m_lazy_marker = 0;

    function automatic void model_marker_rules();
        if (m_lazy_marker || !staging_marker_pending()) return;
        if (m_used != 0 && m_used + 4 > m_cap) begin
            if (close_blocked()) return;
            model_close(4'd0);
        end
        if (m_used == 0 && marker_admits(1)) model_marker();
    endfunction

    // The close timer expires with no record waiting, and a pending staging
    // marker goes ahead of the close.
    function automatic void model_timer_close();
        if (staging_marker_pending() && m_used != 0 && m_used + 4 <= m_cap && marker_admits(0))
            model_marker();
        model_close(4'b0001);
        model_marker_rules();
    endfunction

    // A full buffer whose close was blocked closes as soon as the DMA lets it,
    // before any later item.
    function automatic void model_unblock();
        if (m_used != 0 && m_used == m_cap) model_close(4'd0);
        model_marker_rules();
    endfunction

    // One lane item. For a record, words holds the record as the builder wrote it.
    // Marker contents for kinds 2 (TRIGGER) and 3 (STOPPED)
    bit [TW-1:0] mk_aux;
    bit [3:0]    mk_aux_epoch;
    bit [TW-1:0] mk_aux_offset;
    bit [31:0]   mk_delay;
    bit          mk_late;
    bit [1:0]    mk_seq;
    bit [1:0]    mk_flags;
    bit [31:0]   mk_n;
    bit          m_trig_stopped;
    // the step before the current epoch, for notices placed behind it
    bit [TW-1:0] m_step_time;
    bit [3:0]    m_prev_epoch;
    bit [TW-1:0] m_prev_offset;

    function automatic void model_item(input int kind, input bit [TW-1:0] mono, input bit late,
                                       input bit [3:0] new_epoch, input bit [TW-1:0] new_offset,
                                       ref bit [63:0] words[$]);
        bit [TW-1:0] lin;
        bit [TW-1:0] delta;
        bit [63:0] w0;
        bit [63:0] w0_in;
        bit [63:0] w2_in;
        bit [TW-1:0] aux_lin;
        int unsigned n;
        bit is_step;
        is_step = (kind == 1);
        if (is_step) begin
            delta         = new_offset - m_offset;
            m_step_time   = mono;
            m_prev_epoch  = m_epoch;
            m_prev_offset = m_offset;
            m_epoch       = new_epoch;
            m_offset      = new_offset;
        end
        lin = mono + m_offset;
        aux_lin = mk_aux + mk_aux_offset;
        n   = (kind != 0) ? 4 : words.size();
        if (kind == 0) begin
            w0_in = words[0];
            w2_in = words[2];
        end
        if (!m_run || m_err || m_trig_stopped) begin
            model_drop(lin, m_epoch, n, m_err ? SRC_DMA_ERR : SRC_STOPPED, w0_in, w2_in);
            return;
        end
        if (m_used != 0 && (m_used == m_cap || (staging_marker_pending() && m_used + 4 > m_cap))) begin
            if (close_blocked()) begin
                model_drop(lin, m_epoch, n, SRC_STAGING, w0_in, w2_in);
                return;
            end
            model_close(4'd0);
            model_marker_rules();
        end
        if (n > m_cap || !staging_fits(n)) begin
            model_drop(lin, m_epoch, n, SRC_STAGING, w0_in, w2_in);
            return;
        end
        if (m_used + (mk_count != 0 ? 4 : 0) + n > m_cap && close_blocked()) begin
            model_drop(lin, m_epoch, n, SRC_STAGING, w0_in, w2_in);
            return;
        end
        if (mk_count != 0) model_marker();
        if (m_used + n > m_cap) model_close(4'd0);
        if (is_step) begin
            put_word({lin[15:0], 22'd0, new_epoch, 2'd0, T_STEP, 16'd32});
            put_word(lin[79:16]);
            put_word(delta[79:16]);
            put_word(64'd0);
            m_cnt_markers++;
        end else if (kind == 2) begin
            put_word({lin[15:0], 21'd0, mk_late, m_epoch, mk_seq, 4'd4, 16'd32});
            put_word(lin[79:16]);
            put_word(aux_lin[79:16]);
            put_word({mk_delay, aux_lin[15:0], 8'd0, mk_aux_epoch, 2'd0, mk_flags});
            m_cnt_markers++;
        end else if (kind == 3) begin
            put_word({lin[15:0], 22'd0, m_epoch, mk_seq, 4'd5, 16'd32});
            put_word(lin[79:16]);
            put_word({28'd0, mk_aux_epoch, mk_n});
            put_word(aux_lin[79:16]);
            m_cnt_markers++;
            count_record(lin[79:16], 1, n * 8);
            return;
        end else begin
            w0 = words[0];
            w0[25:22] = m_epoch;
            w0[26] = late;
            w0[63:48] = lin[15:0];
            put_word(w0);
            if (n > 1) put_word(lin[79:16]);
            for (int k = 2; k < n; k++) put_word(words[k]);
        end
        if (kind == 0 && n == 4 && w0_in[19:16] == T_DROP && w0_in[31:28] == 4'd0)
            count_record(lin[79:16], w2_in[31:0], w2_in[63:32], 0, 1);
        else count_record(lin[79:16], 1, n * 8);
        if (m_used == m_cap && !close_blocked()) model_close(4'd0);
    endfunction

    function automatic void model_stop();
        if (m_used != 0 && !m_err) model_close(4'b0010);
        if (mk_count != 0) mk_src = merge_src(mk_src, SRC_STOPPED);
        m_run = 0;
    endfunction

    function automatic void model_resume();
        m_run = 1;
        m_err = 0;
        if (mk_count != 0 && mk_src != SRC_STAGING && !m_trig_stopped) model_marker();
    endfunction

    // Trigger notices and the post-trigger count
    // late: the firing was late; behind: a lane item at or after the event
    // time has already passed the packer's intake
    typedef struct {
        bit [1:0]    seq;
        bit [TW-1:0] t;
        bit [TW-1:0] fire;
        bit          late;
        bit          stop;
        bit          behind;
    } notice_t;

    notice_t         m_notice_q[$];
    bit              m_stop_armed;
    bit              m_stop_sent;
    int unsigned     m_post_left;
    bit [31:0]       m_stop_count;
    bit [1:0]        m_stop_seq;
    bit [TW-1:0]     m_stop_event;
    bit [3:0]        m_stop_epoch;
    bit [TW-1:0]     m_stop_offset;
    bit [TW-1:0]     m_passed;
    int unsigned     m_triggers_placed;
    int unsigned     m_notices_lost = 0;
    int unsigned     m_closes_made;
    int unsigned     m_closes_at_trigger;
    int unsigned     m_stop_crossed;
    int unsigned     m_stops_placed;

    function automatic void model_trig_reset();
        m_notice_q.delete();
        m_stop_armed = 0;
        m_stop_sent = 0;
        m_trig_stopped = 0;
        m_passed = '0;
        m_step_time = '0;
        m_prev_epoch = '0;
        m_prev_offset = '0;
    endfunction

    function automatic void model_stopped_marker();
        bit [63:0] none[$];
        mk_aux = m_stop_event;
        mk_aux_epoch = m_stop_epoch;
        mk_aux_offset = m_stop_offset;
        mk_late = 0;
        mk_seq = m_stop_seq;
        mk_n = m_stop_count;
        if (m_run && !m_err && !m_trig_stopped) m_stops_placed++;
        if (m_closes_made != m_closes_at_trigger || m_used + 4 > m_cap) m_stop_crossed++;
        model_item(3, m_passed, 0, 0, '0, none);
        m_stop_sent = 1;
        m_trig_stopped = 1;
        if (m_used != 0 && !m_err && m_run) model_close(4'b0010);
        if (mk_count != 0) mk_src = merge_src(mk_src, SRC_STOPPED);
    endfunction

    function automatic void model_trigger_marker(input notice_t nt);
        bit [63:0] none[$];
        bit started;
        started = nt.stop && cfg_mode == 2'd1 && cfg_capture_en && !m_stop_armed;
        mk_aux = nt.fire;
        if (nt.t >= m_step_time) begin
            mk_aux_epoch  = m_epoch;
            mk_aux_offset = m_offset;
        end else begin
            mk_aux_epoch  = m_prev_epoch;
            mk_aux_offset = m_prev_offset;
        end
        mk_delay = nt.fire[47:16] - nt.t[47:16];
        mk_late = nt.behind;
        mk_seq = nt.seq;
        mk_flags = {started, nt.late};
        if (m_run && !m_err && !m_trig_stopped) m_triggers_placed++;
        // a notice behind its place takes the time of the item before it
        if (!nt.behind) m_passed = nt.t;
        model_item(2, m_passed, 0, 0, '0, none);
        if (started) begin
            m_closes_at_trigger = m_closes_made;
            m_stop_armed = 1;
            m_post_left = post_count;
            m_stop_count = post_count;
            m_stop_seq = nt.seq;
            m_stop_event = nt.t;
            m_stop_epoch = mk_aux_epoch;
            m_stop_offset = mk_aux_offset;
            if (post_count == 0) model_stopped_marker();
        end
    endfunction

    // One lane item with the markers that go ahead of and behind it
    function automatic void model_lane(input int kind, input bit [TW-1:0] mono, input bit late,
                                       input bit [3:0] new_epoch, input bit [TW-1:0] new_offset,
                                       ref bit [63:0] words[$]);
        // a notice goes ahead of a record at its time, behind a step at it
        while (m_notice_q.size() != 0 && (kind == 1 ? mono > m_notice_q[0].t : mono >= m_notice_q[0].t))
            model_trigger_marker(m_notice_q.pop_front());
        model_item(kind, mono, late, new_epoch, new_offset, words);
        m_passed = mono;
        if (kind == 0 && m_stop_armed && !m_stop_sent) begin
            m_post_left--;
            if (m_post_left == 0) model_stopped_marker();
        end
    endfunction

    // Capture enable cleared and set again after a triggered stop
    function automatic void model_enable_cycle();
        model_stop();
        m_trig_stopped = 0;
        m_stop_armed = 0;
        m_stop_sent = 0;
    endfunction

    function automatic void model_error(input int unsigned lines_seen);
        int unsigned     recs;
        int unsigned     octs;
        int unsigned     own_recs;
        int unsigned     own_octs;
        longint unsigned first;
        bit              have_first;
        recs = 0;
        octs = 0;
        own_recs = 0;
        own_octs = 0;
        have_first = 0;
        foreach (m_done_q[k]) begin
            if (!have_first) first = m_done_q[k].first;
            have_first = 1;
            recs += m_done_q[k].records;
            octs += m_done_q[k].octets;
            own_recs += m_done_q[k].own_records;
            own_octs += m_done_q[k].own_octets;
            m_lost_builder_markers += m_done_q[k].builder_markers;
            m_lost_own_markers += m_done_q[k].own_markers;
        end
        if (m_buf_recs != 0) begin
            if (!have_first) first = m_buf_first;
            recs += m_buf_weight_recs;
            octs += m_buf_octs;
            own_recs += m_buf_own_recs;
            own_octs += m_buf_own_octs;
            m_lost_builder_markers += m_buf_builder_markers;
            m_lost_own_markers += m_buf_own_markers;
        end
        $display("INFO DMA error: %0d buffers not done, %0d records and %0d octets lost",
                 m_done_q.size() + (m_buf_recs != 0), recs, octs);
        if (recs != 0) begin
            if (mk_count == 0) mk_last = {m_buf_recs != 0 ? m_buf_last : last_closed_time, 16'd0};
            mk_first = first;
            mk_count += recs;
            mk_octets += octs;
            mk_src   = SRC_DMA_ERR;
            mk_epoch = m_epoch;
            m_cnt_drops += recs - own_recs;
            m_cnt_drop_oct += octs - own_octs;
        end
        m_done_q.delete();
        exp_closes.delete();
        exp_words.delete();
        m_used = 0;
        m_wpos = 0;
        m_buf_recs = 0;
        m_buf_octs = 0;
        m_buf_own_recs = 0;
        m_buf_own_octs = 0;
        m_buf_weight_recs = 0;
        m_buf_builder_markers = 0;
        m_buf_own_markers = 0;
        m_err = 1;
        m_run = 0;
    endfunction


    // =========================================================================
    // Record buffers
    // =========================================================================
    bit              [63:0] rb_mem            [P] [RB_WORDS];
    int unsigned            rb_wr             [P];
    int unsigned            rb_free           [P];
    int unsigned            rb_lens           [P] [       $];
    int unsigned            rb_ret_line       [P] [       $];
    longint unsigned        rb_ret_due        [P] [       $];
    longint unsigned        rb_last_due       [P];
    int                     rb_ready_pct = 80;
    int                     rb_extra_lat = 2;

    function automatic void rb_reset();
        for (int p = 0; p < P; p++) begin
            rb_wr[p]   = 0;
            rb_free[p] = RB_WORDS;
            rb_lens[p].delete();
            rb_ret_line[p].delete();
            rb_ret_due[p].delete();
            rb_last_due[p] = 0;
        end
    endfunction

    always @(posedge clk) begin
        bit [P-1:0] v;
        v = '0;
        for (int p = 0; p < P; p++) begin
            if (!rst_n) continue;
            if (rd_valid[p] && rd_ready[p]) begin
                longint unsigned due;
                due = cycle + 2 + $urandom_range(0, rb_extra_lat);
                if (due <= rb_last_due[p]) due = rb_last_due[p] + 1;
                rb_last_due[p] = due;
                rb_ret_line[p].push_back(rd_addr[p*9+:9]);
                rb_ret_due[p].push_back(due);
            end
            if (rb_ret_due[p].size() != 0 && rb_ret_due[p][0] <= cycle) begin
                int unsigned line;
                line = rb_ret_line[p].pop_front();
                void'(rb_ret_due[p].pop_front());
                v[p] = 1'b1;
                for (int w = 0; w < 8; w++) rdata[p*512+w*64+:64] <= rb_mem[p][line*8+w];
            end
            if (rel_valid[p]) begin
                int unsigned exp_len;
                if (rb_lens[p].size() == 0) begin
                    fail($sformatf("release on port %0d with no record outstanding", p));
                end else begin
                    exp_len = rb_lens[p].pop_front();
                    checks++;
                    if (rel_len[p*11+:11] != exp_len)
                        fail($sformatf(
                             "release port %0d len %0d, expected %0d", p, rel_len[p*11+:11], exp_len
                             ));
                    rb_free[p] += exp_len;
                end
            end
            rd_ready[p] <= ($urandom_range(0, 99) < rb_ready_pct);
        end
        rdata_valid <= v;
    end

    // =========================================================================
    // Lane driver
    // =========================================================================
    typedef struct {
        bit [1:0]    kind;
        bit [1:0]    port;
        bit [TW-1:0] t;
        bit [11:0]   addr;
        bit [10:0]   len;
        bit          late;
        bit [3:0]    epoch;
        bit [TW-1:0] offset;
    } item_t;

    item_t       lane_q          [$];
    int          lane_pct = 100;
    int unsigned items_taken = 0;
    int unsigned steps_sent = 0;
    int unsigned steps_acked = 0;

    always @(posedge clk) begin
        if (rst_n && item_valid && item_ready) begin
            items_taken++;
            last_progress = cycle;
            item_valid <= 1'b0;
        end
        if (rst_n && step_ack) steps_acked++;
    end

    // Drive the next item right after an edge, so an item can be offered in
    // the first cycle after a reset.
    always @(posedge clk) begin
        #0.1;
        if (!item_valid && lane_q.size() != 0 && $urandom_range(0, 99) < lane_pct) begin
            item_t it;
            it = lane_q.pop_front();
            item_kind   = it.kind;
            item_port   = it.port;
            item_time   = it.t;
            item_addr   = it.addr;
            item_len    = it.len;
            item_late   = it.late;
            if (it.kind == `ISL_ITEM_STEP) begin
                step_epoch  = it.epoch;
                step_offset = it.offset;
            end
            item_valid <= 1'b1;
        end
    end

    // =========================================================================
    // Stimulus helpers
    // =========================================================================
    int unsigned rb_wrapped = 0;
    bit [TW-1:0] t_mono;
    bit [3:0]    g_epoch;
    bit [TW-1:0] g_offset;

    task automatic wait_cycles(input int n);
        repeat (n) @(posedge clk);
    endtask

    task automatic send_record(input int port, input int words, input bit late = 0);
        bit    [63:0] rec[$];
        bit    [63:0] w0;
        item_t        it;
        while (rb_free[port] < words) @(posedge clk);
        t_mono += {48'd0, 16'($urandom_range(0, 40)), 16'($urandom)};
        w0 = {$urandom, $urandom};
        w0[15:0] = 16'(words * 8);
        w0[19:16] = 4'd0;
        w0[21:20] = 2'(port);
        w0[63:48] = t_mono[15:0];
        rec.push_back(w0);
        rec.push_back(t_mono[79:16]);
        for (int k = 2; k < words; k++) rec.push_back({$urandom, $urandom});
        if (rb_wr[port] + words > RB_WORDS) rb_wrapped++;
        it.kind = `ISL_ITEM_RECORD;
        it.port = 2'(port);
        it.t    = t_mono;
        it.addr = 12'(rb_wr[port]);
        it.len  = 11'(words);
        it.late = late;
        for (int k = 0; k < words; k++) rb_mem[port][(rb_wr[port]+k)%RB_WORDS] = rec[k];
        rb_wr[port] = (rb_wr[port] + words) % RB_WORDS;
        rb_free[port] -= words;
        rb_lens[port].push_back(words);
        model_lane(0, t_mono, late, 0, '0, rec);
        lane_q.push_back(it);
    endtask

    // A drop marker of a record builder, which counts records it dropped
    task automatic send_builder_marker(input int port);
        bit    [63:0] rec[$];
        item_t        it;
        while (rb_free[port] < 4) @(posedge clk);
        t_mono += {48'd0, 16'($urandom_range(0, 40)), 16'($urandom)};
        rec.push_back({t_mono[15:0], 18'd0, 14'd0, 4'd0, 2'd0, 2'(port), T_DROP, 16'd32});
        rec.push_back(t_mono[79:16]);
        rec.push_back({32'($urandom_range(64, 900000)), 32'($urandom_range(1, 5000))});
        rec.push_back({32'($urandom_range(0, 100000)), 32'($urandom)});
        if (rb_wr[port] + 4 > RB_WORDS) rb_wrapped++;
        it.kind = `ISL_ITEM_RECORD;
        it.port = 2'(port);
        it.t    = t_mono;
        it.addr = 12'(rb_wr[port]);
        it.len  = 11'd4;
        it.late = 1'b0;
        for (int k = 0; k < 4; k++) rb_mem[port][(rb_wr[port]+k)%RB_WORDS] = rec[k];
        rb_wr[port] = (rb_wr[port] + 4) % RB_WORDS;
        rb_free[port] -= 4;
        rb_lens[port].push_back(4);
        model_lane(0, t_mono, 1'b0, 0, '0, rec);
        lane_q.push_back(it);
    endtask

    // Skips a record buffer ahead, so the next record starts at a chosen word.
    task automatic skip_words(input int port, input int words);
        bit [63:0] rec[$];
        while (rb_free[port] < RB_WORDS) @(posedge clk);
        rb_wr[port] = (rb_wr[port] + words) % RB_WORDS;
    endtask

    task automatic send_step(input bit signed [63:0] change_ns, input bit [TW-1:0] at = '0);
        bit    [63:0] none[$];
        item_t        it;
        t_mono += {48'd0, 16'($urandom_range(0, 40)), 16'($urandom)};
        if (at != '0) t_mono = at;
        g_epoch   = g_epoch + 1;
        g_offset  = g_offset + {change_ns, 16'($urandom)};
        it.kind   = `ISL_ITEM_STEP;
        it.port   = 2'd0;
        it.t      = t_mono;
        it.addr   = '0;
        it.len    = 11'd4;
        it.late   = 0;
        it.epoch  = g_epoch;
        it.offset = g_offset;
        steps_sent++;
        model_lane(1, t_mono, 0, g_epoch, g_offset, none);
        lane_q.push_back(it);
    endtask

    task automatic wait_lane_empty();
        while (lane_q.size() != 0 || item_valid) @(posedge clk);
    endtask

    // =========================================================================
    // DMA model
    // =========================================================================
    longint unsigned        commit_abs = 0;
    longint unsigned        free_abs = 0;
    longint unsigned        next_rd = 0;
    longint unsigned        lines_rx = 0;
    longint unsigned        lines_freed_buf = 0;
    bit              [12:0] commit_prev = 0;
    bit                     dma_freeze = 0;
    bit                     dma_discard = 0;
    bit                     hold_done = 0;
    int                     dma_rd_pct = 90;
    int                     dma_free_max = 6;
    int                     buf_ready_pct = 70;
    longint unsigned        free_due            [$];
    longint unsigned        buf_end_q           [$];
    longint unsigned        buf_end_acc = 0;
    longint unsigned        close_count = 0;
    longint unsigned        rd_outstanding = 0;

    function automatic void dma_reset();
        commit_abs = 0;
        free_abs = 0;
        next_rd = 0;
        lines_rx = 0;
        commit_prev = 0;
        free_due.delete();
        buf_end_q.delete();
        buf_end_acc = 0;
        rd_outstanding = 0;
        dma_discard = 0;
    endfunction

    always @(posedge clk) begin
        if (rst_n) begin
            commit_abs  = commit_abs + 13'(stg_commit_ptr - commit_prev);
            commit_prev = stg_commit_ptr;

            // read requests
            if (stg_rd_valid && stg_rd_ready) begin
                next_rd++;
                rd_outstanding++;
            end

            // returned lines
            if (stg_rdata_valid) begin
                rd_outstanding--;
                if (!dma_discard) begin
                    for (int w = 0; w < 8; w++) begin
                        bit [63:0] got;
                        got = stg_rdata[w*64+:64];
                        if (exp_words.size() == 0) begin
                            fail($sformatf("line %0d word %0d not expected: %h", lines_rx, w, got));
                        end else begin
                            bit [63:0] e;
                            e = exp_words.pop_front();
                            checks++;
                            if (got !== e)
                                fail($sformatf(
                                     "line %0d word %0d: got %h expected %h", lines_rx, w, got, e));
                        end
                    end
                end
                lines_rx++;
                last_progress = cycle;
                free_due.push_back(cycle + $urandom_range(1, dma_free_max));
            end

            // frees in order
            if (dma_discard) begin
                if (free_abs < commit_abs && rd_outstanding == 0 && !stg_rd_valid) begin
                    free_abs++;
                    next_rd = free_abs;
                end
            end else if (free_due.size() != 0 && free_due[0] <= cycle) begin
                void'(free_due.pop_front());
                free_abs++;
            end
            stg_free_ptr <= 13'(free_abs);

            // buffer closes
            if (buf_valid && buf_ready) begin
                close_count++;
                if (!dma_discard) begin
                    close_t e;
                    if (exp_closes.size() == 0) begin
                        fail($sformatf(
                             "close not expected: lines %0d records %0d", buf_lines, buf_records));
                    end else begin
                        e = exp_closes.pop_front();
                        checks++;
                        if (buf_lines != 13'(e.lines) || buf_bytes != 21'(e.lines * 64) || buf_records != e.records
                            || buf_first != e.first || buf_last != e.last || buf_flags != e.flags)
                            fail($sformatf(
                                 "close: got lines %0d bytes %0d rec %0d first %0d last %0d flags %b, expected lines %0d rec %0d first %0d last %0d flags %b",
                                 buf_lines,
                                 buf_bytes,
                                 buf_records,
                                 buf_first,
                                 buf_last,
                                 buf_flags,
                                 e.lines,
                                 e.records,
                                 e.first,
                                 e.last,
                                 e.flags
                                 ));
                        buf_end_acc += e.lines;
                        buf_end_q.push_back(buf_end_acc);
                    end
                end
            end
            buf_ready <= ($urandom_range(0, 99) < buf_ready_pct);

            // buffer done once its lines are freed
            dma_buf_done <= 1'b0;
            if (!dma_discard && !hold_done && buf_end_q.size() != 0 && buf_end_q[0] <= free_abs - lines_freed_base
                && $urandom_range(
                    0, 3
                ) == 0) begin
                void'(buf_end_q.pop_front());
                void'(m_done_q.pop_front());
                dma_buf_done <= 1'b1;
            end

            // next request
            if (!(stg_rd_valid && !stg_rd_ready)) begin
                if (!dma_freeze && !dma_discard && next_rd < commit_abs && $urandom_range(
                        0, 99
                    ) < dma_rd_pct) begin
                    stg_rd_valid <= 1'b1;
                    stg_rd_line  <= 12'(next_rd);
                end else begin
                    stg_rd_valid <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) if (buf_valid && buf_ready) last_closed_time <= buf_last;

    task automatic wait_drained();
        int quiet;
        quiet = 0;
        wait_lane_empty();
        while (quiet < 300) begin
            @(posedge clk);
            if (free_abs == commit_abs && !stg_rd_valid && rd_outstanding == 0) quiet++;
            else quiet = 0;
        end
        check_open_flag("drained");
    endtask

    // =========================================================================
    // Open buffer flag
    // =========================================================================
    // Once the planner has caught up with the model, the flag is high exactly
    // while the model holds an open buffer or a close that the DMA has not
    // taken.
    task automatic check_open_flag(input string what);
        bit expected;
        expected = (m_used != 0) || (exp_closes.size() != 0);
        checks++;
        if (buf_open !== expected)
            fail($sformatf("%s: open buffer flag %b, model %0d words open and %0d closes owed",
                           what, buf_open, m_used, exp_closes.size()));
    endtask

    // At the border, a presented close is always owed, and the flag falls
    // only in the cycle after a close is taken, or after a DMA error.
    bit open_prev = 1'b0;
    bit taken_prev = 1'b0;
    bit after_error = 1'b0;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_prev   = 1'b0;
            taken_prev  = 1'b0;
            after_error = 1'b0;
        end else begin
            if (buf_valid) begin
                checks++;
                if (buf_open !== 1'b1) fail("close presented with the open buffer flag low");
            end
            if (open_prev && !buf_open && !taken_prev && !after_error)
                fail("open buffer flag fell with no close taken");
            if (dma_error) after_error = 1'b1;
            else if (buf_open && !open_prev) after_error = 1'b0;
            open_prev  = buf_open;
            taken_prev = buf_valid && buf_ready;
        end
    end

    // =========================================================================
    // Reset
    // =========================================================================
    task automatic present_now();
        item_t it;
        it = lane_q.pop_front();
        item_kind = it.kind;
        item_port = it.port;
        item_time = it.t;
        item_addr = it.addr;
        item_len = it.len;
        item_late = it.late;
        item_valid <= 1'b1;
    endtask

    task automatic do_reset(input int cycles, input int first_words = 0);
        rst_n = 1'b0;
        item_valid <= 1'b0;
        lane_q.delete();
        model_reset();
        rb_reset();
        dma_reset();
        lines_freed_base = 0;
        stg_rd_valid <= 1'b0;
        stg_free_ptr <= '0;
        m_cap = 512 * cfg_buf_size;
        g_epoch = 0;
        g_offset = '0;
        repeat (cycles) @(posedge clk);
        #0.2;
        rst_n = 1'b1;
        if (first_words != 0) begin
            int unsigned taken0;
            taken0 = items_taken;
            send_record(2, first_words);
            present_now();
            @(posedge clk);
            #0.05;
            checks++;
            if (items_taken != taken0 + 1) fail("item not taken in the first cycle after reset");
        end
    endtask

    // =========================================================================
    // Checks at the end of a phase
    // =========================================================================
    task automatic flush_and_check(input string phase);
        wait_drained();
        cfg_capture_en = 1'b0;
        model_enable_cycle();
        wait_drained();
        cfg_capture_en = 1'b1;
        model_resume();
        wait_cycles(20);
        if (exp_words.size() != 0)
            fail($sformatf("%s: %0d expected words never arrived", phase, exp_words.size()));
        if (exp_closes.size() != 0)
            fail($sformatf("%s: %0d expected closes never arrived", phase, exp_closes.size()));
        check_counters(phase);
        $display("INFO %s done at cycle %0d, checks %0d", phase, cycle, checks);
    endtask

    task automatic check_counters(input string phase);
        checks++;
        if (counters[0+:32] != m_cnt_records || counters[32+:32] != m_cnt_drops
            || counters[64+:32] != m_cnt_drop_oct || counters[96+:32] != m_cnt_markers)
            fail($sformatf(
                 "%s counters: records %0d drops %0d octets %0d markers %0d, expected %0d %0d %0d %0d",
                 phase,
                 counters[0+:32],
                 counters[32+:32],
                 counters[64+:32],
                 counters[96+:32],
                 m_cnt_records,
                 m_cnt_drops,
                 m_cnt_drop_oct,
                 m_cnt_markers
                 ));
        if (steps_sent != steps_acked)
            fail($sformatf("%s: %0d steps sent, %0d acknowledged", phase, steps_sent, steps_acked));
    endtask

    // =========================================================================
    // Phases
    // =========================================================================
    task automatic phase_boundaries();
        // every remainder from 0 to 20 words before the buffer end, against
        // records one word shorter, equal and one word longer
        cfg_buf_size = 9'd1;
        m_cap = 512;
        for (int r = 0; r <= 20; r++) begin
            for (int d = -1; d <= 1; d++) begin
                int fill;
                int len;
                fill = 512 - r - m_used;
                while (fill > 0) begin
                    len = (fill > 40) ? 20 + $urandom_range(0, 12) : fill;
                    if (fill - len > 0 && fill - len < 4) len = fill - 4;
                    if (len < 4) break;
                    send_record($urandom_range(0, 3), len);
                    fill -= len;
                end
                if (r + d >= 4) send_record($urandom_range(0, 3), r + d);
            end
        end
        flush_and_check("boundaries");
    endtask

    task automatic phase_timer();
        cfg_buf_size = 9'd2;
        m_cap = 1024;
        cfg_close_timeout = 32'd300;
        for (int g = 0; g < 12; g++) begin
            longint unsigned taken0;
            longint unsigned t_first;
            longint unsigned delay;
            taken0 = items_taken;
            repeat ($urandom_range(1, 4)) send_record($urandom_range(0, 3), $urandom_range(4, 20));
            model_close(4'b0001);
            while (items_taken == taken0) @(posedge clk);
            t_first = cycle - 1;
            while (!buf_valid) @(posedge clk);
            delay = cycle - t_first;
            if (g == 0)
                $display(
                    "MEASURE close timer 300: close presented %0d cycles after the first record",
                    delay
                );
            checks++;
            if (delay < 300 || delay > 316)
                fail($sformatf("timer close %0d cycles after the first record", delay));
            wait_cycles(400);
        end
        cfg_close_timeout = 32'd0;
        flush_and_check("timer");
    endtask

    task automatic phase_big_buffer();
        longint unsigned t0;
        longint unsigned taken0;
        longint unsigned lines0;
        int              n;
        cfg_buf_size = 9'd256;
        m_cap = 512 * 256;
        cfg_close_timeout = 32'd200;
        send_record(1, 13);
        model_close(4'b0001);
        wait_lane_empty();
        wait_cycles(600);
        cfg_close_timeout = 32'd0;

        // line rate: 104-octet records from four ports
        n = 3000;
        rb_ready_pct = 100;
        rb_extra_lat = 0;
        dma_rd_pct = 100;
        dma_free_max = 2;
        lane_pct = 100;
        t0 = cycle;
        taken0 = items_taken;
        lines0 = lines_rx;
        fork
            for (int k = 0; k < n; k++) send_record(k % 4, 13);
        join_none
        while (items_taken - taken0 < n) @(posedge clk);
        $display(
            "MEASURE packer line rate: %0d records of 104 octets in %0d cycles, %.3f records/cycle, %.1f Gb/s",
            n, cycle - t0, real'(n) / real'(cycle - t0),
            real'(n) / real'(cycle - t0) * 104.0 * 8.0 * 0.390625);
        $display("MEASURE staging read during line rate: %0d lines in %0d cycles, %.3f lines/cycle",
                 lines_rx - lines0, cycle - t0, real'(lines_rx - lines0) / real'(cycle - t0));
        checks++;
        if (counters[32+:32] != 0) fail("records dropped at line rate");
        rb_ready_pct = 80;
        rb_extra_lat = 2;
        dma_rd_pct   = 90;
        dma_free_max = 6;
        flush_and_check("big buffer");
        cfg_buf_size = 9'd1;
        m_cap = 512;
    endtask

    task automatic phase_steps();
        cfg_buf_size = 9'd1;
        m_cap = 512;
        for (int k = 0; k < 8; k++) begin
            repeat ($urandom_range(
                5, 40
            ))
            send_record($urandom_range(0, 3), $urandom_range(4, 24), $urandom_range(0, 9) == 0);
            send_step((k % 2) ? -64'sd1000000 + $urandom_range(0, 1000
                      ) : 64'sd5000000000 + $urandom_range(0, 1000));
        end
        repeat (30) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        flush_and_check("steps");
    endtask

    task automatic phase_stop();
        cfg_buf_size = 9'd1;
        m_cap = 512;
        repeat (50) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        wait_drained();
        cfg_capture_en = 1'b0;
        model_stop();
        repeat (20) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        send_step(64'sd100);
        wait_drained();
        cfg_capture_en = 1'b1;
        model_resume();
        repeat (50) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        wait_drained();
        dma_running = 1'b0;
        model_stop();
        repeat (20) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        wait_drained();
        dma_running = 1'b1;
        model_resume();
        repeat (50) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        flush_and_check("stop");
    endtask

    // Records that fill no line when the DMA stops: the flag stays high from
    // the placed record until the stop close is taken, and falls in the next
    // cycle.
    task automatic phase_stop_open_flag();
        cfg_buf_size = 9'd1;
        m_cap = 512;
        wait_drained();
        for (int round = 0; round < 6; round++) begin
            send_record(round % 4, 4 + round % 3);
            wait_lane_empty();
            wait_cycles(20);
            check_open_flag("stop with an open buffer");
            dma_running = 1'b0;
            model_stop();
            do begin
                @(posedge clk);
                checks++;
                if (buf_open !== 1'b1) fail("stop: open buffer flag low before the close was taken");
            end while (!(buf_valid && buf_ready));
            @(posedge clk);
            checks++;
            if (buf_open !== 1'b0) fail("stop: open buffer flag high after the close was taken");
            wait_drained();
            dma_running = 1'b1;
            model_resume();
        end
        flush_and_check("stop open flag");
    endtask

    task automatic phase_staging_full();
        cfg_buf_size = 9'd16;
        m_cap = 512 * 16;
        wait_drained();
        dma_freeze  = 1;
        m_stg_check = 1;
        m_free_line = free_abs;
        for (int k = 0; k < 3000; k++) begin
            send_record(k % 4, 13 + (k % 3));
            if (k % 97 == 5) send_builder_marker($urandom_range(0, 3));
        end
        wait_lane_empty();
        wait_cycles(200);
        m_stg_check = 0;
        model_marker_rules();
        dma_freeze = 0;
        wait_drained();
        repeat (40) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        flush_and_check("staging full");
        if (m_cnt_drops == 0) fail("staging full: nothing was dropped");
        cfg_buf_size = 9'd1;
        m_cap = 512;
    endtask

    // A staging marker still pending when capture stops is merged into the
    // stop marker.
    task automatic phase_full_then_stop();
        cfg_buf_size = 9'd8;
        m_cap = 512 * 8;
        for (int round = 0; round < 2; round++) begin
            wait_drained();
            dma_freeze  = 1;
            m_stg_check = 1;
            m_free_line = free_abs;
            for (int k = 0; k < 2600; k++) begin
                send_record(k % 4, 13 + (k % 5));
                if (k % 61 == 7) send_builder_marker(k % 4);
            end
            wait_lane_empty();
            wait_cycles(200);
            if (mk_count == 0) fail("full then stop: no staging marker pending");
            cfg_capture_en = 1'b0;
            model_stop();
            if (round == 1) begin
                repeat (10) begin
                    send_record($urandom_range(0, 3), $urandom_range(4, 24));
                    send_builder_marker($urandom_range(0, 3));
                end
            end
            wait_lane_empty();
            wait_cycles(100);
            m_stg_check = 0;
            model_marker_rules();
            dma_freeze = 0;
            wait_drained();
            cfg_capture_en = 1'b1;
            model_resume();
            repeat (40) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        end
        flush_and_check("full then stop");
        cfg_buf_size = 9'd1;
        m_cap = 512;
    endtask

    // A staging marker pending while capture stops briefly with a nearly full
    // buffer and a stalled copier. The buffer must still close as stopped, and
    // the marker must open the next buffer.
    task automatic phase_stop_marker_full_buffer();
        cfg_buf_size = 9'd1;
        m_cap = 512;
        wait_drained();
        repeat (12) send_record(0, 34);
        wait_drained();

        rb_ready_pct = 0;
        wait_cycles(2);
        repeat (3) send_record(0, 34);
        checks++;
        if (m_used != 510) fail($sformatf("stop marker: model holds %0d words, not 510", m_used));
        // The stalled copier holds back the close that the marker needs, so
        // the stop comes first.
        m_lazy_marker = 1;
        send_record(0, 600);
        wait_lane_empty();
        wait_cycles(20);
        checks++;
        if (mk_count != 1 || mk_src != SRC_STAGING) fail("stop marker: no staging marker pending");

        dma_running = 1'b0;
        model_stop();
        m_lazy_marker = 0;
        wait_cycles(20);
        dma_running = 1'b1;
        model_resume();
        wait_cycles(3);
        rb_ready_pct = 80;
        wait_cycles(50);
        send_record(0, 34);
        flush_and_check("stop marker");
    endtask

    // A DMA error while staging is full and a staging marker is pending.
    task automatic phase_full_then_error();
        cfg_buf_size = 9'd4;
        m_cap = 512 * 4;
        wait_drained();
        dma_freeze  = 1;
        hold_done   = 1;
        m_stg_check = 1;
        m_free_line = free_abs;
        for (int k = 0; k < 2600; k++) send_record(k % 4, 13 + (k % 5));
        wait_lane_empty();
        wait_cycles(200);
        if (mk_count == 0) fail("full then error: no staging marker pending");
        model_error(0);
        dma_error <= 1'b1;
        dma_running = 1'b0;
        dma_discard = 1;
        dma_freeze  = 0;
        @(posedge clk);
        dma_error <= 1'b0;
        buf_end_q.delete();
        hold_done   = 0;
        m_stg_check = 0;
        repeat (10) begin
            send_record($urandom_range(0, 3), $urandom_range(4, 30));
            send_builder_marker($urandom_range(0, 3));
        end
        wait_lane_empty();
        wait_cycles(300);
        while (free_abs != commit_abs || buf_valid) @(posedge clk);
        wait_cycles(50);
        restart_dma();
        repeat (100) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        flush_and_check("full then error");
        cfg_buf_size = 9'd1;
        m_cap = 512;
    endtask

    // Drops with no record after them. The pending staging marker goes into
    // the line kept for it ahead of the timer close, or, when it does not fit
    // the open buffer, closes it and opens the next. Each close must come
    // within the timeout plus the stated 1,500 cycles of the first drop.
    localparam MARKER_BOUND = 1500;
    longint unsigned first_drop_at;
    longint unsigned timer_close_at;
    int unsigned     drops_seen;

    always @(posedge clk) begin
        if (rst_n && counters[32+:32] != drops_seen && first_drop_at == 0) first_drop_at = cycle;
        if (rst_n && buf_valid && buf_ready && buf_flags[0] && timer_close_at == 0)
            timer_close_at = cycle;
        drops_seen <= counters[32+:32];
    end

    task automatic check_marker_bound(input string what, input int unsigned timeout);
        while (timer_close_at == 0) @(posedge clk);
        $display("MEASURE %s: timer close %0d cycles after the first drop (timeout %0d)", what,
                 timer_close_at - first_drop_at, timeout);
        checks++;
        if (first_drop_at == 0 || timer_close_at < first_drop_at
            || timer_close_at - first_drop_at > timeout + MARKER_BOUND)
            fail($sformatf("%s: timer close %0d cycles after the first drop", what,
                           timer_close_at - first_drop_at));
    endtask

    task automatic phase_marker_no_record();
        int unsigned markers0;

        // staging full with the DMA stopped, then silence
        cfg_buf_size = 9'd16;
        m_cap = 512 * 16;
        cfg_close_timeout = 32'd9000;
        wait_drained();
        while (buf_valid) @(posedge clk);
        dma_freeze  = 1;
        m_stg_check = 1;
        m_free_line = free_abs;
        markers0 = m_builder_markers_dropped;
        first_drop_at  = 0;
        timer_close_at = 0;
        for (int k = 0; k < 2700; k++) begin
            send_record(k % 4, 13 + (k % 3));
            if (k > 2300 && k % 17 == 0) send_builder_marker(k % 4);
        end
        wait_lane_empty();
        checks++;
        if (timer_close_at != 0) fail("no record: the timer closed the buffer before the lane emptied");
        checks++;
        if (m_builder_markers_dropped == markers0) fail("no record: no builder marker was dropped");
        if (mk_count == 0) fail("no record: no staging marker pending");
        model_timer_close();
        check_marker_bound("full staging", 9000);
        wait_cycles(50);
        m_stg_check = 0;
        dma_freeze = 0;
        wait_drained();
        flush_and_check("marker before a timer close");

        // a record too long for the buffer, with the buffer too full for the marker
        cfg_buf_size = 9'd1;
        m_cap = 512;
        cfg_close_timeout = 32'd2000;
        first_drop_at  = 0;
        timer_close_at = 0;
        repeat (15) send_record(1, 34);
        checks++;
        if (m_used != 510) fail($sformatf("no record: model holds %0d words, not 510", m_used));
        send_record(3, 600);
        checks++;
        if (mk_count != 0) fail("no record: staging marker still pending in the model");
        model_timer_close();
        check_marker_bound("full buffer", 2000);
        cfg_close_timeout = 32'd0;
        wait_drained();
        flush_and_check("marker opens a buffer");
    endtask

    // The timer of a buffer expires while the close table is full, and drops
    // go on after it. They all join one marker, which goes in ahead of the
    // close once the close can be made.
    task automatic phase_timer_close_blocked();
        int unsigned markers0;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        wait_drained();
        while (m_done_q.size() != 0 || buf_valid) @(posedge clk);
        cfg_close_timeout = 32'd300;
        hold_done = 1;
        markers0 = m_cnt_markers;
        timer_close_at = 0;
        for (int k = 0; k < (CLOSE_TABLE + 1) * 39; k++) send_record(k % 4, 13);
        checks++;
        if (m_done_q.size() != CLOSE_TABLE || m_used != 507)
            fail($sformatf("timer close blocked: model holds %0d closed buffers and %0d words",
                           m_done_q.size(), m_used));
        wait_lane_empty();
        repeat (60) begin
            send_record($urandom_range(0, 3), 13);
            wait_cycles(20);
        end
        wait_lane_empty();
        wait_cycles(400);
        checks++;
        if (timer_close_at != 0) fail("timer close blocked: a timer close was made while blocked");
        checks++;
        if (mk_count != 60) fail($sformatf("timer close blocked: model marker counts %0d", mk_count));
        model_timer_close();
        hold_done = 0;
        while (timer_close_at == 0) @(posedge clk);
        wait_drained();
        checks++;
        if (counters[96+:32] != markers0 + 1)
            fail($sformatf("timer close blocked: %0d markers placed, 1 expected",
                           counters[96+:32] - markers0));
        cfg_close_timeout = 32'd0;
        flush_and_check("timer close blocked");
    endtask

    bit feeding = 0;

    // Waits for the lane to empty and fails when it stops for longer than a
    // close may wait.
    task automatic wait_lane_moving(input string phase, output longint unsigned longest);
        longint unsigned taken;
        longint unsigned since;
        taken   = items_taken;
        since   = cycle;
        longest = 0;
        while (feeding || lane_q.size() != 0 || item_valid) begin
            @(posedge clk);
            if (items_taken != taken) begin
                taken = items_taken;
                since = cycle;
            end
            if (cycle - since > longest) longest = cycle - since;
            if (cycle - since > 4 * CLOSE_WAIT)
                $fatal(1, "%s: record lane held for %0d cycles", phase, cycle - since);
        end
    endtask

    // Host memory stopped with 4 KiB buffers of 50 lines: the DMA takes every
    // close but completes none, so the close table fills before staging does.
    task automatic phase_close_table_full();
        longint unsigned longest;
        int unsigned     drops0;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        wait_drained();
        while (m_done_q.size() != 0) @(posedge clk);
        dma_freeze  = 1;
        hold_done   = 1;
        m_stg_check = 1;
        m_free_line = free_abs;
        drops0      = m_cnt_drops;
        feeding     = 1;
        fork
            begin
                for (int k = 0; k < 2 * CLOSE_TABLE + 200; k++) send_record(k % 4, 200);
                feeding = 0;
            end
        join_none
        wait_cycles(10);
        wait_lane_moving("close table full", longest);
        wait_cycles(200);
        $display("MEASURE close table full: longest lane wait %0d cycles, %0d records dropped",
                 longest, m_cnt_drops - drops0);
        checks++;
        if (m_done_q.size() != CLOSE_TABLE)
            fail($sformatf("close table full: model holds %0d closed buffers", m_done_q.size()));
        checks++;
        if (m_cnt_drops - drops0 < 150) fail("close table full: too few records dropped");
        check_counters("close table full");
        m_stg_check = 0;
        model_unblock();
        dma_freeze = 0;
        hold_done  = 0;
        wait_drained();
        while (m_done_q.size() != 0) @(posedge clk);
        repeat (40) send_record($urandom_range(0, 3), $urandom_range(4, 200));
        flush_and_check("close table full");
    endtask

    // The DMA takes no close for a long time. One close waits for it, and the
    // records behind that need a close are dropped once it has waited too long.
    task automatic phase_close_held();
        longint unsigned longest;
        longint unsigned close_at;
        longint unsigned drop_at;
        int unsigned     drops0;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        wait_drained();
        while (buf_valid) @(posedge clk);
        buf_ready_pct  = 0;
        m_close_frozen = 1;
        m_close_held   = 0;
        drops0         = m_cnt_drops;
        close_at       = 0;
        drop_at        = 0;
        @(posedge clk);
        feeding = 1;
        fork
            begin
                for (int k = 0; k < 300; k++) send_record(k % 4, 13);
                feeding = 0;
            end
            begin
                while (!buf_valid) @(posedge clk);
                close_at = cycle;
                while (counters[32+:32] == drops0) @(posedge clk);
                drop_at = cycle;
            end
        join_none
        wait_cycles(10);
        wait_lane_moving("close held", longest);
        wait_cycles(200);
        $display("MEASURE close held: longest lane wait %0d cycles, %0d records dropped", longest,
                 m_cnt_drops - drops0);
        $display("MEASURE close held: first drop %0d cycles after the close was presented",
                 drop_at - close_at);
        checks++;
        if (longest > CLOSE_WAIT + 64)
            fail($sformatf("close held: lane waited %0d cycles", longest));
        checks++;
        if (drop_at < close_at + CLOSE_WAIT - 32 || drop_at > close_at + CLOSE_WAIT + 32)
            fail($sformatf(
                 "close held: first drop %0d cycles after the close, expected about %0d",
                 drop_at - close_at,
                 CLOSE_WAIT
                 ));
        checks++;
        if (m_cnt_drops - drops0 < 200) fail("close held: too few records dropped");
        check_counters("close held");
        buf_ready_pct  = 70;
        m_close_frozen = 0;
        m_close_held   = 0;
        model_unblock();
        wait_drained();
        repeat (60) send_record($urandom_range(0, 3), 13);
        flush_and_check("close held");
    endtask

    task automatic restart_dma();
        dma_discard = 0;
        next_rd = free_abs;
        buf_end_acc = 0;
        lines_freed_base = free_abs;
        free_due.delete();
        m_abs_pos   = free_abs * 8;
        dma_running = 1'b1;
        model_resume();
    endtask

    task automatic phase_dma_error();
        cfg_buf_size = 9'd1;
        m_cap = 512;
        repeat (200) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        wait_lane_empty();
        hold_done = 1;
        repeat (150) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        wait_drained();
        wait_cycles(50);
        model_error(0);
        dma_error <= 1'b1;
        dma_running = 1'b0;
        dma_discard = 1;
        @(posedge clk);
        dma_error <= 1'b0;
        buf_end_q.delete();
        hold_done = 0;
        repeat (20) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        wait_lane_empty();
        wait_cycles(300);
        while (free_abs != commit_abs || buf_valid) @(posedge clk);
        wait_cycles(50);
        restart_dma();
        repeat (200) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        flush_and_check("dma error");
    endtask

    // Drop markers in buffers that a DMA error then loses: builder markers,
    // and a staging marker placed once the DMA writes again, all in buffers
    // that never complete. Each counts in the DMA error marker as what it
    // counts, and PK_DROPS adds only what it did not count before.
    int unsigned kept_lost_seen = 0;
    always @(posedge clk) if (rst_n && dut.kept_lost) kept_lost_seen++;

    task automatic phase_error_markers();
        int unsigned builder0;
        int unsigned own0;
        int unsigned kept_lost0;
        cfg_buf_size = 9'd4;
        m_cap = 512 * 4;
        wait_drained();
        builder0  = m_lost_builder_markers;
        own0      = m_lost_own_markers;
        hold_done = 1;
        repeat (40) begin
            send_record($urandom_range(0, 3), $urandom_range(4, 30));
            send_builder_marker($urandom_range(0, 3));
        end
        wait_drained();

        // staging fills with the DMA stopped
        dma_freeze  = 1;
        m_stg_check = 1;
        m_free_line = free_abs;
        for (int k = 0; k < 2600; k++) send_record(k % 4, 13 + (k % 5));
        wait_lane_empty();
        wait_cycles(200);
        checks++;
        if (mk_count == 0) fail("error markers: no staging marker pending");

        // The staging marker goes in once lines are free again. The error
        // comes as soon as the planner has decided the last item, while the
        // copier still reads the last builder markers.
        m_stg_check = 0;
        dma_freeze  = 0;
        wait_drained();
        repeat (20) begin
            send_record($urandom_range(0, 3), $urandom_range(4, 30));
            send_builder_marker($urandom_range(0, 3));
        end
        repeat (6) send_builder_marker($urandom_range(0, 3));
        wait_lane_empty();
        while (dut.u_intake.a_valid_reg || dut.u_intake.b_valid_reg || dut.c_valid) @(posedge clk);
        checks++;
        if (mk_count != 0) fail("error markers: staging marker still pending");
        kept_lost0 = kept_lost_seen;

        model_error(0);
        dma_error <= 1'b1;
        dma_running = 1'b0;
        dma_discard = 1;
        @(posedge clk);
        dma_error <= 1'b0;
        buf_end_q.delete();
        hold_done = 0;
        repeat (10) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        wait_lane_empty();
        wait_cycles(300);
        while (free_abs != commit_abs || buf_valid) @(posedge clk);
        wait_cycles(50);
        restart_dma();
        repeat (100) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        flush_and_check("error markers");
        $display("INFO error markers: %0d builder and %0d packer drop markers lost",
                 m_lost_builder_markers - builder0, m_lost_own_markers - own0);
        checks++;
        if (m_lost_builder_markers - builder0 < 40) fail("error markers: too few builder markers lost");
        checks++;
        if (m_lost_own_markers == own0) fail("error markers: no packer drop marker lost");
        $display("INFO error markers: %0d builder markers read after the error",
                 kept_lost_seen - kept_lost0);
        checks++;
        if (kept_lost_seen == kept_lost0) fail("error markers: no builder marker read after the error");
        cfg_buf_size = 9'd1;
        m_cap = 512;
    endtask

    // Records of four words keep arriving across a DMA error, each dropped
    // and read back as a possible builder marker, with slow record buffer
    // reads, so the copier always has a dropped record queued. Capture is
    // stopped first, so the drops are the same in the model, and the error
    // loses buffers not yet done, so the marker has source 2 either way. The
    // packer must leave the error state once staging is free, not once the
    // lane is silent.
    longint unsigned err_at;
    longint unsigned err_left_at;

    task automatic phase_error_busy_lane();
        int saved_pct;
        int saved_lat;
        bit stream_done;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        wait_drained();
        hold_done = 1;
        repeat (50) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        wait_drained();
        cfg_capture_en = 1'b0;
        model_stop();
        wait_drained();
        saved_pct = rb_ready_pct;
        saved_lat = rb_extra_lat;
        rb_ready_pct = 10;
        rb_extra_lat = 12;
        err_at = 0;
        err_left_at = 0;
        stream_done = 0;
        fork
            begin
                for (int k = 0; k < 2000; k++) send_record(k % 4, 4);
                wait_lane_empty();
                stream_done = 1;
            end
            begin
                wait_cycles(400);
                model_error(0);
                dma_error <= 1'b1;
                dma_running = 1'b0;
                dma_discard = 1;
                @(posedge clk);
                dma_error <= 1'b0;
                buf_end_q.delete();
                hold_done = 0;
                err_at = cycle;
                while (!stream_done) begin
                    @(posedge clk);
                    if (err_left_at == 0 && !dut.err_reg) err_left_at = cycle;
                end
            end
        join
        $display("MEASURE error with a busy lane: error at %0d, error state left at %0d, lane silent at %0d",
                 err_at, err_left_at, cycle);
        checks++;
        if (cycle < err_at + 1000) fail("error with a busy lane: the lane fell silent before the error");
        checks++;
        if (err_left_at == 0 || err_left_at > err_at + 200)
            fail("error with a busy lane: the packer stayed in the error state while records kept arriving");
        rb_ready_pct = saved_pct;
        rb_extra_lat = saved_lat;
        wait_cycles(300);
        while (free_abs != commit_abs || buf_valid) @(posedge clk);
        wait_cycles(50);
        cfg_capture_en = 1'b1;
        restart_dma();
        repeat (100) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        flush_and_check("error with a busy lane");
    endtask

    task automatic phase_random(input int n);
        for (int k = 0; k < n; k++) begin
            int len;
            case ($urandom_range(
                0, 9
            ))
                0: len = $urandom_range(100, 400);
                1, 2: len = 4;
                default: len = $urandom_range(5, 40);
            endcase
            if ($urandom_range(0, 199) == 0)
                send_step($urandom_range(0, 1) ? 64'sd777 : -64'sd123456);
            if ($urandom_range(0, 49) == 0) skip_words($urandom_range(0, 3), $urandom_range(0, 7));
            send_record($urandom_range(0, 3), len, $urandom_range(0, 19) == 0);
            if ($urandom_range(0, 99) == 0) send_builder_marker($urandom_range(0, 3));
            if ($urandom_range(0, 9) == 0) lane_pct = $urandom_range(10, 100);
        end
        lane_pct = 100;
        flush_and_check("random");
    endtask

    // Takes and refusals of the staging read port, counted below
    int unsigned stg_inflight_takes = 0;
    int unsigned stg_held_takes = 0;
    int unsigned stg_held_drops = 0;
    int unsigned stg_stale_refusals = 0;

    // Lines trickle in while the DMA reads each one once it is committed, so
    // the second line of a row is written after the first was read, and a
    // read of it must miss the held row. Each path of the read port must be
    // taken at least once.
    task automatic phase_staging_rows();
        int unsigned inflight0;
        int unsigned held0;
        int unsigned refused0;
        int unsigned dropped0;
        inflight0 = stg_inflight_takes;
        held0 = stg_held_takes;
        refused0 = stg_stale_refusals;
        dropped0 = stg_held_drops;
        dma_free_max = 2;
        for (int k = 0; k < 400; k++) begin
            if (k % 50 == 0) begin
                lane_pct   = $urandom_range(2, 30);
                dma_rd_pct = $urandom_range(20, 100);
            end
            send_record($urandom_range(0, 3), $urandom_range(4, 20));
        end
        lane_pct = 100;
        dma_rd_pct = 90;
        dma_free_max = 6;
        flush_and_check("staging rows");
        $display("INFO staging rows: %0d takes on the row in flight, %0d on the held row, %0d held rows dropped by a write, %0d requests refused on a dropped held row",
                 stg_inflight_takes - inflight0, stg_held_takes - held0,
                 stg_held_drops - dropped0, stg_stale_refusals - refused0);
        checks++;
        if (stg_inflight_takes == inflight0 || stg_held_takes == held0 || stg_held_drops == dropped0
            || stg_stale_refusals == refused0)
            fail("staging rows: a path of the staging read port was never taken");
    endtask

    task automatic phase_reset_mid_traffic();
        fork
            begin : traffic
                for (int k = 0; k < 400; k++)
                send_record($urandom_range(0, 3), $urandom_range(4, 30));
            end
        join_none
        wait_cycles(500);
        disable traffic;
        do_reset($urandom_range(1, 6), 17);
        repeat (100) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        flush_and_check("reset in traffic");
    endtask

    `include "tb_trigger.svh"

    // =========================================================================
    // Test sequence
    // =========================================================================
    initial begin
        $display("INFO capture packer test, first random value %0d", $urandom_range(0, 1000000));
        t_mono = {64'd1000, 16'd0};
        cfg_buf_size = 9'd1;
        do_reset(5, 13);
        send_record(3, 4);
        repeat (20) send_record($urandom_range(0, 3), $urandom_range(4, 24));
        flush_and_check("first cycle");

        phase_boundaries();
        phase_timer();
        phase_big_buffer();
        phase_steps();
        phase_stop();
        phase_stop_open_flag();
        phase_staging_full();
        phase_full_then_stop();
        phase_marker_no_record();
        phase_timer_close_blocked();
        phase_stop_marker_full_buffer();
        phase_dma_error();
        phase_full_then_error();
        phase_error_markers();
        phase_error_busy_lane();
        phase_close_table_full();
        phase_close_held();
        phase_random(3000);
        phase_staging_rows();
        phase_reset_mid_traffic();
        phase_trigger_markers();
        phase_trigger_steps();
        phase_triggered_stop();
        phase_triggered_stop_error();
        phase_notice_queue_full();
        phase_notice_lane_pass();

        $display("INFO records wrapping in a record buffer: %0d", rb_wrapped);
        $display("RESULT checks %0d, mismatches %0d", checks, errors);
        if (errors != 0) $fatal(1, "TEST FAILED with %0d mismatches", errors);
        if (checks < MIN_CHECKS)
            $fatal(1, "TEST FAILED: only %0d checks ran, minimum %0d", checks, MIN_CHECKS);
        $display("TEST PASSED");
        $finish;
    end

    // =========================================================================
    // Staging read port paths
    // =========================================================================
    always @(posedge clk) begin
        if (rst_n && dut.u_staging.write_slot) begin
            if (dut.u_staging.rd_take && dut.u_staging.hit_inflight) stg_inflight_takes++;
            if (dut.u_staging.rd_take && dut.u_staging.hit_held) stg_held_takes++;
            if (stg_rd_valid && !stg_rd_ready && !dut.u_staging.held_valid_reg
                && dut.u_staging.req_row == dut.u_staging.held_row_reg)
                stg_stale_refusals++;
        end
        if (rst_n && dut.u_staging.held_valid_reg && !dut.u_staging.r1_busy && dut.u_staging.mac_we_reg
            && dut.u_staging.mac_addr_reg == dut.u_staging.held_row_reg)
            stg_held_drops++;
    end

endmodule
