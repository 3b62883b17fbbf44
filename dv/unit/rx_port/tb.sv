// =============================================================================
// tb.sv : port receiver testbench with an mPacket reference model
// =============================================================================

`timescale 1ns / 1ps

`include "isl_defs.vh"

module tb;

  localparam MIN_CHECKS = 20000;
  localparam MIN_PACKETS = 1500;
  // Words after its arrival and after its key by which an idle port has
  // adopted a pending word
  localparam FLOOR_WORDS = 6;
  localparam WATCHDOG_CYCLES = 400000;
  localparam DRAIN_WORDS = 16;
  localparam [15:0] TIME_INC = 16'd0;
  localparam [79:0] TIME_STEP = 80'd167772;
  localparam [79:0] TIME_START = {64'h0000_0000_00FF_FF00, 16'h1234};
  localparam [31:0] POLY = 32'hEDB88320;
  localparam [127:0] CODES_STD = `ISL_CT_RESET;

  // -------------------------------------------------------------------------
  // Clock, pins and device
  // -------------------------------------------------------------------------
  reg clk = 1'b0;
  always #1.28 clk = ~clk;

  reg                    rst_n = 1'b0;
  reg  [ `ISL_RXD_W-1:0] rx_data = {8{`ISL_CC_IDLE}};
  reg  [ `ISL_RXC_W-1:0] rx_ctrl = 8'hFF;
  reg  [  `ISL_NS_W-1:0] time_ns = 0;
  reg  [`ISL_FRAC_W-1:0] time_frac = 0;
  reg                    time_locked = 1'b1;
  reg                    cfg_valid = 1'b0;
  reg  [`ISL_PCFG_W-1:0] cfg_data = 0;
  reg                    fifo_open = 1'b0;
  wire                   m_valid;
  wire [ `ISL_RXE_W-1:0] m_entry;

  isl_rx_port u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_data    (rx_data),
      .rx_ctrl    (rx_ctrl),
      .time_ns    (time_ns),
      .time_frac  (time_frac),
      .time_locked(time_locked),
      .cfg_valid  (cfg_valid),
      .cfg_data   (cfg_data),
      .fifo_open  (fifo_open),
      .m_valid    (m_valid),
      .m_entry    (m_entry)
  );

  // -------------------------------------------------------------------------
  // Cycle count, time and watchdog
  // -------------------------------------------------------------------------
  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // Shifted per segment to put carries of the 80-bit arithmetic under traffic
  bit [79:0] time_shift = 0;

  function automatic [79:0] time_of(int unsigned k);
    return TIME_START + TIME_STEP * k + time_shift;
  endfunction

  // -------------------------------------------------------------------------
  // Monitor
  // -------------------------------------------------------------------------
  bit [`ISL_RXE_W-1:0] dut_q[$];
  int unsigned dut_cycle_q[$];
  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      dut_q.push_back(m_entry);
      dut_cycle_q.push_back(cycle);
    end
  end

  // -------------------------------------------------------------------------
  // Reference CRC, one bit at a time
  // -------------------------------------------------------------------------
  function automatic bit [31:0] crc_bits(bit [31:0] state, bit [7:0] octet);
    for (int i = 0; i < 8; i++) begin
      bit feedback = state[0] ^ octet[i];
      state = state >> 1;
      if (feedback) state = state ^ POLY;
    end
    return state;
  endfunction

  function automatic bit [31:0] crc32(bit [7:0] q[$]);
    bit [31:0] state = 32'hFFFFFFFF;
    foreach (q[i]) state = crc_bits(state, q[i]);
    return ~state;
  endfunction

  // -------------------------------------------------------------------------
  // Stimulus: a symbol stream per segment
  // -------------------------------------------------------------------------
  typedef struct packed {
    bit       c;
    bit [7:0] d;
  } sym_t;

  sym_t         syms              [$];
  // Per-word schedule, indexed by word of the segment
  bit           sched_cfg         [int];
  bit   [`ISL_PCFG_W-1:0] sched_cfg_word    [int];
  bit           sched_closed      [int];
  bit           sched_unlocked    [int];
  bit           cfg_applied       [int];
  bit           close_applied     [int];

  bit   [127:0] codes = CODES_STD;
  int           cfg_count = 1;
  int           packets_sent = 0;

  function automatic void put(bit c, bit [7:0] d);
    sym_t s;
    s.c = c;
    s.d = d;
    syms.push_back(s);
  endfunction

  function automatic void idles(int n);
    repeat (n) put(1'b1, `ISL_CC_IDLE);
  endfunction

  function automatic void to_lane(int lane);
    while ((syms.size() % 8) != lane) put(1'b1, `ISL_CC_IDLE);
  endfunction

  function automatic void to_word();
    to_lane(0);
  endfunction

  function automatic int word_now();
    return syms.size() / 8;
  endfunction

  function automatic bit [7:0] code(int index);
    return codes[8*index+:8];
  endfunction

  // Header octets 1 to 7 for a kind
  function automatic void header(int kind, int frame, int frag, ref bit [7:0] h[7]);
    for (int i = 0; i < 7; i++) h[i] = `ISL_PREAMBLE;
    case (kind)
      0: h[6] = code(0);
      1: h[6] = code(1 + frame);
      2: begin
        h[5] = code(5 + frame);
        h[6] = code(11 + frag);
      end
      3: h[6] = code(9);
      default: h[6] = code(10);
    endcase
  endfunction

  // One mPacket on the wire, /T/ after it unless told otherwise
  function automatic void mpacket(bit [7:0] h[7], bit [7:0] data[$], bit term = 1'b1);
    put(1'b1, `ISL_CC_START);
    for (int i = 0; i < 7; i++) put(1'b0, h[i]);
    foreach (data[i]) put(1'b0, data[i]);
    if (term) put(1'b1, `ISL_CC_TERM);
    packets_sent++;
  endfunction

  function automatic void le32(ref bit [7:0] q[$], input bit [31:0] value);
    for (int i = 0; i < 4; i++) q.push_back(value[8*i+:8]);
  endfunction

  function automatic void payload(ref bit [7:0] q[$], input int length);
    q.delete();
    repeat (length) q.push_back($urandom());
  endfunction

  function automatic void express(int length, int lane = -1);
    bit [7:0] h[7];
    bit [7:0] q[$];
    if (lane >= 0) to_lane(lane);
    header(0, 0, 0, h);
    payload(q, length);
    le32(q, crc32(q));
    mpacket(h, q);
  endfunction

  // A preemptable frame in fragments, with express frames between them
  function automatic void preempted(int frame, int sizes[$], int first_count = 0,
                                    int express_between = 0);
    bit [7:0] h  [7];
    bit [7:0] all[$];
    bit [7:0] q  [$];
    foreach (sizes[i]) begin
      bit [7:0] part[$];
      payload(part, sizes[i]);
      foreach (part[j]) all.push_back(part[j]);
      q = part;
      if (i == sizes.size() - 1) le32(q, crc32(all));
      else le32(q, crc32(all) ^ 32'h0000FFFF);
      if (i == 0) header(1, frame, 0, h);
      else header(2, frame, (first_count + i - 1) % 4, h);
      to_lane($urandom_range(0, 7));
      mpacket(h, q);
      if (express_between > 0 && i != sizes.size() - 1) begin
        repeat (express_between) begin
          idles($urandom_range(1, 12));
          express($urandom_range(60, 120), $urandom_range(0, 7));
        end
      end
      idles($urandom_range(1, 12));
    end
  endfunction

  function automatic bit [`ISL_PCFG_W-1:0] make_cfg(bit enable, bit preempt, int max_len, bit [31:0] latcomp,
                                          bit [127:0] table_codes, bit [63:0] key);
    bit [`ISL_PCFG_W-1:0] w = 0;
    w[`ISL_PCFG_ENABLE]  = enable;
    w[`ISL_PCFG_PREEMPT] = preempt;
    w[`ISL_PCFG_MAX_LEN] = max_len[13:0];
    w[`ISL_PCFG_LATCOMP] = latcomp;
    w[`ISL_PCFG_CODES]   = table_codes;
    w[`ISL_PCFG_KEY]     = key;
    w[`ISL_PCFG_TAG]     = 2'(cfg_count);
    cfg_count++;
    return w;
  endfunction

  // Configuration pulse in a quiet stretch of idles
  function automatic void config_word(bit [`ISL_PCFG_W-1:0] w);
    to_word();
    idles(8 * 8);
    sched_cfg[word_now()] = 1'b1;
    sched_cfg_word[word_now()] = w;
    idles(8 * 8);
    codes = w[`ISL_PCFG_CODES];
  endfunction

  // -------------------------------------------------------------------------
  // Expected entries
  // -------------------------------------------------------------------------
  bit [`ISL_RXE_W-1:0] exp_q                  [$];
  int                  exp_group              [$];
  bit                  group_cut              [$];
  int                  group_count = 0;

  // Reference model state
  bit                  m_enable;
  bit                  m_preempt;
  int                  m_max_len;
  bit [          31:0] m_latcomp;
  bit [         127:0] m_codes;
  bit                  m_pending_valid;
  bit                  m_restart;
  bit [`ISL_PCFG_W-1:0] m_pending;
  int                  m_pending_tag;
  bit [           1:0] m_tag;
  // Pulse word of the word in force at each start, -1 for the reset word
  int                  m_in_force;
  int                  adopted_at_start       [int];
  bit                  m_frame_open;
  bit [           1:0] m_frame_number;
  bit [           1:0] m_frame_expect;
  bit [          31:0] m_frame_state;
  bit                  m_run_valid;
  bit [           1:0] m_run_kind;
  bit [          23:0] m_run_data;

  int                  stat_starts = 0;
  int                  stat_lines = 0;
  int                  stat_giant = 0;
  int                  stat_runt = 0;
  int                  stat_code_err = 0;
  int                  stat_wcode = 0;
  int                  stat_header_code = 0;
  int                  stat_fcs = 0;
  int                  stat_mcrc = 0;
  int                  stat_bad = 0;
  int                  stat_none = 0;
  int                  stat_break = 0;
  int                  stat_bad_pre = 0;
  int                  stat_kind              [8];
  int                  stat_lane              [8];
  int                  stat_line_kind         [4];
  int                  stat_late_start = 0;
  int                  stat_waited = 0;
  int                  stat_waited_word   [2];
  int                  stat_second = 0;
  int                  stat_owed = 0;
  int                  stat_owed_multi = 0;
  int                  stat_idle_end = 0;

  function automatic void model_reset();
    m_enable        = 1'b0;
    m_preempt       = 1'b0;
    m_max_len       = 9216;
    m_latcomp       = 0;
    m_codes         = CODES_STD;
    m_pending_valid = 1'b0;
    m_restart       = 1'b1;
    m_tag           = 2'd0;
    m_in_force      = -1;
    m_frame_open    = 1'b0;
    m_run_valid     = 1'b0;
  endfunction

  function automatic bit [79:0] offset_of(int position);
    bit [79:0] value;
    real exact = position * 0.32 * 65536.0;
    value = $rtoi(exact + 0.5);
    return value;
  endfunction

  // Word at the pins that completes the next entry, for the latency figures
  int entry_word = -1;
  int exp_word[$];
  int segment_first_cycle;

  function automatic void push_entry(bit [1:0] tag, bit [1:0] kind, bit [63:0] payload_bits,
                                    bit [41:0] ctrl);
    exp_q.push_back({tag, kind, payload_bits, ctrl});
    exp_group.push_back(group_count);
    exp_word.push_back(entry_word);
    entry_word = -1;
  endfunction

  function automatic void close_group(bit may_cut);
    group_cut.push_back(may_cut);
    group_count++;
  endfunction

  // Classification per the code table
  function automatic void classify(bit [7:0] h[7], bit preempt, bit [127:0] table_codes,
                                   output int kind, output int frame, output int frag,
                                   output bit bad_pre);
    int c = -1;
    int f = -1;
    kind  = `ISL_KIND_BAD_SMD;
    frame = 0;
    frag  = 0;
    if (!preempt) begin
      if (h[6] == table_codes[7:0]) kind = `ISL_KIND_EXPRESS;
    end else begin
      for (int i = 3; i >= 0; i--) if (h[5] == table_codes[8*(5+i)+:8]) c = i;
      if (c >= 0) begin
        for (int i = 3; i >= 0; i--) if (h[6] == table_codes[8*(11+i)+:8]) f = i;
        if (f >= 0) begin
          kind  = `ISL_KIND_CONT;
          frame = c;
          frag  = f;
        end
      end else if (h[6] == table_codes[7:0]) begin
        kind = `ISL_KIND_EXPRESS;
      end else begin
        for (int i = 3; i >= 0; i--) if (h[6] == table_codes[8*(1+i)+:8]) c = i;
        if (c >= 0) begin
          kind  = `ISL_KIND_START;
          frame = c;
        end else if (h[6] == table_codes[8*9+:8]) begin
          kind = `ISL_KIND_VERIFY;
        end else if (h[6] == table_codes[8*10+:8]) begin
          kind = `ISL_KIND_RESPOND;
        end
      end
    end
    bad_pre = 1'b0;
    for (int i = 0; i < 5; i++) if (h[i] != `ISL_PREAMBLE) bad_pre = 1'b1;
    if (kind != `ISL_KIND_CONT && h[5] != `ISL_PREAMBLE) bad_pre = 1'b1;
  endfunction

  // One mPacket under way in the model
  typedef struct {
    int         word;
    int         lane;
    int         header_count;
    bit [7:0]   h[7];
    bit         code_err;
    bit         header_code;
    bit [79:0]  stamp;
    bit         unlocked;
    bit         enable;
    bit         preempt;
    bit [127:0] table_codes;
    int         max_len;
    bit         may_cut;
    bit [1:0]   tag;
  } packet_t;

  packet_t cur;
  bit [7:0] cur_data[$];
  bit cur_ctrl[$];

  // Adoption of the pending word
  function automatic void model_adopt();
    m_restart = 1'b0;
    m_enable  = m_pending[`ISL_PCFG_ENABLE];
    m_preempt = m_pending[`ISL_PCFG_PREEMPT];
    m_max_len = m_pending[`ISL_PCFG_MAX_LEN];
    if (m_max_len < 64) m_max_len = 64;
    m_latcomp       = m_pending[`ISL_PCFG_LATCOMP];
    m_codes         = m_pending[`ISL_PCFG_CODES];
    m_tag           = m_pending[`ISL_PCFG_TAG];
    m_in_force      = m_pending_tag;
    m_pending_valid = 1'b0;
  endfunction

  // A core reset closes the FIFO, and the port returns to its reset word
  function automatic void model_close();
    m_enable        = 1'b0;
    m_preempt       = 1'b0;
    m_max_len       = 9216;
    m_latcomp       = 0;
    m_codes         = CODES_STD;
    m_tag           = 2'd0;
    m_in_force      = -1;
    m_pending_valid = 1'b0;
  endfunction

  // A word becomes pending, and after a reset the first one is in force at once
  function automatic void model_receive(int r);
    m_pending_valid = 1'b1;
    m_pending       = sched_cfg_word[r];
    m_pending_tag   = r;
    cfg_applied[r]  = 1'b1;
    if (m_restart) model_adopt();
  endfunction

  // An idle port adopts a pending word once its own time passed the key. The
  // model takes it FLOOR_WORDS after the arrival and after the key, which the
  // receiver has surely done by then, and the tests keep away from that edge.
  // The key must also hold at word w, which leaves out a key that the 2^64 ns
  // wrap passes within a few words.
  function automatic void model_floor(int w, int first_cycle);
    bit [79:0] then;
    bit [79:0] now;
    if (!m_pending_valid || w < m_pending_tag + FLOOR_WORDS) return;
    then = time_of(first_cycle + w + 1 - FLOOR_WORDS) - {48'd0, m_pending[`ISL_PCFG_LATCOMP]};
    now  = time_of(first_cycle + w + 1) - {48'd0, m_pending[`ISL_PCFG_LATCOMP]};
    if (then[79:16] >= m_pending[`ISL_PCFG_KEY] && now[79:16] >= m_pending[`ISL_PCFG_KEY])
      model_adopt();
  endfunction

  // A line event or a start takes the pending word if its own time under
  // that word reaches the key
  function automatic void model_decide(bit [79:0] base);
    bit [79:0] stamp;
    if (!m_pending_valid) return;
    stamp = base - {48'd0, m_pending[`ISL_PCFG_LATCOMP]};
    if (stamp[79:16] >= m_pending[`ISL_PCFG_KEY]) model_adopt();
  endfunction

  // Decide the word of a start, then fix the timestamp
  // A start delivered late (5.2) is judged and handed over one cycle later.
  function automatic void model_start(int w, int lane, bit [79:0] word_time, bit unlocked,
                                      bit may_cut, int delay = 0);
    bit [79:0] base = word_time + offset_of(lane + 8);
    w                = w + delay;
    cur.word         = w;
    cur.lane         = lane;
    cur.header_count = 0;
    cur.code_err     = 1'b0;
    cur.header_code  = 1'b0;
    cur.unlocked     = unlocked;
    cur.may_cut      = may_cut;
    cur_data.delete();
    cur_ctrl.delete();
    // A word pulsed up to three cycles after the /S/ word is the one judged. A
    // word pulsed four cycles after it comes too late, so the mPacket adopts the
    // word it replaced and the new word stays pending.
    // A FIFO close up to three cycles after the /S/ word also reaches the start
    for (int r = w + 1; r <= w + 3; r++) begin
      if (sched_closed.exists(r) && !sched_closed.exists(r - 1) && !close_applied.exists(r)) begin
        model_close();
        close_applied[r] = 1'b1;
      end
      if (sched_cfg.exists(r) && !cfg_applied.exists(r)) begin
        model_floor(r, segment_first_cycle);
        model_receive(r);
      end
    end
    model_decide(base);
    // A start under a word without preemption closes the open frame
    if (!m_preempt) m_frame_open = 1'b0;
    cur.stamp       = base - {48'd0, m_latcomp};
    cur.tag         = m_tag;
    cur.enable      = m_enable;
    cur.preempt     = m_preempt;
    cur.table_codes = m_codes;
    cur.max_len     = m_max_len;
    adopted_at_start[w] = m_in_force;
    stat_starts++;
    stat_lane[lane]++;
  endfunction

  // Entries of one mPacket, complete or cut short by a reset
  function automatic void model_finish(bit complete, bit giant, bit may_cut, int end_word = -1);
    int kind;
    int frame;
    int frag;
    bit bad_pre;
    bit frag_break = 1'b0;
    bit resume = 1'b0;
    bit [31:0] state;
    bit [41:0] ctrl;
    int n = cur_data.size();
    int chk;
    classify(cur.h, cur.preempt, cur.table_codes, kind, frame, frag, bad_pre);
    if (kind == `ISL_KIND_CONT) begin
      resume = m_frame_open && (frame == m_frame_number) && (frag == m_frame_expect);
      frag_break = !resume;
    end

    // Check result
    state = resume ? m_frame_state : 32'hFFFFFFFF;
    for (int i = 0; i < n - 4; i++) state = crc_bits(state, cur_data[i]);
    if (n < 4) begin
      chk = `ISL_CHK_NONE;
    end else begin
      bit [31:0] check = {cur_data[n-1], cur_data[n-2], cur_data[n-3], cur_data[n-4]};
      if (check == ~state) chk = `ISL_CHK_FCS;
      else if (check == (~state ^ 32'h0000FFFF)) chk = `ISL_CHK_MCRC;
      else chk = `ISL_CHK_BAD;
    end
    if (complete && (kind == `ISL_KIND_START || kind == `ISL_KIND_CONT)) begin
      m_frame_open   = (chk == `ISL_CHK_MCRC);
      m_frame_number = frame[1:0];
      m_frame_expect = (kind == `ISL_KIND_START) ? 2'd0 : 2'(frag + 1);
      m_frame_state  = state;
    end
    if (!cur.enable) return;

    // START
    ctrl                      = 0;
    ctrl[`ISL_RXS_FRAC]       = cur.stamp[15:0];
    ctrl[`ISL_RXS_KIND]       = kind[2:0];
    ctrl[`ISL_RXS_FRAME]      = frame[1:0];
    ctrl[`ISL_RXS_FRAG]       = frag[1:0];
    ctrl[`ISL_RXS_FRAG_BREAK] = frag_break;
    ctrl[`ISL_RXS_BAD_PRE]    = bad_pre;
    ctrl[`ISL_RXS_UNLOCKED]   = cur.unlocked;
    ctrl[`ISL_RXS_PREEMPT]    = cur.preempt;
    ctrl[`ISL_RXS_CODE_ERR]   = cur.header_code;
    if (cur.header_code) stat_header_code++;
    entry_word                = cur.word;
    push_entry(cur.tag, `ISL_RXT_START, cur.stamp[79:16], ctrl);

    // DATA, eight octets each
    for (int base = 0; base < n || (base == 0 && complete); base += 8) begin
      bit [63:0] octets = 0;
      int count = (n - base > 8) ? 8 : n - base;
      bit last = (base + 8 >= n);
      if (!complete && last) break;
      for (int i = 0; i < count; i++) octets[8*i+:8] = cur_data[base+i];
      ctrl = 0;
      ctrl[`ISL_RXD_NBYTES] = count[3:0];
      ctrl[`ISL_RXD_LAST] = last;
      // First control character among this entry's own octets
      for (int i = count - 1; i >= 0; i--) begin
        if (cur_ctrl[base+i]) begin
          ctrl[`ISL_RXD_WCODE]     = 1'b1;
          ctrl[`ISL_RXD_WCODE_OCT] = i[2:0];
        end
      end
      if (ctrl[`ISL_RXD_WCODE]) stat_wcode++;
      if (last) begin
        ctrl[`ISL_RXD_CHK]      = chk[1:0];
        ctrl[`ISL_RXD_CODE_ERR] = cur.code_err;
        ctrl[`ISL_RXD_GIANT]    = giant;
        ctrl[`ISL_RXD_RUNT]     = (n < 64);
        ctrl[`ISL_RXD_LEN]      = n[13:0];
      end
      if (last) entry_word = end_word;
      push_entry(cur.tag, `ISL_RXT_DATA, octets, ctrl);
    end
    close_group(cur.may_cut || may_cut || !complete);

    if (complete) begin
      stat_kind[kind]++;
      if (giant) stat_giant++;
      if (n < 64) stat_runt++;
      if (cur.code_err) stat_code_err++;
      if (frag_break) stat_break++;
      if (bad_pre) stat_bad_pre++;
      case (chk)
        `ISL_CHK_FCS:  stat_fcs++;
        `ISL_CHK_MCRC: stat_mcrc++;
        `ISL_CHK_BAD:  stat_bad++;
        default:       stat_none++;
      endcase
    end
  endfunction

  // Line-event classification of one word
  function automatic void model_line(int w, bit [79:0] word_time, bit [7:0] d[8], bit c[8],
                                     bit may_cut);
    bit os_low = c[0] && d[0] == `ISL_CC_SEQ && !c[1] && !c[2] && !c[3];
    bit os_high = c[4] && d[4] == `ISL_CC_SEQ && !c[5] && !c[6] && !c[7];
    int bad_lane = -1;
    int lane;
    bit [1:0] kind;
    bit [23:0] data = 0;
    bit [41:0] ctrl;
    bit [79:0] stamp;
    for (int i = 7; i >= 0; i--) begin
      bit is_os = (i == 0 && os_low) || (i == 4 && os_high);
      if (c[i] && d[i] != `ISL_CC_IDLE && d[i] != `ISL_CC_TERM && d[i] != `ISL_CC_START && !is_os)
        bad_lane = i;
    end
    if (bad_lane >= 0) begin
      kind = `ISL_LINE_ERROR;
      lane = bad_lane;
    end else if (os_low || os_high) begin
      lane = os_low ? 0 : 4;
      data = {d[lane+3], d[lane+2], d[lane+1]};
      if (data == 24'h010000) kind = `ISL_LINE_LOCAL_FAULT;
      else if (data == 24'h020000) kind = `ISL_LINE_REMOTE_FAULT;
      else kind = `ISL_LINE_OTHER_OS;
    end else begin
      m_run_valid = 1'b0;
      return;
    end
    if (m_run_valid && m_run_kind == kind && m_run_data == data) return;
    m_run_valid = 1'b1;
    m_run_kind  = kind;
    m_run_data  = data;
    stat_lines++;
    stat_line_kind[kind]++;
    model_decide(word_time + offset_of(lane));
    if (!m_enable) return;
    stamp = word_time + offset_of(lane) - {48'd0, m_latcomp};
    ctrl = 0;
    ctrl[`ISL_RXL_FRAC]    = stamp[15:0];
    ctrl[`ISL_RXL_KIND]    = kind;
    ctrl[`ISL_RXL_OS_DATA] = data;
    entry_word = w;
    push_entry(m_tag, `ISL_RXT_LINE, stamp[79:16], ctrl);
    close_group(may_cut);
  endfunction

  // Error line event that counts the starts discarded in one chain
  function automatic void model_owed(int w, bit [79:0] word_time, int lane, int count,
                                     bit may_cut);
    bit [41:0] ctrl;
    bit [79:0] stamp;
    stat_owed++;
    if (count > 1) stat_owed_multi++;
    if (!m_enable) return;
    stamp = word_time + offset_of(lane) - {48'd0, m_latcomp};
    ctrl = 0;
    ctrl[`ISL_RXL_FRAC]    = stamp[15:0];
    ctrl[`ISL_RXL_KIND]    = `ISL_LINE_ERROR;
    ctrl[`ISL_RXL_OS_DATA] = count;
    entry_word = w;
    push_entry(m_tag, `ISL_RXT_LINE, stamp[79:16], ctrl);
    close_group(may_cut);
  endfunction

  // Delineation of a segment, word by word and lane by lane
  localparam MODE_BETWEEN = 0;
  localparam MODE_HEADER = 1;
  localparam MODE_DATA = 2;
  localparam MODE_DISCARD = 3;
  localparam MODE_LATE_HEADER = 4;

  int mode;

  function automatic bit closed_near(int from, int to, int words, bit ends_in_reset);
    for (int k = from; k <= to; k++)
    if (sched_closed.exists(k) || (ends_in_reset && k >= words)) return 1'b1;
    return 1'b0;
  endfunction

  // A start received without data is handed over in two cycles, its turn and
  // the one after. The words of those cycles are still searched, and a /S/
  // found in them waits for the next turn. Only one start can wait, and the
  // starts discarded meanwhile give one error line event after the last
  // delivery, at the first one's lane with their number as its data.
  function automatic void model_segment(int first_cycle, int words, bit ends_in_reset);
    int blocked_word = -1;
    int late_word = -1;
    int busy_until = -1;
    int last_turn = -1;
    int owed = 0;
    int owed_lane = 0;
    bit [79:0] owed_time = 0;
    mode = MODE_BETWEEN;
    adopted_at_start.delete();
    for (int w = 0; w < words; w++) begin
      bit [7:0] d[8];
      bit c[8];
      bit has_start = 1'b0;
      // A word stands for the edge that samples it, whose time the next cycle shows
      bit [79:0] word_time = time_of(first_cycle + w + 1);
      bit cut_near = closed_near(w - 2, w + 10, words, ends_in_reset);
      for (int i = 0; i < 8; i++) begin
        d[i] = syms[8*w+i].d;
        c[i] = syms[8*w+i].c;
        if (c[i] && d[i] == `ISL_CC_START) has_start = 1'b1;
      end
      model_floor(w, first_cycle);
      if (sched_closed.exists(w) && !sched_closed.exists(w - 1) && !close_applied.exists(w))
        model_close();
      if (sched_cfg.exists(w) && !cfg_applied.exists(w)) model_receive(w);
      if (owed != 0 && w == busy_until + 1) begin
        model_owed(w, owed_time, owed_lane, owed, cut_near);
        owed       = 0;
        busy_until = w;
      end
      if (mode == MODE_BETWEEN && !has_start && w > busy_until)
        model_line(w, word_time, d, c, cut_near);
      else m_run_valid = 1'b0;

      for (int lane = 0; lane < 8; lane++) begin
        bit is_start = c[lane] && d[lane] == `ISL_CC_START;
        bit is_term = c[lane] && d[lane] == `ISL_CC_TERM;
        bit is_idle = c[lane] && d[lane] == `ISL_CC_IDLE;
        case (mode)
          MODE_LATE_HEADER: begin
            cur.h[cur.header_count] = d[lane];
            if (c[lane]) cur.header_code = 1'b1;
            cur.header_count++;
            if (cur.header_count == 7) begin
              cur.code_err = 1'b1;
              model_finish(1'b1, 1'b0, closed_near(late_word - 2, w + 10, words, ends_in_reset),
                           last_turn + 1);
              mode = MODE_DISCARD;
            end
          end
          MODE_HEADER: begin
            cur.h[cur.header_count] = d[lane];
            if (c[lane]) begin
              cur.code_err    = 1'b1;
              cur.header_code = 1'b1;
            end
            cur.header_count++;
            if (cur.header_count == 7) mode = MODE_DATA;
          end
          MODE_DATA: begin
            if (is_start || is_term || is_idle) begin
              if (is_start || is_idle) cur.code_err = 1'b1;
              if (is_idle) stat_idle_end++;
              if (lane >= cur.lane) blocked_word = w;
              model_finish(1'b1, 1'b0, closed_near(cur.word - 2, w + 10, words, ends_in_reset), w);
              mode = MODE_BETWEEN;
            end else if (cur_data.size() == cur.max_len) begin
              if (lane >= cur.lane) blocked_word = w;
              model_finish(1'b1, 1'b1, closed_near(cur.word - 2, w + 10, words, ends_in_reset), w);
              mode = MODE_DISCARD;
            end else begin
              cur_data.push_back(d[lane]);
              cur_ctrl.push_back(c[lane]);
              if (c[lane]) cur.code_err = 1'b1;
            end
          end
          MODE_DISCARD: begin
            if (is_term) mode = MODE_BETWEEN;
          end
          default: ;
        endcase
        // A start is taken in the same lane that ended the previous state.
        if (is_start && (mode == MODE_BETWEEN || mode == MODE_DISCARD)) begin
          if (w <= busy_until && last_turn > w) begin
            // A second start while one waits is discarded with the data
            stat_second++;
            if (owed == 0) begin
              owed_lane = lane;
              owed_time = word_time;
            end
            owed++;
          end else if (w <= busy_until) begin
            stat_waited++;
            stat_waited_word[w-busy_until+1]++;
            late_word  = w;
            last_turn  = busy_until + 1;
            busy_until = last_turn + 1;
            model_start(w, lane, word_time, sched_unlocked.exists(w + 1), cut_near, last_turn - w);
            mode = MODE_LATE_HEADER;
          end else if (blocked_word == w) begin
            stat_late_start++;
            late_word  = w;
            last_turn  = w + 1;
            busy_until = w + 2;
            model_start(w, lane, word_time, sched_unlocked.exists(w + 1), cut_near, 1);
            mode = MODE_LATE_HEADER;
          end else begin
            model_start(w, lane, word_time, sched_unlocked.exists(w + 1), cut_near);
            mode = MODE_HEADER;
          end
        end
      end
    end
    if (ends_in_reset) begin
      if (mode == MODE_DATA) model_finish(1'b0, 1'b0, 1'b1);
    end else if (mode != MODE_BETWEEN) begin
      $fatal(1, "segment ends inside an mPacket");
    end
  endfunction

  // -------------------------------------------------------------------------
  // Driver and comparison
  // -------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;
  int segments = 0;
  bit release_reset = 1'b0;
  int skipped = 0;
  int latency_max[4];

  task automatic drive_segment(bit ends_in_reset);
    int words;
    int first_cycle;
    if (!ends_in_reset) begin
      to_word();
      idles(8 * DRAIN_WORDS);
    end
    to_word();
    words = syms.size() / 8;
    if (!release_reset) @(negedge clk);
    first_cycle = cycle;
    segment_first_cycle = first_cycle;
    model_segment(first_cycle, words, ends_in_reset);
    for (int w = 0; w < words; w++) begin
      bit [79:0] now = time_of(cycle);
      if (cycle != first_cycle + w) $fatal(1, "driver lost a cycle");
      for (int i = 0; i < 8; i++) begin
        rx_data[8*i+:8] = syms[8*w+i].d;
        rx_ctrl[i]      = syms[8*w+i].c;
      end
      time_ns     = now[79:16];
      time_frac   = now[15:0];
      time_locked = !sched_unlocked.exists(w);
      cfg_valid   = sched_cfg.exists(w);
      cfg_data    = sched_cfg.exists(w) ? sched_cfg_word[w] : $urandom();
      fifo_open   = !sched_closed.exists(w);
      if (release_reset) begin
        rst_n = 1'b1;
        release_reset = 1'b0;
      end
      @(negedge clk);
    end
    begin
      bit [79:0] after = time_of(cycle);
      time_ns     = after[79:16];
      time_frac   = after[15:0];
      time_locked = !sched_unlocked.exists(words);
    end
    cfg_valid = 1'b0;
    fifo_open = 1'b1;
    syms.delete();
    sched_cfg.delete();
    sched_cfg_word.delete();
    sched_closed.delete();
    sched_unlocked.delete();
    cfg_applied.delete();
    close_applied.delete();
    segments++;
  endtask

  function automatic string show(bit [`ISL_RXE_W-1:0] e);
    return $sformatf("tag %0d type %0d payload %016h ctrl %011h", e[`ISL_RXE_TAG], e[`ISL_RXE_TYPE],
                     e[`ISL_RXE_PAYLOAD], e[`ISL_RXE_CTRL]);
  endfunction

  // Groups that met a closed FIFO or a reset may be cut to any prefix.
  task automatic compare();
    int e = 0;
    int g = 0;
    repeat (12) @(negedge clk);
    while (e < exp_q.size()) begin
      int group = exp_group[e];
      if (group_cut[group]) begin
        while (e < exp_q.size() && exp_group[e] == group) begin
          if (dut_q.size() > 0 && dut_q[0] == exp_q[e]) begin
            void'(dut_q.pop_front());
            void'(dut_cycle_q.pop_front());
            checks++;
          end else begin
            while (e < exp_q.size() && exp_group[e] == group) begin
              skipped++;
              e++;
            end
            break;
          end
          e++;
        end
      end else begin
        if (dut_q.size() == 0) begin
          errors++;
          $error("missing entry: expected %s", show(exp_q[e]));
        end else begin
          bit [`ISL_RXE_W-1:0] got = dut_q.pop_front();
          int unsigned got_cycle = dut_cycle_q.pop_front();
          checks++;
          if (exp_word[e] >= 0) begin
            int latency = got_cycle - (segment_first_cycle + exp_word[e]);
            int kind = got[`ISL_RXE_TYPE];
            if (latency > latency_max[kind]) latency_max[kind] = latency;
            if (latency > 6) begin
              errors++;
              $error("entry %s written %0d cycles after its word", show(got), latency);
            end
          end
          if (got !== exp_q[e]) begin
            errors++;
            $error("entry mismatch (group %0d)\n  expected %s\n  got      %s", group, show(exp_q[e]
                   ), show(got));
          end
        end
        e++;
      end
      if (errors > 10) $fatal(1, "too many mismatches");
    end
    while (dut_q.size() > 0) begin
      errors++;
      $error("extra entry %s", show(dut_q.pop_front()));
      void'(dut_cycle_q.pop_front());
    end
    exp_q.delete();
    exp_group.delete();
    exp_word.delete();
    group_cut.delete();
    group_count = 0;
  endtask

  task automatic run(bit ends_in_reset = 1'b0);
    drive_segment(ends_in_reset);
    if (!ends_in_reset) compare();
  endtask

  task automatic port_reset(int length);
    rst_n     = 1'b0;
    fifo_open = 1'b0;
    rx_data   = {8{`ISL_CC_IDLE}};
    rx_ctrl   = 8'hFF;
    repeat (length) @(negedge clk);
    compare();
    model_reset();
    release_reset = 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // Directed cases
  // -------------------------------------------------------------------------
  bit [`ISL_PCFG_W-1:0] cfg_base;

  task automatic test_start_lanes();
    for (int lane = 0; lane < 8; lane++) begin
      for (int extra = 0; extra < 8; extra++) begin
        express(60 + extra, lane);
        to_word();
      end
    end
    run();
  endtask

  task automatic test_short();
    bit [7:0] h[7];
    bit [7:0] q[$];
    header(0, 0, 0, h);
    for (int n = 0; n < 12; n++) begin
      for (int lane = 0; lane < 8; lane += 3) begin
        payload(q, n);
        to_lane(lane);
        mpacket(h, q);
        to_word();
      end
    end
    run();
  endtask

  // /T/ in one word and /S/ in the next, every lane pair
  task automatic test_back_to_back();
    for (int t = 0; t < 8; t++) begin
      for (int s = 0; s < 8; s++) begin
        int length = 64 + $urandom_range(0, 16);
        bit [7:0] h[7];
        bit [7:0] q[$];
        header(0, 0, 0, h);
        to_lane(s);
        // Pick the length so that the /T/ lands on lane t
        while (((syms.size() + 8 + length) % 8) != t) length++;
        payload(q, length - 4);
        le32(q, crc32(q));
        mpacket(h, q);
        to_word();
      end
    end
    run();
  endtask

  // /T/ and the next /S/ in one word, and /S/ inside an mPacket
  task automatic test_same_word();
    bit [7:0] h[7];
    bit [7:0] q[$];
    header(0, 0, 0, h);
    for (int s = 0; s < 8; s++) begin
      for (int t = 0; t < 7; t++) begin
        int length = 70;
        to_lane(s);
        while (((syms.size() + 8 + length) % 8) != t) length++;
        payload(q, length);
        mpacket(h, q);
        idles($urandom_range(0, 7 - t - 1));
        express(64 + $urandom_range(0, 20));
        to_word();
        idles(8);
        to_lane(s);
        length = 70;
        while (((syms.size() + 8 + length) % 8) != t) length++;
        payload(q, length);
        mpacket(h, q, 1'b0);
        express(64 + $urandom_range(0, 20));
        to_word();
        idles(8);
      end
    end
    run();
  endtask

  // A receive clock that stops inside an mPacket comes back with idles, or
  // with the next /S/ at once, for every pair of start and cut lanes. A /S/
  // that the same-word rule refuses is received without data, and so is a
  // /S/ in either of the two words after it.
  task automatic test_cut();
    bit [7:0] h[7];
    bit [7:0] q[$];
    header(0, 0, 0, h);
    for (int s = 0; s < 8; s++) begin
      for (int t = 0; t < 8; t++) begin
        for (int variant = 0; variant < 3; variant++) begin
          int length = 70;
          to_lane(s);
          while (((syms.size() + 8 + length) % 8) != t) length++;
          payload(q, length);
          mpacket(h, q, 1'b0);
          case (variant)
            0: express(64 + $urandom_range(0, 20), (t + 1 + $urandom_range(0, 6)) % 8);
            1: express(64 + $urandom_range(0, 20));
            default: begin
              payload(q, $urandom_range(0, 6));
              to_lane((t + 1 + $urandom_range(0, 6)) % 8);
              mpacket(h, q);
              express(64 + $urandom_range(0, 20), $urandom_range(0, 7));
            end
          endcase
          to_word();
          idles(8);
          express(64, $urandom_range(0, 7));
          to_word();
          idles(8);
        end
      end
    end
    run();
  endtask

  // A /S/ refused by the same-word rule starts B, received without data. A
  // short B lets the next /S/ fall in either of the two words after B's /S/
  // word, on every lane that the header leaves free, with and without a /T/
  // ending B. That mPacket is received without data as well, and the one
  // after it normally. In the last rounds a second /S/ follows in the same
  // pair of words and is discarded, one or more of them in one chain.
  task automatic put_until(int position);
    while (syms.size() < position) put(1'b1, `ISL_CC_IDLE);
  endtask

  task automatic test_hidden_start();
    bit [7:0] h[7];
    bit [7:0] q[$];
    header(0, 0, 0, h);
    for (int s = 0; s < 8; s++) begin
      for (int t = s; t < 8; t++) begin
        for (int offset = 1; offset <= 2; offset++) begin
          for (int round = 0; round < 4; round++) begin
            int length = 70;
            int b_start;
            int target;
            int lowest;
            to_lane(s);
            while (((syms.size() + 8 + length) % 8) != t) length++;
            payload(q, length);
            mpacket(h, q, 1'b0);

            // B, ended by a /T/ or by the next /S/ right after its header
            b_start = syms.size();
            lowest  = (offset == 1) ? t : 0;
            target  = 8 * (b_start / 8 + offset) + $urandom_range(lowest, 7);
            if (target == b_start + 8) begin
              payload(q, 0);
              mpacket(h, q, 1'b0);
            end else begin
              payload(q, $urandom_range(0, target - b_start - 9));
              mpacket(h, q);
              put_until(target);
            end

            // Headers only, so that further /S/ land in the same pairs
            payload(q, 0);
            repeat ((round < 2) ? 0 : 2 * round - 3) mpacket(h, q, 1'b0);
            express($urandom_range(60, 120));
            to_word();
            idles(8);
            express(64, $urandom_range(0, 7));
            to_word();
            idles(8);
          end
        end
      end
    end
    run();
  endtask

  task automatic test_code_table(bit [127:0] table_codes);
    bit [7:0] h[7];
    bit [7:0] q[$];
    config_word(make_cfg(1, 1, 9216, 0, table_codes, 0));
    for (int kind = 0; kind < 5; kind++) begin
      for (int frame = 0; frame < 4; frame++) begin
        for (int frag = 0; frag < 4; frag++) begin
          header(kind, frame, frag, h);
          payload(q, $urandom_range(60, 90));
          to_lane($urandom_range(0, 7));
          mpacket(h, q);
          idles($urandom_range(1, 20));
        end
      end
    end
    // Unknown SMD and unknown fragment count
    header(0, 0, 0, h);
    h[6] = 8'h00;
    payload(q, 64);
    mpacket(h, q);
    idles(9);
    header(2, 1, 0, h);
    h[6] = 8'h00;
    mpacket(h, q);
    idles(9);
    run();
  endtask

  task automatic test_preemption();
    int sizes[$];
    config_word(make_cfg(1, 1, 9216, 0, codes, 0));
    for (int frame = 0; frame < 4; frame++) begin
      sizes = {60, 64, 100};
      preempted(frame, sizes, 0, 1);
      sizes = {64, 64, 64, 64, 64, 64, 80};
      preempted(frame, sizes, 0, frame % 3);
    end
    // Missing continuation, wrong frame number, no open frame, restart
    sizes = {64, 64, 64};
    preempted(1, sizes, 1, 0);
    begin
      bit [7:0] h[7];
      bit [7:0] q[$];
      sizes = {64, 70};
      preempted(2, sizes, 0, 0);
      header(2, 3, 1, h);
      payload(q, 80);
      mpacket(h, q);
      idles(9);
      header(1, 0, 0, h);
      payload(q, 80);
      le32(q, crc32(q) ^ 32'hFFFF);
      mpacket(h, q);
      idles(9);
      header(2, 1, 0, h);
      mpacket(h, q);
      idles(9);
      header(1, 2, 0, h);
      payload(q, 70);
      le32(q, crc32(q) ^ 32'hFFFF);
      mpacket(h, q);
      idles(9);
      header(1, 3, 0, h);
      payload(q, 70);
      le32(q, crc32(q) ^ 32'hFFFF);
      mpacket(h, q);
      idles(9);
      header(2, 2, 0, h);
      mpacket(h, q);
      idles(9);
      header(3, 0, 0, h);
      payload(q, 60);
      le32(q, crc32(q) ^ 32'hFFFF);
      mpacket(h, q);
      idles(9);
      header(4, 0, 0, h);
      mpacket(h, q);
      idles(9);
    end
    run();
    // Preemption off again closes the open frame
    begin
      bit [7:0] h[7];
      bit [7:0] q[$];
      header(1, 0, 0, h);
      payload(q, 70);
      le32(q, crc32(q) ^ 32'hFFFF);
      mpacket(h, q);
      idles(9);
    end
    config_word(make_cfg(1, 0, 9216, 0, codes, 0));
    express(70);
    idles(9);
    config_word(make_cfg(1, 1, 9216, 0, codes, 0));
    begin
      bit [7:0] h[7];
      bit [7:0] q[$];
      header(2, 0, 0, h);
      payload(q, 70);
      mpacket(h, q);
      idles(9);
    end
    run();
  endtask

  task automatic test_errors();
    bit [7:0] h[7];
    bit [7:0] q[$];
    config_word(make_cfg(1, 0, 200, 0, codes, 0));
    header(0, 0, 0, h);
    for (int length = 190; length < 214; length++) begin
      payload(q, length);
      to_lane($urandom_range(0, 7));
      mpacket(h, q);
      idles($urandom_range(1, 20));
    end
    // Giant with a /S/ or /T/ close after the cut
    for (int lane = 0; lane < 8; lane++) begin
      for (int after = 0; after < 10; after++) begin
        to_lane(lane);
        payload(q, 200 + after);
        mpacket(h, q, 1'b0);
        if (after % 2) put(1'b1, `ISL_CC_TERM);
        express(66);
        to_word();
      end
    end
    // Control characters inside data and header
    for (int i = 0; i < 24; i++) begin
      payload(q, 80);
      to_lane($urandom_range(0, 7));
      put(1'b1, `ISL_CC_START);
      for (int k = 0; k < 7; k++) begin
        if (i < 8 && k == i % 7) put(1'b1, `ISL_CC_ERROR);
        else put(1'b0, h[k]);
      end
      foreach (q[k]) begin
        if (i >= 8 && k == i * 3) put(1'b1, (i % 2) ? `ISL_CC_ERROR : `ISL_CC_IDLE);
        else put(1'b0, q[k]);
      end
      put(1'b1, `ISL_CC_TERM);
      idles($urandom_range(1, 20));
    end
    // An /E/ inside the data marks its octet and does not end the mPacket
    for (int i = 0; i < 16; i++) begin
      payload(q, 80);
      to_lane($urandom_range(0, 7));
      put(1'b1, `ISL_CC_START);
      for (int k = 0; k < 7; k++) put(1'b0, h[k]);
      foreach (q[k]) begin
        if (k == 5 + i * 4) put(1'b1, `ISL_CC_ERROR);
        else put(1'b0, q[k]);
      end
      put(1'b1, `ISL_CC_TERM);
      idles($urandom_range(1, 20));
    end
    // Bad preamble
    for (int i = 0; i < 6; i++) begin
      header(0, 0, 0, h);
      h[i] = 8'hAA;
      payload(q, 64);
      to_lane(i);
      mpacket(h, q);
      idles(9);
    end
    // Every non-express SMD with preemption off
    for (int kind = 1; kind < 5; kind++) begin
      header(kind, kind % 4, 1, h);
      payload(q, 64);
      mpacket(h, q);
      idles(9);
    end
    run();
    config_word(make_cfg(1, 0, 9216, 0, codes, 0));
    run();
  endtask

  task automatic line_word(bit [7:0] d[8], bit c[8]);
    to_word();
    for (int i = 0; i < 8; i++) put(c[i], d[i]);
  endtask

  task automatic test_line_events();
    bit [7:0] d[8];
    bit c[8];
    for (int round = 0; round < 12; round++) begin
      int kind = round % 4;
      int length = 1 + (round % 3);
      repeat (length) begin
        for (int i = 0; i < 8; i++) begin
          d[i] = `ISL_CC_IDLE;
          c[i] = 1'b1;
        end
        case (kind)
          0: d[$urandom_range(0, 7)] = `ISL_CC_ERROR;
          1, 2, 3: begin
            int lane = (round % 2) ? 4 : 0;
            d[lane]   = `ISL_CC_SEQ;
            c[lane+1] = 1'b0;
            c[lane+2] = 1'b0;
            c[lane+3] = 1'b0;
            d[lane+1] = 8'h00;
            d[lane+2] = 8'h00;
            d[lane+3] = (kind == 3) ? 8'h05 : kind[7:0];
          end
        endcase
        line_word(d, c);
      end
      if (round % 3 == 2) express(64, $urandom_range(0, 7));
      to_word();
      if (round % 4 == 1) idles(8);
    end
    // Ordered sets in both halves, the low one decides
    for (int i = 0; i < 8; i++) begin
      d[i] = 8'h00;
      c[i] = 1'b0;
    end
    c[0] = 1'b1;
    d[0] = `ISL_CC_SEQ;
    d[3] = 8'h01;
    c[4] = 1'b1;
    d[4] = `ISL_CC_SEQ;
    d[7] = 8'h02;
    line_word(d, c);
    d[3] = 8'h07;
    line_word(d, c);
    idles(16);
    // Other control characters, a bare /Q/ and one between data
    for (int i = 0; i < 8; i++) begin
      d[i] = 8'h00;
      c[i] = 1'b0;
    end
    c[3] = 1'b1;
    d[3] = 8'h9C;
    line_word(d, c);
    c[3] = 1'b1;
    d[3] = 8'h5C;
    line_word(d, c);
    idles(16);
    run();
  endtask

  task automatic test_config_key();
    bit [79:0] later = time_of(cycle + 600);
    config_word(make_cfg(1, 0, 9216, 32'h0003_8000, codes, 0));
    for (int i = 0; i < 4; i++) express(64, i);
    to_word();
    // Pending word with a key in the future, then traffic across it
    config_word(make_cfg(1, 1, 300, 32'h0000_0123, codes, later[79:16]));
    for (int i = 0; i < 40; i++) begin
      express(64 + $urandom_range(0, 300), $urandom_range(0, 7));
      idles($urandom_range(1, 30));
    end
    // Disable, traffic and line events, enable again
    config_word(make_cfg(0, 1, 9216, 32'h0000_0000, codes, 0));
    express(80);
    to_word();
    put(1'b1, `ISL_CC_ERROR);
    idles(7);
    config_word(make_cfg(1, 1, 9216, 32'hFFFF_FFFF, codes, 0));
    for (int i = 0; i < 8; i++) express(64, i);
    run();
  endtask

  // Timestamps across a carry out of ns bit 23 and across the 2^64 ns wrap
  task automatic test_time_carry();
    bit [31:0] latcomps[5] = '{32'h0, 32'h0000_8000, 32'h0001_0000, 32'h00FF_FFFF, 32'hFFFF_FFFF};
    bit [79:0] targets[3] = '{
        {64'd5 << 24, 16'd0},
        {64'd77 << 24, 16'hFFF0},
        {64'hFFFF_FFFF_FFFF_FFFF, 16'hFF00}
    };
    foreach (targets[t]) begin
      foreach (latcomps[i]) begin
        int traffic_word;
        config_word(make_cfg(1, 1, 9216, latcomps[i], codes, 0));
        express(64, 0);
        // Pending word keyed at the carry, adopted by the first mPacket past it
        config_word(make_cfg(1, 0, 9216, latcomps[i], codes, targets[t][79:16]));
        traffic_word = word_now();
        for (int k = 0; k < 48; k++) begin
          express(64 + k % 9, k % 8);
          if (k % 5 == 0)
            line_word('{`ISL_CC_ERROR, 7, 7, 7, 7, 7, 7, 7}, '{1, 1, 1, 1, 1, 1, 1, 1});
        end
        // The time of the traffic's middle, less the compensation, meets the carry
        time_shift = 0;
        time_shift = targets[t] + {48'd0, latcomps[i]} - time_of(cycle + 1 + traffic_word + 200);
        run();
      end
    end
    time_shift = 0;
  endtask

  // Single mPackets and line events placed one fraction unit around a carry
  task automatic test_time_exact();
    bit [31:0] latcomps[2] = '{32'h0, 32'hFFFF_FFFF};
    bit [79:0] targets [2] = '{{64'd5 << 24, 16'd0}, {64'd0, 16'd0}};
    foreach (latcomps[i]) begin
      config_word(make_cfg(1, 1, 9216, latcomps[i], codes, 0));
      express(64, 0);
      run();
      foreach (targets[t]) begin
        for (int lane = 0; lane < 8; lane++) begin
          for (int delta = -1; delta <= 1; delta++) begin
            int start_word;
            bit [79:0] stamp = targets[t] + 80'(delta);
            // Preemption on now, then off from the key on, so that adoption shows
            idles(8 * 4);
            sched_cfg[word_now()] = 1'b1;
            sched_cfg_word[word_now()] = make_cfg(1, 1, 9216, latcomps[i], codes, 0);
            idles(8 * 10);
            express(64, 0);
            idles(8 * 10);
            to_word();
            sched_cfg[word_now()] = 1'b1;
            sched_cfg_word[word_now()] = make_cfg(
                1, 0, 9216, latcomps[i], codes, targets[t][79:16] - ((delta == 1) ? 64'd1 : 64'd0));
            idles(8 * 10);
            to_lane(lane);
            start_word = word_now();
            express(64, lane);
            time_shift = 0;
            time_shift = stamp + {48'd0, latcomps[i]} - offset_of(lane + 8) -
                time_of(cycle + 2 + start_word);
            run();
            // Line event on the same lane
            idles(8 * 4);
            line_word('{7, 7, 7, 7, 7, 7, 7, 7}, '{1, 1, 1, 1, 1, 1, 1, 1});
            start_word = word_now() - 1;
            syms[8*start_word+lane].d = `ISL_CC_ERROR;
            time_shift = 0;
            time_shift = stamp + {48'd0, latcomps[i]} - offset_of(lane) -
                time_of(cycle + 2 + start_word);
            run();
          end
        end
      end
    end
    time_shift = 0;
  endtask

  // Words taken by an idle port at their keys. Line events alone follow the
  // first key, and a word whose key passed on an idle port must be in force
  // before a newer word with a far key replaces it.
  function automatic void fault_words(int runs);
    bit [7:0] d[8];
    bit c[8];
    for (int run = 0; run < runs; run++) begin
      for (int i = 0; i < 8; i++) begin
        d[i] = `ISL_CC_IDLE;
        c[i] = 1'b1;
      end
      if (run % 3 == 2) begin
        d[run%8] = `ISL_CC_ERROR;
      end else begin
        d[0] = `ISL_CC_SEQ;
        c[1] = 1'b0;
        c[2] = 1'b0;
        c[3] = 1'b0;
        d[1] = 8'h00;
        d[2] = 8'h00;
        d[3] = 8'(1 + run % 3);
      end
      repeat (1 + run % 2) begin
        to_word();
        for (int i = 0; i < 8; i++) put(c[i], d[i]);
      end
      idles(8 * 4);
    end
  endfunction

  task automatic test_floor();
    bit [79:0] key_time;
    int key_word;
    config_word(make_cfg(0, 0, 9216, 0, codes, 0));
    to_word();
    key_word = word_now() + 120;
    key_time = time_of(cycle + key_word);
    config_word(make_cfg(1, 0, 9216, 32'h0010_0000, codes, key_time[79:16]));
    fault_words(2);
    while (word_now() < key_word + 30) idles(8);
    fault_words(10);
    to_word();
    key_word = word_now() + 80;
    key_time = time_of(cycle + key_word);
    config_word(make_cfg(1, 0, 9216, 32'h0003_0000, codes, key_time[79:16]));
    while (word_now() < key_word + 30) idles(8);
    config_word(make_cfg(1, 0, 9216, 32'h0005_0000, codes, 64'hFFFF_0000_0000_0000));
    fault_words(3);
    express(64, 2);
    run();
    if (m_in_force != key_word - 80 + 8 || m_latcomp != 32'h0003_0000) begin
      errors++;
      $error("idle port: word in force has compensation %08h, not that of the passed key",
             m_latcomp);
    end
  endtask

  // A second word pulsed from seven cycles before to seven after a /S/ word,
  // while a first word is still pending
  task automatic test_config_timing();
    for (int d = -7; d <= 7; d++) begin
      int start_word;
      config_word(make_cfg(1, 1, 9216, 0, codes, 0));
      express(64, 0);
      config_word(make_cfg(1, 1, 9216, 32'h0001_0000, codes, 0));
      to_word();
      start_word = word_now();
      sched_cfg[start_word+d] = 1'b1;
      sched_cfg_word[start_word+d] = make_cfg(1, 0, 9216, 32'h0002_0000, codes, 0);
      express(64, (d + 8) % 8);
      idles(8 * 12);
      express(64, 3);
      run();
    end
  endtask

  // A newer word pulsed two to six cycles after a /S/ word while an older word
  // is pending, after a reset of the receive domain (older word redelivered in
  // the second cycle) and in normal operation. The three words differ in
  // preemption and compensation, so every START shows the word in force.
  task automatic check_adopted(int start_word, int expect_word, string where);
    checks++;
    if (!adopted_at_start.exists(start_word)) begin
      errors++;
      $error("%s: no mPacket starts at word %0d", where, start_word);
    end else if (adopted_at_start[start_word] != expect_word) begin
      errors++;
      $error("%s: mPacket at word %0d used the word of pulse %0d, not %0d", where, start_word,
             adopted_at_start[start_word], expect_word);
    end
  endtask

  task automatic test_config_handover();
    bit [`ISL_PCFG_W-1:0] word_in_use = make_cfg(1, 1, 9216, 32'h0000_4000, codes, 0);
    bit [`ISL_PCFG_W-1:0] word_older = make_cfg(1, 1, 9216, 32'h0001_0000, codes, 0);
    for (int after_reset = 0; after_reset < 2; after_reset++) begin
      for (int d = 2; d <= 6; d++) begin
        for (int far_key = 0; far_key < 2; far_key++) begin
          int start_word;
          int older_word;
          int second_word;
          int in_use_word;
          int expect_start;
          int expect_second;
          bit [`ISL_PCFG_W-1:0] word_newer = make_cfg(1, 0, 9216, 32'h0002_0000, codes,
                                            far_key ? 64'hFFFF_0000_0000_0000 : 64'd0);
          string where = $sformatf("%s, newer word %0d cycles after the /S/ word, %s key",
                                   after_reset ? "after a port reset" : "in normal operation", d,
                                   far_key ? "far" : "zero");
          config_word(word_in_use);
          in_use_word = word_now() - 8;
          express(64, 0);
          if (after_reset) begin
            to_word();
            idles(8 * 2);
            run(1'b1);
            port_reset(3);
            older_word = 1;
          end else begin
            run();
            idles(8 * 8);
            older_word = word_now();
          end
          sched_cfg[older_word] = 1'b1;
          sched_cfg_word[older_word] = word_older;
          idles(8 * 3);
          start_word = word_now();
          sched_cfg[start_word+d] = 1'b1;
          sched_cfg_word[start_word+d] = word_newer;
          express(64, (2 * d + far_key) % 8);
          idles(8 * 12);
          to_word();
          second_word = word_now();
          express(64, 5);
          run();
          // The newer word is judged by a /S/ up to three cycles before it. The
          // older word is in force six cycles after it came, unless the newer
          // one replaced it first, and after a reset at once.
          expect_second = far_key ? older_word : start_word + d;
          if (!after_reset && d == 2 && far_key) expect_second = in_use_word;
          expect_start = (d <= 3) ? expect_second : older_word;
          check_adopted(start_word, expect_start, where);
          check_adopted(second_word, expect_second, where);
        end
      end
    end
  endtask

  task automatic test_resets();
    bit [7:0] h[7];
    bit [7:0] q[$];
    for (int i = 0; i < 6; i++) begin
      config_word(make_cfg(1, 1, 9216, 32'h0001_0000, codes, 0));
      express(100, i);
      idles(5);
      // Open frame 0, which the reset must close
      header(1, 0, 0, h);
      payload(q, 64);
      le32(q, crc32(q) ^ 32'h0000FFFF);
      mpacket(h, q);
      idles(9);
      header(0, 0, 0, h);
      payload(q, 40 + 16 * i);
      to_lane(i);
      mpacket(h, q, 1'b0);
      run(1'b1);
      port_reset(3 + i);
      // Configuration and an mPacket in the first cycle after reset. The
      // word comes in the first or second cycle, and every other one carries
      // a key far ahead of the restarted port time.
      sched_cfg[i%2] = 1'b1;
      sched_cfg_word[i%2] = make_cfg(1, 1, 9216, 32'h0000_8000, codes,
                                     (i % 2 == 0) ? 64'd0 : 64'hFFFF_0000_0000_0000);
      express(64 + i, i % 2 ? 0 : 3);
      idles(9);
      header(2, 0, 0, h);
      payload(q, 64);
      mpacket(h, q);
      run();
    end
    // Frame context and a new word carried through a closed FIFO
    begin
      int close_from;
      bit [7:0] all[$];
      config_word(make_cfg(1, 1, 9216, 0, codes, 0));
      express(64, 0);
      to_word();
      idles(8 * 8);
      close_from = word_now();
      sched_cfg[close_from+2] = 1'b1;
      sched_cfg_word[close_from+2] = make_cfg(1, 1, 9216, 32'h0004_0000, codes, 0);
      idles(8 * 12);
      header(1, 2, 0, h);
      payload(all, 100);
      q = all;
      le32(q, crc32(all) ^ 32'h0000FFFF);
      mpacket(h, q);
      idles(8 * 12);
      for (int k = close_from; k < word_now(); k++) sched_closed[k] = 1'b1;
      idles(8 * 12);
      header(2, 2, 0, h);
      payload(q, 80);
      foreach (q[k]) all.push_back(q[k]);
      le32(q, crc32(all));
      mpacket(h, q);
      idles(9);
      run();
    end
    // FIFO closed in gaps and in the middle of mPackets, each close followed
    // by a new word as after a core reset
    for (int i = 0; i < 20; i++) begin
      int start = word_now();
      express($urandom_range(64, 200), $urandom_range(0, 7));
      idles($urandom_range(1, 40));
      if (i % 2) begin
        int close_at = start + $urandom_range(0, 20);
        for (int k = close_at; k < start + 22; k++) sched_closed[k] = 1'b1;
        sched_cfg[close_at+1] = 1'b1;
        sched_cfg_word[close_at+1] = make_cfg(1, 1, 9216, 0, codes, 0);
      end
    end
    run();
  endtask

  task automatic test_random(int packets);
    bit [7:0] h[7];
    bit [7:0] q[$];
    int max_len = $urandom_range(0, 1) ? 9216 : $urandom_range(70, 400);
    config_word(make_cfg(1, $urandom_range(0, 3) != 0, max_len, $urandom(), codes, 0));
    for (int i = 0; i < packets; i++) begin
      int pick = $urandom_range(0, 99);
      if (pick < 50) begin
        express($urandom_range(1, 10) == 1 ? $urandom_range(0, 70) : $urandom_range(60, 500),
                $urandom_range(0, 7));
      end else if (pick < 65) begin
        int sizes[$];
        repeat ($urandom_range(1, 6)) sizes.push_back($urandom_range(60, 200));
        preempted($urandom_range(0, 3), sizes, $urandom_range(0, 9) == 0 ? 1 : 0, $urandom_range(
                  0, 2));
      end else if (pick < 80) begin
        // Random header and data with rare control characters
        to_lane($urandom_range(0, 7));
        header($urandom_range(0, 4), $urandom_range(0, 3), $urandom_range(0, 3), h);
        if ($urandom_range(0, 9) == 0) h[$urandom_range(0, 6)] = $urandom();
        put(1'b1, `ISL_CC_START);
        for (int k = 0; k < 7; k++) put($urandom_range(0, 50) == 0, h[k]);
        repeat ($urandom_range(
            0, 300
        )) begin
          if ($urandom_range(0, 400) == 0)
            put(1'b1, $urandom_range(0, 1) ? `ISL_CC_ERROR : `ISL_CC_IDLE);
          else put(1'b0, $urandom());
        end
        packets_sent++;
        if ($urandom_range(0, 9) != 0) put(1'b1, `ISL_CC_TERM);
        else express($urandom_range(60, 100));
      end else if (pick < 90) begin
        bit [7:0] d[8];
        bit c[8];
        for (int k = 0; k < 8; k++) begin
          d[k] = `ISL_CC_IDLE;
          c[k] = 1'b1;
        end
        if ($urandom_range(0, 1)) begin
          d[$urandom_range(0, 7)] = $urandom_range(0, 1) ? `ISL_CC_ERROR : 8'h1C;
        end else begin
          int lane = $urandom_range(0, 1) * 4;
          d[lane]   = `ISL_CC_SEQ;
          c[lane+1] = 0;
          c[lane+2] = 0;
          c[lane+3] = 0;
          d[lane+1] = 0;
          d[lane+2] = 0;
          d[lane+3] = $urandom_range(1, 3);
        end
        repeat ($urandom_range(1, 3)) line_word(d, c);
      end else begin
        if ($urandom_range(0, 1)) sched_unlocked[word_now()+1] = 1'b1;
        express($urandom_range(60, 120), $urandom_range(0, 7));
      end
      if ($urandom_range(0, 3) == 0) to_word();
      else idles($urandom_range(1, 24));
      if (syms.size() > 8 * 4000) run();
    end
    run();
  endtask

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  initial begin
    bit [127:0] shuffled;
    if (crc32('{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39}) != 32'hCBF43926)
      $fatal(1, "reference CRC fails its check value");
    model_reset();
    repeat (4) @(negedge clk);
    rst_n     = 1'b1;
    fifo_open = 1'b1;

    cfg_base  = make_cfg(1, 0, 9216, 0, CODES_STD, 0);
    config_word(cfg_base);
    test_start_lanes();
    test_short();
    test_back_to_back();
    test_same_word();
    test_cut();
    test_hidden_start();
    test_code_table(CODES_STD);
    for (int i = 0; i < 15; i++) shuffled[8*i+:8] = 8'h20 + 8'(i * 11);
    shuffled[127:120] = 8'h00;
    test_code_table(shuffled);
    config_word(make_cfg(1, 1, 9216, 0, CODES_STD, 0));
    test_preemption();
    test_errors();
    test_line_events();
    test_config_key();
    test_time_carry();
    test_time_exact();
    test_config_timing();
    test_config_handover();
    test_floor();
    test_resets();
    for (int i = 0; i < 6; i++) test_random(300);

    $display("RESULT rx_port checks %0d errors %0d segments %0d packets %0d", checks, errors,
             segments, packets_sent);
    $display("INFO entries not delivered in cut mPackets %0d", skipped);
    $display("MEASURE pins to FIFO write, worst: START %0d, last DATA %0d, LINE %0d receive cycles",
             latency_max[`ISL_RXT_START], latency_max[`ISL_RXT_DATA], latency_max[`ISL_RXT_LINE]);
    $display(
        "INFO starts %0d lines %0d giant %0d runt %0d code_err %0d fcs %0d mcrc %0d bad %0d none %0d",
        stat_starts, stat_lines, stat_giant, stat_runt, stat_code_err, stat_fcs, stat_mcrc,
        stat_bad, stat_none);
    $display("INFO kinds %0d %0d %0d %0d %0d %0d  breaks %0d bad_pre %0d",
             stat_kind[0], stat_kind[1], stat_kind[2], stat_kind[3], stat_kind[4], stat_kind[5],
             stat_break, stat_bad_pre);
    $display("INFO starts received without data %0d, mPackets ended by an idle %0d",
             stat_late_start, stat_idle_end);
    $display("INFO starts that waited %0d (first delivery word %0d, second %0d), second starts discarded %0d in %0d line events (%0d with more than one)",
             stat_waited, stat_waited_word[0], stat_waited_word[1], stat_second, stat_owed,
             stat_owed_multi);
    $display("INFO lanes %0d %0d %0d %0d %0d %0d %0d %0d  line kinds %0d %0d %0d %0d",
             stat_lane[0], stat_lane[1], stat_lane[2], stat_lane[3], stat_lane[4], stat_lane[5],
             stat_lane[6], stat_lane[7], stat_line_kind[0], stat_line_kind[1], stat_line_kind[2],
             stat_line_kind[3]);
    $display("INFO entries with a code error among their own octets %0d, STARTs with one in the header %0d",
             stat_wcode, stat_header_code);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    if (stat_waited_word[0] < 50 || stat_waited_word[1] < 50 || stat_second < 10 || stat_owed < 10 ||
        stat_owed_multi < 10)
      $fatal(1, "too few starts found while a start without data was handed over");
    if (stat_wcode < 50 || stat_header_code < 10)
      $fatal(1, "too few per-entry code errors (%0d) or header code errors (%0d)", stat_wcode,
             stat_header_code);
    if (checks < MIN_CHECKS || packets_sent < MIN_PACKETS)
      $fatal(
          1,
          "too few checks (%0d of %0d) or mPackets (%0d of %0d)",
          checks,
          MIN_CHECKS,
          packets_sent,
          MIN_PACKETS
      );
    $display("TEST PASSED");
    $finish;
  end

endmodule
