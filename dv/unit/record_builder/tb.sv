// =============================================================================
// tb.sv : record builder testbench with reference model and packer
// =============================================================================

`timescale 1ns / 1ps

`include "isl_defs.vh"
`include "isl_record_builder.vh"

class record_t;
  logic [79:0] time_key;
  int          addr;
  int          len;
  logic [63:0] words    [$];
endclass

module tb;

  // -------------------------------------------------------------------------
  // Parameters
  // -------------------------------------------------------------------------
  localparam PORT = 2;
  localparam MAX_IDLE = `ISL_BLD_MAX_IDLE;
  localparam BUF_WORDS = 4096;
  localparam MIN_RECORDS = 3000;
  localparam MIN_DROPS = 50;
  localparam MIN_WORDS = 50000;
  localparam WATCHDOG = 2000000;
  localparam logic [79:0] PIPE_ALLOW = {64'(`ISL_BLD_PIPE_NS), 16'd0};

  reg clk = 0;
  always #1.28 clk = ~clk;

  reg              rst_n = 0;
  reg   [    79:0] core_time = '0;
  logic [    63:0] now_ns = 64'd1000;
  reg   [    31:0] cfg_latcomp = '0;
  reg              cfg_apply = 0;
  reg   [    13:0] cfg_snap_len = 14'd128;
  reg              cfg_filter_en = 0;
  reg   [     7:0] cfg_filter_mask = '0;
  reg   [    15:0] cfg_filter_cmp = '0;
  reg              ph_valid = 0;
  reg   [   151:0] ph_data = '0;
  reg              pg_valid = 0;
  reg   [    71:0] pg_data = '0;
  reg              pt_valid = 0;
  reg   [    95:0] pt_data = '0;
  reg              s_rx_valid = 0;
  wire             s_rx_ready;
  reg   [`ISL_RXE_W-1:0] s_rx_entry = '0;
  reg              s_rx_src_reset = 0;
  wire             m_desc_valid;
  reg              m_desc_ready = 1;
  wire  [    79:0] m_desc_time;
  wire  [    11:0] m_desc_addr;
  wire  [    10:0] m_desc_len;
  wire             wm_busy;
  wire  [    79:0] wm_time;
  reg              s_rd_valid = 0;
  wire             s_rd_ready;
  reg   [     8:0] s_rd_addr = '0;
  wire             m_rd_valid;
  wire  [   511:0] m_rd_data;
  reg              s_rel_valid = 0;
  reg   [    10:0] s_rel_len = '0;
  wire  [5*32-1:0] counters;

  // Parser result: from the model, or from the parser in the apply rounds
  bit           cross_on = 0;
  wire          prs_ph_valid;
  wire [151:0]  prs_ph_data;
  wire          ph_valid_dut = cross_on ? prs_ph_valid : ph_valid;
  wire [151:0]  ph_data_dut = cross_on ? prs_ph_data : ph_data;

  isl_record_builder #(
      .PORT    (PORT),
      .MAX_IDLE(MAX_IDLE)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_time      (core_time),
      .cfg_latcomp    (cfg_latcomp),
      .cfg_apply      (cfg_apply),
      .cfg_snap_len   (cfg_snap_len),
      .cfg_filter_en  (cfg_filter_en),
      .cfg_filter_mask(cfg_filter_mask),
      .cfg_filter_cmp (cfg_filter_cmp),
      .s_rx_valid     (s_rx_valid),
      .s_rx_ready     (s_rx_ready),
      .s_rx_entry     (s_rx_entry),
      .s_rx_src_reset (s_rx_src_reset),
      .ph_valid       (ph_valid_dut),
      .ph_data        (ph_data_dut),
      .pg_valid       (pg_valid),
      .pg_data        (pg_data),
      .pt_valid       (pt_valid),
      .pt_data        (pt_data),
      .m_desc_valid   (m_desc_valid),
      .m_desc_ready   (m_desc_ready),
      .m_desc_time    (m_desc_time),
      .m_desc_addr    (m_desc_addr),
      .m_desc_len     (m_desc_len),
      .wm_busy        (wm_busy),
      .wm_time        (wm_time),
      .s_rd_valid     (s_rd_valid),
      .s_rd_ready     (s_rd_ready),
      .s_rd_addr      (s_rd_addr),
      .m_rd_valid     (m_rd_valid),
      .m_rd_data      (m_rd_data),
      .s_rel_valid    (s_rel_valid),
      .s_rel_len      (s_rel_len),
      .counters       (counters)
  );

  // Core time follows the stimulus time, so first-octet times never lead it
  bit core_free = 0;

  always @(posedge clk) begin
    if (core_time[79:16] < now_ns && !core_free) core_time <= {now_ns, 16'd0};
    else core_time <= core_time + 80'h2_8F5C;
  end

  // -------------------------------------------------------------------------
  // Results
  // -------------------------------------------------------------------------
  int errors = 0;
  int checked_records = 0;
  int checked_words = 0;
  int checked_markers = 0;
  int wm_checks = 0;
  int line_records = 0;
  int trunc_records = 0;
  int filtered_seen = 0;
  int resets_done = 0;

  task automatic fail(input string message);
    errors++;
    if (errors < 30) $display("ERROR %0t: %s", $time, message);
  endtask

  // =========================================================================
  // Reference model
  // =========================================================================
  // The model follows the record rules cycle by cycle at the unit's ports:
  // an entry accepted in cycle c has its time checked in cycle c+1 and is
  // handled in cycle c+ISL_ANL_LAT, when the parser result of an END is due.
  // A release or an apply in cycle c is seen from cycle c+1. Every apply
  // fills the bank that the one before it did not, and a START takes the
  // values of the bank its entry names when it is handled. A closed record
  // joins the descriptor queue at the end of the cycle after it closed.
  localparam DELAY = `ISL_ANL_LAT - 1;

  typedef struct {
    bit           valid;
    logic [`ISL_RXE_W-1:0] entry;
    bit           src_reset;
    logic [151:0] ph;
    logic [71:0]  pg;
    logic [95:0]  pt;
  } slot_t;

  slot_t           line_q          [$];
  slot_t           md_bk;
  logic    [151:0] md_in_ph;
  logic    [ 71:0] md_in_pg;
  logic    [ 95:0] md_in_pt;
  int              results_sent = 0;
  int              results_used = 0;
  int              left_codes_mid = 0;
  int              left_codes_top = 0;
  record_t         exp_q           [$];
  bit              md_in_valid;
  logic    [`ISL_RXE_W-1:0] md_in_entry;
  bit              md_in_src_reset;
  bit md_open, md_keep;
  int md_start, md_head, md_tail;
  logic [79:0] md_rec_time;
  logic [79:0] md_last_time;
  logic [79:0] md_core_d1;
  logic [79:0] md_core_d2;
  logic [31:0] md_latcomp_d1;
  logic [31:0] md_latcomp_d2;
  logic [31:0] md_latcomp_d3;
  int          replaced_ahead = 0;
  int          replaced_behind = 0;
  bit          count_tail = 0;
  int          replaced_tail = 0;
  logic [10:0] md_rec_ctrl;
  logic [31:0] md_rec_seq, md_seq_count;
  int md_snap_left, md_caplen, md_wirelen;
  logic [63:0] md_data [$];
  int          md_idle;
  int md_snap, md_filt_en;
  logic [ 7:0] md_filt_mask;
  logic [15:0] md_filt_cmp;
  bit          md_last_bank;
  int          md_bank_snap     [2];
  int          md_bank_filt_en  [2];
  logic [ 7:0] md_bank_filt_mask[2];
  logic [15:0] md_bank_filt_cmp [2];
  bit         md_mk_pending;
  logic [31:0] md_mk_records, md_mk_octets, md_mk_first_seq;
  logic    [63:0] md_mk_first_ns;
  logic    [79:0] md_mk_last_time;
  int             md_mk_settle;
  bit             md_p2_valid;
  record_t        md_p2_rec;
  int             md_dq_count;
  int md_cnt_records, md_cnt_drops, md_cnt_drop_oct, md_cnt_filtered, md_cnt_trunc;

  function automatic int snap_clamp(int snap);
    return (snap > 16344) ? 16344 : snap;
  endfunction

  function automatic int need_words(int snap);
    return 4 + (snap_clamp(snap) + 7) / 8;
  endfunction

  function automatic int room_words();
    int used = (md_head - md_tail) & 8191;
    int room = BUF_WORDS - used - (md_tail & 7);
    return (room < 0) ? 0 : room;
  endfunction

  int total_drops = 0;
  int drops_at_start = 0;
  int drops_at_end = 0;
  int drops_of_lines = 0;
  int saturated_spans = 0;
  int total_filtered = 0;

  task automatic model_reset();
    md_in_valid      = 0;
    md_in_src_reset  = 0;
    md_open          = 0;
    md_keep          = 0;
    md_start         = 0;
    md_head          = 0;
    md_tail          = 0;
    md_seq_count     = 0;
    md_last_time     = 0;
    md_idle          = 0;
    md_last_bank     = 0;
    md_bank_snap[0]  = cfg_snap_len;
    md_bank_filt_en[0] = cfg_filter_en;
    md_bank_filt_mask[0] = cfg_filter_mask;
    md_bank_filt_cmp[0] = cfg_filter_cmp;
    md_snap          = cfg_snap_len;
    md_filt_en       = cfg_filter_en;
    md_filt_mask     = cfg_filter_mask;
    md_filt_cmp      = cfg_filter_cmp;
    md_mk_pending    = 0;
    md_mk_settle     = 0;
    md_p2_valid      = 0;
    md_dq_count      = 0;
    md_cnt_records   = 0;
    md_cnt_drops     = 0;
    md_cnt_drop_oct  = 0;
    md_cnt_filtered  = 0;
    md_cnt_trunc     = 0;
    exp_q.delete();
    line_q.delete();
    for (int i = 0; i < DELAY; i++) line_q.push_back('{default: '0});
  endtask

  // Header fields from the analysis results, as the record format gives them
  function automatic logic [2:0] result_word2(input slot_t sl);
    logic [7:0] kinds = sl.pt[`ISL_PT_KINDS];
    return {
      sl.pt[`ISL_PT_FRAME_END],
      kinds[`ISL_PK_SHORT] | kinds[`ISL_PK_SHORT_FINAL],
      kinds[`ISL_PK_START_OPEN] | kinds[`ISL_PK_CONT_NO_OPEN] | kinds[`ISL_PK_CONT_FRAME]
    };
  endfunction

  function automatic logic [63:0] result_word3(input slot_t sl);
    logic [63:0] w = '0;
    logic [13:0] ckey = sl.ph[`ISL_PH_CKEY];
    logic [7:0] kinds = sl.pt[`ISL_PT_KINDS];
    w[15:0]  = sl.ph[`ISL_PH_CMP];
    w[27:16] = sl.ph[`ISL_PH_HANDLE];
    w[28]    = sl.ph[`ISL_PH_HIT];
    w[31:29] = ckey[`ISL_CKEY_TC];
    if (ckey[`ISL_CKEY_RTAG]) w[47:32] = sl.ph[`ISL_PH_RSEQ];
    else if (ckey[`ISL_CKEY_PTP]) w[47:32] = sl.ph[`ISL_PH_PTP_SEQ];
    w[48]    = ckey[`ISL_CKEY_RTAG];
    w[50:49] = ckey[`ISL_CKEY_VLANS];
    w[52:51] = ckey[`ISL_CKEY_L3];
    w[53]    = ckey[`ISL_CKEY_UDP];
    w[54]    = ckey[`ISL_CKEY_PTP];
    w[58:55] = ckey[`ISL_CKEY_PTP_TYPE];
    w[59]    = sl.pg[`ISL_PG_FIRST];
    w[60]    = sl.pg[`ISL_PG_LAST];
    w[61]    = sl.pg[`ISL_PG_CLOSED];
    w[62]    = sl.pg[`ISL_PG_GUARD];
    w[63]    = kinds[`ISL_PK_GATE_CLOSE] | kinds[`ISL_PK_GATE_RESUME];
    return w;
  endfunction

  // Time left code: the largest code whose value does not exceed LEFT
  function automatic int unsigned left_value(input logic [5:0] code);
    int unsigned exponent = code[5:2];
    int unsigned mantissa = code[1:0];
    if (exponent == 0) return mantissa * 8;
    return (4 + mantissa) << (exponent + 2);
  endfunction

  function automatic logic [5:0] result_left(input slot_t sl);
    int unsigned left = sl.pg[`ISL_PG_LEFT];
    for (int code = 63; code > 0; code--) begin
      if (left_value(6'(code)) <= left) return 6'(code);
    end
    return 6'd0;
  endfunction

  // Time checks of the entry accepted in the previous cycle. A time more
  // than 1,024 ns ahead of the core time two cycles back, or below the time
  // of the previous START or line event, is replaced. The replacement is that
  // core time less the pipeline allowance and the latency compensation, at
  // least 0 and at least the previous time. A replaced START is marked
  // unlocked.
  function automatic slot_t model_front();
    slot_t       sl;
    logic [ 1:0] kind_type = md_in_entry[`ISL_RXE_TYPE];
    logic [63:0] payload = md_in_entry[105:42];
    logic [15:0] frac = md_in_entry[15:0];
    bit          item;
    bit          ahead;
    bit          behind;
    logic [79:0] base;
    logic [79:0] replacement;
    logic [79:0] item_time;
    sl.valid     = md_in_valid;
    sl.entry     = md_in_entry;
    sl.src_reset = md_in_src_reset;
    sl.ph        = md_in_ph;
    sl.pg        = md_in_pg;
    sl.pt        = md_in_pt;
    item = md_in_valid && (kind_type == `ISL_RXT_START || kind_type == `ISL_RXT_LINE);
    if (!item) return sl;
    ahead = payload > md_core_d2[79:16] + 64'd1024;
    behind = {payload, frac} < md_last_time;
    base   = (md_core_d2 < PIPE_ALLOW + 80'(md_latcomp_d3)) ? '0 :
        md_core_d2 - PIPE_ALLOW - 80'(md_latcomp_d3);
    replacement = (base < md_last_time) ? md_last_time : base;
    item_time = {payload, frac};
    if (ahead || behind) begin
      item_time = replacement;
      if (kind_type == `ISL_RXT_START) begin
        sl.entry[25] = 1'b1;
        if (ahead) replaced_ahead++;
        else replaced_behind++;
        if (count_tail) replaced_tail++;
      end
    end
    sl.entry[105:42] = item_time[79:16];
    sl.entry[15:0]   = item_time[15:0];
    md_last_time     = item_time;
    return sl;
  endfunction

  task automatic model_drop(input logic [79:0] drop_time, input int octets, input logic [31:0] seq);
    md_cnt_drops++;
    total_drops++;
    md_cnt_drop_oct += octets;
    if (!md_mk_pending) begin
      md_mk_records   = 1;
      md_mk_octets    = octets;
      md_mk_first_seq = seq;
      md_mk_first_ns  = drop_time[79:16];
    end else begin
      md_mk_records += 1;
      md_mk_octets += octets;
    end
    md_mk_pending   = 1;
    md_mk_last_time = drop_time;
    md_mk_settle    = 2;
  endtask

  function automatic record_t header_record(input logic [79:0] rec_time, input int addr,
                                            input int words);
    record_t rec = new();
    rec.time_key = rec_time;
    rec.addr     = addr & 4095;
    rec.len      = words;
    for (int i = 0; i < 4; i++) rec.words.push_back('0);
    rec.words[1] = rec_time[79:16];
    return rec;
  endfunction

  // Handles the entry of the previous cycle, as the unit does in this one
  task automatic model_cycle(output bit p2_next, output record_t p2_rec);
    bit is_start, is_data, is_line;
    logic [ 1:0] kind_type;
    logic [63:0] payload;
    logic [41:0] ctrl;
    int          room;
    bit          desc_full;
    bit          close;
    bit          trunc;
    logic [ 1:0] chk;
    bit code_err, giant, runt;
    int settle_now;
    bit dropped_end;

    p2_next     = 0;
    dropped_end = 0;
    p2_rec      = null;
    settle_now  = md_mk_settle;
    if (md_mk_settle > 0) md_mk_settle--;
    kind_type = md_bk.entry[`ISL_RXE_TYPE];
    payload = md_bk.entry[105:42];
    ctrl = md_bk.entry[41:0];
    is_start = md_bk.valid && kind_type == `ISL_RXT_START;
    is_data = md_bk.valid && kind_type == `ISL_RXT_DATA;
    is_line = md_bk.valid && kind_type == `ISL_RXT_LINE;
    room = room_words();
    desc_full = (md_dq_count + md_p2_valid) >= 4;
    close = 0;
    trunc = 0;
    chk = ctrl[6:5];
    code_err = ctrl[7];
    giant = ctrl[8];
    runt = ctrl[9];

    if (is_start) begin
      md_snap      = md_bank_snap[md_bk.entry[`ISL_RXE_BANK]];
      md_filt_en   = md_bank_filt_en[md_bk.entry[`ISL_RXE_BANK]];
      md_filt_mask = md_bank_filt_mask[md_bk.entry[`ISL_RXE_BANK]];
      md_filt_cmp  = md_bank_filt_cmp[md_bk.entry[`ISL_RXE_BANK]];
      md_rec_seq   = md_seq_count;
      md_seq_count = md_seq_count + 1;
      md_rec_time  = {payload, ctrl[15:0]};
      md_rec_ctrl  = ctrl[26:16];
      md_snap_left = snap_clamp(md_snap);
      md_caplen    = 0;
      md_wirelen   = 0;
      md_idle      = 0;
      md_data.delete();
      md_open = 1;
      md_keep = !md_mk_pending && room >= need_words(md_snap) + 4;
      if (md_keep) begin
        md_start = md_head;
        md_head  = (md_head + 4) & 8191;
      end else begin
        model_drop(md_rec_time, 0, md_rec_seq);
        drops_at_start++;
      end
    end else if (is_data && md_open) begin
      int nbytes = ctrl[3:0];
      int take;
      md_idle = 0;
      md_wirelen += nbytes;
      take = md_keep ? ((md_snap_left < nbytes) ? md_snap_left : nbytes) : 0;
      if (take > 0) begin
        logic [63:0] word = '0;
        for (int i = 0; i < take; i++) word[i*8+:8] = payload[i*8+:8];
        md_data.push_back(word);
        md_caplen += take;
        md_snap_left -= take;
        md_head = (md_head + 1) & 8191;
      end
      if (ctrl[4]) close = 1;
    end else if (!md_bk.valid && md_open) begin
      if (md_bk.src_reset || md_idle >= MAX_IDLE) begin
        close    = 1;
        trunc    = 1;
        chk      = `ISL_CHK_NONE;
        code_err = 0;
        giant    = 0;
        runt     = 0;
      end
      md_idle++;
    end

    if (close) begin
      logic [7:0] classes;
      logic [2:0] word2_bits = trunc ? 3'd0 : result_word2(md_bk);
      logic [63:0] word3 = trunc ? 64'd0 : result_word3(md_bk);
      logic [5:0] left_code = trunc ? 6'd0 : result_left(md_bk);
      logic [15:0] cmp = trunc ? 16'd0 : md_bk.ph[`ISL_PH_CMP];
      if (!trunc) results_used++;
      if (!trunc && left_code != 6'd0 && left_code != 6'd63) left_codes_mid++;
      if (!trunc && left_code == 6'd63) left_codes_top++;
      classes = {
        md_rec_ctrl[2:0] == `ISL_KIND_BAD_SMD,
        trunc,
        md_rec_ctrl[8],
        md_rec_ctrl[7],
        runt,
        giant,
        code_err,
        chk == `ISL_CHK_BAD
      };
      md_open = 0;
      if (trunc) md_cnt_trunc++;
      if (!md_keep) begin
        dropped_end = 1;
        md_mk_octets += md_wirelen;
        md_cnt_drop_oct += md_wirelen;
      end else if (md_filt_en && (classes & md_filt_mask) == 0 && (cmp & md_filt_cmp) == 0) begin
        md_cnt_filtered++;
        total_filtered++;
        md_head = md_start;
      end else if (desc_full) begin
        md_head = md_start;
        model_drop(md_rec_time, md_wirelen, md_rec_seq);
        drops_at_end++;
      end else begin
        record_t rec;
        int words = 4 + md_data.size();
        rec = header_record(md_rec_time, md_start, words);
        rec.words[0] = {
          md_rec_time[15:0],
          left_code[1:0],
          14'(md_caplen),
          left_code[5:2],
          md_rec_ctrl[9],
          1'b0,
          4'd0,
          2'(PORT),
          `ISL_REC_FRAME,
          16'(words * 8)
        };
        rec.words[2] = {
          md_rec_seq,
          word2_bits,
          trunc,
          md_rec_ctrl[8],
          md_rec_ctrl[7],
          runt,
          giant,
          code_err,
          md_rec_ctrl[6:5],
          md_rec_ctrl[4:3],
          md_rec_ctrl[2:0],
          chk,
          14'(md_wirelen)
        };
        rec.words[3] = word3;
        foreach (md_data[i]) rec.words.push_back(md_data[i]);
        p2_next = 1;
        p2_rec  = rec;
      end
    end

    if (is_line) begin
      logic [79:0] line_time = {payload, ctrl[15:0]};
      if (!md_mk_pending && !desc_full && room >= 8) begin
        record_t rec = header_record(line_time, md_head, 4);
        rec.words[0] = {line_time[15:0], 26'd0, 2'(PORT), `ISL_REC_LINE, 16'd32};
        rec.words[2] = {32'd0, ctrl[41:18], 6'd0, ctrl[17:16]};
        md_head = (md_head + 4) & 8191;
        p2_next = 1;
        p2_rec = rec;
      end else begin
        model_drop(line_time, 0, md_seq_count);
        drops_of_lines++;
      end
    end

    if (((!md_bk.valid && !md_open) || dropped_end) && md_mk_pending && settle_now == 0 &&
            !desc_full && room >= need_words(
            md_snap
        ) + 8) begin
      record_t rec = header_record(md_mk_last_time, md_head, 4);
      logic [63:0] span = md_mk_last_time[79:16] - md_mk_first_ns;
      rec.words[0] = {
        md_mk_last_time[15:0], 16'd0, `ISL_DROP_RECBUF, 6'd0, 2'(PORT), `ISL_REC_DROP, 16'd32
      };
      rec.words[2] = {md_mk_octets, md_mk_records};
      rec.words[3] = {(span > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : span[31:0], md_mk_first_seq};
      md_head = (md_head + 4) & 8191;
      md_mk_pending = 0;
      p2_next = 1;
      p2_rec = rec;
    end
  endtask

  // -------------------------------------------------------------------------
  // Analysis results
  // -------------------------------------------------------------------------
  logic [151:0] ph_sched[longint];
  logic [ 71:0] pg_sched[longint];
  logic [ 95:0] pt_sched[longint];
  longint tb_cycle = 0;

  // Called at the end of the model's cycle, after this cycle's ENDs are scheduled
  task automatic drive_results();
    if (!rst_n) begin
      ph_sched.delete();
      pg_sched.delete();
      pt_sched.delete();
    end
    ph_valid <= ph_sched.exists(tb_cycle);
    ph_data  <= ph_sched.exists(tb_cycle) ? ph_sched[tb_cycle] :
        {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    pg_valid <= pg_sched.exists(tb_cycle);
    pg_data  <= pg_sched.exists(tb_cycle) ? pg_sched[tb_cycle] : {$urandom(), $urandom(), $urandom()};
    pt_valid <= pt_sched.exists(tb_cycle);
    pt_data  <= pt_sched.exists(tb_cycle) ? pt_sched[tb_cycle] : {$urandom(), $urandom(), $urandom()};
    ph_sched.delete(tb_cycle);
    pg_sched.delete(tb_cycle);
    pt_sched.delete(tb_cycle);
    tb_cycle++;
  endtask

  // -------------------------------------------------------------------------
  // Model clocking
  // -------------------------------------------------------------------------
  logic    [79:0] wm_max;
  bit             wm_max_valid;
  logic    [79:0] last_desc_time;
  bit             last_desc_valid;
  record_t        packer_q        [$];

  // Delayed core time and compensation, kept through resets like the unit's
  always @(posedge clk) begin
    md_core_d2    <= md_core_d1;
    md_core_d1    <= core_time;
    md_latcomp_d3 <= md_latcomp_d2;
    md_latcomp_d2 <= md_latcomp_d1;
    md_latcomp_d1 <= cfg_latcomp;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      wm_max_valid    = 0;
      last_desc_valid = 0;
    end else begin
      bit      p2_next;
      record_t p2_rec;

      line_q.push_back(model_front());
      md_bk = line_q.pop_front();
      if (cross_on) md_bk.ph = ph_valid_dut ? ph_data_dut : '0;
      model_cycle(p2_next, p2_rec);

      if (md_p2_valid) begin
        exp_q.push_back(md_p2_rec);
        md_dq_count++;
      end
      md_p2_valid = p2_next;
      md_p2_rec   = p2_rec;

      // Watermark bound against every later descriptor
      if (wm_busy) begin
        if (!wm_max_valid || wm_time > wm_max) wm_max = wm_time;
        wm_max_valid = 1;
      end

      if (m_desc_valid && m_desc_ready) begin
        record_t rec;
        md_dq_count--;
        md_cnt_records++;
        if (wm_max_valid && m_desc_time < wm_max) begin
          wm_checks++;
          fail($sformatf("descriptor time %h below an earlier watermark %h", m_desc_time, wm_max));
        end else if (wm_max_valid) begin
          wm_checks++;
        end
        if (last_desc_valid && m_desc_time < last_desc_time) fail("descriptor times decrease");
        last_desc_time  = m_desc_time;
        last_desc_valid = 1;
        if (exp_q.size() == 0) begin
          fail("descriptor with no expected record");
        end else begin
          rec = exp_q.pop_front();
          if (m_desc_time !== rec.time_key || m_desc_addr !== rec.addr[11:0] ||
                        m_desc_len !== rec.len[10:0])
            fail($sformatf(
                 "descriptor %h/%0d/%0d expected %h/%0d/%0d",
                 m_desc_time,
                 m_desc_addr,
                 m_desc_len,
                 rec.time_key,
                 rec.addr,
                 rec.len
                 ));
          packer_q.push_back(rec);
        end
      end

      if (s_rel_valid) md_tail = (md_tail + s_rel_len) & 8191;
      if (cfg_apply) begin
        md_last_bank = !md_last_bank;
        md_bank_snap[md_last_bank] = cfg_snap_len;
        md_bank_filt_en[md_last_bank] = cfg_filter_en;
        md_bank_filt_mask[md_last_bank] = cfg_filter_mask;
        md_bank_filt_cmp[md_last_bank] = cfg_filter_cmp;
      end
      md_in_valid     = s_rx_valid && s_rx_ready;
      md_in_entry     = s_rx_entry;
      md_in_src_reset = s_rx_src_reset;
      md_in_ph        = '0;
      md_in_pg        = '0;
      md_in_pt        = '0;

      // Results of an END, driven at their latencies after the cycle it was taken in
      if (md_in_valid && md_in_entry[`ISL_RXE_TYPE] == `ISL_RXT_DATA && md_in_entry[4]) begin
        md_in_ph = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
        md_in_pg = {$urandom(), $urandom(), $urandom()};
        // Spread LEFT over every exponent, with the saturating and never values
        md_in_pg[`ISL_PG_LEFT] = $urandom() >> $urandom_range(0, 31);
        if ($urandom_range(0, 15) == 0) md_in_pg[`ISL_PG_LEFT] = 32'hFFFFFFFF;
        if ($urandom_range(0, 15) == 0) md_in_pg[`ISL_PG_LEFT] = `ISL_LEFT_SAT_NS - $urandom_range(0, 1);
        md_in_pt = {$urandom(), $urandom(), $urandom()};
        ph_sched[tb_cycle+`ISL_ANL_LAT-1] = md_in_ph;
        pg_sched[tb_cycle+`ISL_GATE_LAT-1] = md_in_pg;
        pt_sched[tb_cycle+`ISL_PT_LAT-1] = md_in_pt;
        results_sent++;
      end
    end
    drive_results();
  end


  // =========================================================================
  // Packer: reads each record, compares it and releases it in order
  // =========================================================================
  int slow_reader = 0;
  int desc_block = 0;
  int rd_lines_q[$];
  int rd_issue_q[$];
  logic [63:0] rd_words[$];
  bit packer_busy = 0;
  record_t packer_rec;
  int packer_lines_left;
  int release_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_rd_valid  <= 0;
      s_rel_valid <= 0;
      packer_q.delete();
      rd_lines_q.delete();
      rd_issue_q.delete();
      rd_words.delete();
      packer_busy = 0;
    end else begin
      s_rel_valid <= 0;

      // Returned lines
      if (m_rd_valid) begin
        if (rd_issue_q.size() == 0) fail("read data with no request");
        else void'(rd_issue_q.pop_front());
        for (int w = 0; w < 8; w++) rd_words.push_back(m_rd_data[w*64+:64]);
        packer_lines_left--;
      end

      // Request accepted
      if (s_rd_valid && s_rd_ready) begin
        rd_issue_q.push_back(s_rd_addr);
        void'(rd_lines_q.pop_front());
      end

      // Next record
      if (!packer_busy && packer_q.size() > 0) begin
        int first_line;
        int lines;
        packer_rec        = packer_q.pop_front();
        packer_busy       = 1;
        first_line        = packer_rec.addr / 8;
        lines             = ((packer_rec.addr % 8) + packer_rec.len + 7) / 8;
        packer_lines_left = lines;
        rd_words.delete();
        for (int l = 0; l < lines; l++) rd_lines_q.push_back((first_line + l) % 512);
        release_wait = slow_reader ? $urandom_range(20, 200) : $urandom_range(0, 3);
      end

      // Record complete: compare and release
      if (packer_busy && packer_lines_left == 0) begin
        if (release_wait > 0) begin
          release_wait--;
        end else begin
          int offset;
          offset = packer_rec.addr % 8;
          for (int i = 0; i < packer_rec.len; i++) begin
            checked_words++;
            if (rd_words[offset+i] !== packer_rec.words[i]) begin
              fail($sformatf(
                   "record at %0d word %0d is %h expected %h",
                   packer_rec.addr,
                   i,
                   rd_words[offset+i],
                   packer_rec.words[i]
                   ));
            end
          end
          checked_records++;
          if (packer_rec.words[0][19:16] == `ISL_REC_DROP) checked_markers++;
          if (packer_rec.words[0][19:16] == `ISL_REC_DROP && packer_rec.words[3][63:32] == '1)
            saturated_spans++;
          if (packer_rec.words[0][19:16] == `ISL_REC_LINE) line_records++;
          if (packer_rec.words[0][19:16] == `ISL_REC_FRAME && packer_rec.words[2][28])
            trunc_records++;
          s_rel_valid <= 1;
          s_rel_len   <= packer_rec.len[10:0];
          packer_busy = 0;
        end
      end

      // Requests, held until taken, with gaps when the reader is slow
      if (s_rd_valid && !s_rd_ready) begin
        s_rd_valid <= 1;
      end else if (rd_lines_q.size() > 0 && (!slow_reader || $urandom_range(0, 7) == 0)) begin
        s_rd_valid <= 1;
        s_rd_addr  <= rd_lines_q[0][8:0];
      end else begin
        s_rd_valid <= 0;
      end
    end
  end

  always @(posedge clk) begin
    m_desc_ready <= (desc_block == 0) ?
        1'b1 : (desc_block == 1) ? ($urandom_range(0, 15) == 0) : 1'b0;
  end

  // =========================================================================
  // Stimulus
  // =========================================================================
  int mpackets_sent = 0;
  int lines_sent = 0;

  // The testbench stands in for the receiver and the tag gate: a START or
  // line event takes a pending apply once its time reaches the key, an idle
  // port takes it when the next apply comes after its key, and every entry
  // names the bank of the apply in force.
  bit          drv_bank = 0;
  bit          drv_pending = 0;
  bit          drv_pending_bank = 0;
  logic [63:0] drv_key;

  // A core reset empties both banks, and the next apply fills bank 1
  always @(posedge clk) begin
    if (!rst_n) begin
      drv_bank         = 0;
      drv_pending      = 0;
      drv_pending_bank = 0;
    end
  end

  function automatic void drv_apply(input logic [63:0] key);
    if (drv_pending && now_ns >= drv_key) drv_bank = drv_pending_bank;
    drv_pending      = 1;
    drv_pending_bank = !drv_pending_bank;
    drv_key          = key;
  endfunction

  task automatic send(input logic [107:0] entry);
    if (entry[107:106] != `ISL_RXT_DATA && drv_pending && entry[105:42] >= drv_key) begin
      drv_bank    = drv_pending_bank;
      drv_pending = 0;
    end
    s_rx_valid = 1;
    s_rx_entry = {1'b0, drv_bank, entry};
    @(posedge clk) #0.1;
    s_rx_valid = 0;
    s_rx_entry = {$urandom(), $urandom(), $urandom(), $urandom()};
  endtask

  task automatic idle(input int cycles);
    s_rx_valid = 0;
    repeat (cycles) @(posedge clk) #0.1;
  endtask

  function automatic logic [107:0] start_entry(input logic [63:0] ns, input logic [15:0] frac,
                                               input logic [2:0] kind, input logic [1:0] frame,
                                               input logic [1:0] frag, input bit frag_break,
                                               input bit bad_pre, input bit unlocked);
    logic [41:0] ctrl = {$urandom(), $urandom()};
    ctrl[15:0]  = frac;
    ctrl[18:16] = kind;
    ctrl[20:19] = frame;
    ctrl[22:21] = frag;
    ctrl[23]    = frag_break;
    ctrl[24]    = bad_pre;
    ctrl[25]    = unlocked;
    ctrl[26]    = $urandom_range(0, 1);
    return {`ISL_RXT_START, ns, ctrl};
  endfunction

  task automatic send_mpacket(input int length, input int gap_max, input int cut,
                              input longint skew = 0);
    logic [2:0] kind = $urandom_range(0, 5);
    int         entries = (length == 0) ? 1 : (length + 7) / 8;
    bit         empty_last = (length > 0 && length % 8 == 0 && $urandom_range(0, 7) == 0);
    int         total_entries;
    now_ns = now_ns + $urandom_range(1, 40);
    send(start_entry(
         now_ns + skew,
         $urandom(),
         kind,
         $urandom(),
         $urandom(),
         $urandom_range(
             0, 9
         ) == 0,
         $urandom_range(
             0, 9
         ) == 0,
         $urandom_range(
             0, 9) == 0
         ));
    mpackets_sent++;
    total_entries = entries + (empty_last ? 1 : 0);
    for (int e = 0; e < total_entries; e++) begin
      logic [41:0] ctrl;
      int          nbytes;
      bit          last;
      ctrl = {$urandom(), $urandom()};
      last = (e == total_entries - 1);
      if (cut >= 0 && e == cut) return;
      nbytes = (e >= entries) ? 0 : (e == entries - 1) ? length - 8 * e : 8;
      ctrl[3:0] = nbytes;
      ctrl[4] = last;
      ctrl[6:5] = $urandom_range(0, 3);
      ctrl[7] = $urandom_range(0, 7) == 0;
      ctrl[8] = $urandom_range(0, 15) == 0;
      ctrl[9] = $urandom_range(0, 15) == 0;
      ctrl[23:10] = length;
      send({`ISL_RXT_DATA, {$urandom(), $urandom()}, ctrl});
      if (gap_max > 0 && $urandom_range(0, 3) == 0) idle($urandom_range(1, gap_max));
    end
    now_ns = now_ns + length / 3;
  endtask

  // A 64-octet express frame stamped at the given time, then the idle
  // cycles that make its wire period of 84 octets (10.5 cycles)
  int stamped_frames = 0;

  task automatic send_stamped(input logic [63:0] stamp_ns);
    send(start_entry(stamp_ns, $urandom(), `ISL_KIND_EXPRESS, 0, 0, 0, 0, 0));
    mpackets_sent++;
    for (int e = 0; e < 8; e++) begin
      logic [41:0] ctrl = '0;
      ctrl[3:0]   = 8;
      ctrl[4]     = (e == 7);
      ctrl[6:5]   = `ISL_CHK_FCS;
      ctrl[23:10] = 64;
      send({`ISL_RXT_DATA, {$urandom(), $urandom()}, ctrl});
    end
    idle(1 + stamped_frames % 2);
    stamped_frames++;
  endtask

  // First-octet time of a frame whose START is presented now, for a port
  // with the given compensation and a receive latency of 18 to 24 ns
  function automatic logic [63:0] true_stamp(input int latcomp_ns);
    return core_time[79:16] - 64'($urandom_range(18, 24)) - 64'(latcomp_ns);
  endfunction

  task automatic send_line();
    logic [41:0] ctrl = {$urandom(), $urandom()};
    now_ns = now_ns + $urandom_range(1, 20);
    send({`ISL_RXT_LINE, now_ns, ctrl});
    lines_sent++;
  endtask

  function automatic int random_length();
    int pick = $urandom_range(0, 99);
    if (pick < 5) return $urandom_range(0, 8);
    if (pick < 60) return $urandom_range(60, 130);
    if (pick < 90) return $urandom_range(130, 600);
    return $urandom_range(600, 2500);
  endfunction

  task automatic traffic(input int count, input int gap_max);
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(0, 19) == 0) send_line();
      send_mpacket(random_length(), gap_max, -1);
      if (gap_max > 0) idle($urandom_range(0, gap_max));
    end
  endtask

  task automatic apply_config(input int snap, input bit filter_en, input logic [7:0] mask,
                              input int key_ahead, input logic [15:0] cmp = '0);
    @(posedge clk) #0.1;
    cfg_snap_len    = snap;
    cfg_filter_en   = filter_en;
    cfg_filter_mask = mask;
    cfg_filter_cmp  = cmp;
    drv_apply(now_ns + key_ahead);
    cfg_apply       = 1;
    @(posedge clk) #0.1;
    cfg_apply = 0;
  endtask

  // -------------------------------------------------------------------------
  // Counters against the model
  // -------------------------------------------------------------------------
  task automatic check_counters();
    if (counters[0+:32] !== 32'(md_cnt_records))
      fail($sformatf("records counter %0d expected %0d", counters[0+:32], md_cnt_records));
    if (counters[32+:32] !== 32'(md_cnt_drops))
      fail($sformatf("drops counter %0d expected %0d", counters[32+:32], md_cnt_drops));
    if (counters[64+:32] !== 32'(md_cnt_drop_oct))
      fail($sformatf("drop octets counter %0d expected %0d", counters[64+:32], md_cnt_drop_oct));
    if (counters[96+:32] !== 32'(md_cnt_filtered))
      fail($sformatf("filtered counter %0d expected %0d", counters[96+:32], md_cnt_filtered));
    if (counters[128+:32] !== 32'(md_cnt_trunc))
      fail($sformatf("truncated counter %0d expected %0d", counters[128+:32], md_cnt_trunc));
  endtask

  task automatic drain();
    idle(MAX_IDLE + 100);
    slow_reader = 0;
    desc_block  = 0;
    idle(3000);
    if (exp_q.size() != 0 || packer_q.size() != 0 || packer_busy || md_mk_pending)
      fail($sformatf(
           "not drained: %0d expected, %0d at packer, marker %0d",
           exp_q.size(),
           packer_q.size(),
           md_mk_pending
           ));
    check_counters();
  endtask


  // =========================================================================
  // Parser and builder at one apply
  // =========================================================================
  // The header parser takes the same entries and its result reaches the
  // builder. An apply at once changes comparator 5 and sets the filter on it,
  // and is pulsed in a chosen entry cycle of a stream of back-to-back frames.
  // Both units must take it from the same START, the first one whose time is
  // at or above the key, which the testbench marks with the new bank.
  localparam logic [31:0] CMP_OLD = 32'hA1B2_C3D4;
  localparam logic [31:0] CMP_NEW = 32'h5E6F_7081;

  reg           prs_rb_valid = 0;
  reg           prs_rb_write = 0;
  reg  [  19:0] prs_rb_addr = '0;
  reg  [  31:0] prs_rb_wdata = '0;
  wire          prs_rb_ack;
  wire [  31:0] prs_rb_rdata;
  wire [  15:0] prs_pw_cmp;
  wire [   2:0] prs_pw_oct;
  wire          prs_pe_valid;
  wire [   2:0] prs_pe_class;
  wire          prs_pc_valid;
  wire [   2:0] prs_pc_class;
  wire          prs_sid_valid;
  wire [  97:0] prs_sid_key;

  isl_hdr_parser #(
      .PORT(0)
  ) u_parser (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_apply   (cfg_apply),
      .rb_valid    (prs_rb_valid),
      .rb_write    (prs_rb_write),
      .rb_addr     (prs_rb_addr),
      .rb_wdata    (prs_rb_wdata),
      .rb_ack      (prs_rb_ack),
      .rb_rdata    (prs_rb_rdata),
      .s_rx_valid  (s_rx_valid && s_rx_ready),
      .s_rx_entry  (s_rx_entry),
      .pw_cmp      (prs_pw_cmp),
      .pw_oct      (prs_pw_oct),
      .pe_valid    (prs_pe_valid),
      .pe_class    (prs_pe_class),
      .pc_valid    (prs_pc_valid),
      .pc_class    (prs_pc_class),
      .ph_valid    (prs_ph_valid),
      .ph_data     (prs_ph_data),
      .m_sid_valid (prs_sid_valid),
      .m_sid_key   (prs_sid_key),
      .s_sid_valid (1'b0),
      .s_sid_hit   (1'b0),
      .s_sid_handle(12'd0)
  );

  task automatic parser_write(input logic [9:0] offset, input logic [31:0] data);
    prs_rb_valid = 1;
    prs_rb_write = 1;
    prs_rb_addr  = {8'h03, 2'd0, offset};
    prs_rb_wdata = data;
    do @(posedge clk) #0.1; while (!prs_rb_ack);
    prs_rb_valid = 0;
    prs_rb_write = 0;
  endtask

  // Expected comparator 5 of every frame, in order, from the adoption rule
  bit     cross_exp_cmp   [$];
  bit     cross_pending = 0;
  bit     cross_new = 0;
  logic [63:0] cross_key;
  int     cross_checked = 0;
  int     cross_adopt_at[10];
  int     cross_new_before = 0;
  int     cross_new_after = 0;

  always @(posedge clk) begin
    if (cross_on && prs_ph_valid) begin
      if (cross_exp_cmp.size() == 0) fail("parser result with no frame");
      else begin
        bit want;
        want = cross_exp_cmp.pop_front();
        if (prs_ph_data[`ISL_PH_CMP] !== {10'd0, want, 5'd0})
          fail($sformatf("apply round: parser comparators %h, expected bit 5 %0d",
                         prs_ph_data[`ISL_PH_CMP], want));
        cross_checked++;
      end
    end
  end

  // One untagged 64-octet express frame whose first four octets are head.
  // The apply is pulsed with entry apply_entry (0 the START), -1 for none.
  task automatic cross_frame(input logic [31:0] head, input int apply_entry, input logic [63:0] key);
    logic [7:0] octets[64];
    bit adopts;
    for (int i = 0; i < 64; i++) octets[i] = 8'($urandom);
    {octets[0], octets[1], octets[2], octets[3]} = head;
    octets[12] = 8'h08;
    octets[13] = 8'h00;
    now_ns = now_ns + 30;
    for (int e = 0; e < 9; e++) begin
      logic [107:0] entry;
      if (e == apply_entry) begin
        cfg_filter_en   = 1;
        cfg_filter_mask = '0;
        cfg_filter_cmp  = 16'h0020;
        drv_apply(key);
        cfg_apply       = 1;
        cross_pending   = 1;
        cross_key       = key;
      end
      if (e == 0) begin
        entry = start_entry(now_ns, 16'd0, `ISL_KIND_EXPRESS, 0, 0, 0, 0, 0);
        adopts = cross_pending && now_ns >= cross_key;
        if (adopts) begin
          cross_pending = 0;
          cross_new = 1;
          if (cfg_filter_en) cross_adopt_at[(apply_entry < 0) ? 9 : apply_entry]++;
        end
        cross_exp_cmp.push_back(cross_new ? (head == CMP_NEW) : (head == CMP_OLD));
        if (head == CMP_NEW && !cross_new) cross_new_before++;
        if (head == CMP_NEW && cross_new) cross_new_after++;
      end else begin
        logic [41:0] ctrl = '0;
        logic [63:0] data;
        for (int j = 0; j < 8; j++) data[8*j+:8] = octets[8*(e-1)+j];
        ctrl[3:0]   = 4'd8;
        ctrl[4]     = (e == 8);
        ctrl[6:5]   = `ISL_CHK_FCS;
        ctrl[23:10] = 14'd64;
        entry = {`ISL_RXT_DATA, data, ctrl};
      end
      send(entry);
      cfg_apply = 0;
    end
    mpackets_sent++;
  endtask

  task automatic cross_rounds();
    int filtered_before = total_filtered;
    now_ns = core_time[79:16] + 64'd100;
    parser_write(10'h150, 32'h8000_0000);
    parser_write(10'h154, 32'hFFFF_FFFF);
    parser_write(10'h158, CMP_OLD);
    apply_config(128, 0, 0, 0);
    idle(20);
    cross_on = 1;
    for (int round = 0; round < 40; round++) begin
      int at_frame = $urandom_range(12, 16);
      int at_entry = round % 9;
      logic [63:0] key;
      // the next comparator value waits in the shadow copy until the apply
      parser_write(10'h158, CMP_NEW);
      idle(`ISL_ANL_LAT + 4);
      cross_new = 0;
      for (int k = 0; k < 24; k++) begin
        int pick = $urandom_range(0, 9);
        logic [31:0] head = (pick < 5) ? CMP_NEW : (pick < 8) ? CMP_OLD : 32'($urandom);
        // at-once keys: below every frame, or the request time a little
        // ahead of the next frames
        key = (round % 3 == 2) ? now_ns + 64'd45 : now_ns - 64'd1000;
        cross_frame(head, (k == at_frame) ? at_entry : -1, key);
      end
      idle(`ISL_ANL_LAT + 4);
      if (cross_pending) fail("apply round: the apply was never adopted");
      // back to the old comparator and no filter for the next round
      parser_write(10'h158, CMP_OLD);
      cfg_filter_en  = 0;
      cfg_filter_cmp = '0;
      drv_apply(now_ns);
      cfg_apply      = 1;
      cross_pending  = 1;
      cross_key      = now_ns;
      @(posedge clk) #0.1;
      cfg_apply = 0;
      idle(4);
      cross_frame(32'($urandom), -1, now_ns);
      idle(`ISL_ANL_LAT + 4);
      if (cross_pending) fail("apply round: the reverting apply was never adopted");
    end
    cross_on = 0;
    if (cross_exp_cmp.size() != 0) fail("apply rounds: parser results missing");
    $display("RESULT record_builder: apply rounds, %0d parser results checked, new-value frames %0d before and %0d after adoption, %0d filtered",
             cross_checked, cross_new_before, cross_new_after, total_filtered - filtered_before);
    if (cross_adopt_at[0] == 0 || cross_adopt_at[9] == 0)
      fail("apply rounds: no adoption at the apply cycle or after it");
  endtask

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  int drops_total = 0;
  int cascade_rounds = 0;
  int errors_before_cascade = 0;

  initial begin
    repeat (5) @(posedge clk) #0.1;
    rst_n = 1;

    // Ordinary traffic with gaps
    traffic(1500, 3);
    drain();

    // Snap lengths applied at a key
    apply_config(64, 0, 0, 500);
    traffic(100, 2);
    apply_config(0, 0, 0, 0);
    traffic(50, 2);
    apply_config(9, 0, 0, 100);
    traffic(50, 2);
    apply_config(20000, 0, 0, 100);
    traffic(40, 2);
    apply_config(128, 0, 0, 0);
    drain();

    // Two applies without a START between them. The second one fills the
    // bank of the last START, and the next START must still load its values.
    traffic(20, 2);
    apply_config(224, 0, 0, 0);
    idle(40);
    apply_config(224, 1, 8'hFF, 0);
    traffic(60, 2);
    apply_config(128, 0, 0, 0);
    drain();

    // Back-to-back 65-octet frames at snap 128
    begin
      int drops_before;
      int records_before;
      realtime start_time;
      drops_before = md_cnt_drops;
      records_before = md_cnt_records;
      start_time = $realtime;
      for (int n = 0; n < 400; n++) send_mpacket(65, 0, -1);
      $display(
          "MEASURE back-to-back 65-octet frames, snap 128: 400 mPackets in %0d cycles, one entry per cycle",
          $rtoi(($realtime - start_time) / 2.56));
      drain();
      if (md_cnt_drops != drops_before) fail("drops with back-to-back 65-octet frames");
      $display("MEASURE back-to-back 65-octet frames, snap 128: %0d records, %0d drops",
               md_cnt_records - records_before, md_cnt_drops - drops_before);
    end

    // Slow reader: buffer full, drops and markers, one span over 2^32 ns
    slow_reader = 1;
    traffic(500, 0);
    slow_reader = 0;
    drain();

    // Drops on both sides of a time jump over 2^32 ns, the marker held back
    // by a stopped descriptor queue
    desc_block = 2;
    for (int n = 0; n < 50 && !md_mk_pending; n++) send_mpacket(random_length(), 1, -1);
    now_ns = now_ns + 64'd5_000_000_000;
    traffic(5, 1);
    desc_block = 0;
    drain();

    // Descriptor backpressure
    desc_block = 1;
    traffic(200, 1);
    desc_block = 0;
    drain();

    // Filter on error classes, then on comparators alone and on both
    for (int round = 0; round < 4; round++) begin
      apply_config(128, 1, 8'($urandom()), 0);
      traffic(100, 2);
    end
    for (int round = 0; round < 4; round++) begin
      apply_config(128, 1, (round < 2) ? 8'd0 : 8'($urandom()), 0,
                   16'(1 << $urandom_range(0, 15)) | 16'(1 << $urandom_range(0, 15)));
      traffic(100, 2);
    end
    apply_config(128, 0, 0, 0);
    drain();

    // Truncation by source reset and by timeout
    for (int n = 0; n < 20; n++) begin
      send_mpacket(200, 1, $urandom_range(0, 20));
      s_rx_src_reset = 1;
      idle($urandom_range(1, 8));
      s_rx_src_reset = 0;
      idle($urandom_range(0, 2));
      traffic(3, 1);
    end
    for (int n = 0; n < 3; n++) begin
      send_mpacket(300, 1, $urandom_range(0, 30));
      idle(MAX_IDLE + $urandom_range(5, 50));
      traffic(5, 1);
    end
    drain();

    // Core reset in mid-traffic, with a START in the first cycle after it
    for (int n = 0; n < 4; n++) begin
      fork
        traffic(1000, 1);
      join_none
      repeat ($urandom_range(200, 2000)) @(posedge clk) #0.1;
      rst_n = 0;
      disable fork;
      s_rx_valid     = 0;
      s_rx_src_reset = 0;
      repeat ($urandom_range(2, 6)) @(posedge clk) #0.1;
      rst_n = 1;
      resets_done++;
      send_mpacket(100, 0, -1);
      traffic(30, 1);
      drain();
    end

    // Port time ahead of the core and behind the previous START, as after
    // a core reset or a port reset alone
    for (int n = 0; n < 20; n++) begin
      send_mpacket(random_length(), 1, -1);
      send_mpacket(random_length(), 1, -1,
                   longint'(core_time[79:16]) - longint'(now_ns) + 1100 + $urandom_range(0, 100000
                   ));
      idle($urandom_range(0, 3));
      send_mpacket(random_length(), 1, -1, -longint'($urandom_range(1, 100000)));
      traffic(2, 1);
    end
    now_ns = core_time[79:16] + 64'd2000;
    traffic(20, 1);
    drain();

    // Replaced times followed by back-to-back 64-octet frames, with the
    // compensation at 0 and at 130 ns. Core time runs free and every frame
    // is stamped as a port would stamp it, except those that stand for a port
    // time that restarted, one not yet acquired, or a raised compensation.
    // Frames after the replaced ones keep their own times.
    core_free = 1;
    errors_before_cascade = errors;
    for (int round = 0; round < 6; round++) begin
      int latcomp_ns;
      int replaced_before;
      latcomp_ns  = (round % 2 == 0) ? 0 : 130;
      cfg_latcomp = latcomp_ns << 16;
      idle(4);
      for (int n = 0; n < 10; n++) send_stamped(true_stamp(latcomp_ns));
      replaced_before = replaced_ahead + replaced_behind;
      case (round / 2)
        0: for (int n = 0; n < 3; n++) send_stamped(64'd5000 + 64'(27 * n));
        1: for (int n = 0; n < 3; n++) send_stamped(core_time[79:16] + 64'd5000);
        default: begin
          cfg_latcomp = (latcomp_ns + 100) << 16;
          for (int n = 0; n < 6; n++) send_stamped(true_stamp(latcomp_ns + 100));
          latcomp_ns += 100;
        end
      endcase
      for (int n = 0; n < 10; n++) send_stamped(true_stamp(latcomp_ns));
      count_tail = 1;
      for (int n = 0; n < 30; n++) send_stamped(true_stamp(latcomp_ns));
      idle(2);
      count_tail = 0;
      if (replaced_ahead + replaced_behind == replaced_before)
        fail($sformatf("cascade round %0d: nothing replaced", round));
      cascade_rounds++;
    end
    cfg_latcomp = 0;
    drain();
    if (replaced_tail != 0)
      fail($sformatf("%0d frames replaced after a replacement", replaced_tail));
    $display("RESULT record_builder: %0d mismatches in the cascade rounds",
             errors - errors_before_cascade);
    core_free = 0;
    now_ns = core_time[79:16] + 64'd100;

    // Parser and builder adopting one apply
    cross_rounds();
    drain();

    // Mixed load with everything at once
    slow_reader = 1;
    apply_config(256, 1, 8'hFF, 0);
    traffic(300, 0);
    slow_reader = 0;
    apply_config(128, 0, 0, 0);
    drain();

    $display(
        "RESULT record_builder: %0d records checked (%0d words), %0d markers, %0d lines, %0d truncated",
        checked_records, checked_words, checked_markers, line_records, trunc_records);
    $display(
        "RESULT record_builder: %0d mPackets sent, drops %0d, filtered %0d, watermark checks %0d, resets %0d",
        mpackets_sent, total_drops, total_filtered, wm_checks, resets_done);
    $display(
        "RESULT record_builder: drops at START %0d, at the end %0d, line events %0d, saturated spans %0d",
        drops_at_start, drops_at_end, drops_of_lines, saturated_spans);
    $display("RESULT record_builder: analysis results of %0d ENDs driven, %0d joined to a closing record",
             results_sent, results_used);
    $display("RESULT record_builder: time left codes, %0d between 0 and the top, %0d at the top",
             left_codes_mid, left_codes_top);
    $display("RESULT record_builder: first-octet times replaced, ahead %0d, behind %0d",
             replaced_ahead, replaced_behind);
    $display(
        "RESULT record_builder: %0d cascade rounds, %0d stamped frames, %0d replaced among those that follow",
        cascade_rounds, stamped_frames, replaced_tail);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    if (checked_records < MIN_RECORDS || checked_words < MIN_WORDS || checked_markers < 5 ||
            line_records == 0 || trunc_records == 0 || total_drops < MIN_DROPS ||
            total_filtered == 0 || resets_done < 4 || drops_at_end == 0 || drops_of_lines == 0 ||
            saturated_spans == 0 || replaced_ahead < 20 || replaced_behind < 20 ||
            cascade_rounds < 6 || results_used < 3000 || left_codes_mid < 1000 ||
            left_codes_top < 100)
      $fatal(1, "TEST FAILED: too few checks");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk) #0.1;
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
