// =============================================================================
// tb.sv : FRER analyzer beside the lane, lane traffic against the model
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module tb;

  localparam int S = `ISL_FRER_SLOTS;
  localparam int P = `ISL_PORTS;
  localparam int K = `ISL_FRER_SOURCES;
  localparam int Q = `ISL_FRER_LANE_Q;
  localparam int AW = `ISL_FRER_AW;
  localparam int EVW = `ISL_EV_W;
  localparam int STW = `ISL_FRER_ST_W;
  localparam int FK = `ISL_FK_W;
  localparam int CQW = `ISL_FRER_CQ_W;
  localparam int WALK_CYCLES = 4096;
  localparam logic [19:0] BASE = 20'h07000;

  localparam int CODE_READ = 1;
  localparam int CODE_CLEAR = 2;
  localparam int CODE_TMO = 3;

  // Kinds of generated events
  localparam int KIND_ANALYZED = 0;
  localparam int KIND_COUNTED = 1;
  localparam int KIND_NO_HANDLE = 2;
  localparam int KIND_HEADER = 3;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  import "DPI-C" function void frer_model_reset();
  import "DPI-C" function void frer_model_global_timeout(input int unsigned value);
  import "DPI-C" function void frer_model_key(input longint unsigned key);
  import "DPI-C" function void frer_model_clear(input int handle);
  import "DPI-C" function void frer_model_set_timeout(input int handle, input int unsigned value);
  import "DPI-C" function int frer_model_frame(input int handle, input int seq, input int wirelen,
                                               input longint unsigned time_ns);
  import "DPI-C" function void frer_model_tally(input int handle, input int wirelen,
                                               input longint unsigned time_ns);
  import "DPI-C" function longint unsigned frer_model_count(input int handle, input int snapshot,
                                                            input int k);
  import "DPI-C" function longint unsigned frer_model_updated(input int handle);
  import "DPI-C" function void frer_model_state(
    input int handle,
    output int rec_seq,
    output int take_any,
    output int fill,
    output longint unsigned last_ns,
    output int unsigned timeout,
    output longint unsigned history_lo,
    output longint unsigned history_hi
  );

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                        clk;
  logic                        rst_n;
  logic [   `ISL_TIME_W-1:0]   core_time;
  logic                        rb_valid;
  logic                        rb_write;
  logic [              19:0]   rb_addr;
  logic [              31:0]   rb_wdata;
  logic                        rb_ack;
  logic [              31:0]   rb_rdata;
  logic [             P-1:0]   s_sid_valid;
  logic [             P-1:0]   s_sid_hit;
  logic [          P*AW-1:0]   s_sid_handle;
  logic [             P-1:0]   s_ph_valid;
  logic [   P*`ISL_PH_W-1:0]   s_ph_data;
  logic [             K-1:0]   s_arr_valid;
  logic [           K*5-1:0]   s_arr_index;
  logic [             K-1:0]   s_arr_row;
  logic [          K*AW-1:0]   s_arr_handle;
  logic [             S-1:0]   s_rel_valid;
  logic [           S*3-1:0]   s_rel_source;
  logic [           S*5-1:0]   s_rel_index;
  logic [           K*Q-1:0]   m_row_ok;
  logic [             S-1:0]   s_ev_valid;
  logic [         S*EVW-1:0]   s_ev_data;
  logic [             S-1:0]   m_vd_valid;
  logic [          S*FK-1:0]   m_vd_kinds;
  logic                        snap_valid;
  logic [    `ISL_NS_W-1:0]    snap_key;

  isl_frer dut (.*);

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // ===========================================================================
  // Checks
  // ===========================================================================
  int errors = 0;
  int checks = 0;

  function automatic void expect_eq(longint unsigned seen, longint unsigned expected, string what);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors <= 30) $error("%s: seen 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endfunction

  // ===========================================================================
  // Events
  // ===========================================================================
  typedef struct {
    int              source;
    int              index;
    int              kind;
    int              handle;
    int              seq;
    int              wirelen;
    longint unsigned time_ns;
    int              arrive;     // cycle in which the unit sees the arrival
    int              sid_at;     // cycle of the stream table hint, -1 for none
    int              ph_at;      // cycle of the parser hint, -1 for none
    bit              skip;       // arrived during the walk
    bit              overflow;   // found no row-table entry
    bit              bad_check;
  } event_t;

  event_t          events[$];    // in lane order, not yet released
  event_t          waiting[K][$];  // generated, not yet arrived, per source
  bit              entry_busy[K][Q];
  int              cycle;
  int              walk_end;     // first cycle whose lookup is not in the walk
  longint unsigned now_ns;
  int              sender[256];
  bit              hold;
  bit              hint_off;
  int              handles;
  int              profile;
  int unsigned     global_now;
  int unsigned     global_next;
  int unsigned     global_before;

  function automatic logic [EVW-1:0] make_data(event_t ev);
    logic [EVW-1:0] d = '0;
    logic [`ISL_PH_W-1:0] ph = '0;
    d[`ISL_EV_TIME] = {ev.time_ns, 16'd0};
    d[`ISL_EV_PORT] = ev.source[1:0];
    if (ev.kind != KIND_HEADER) begin
      d[`ISL_EV_END] = 1'b1;
      d[`ISL_EV_FRAME_END] = 1'b1;
    end
    d[`ISL_EV_WIRELEN] = ev.wirelen[13:0];
    d[`ISL_EV_CHECK] = ev.bad_check ? 2'd2 : `ISL_CHK_FCS;
    if (ev.kind == KIND_ANALYZED || ev.kind == KIND_COUNTED) begin
      ph[`ISL_PH_HIT] = 1'b1;
      ph[`ISL_PH_HANDLE] = ev.handle[AW-1:0];
      ph[`ISL_PH_RSEQ] = ev.seq[15:0];
      ph[`ISL_CKEY_RTAG] = (ev.kind == KIND_ANALYZED) || !ev.bad_check;
      if (ev.kind == KIND_COUNTED && !ev.bad_check) ph[`ISL_CKEY_RTAG] = 1'b0;
    end
    d[`ISL_EV_PH] = ph;
    return d;
  endfunction

  function automatic int next_seq(int h);
    int r = $urandom_range(0, 99);
    int v = sender[h];
    if (r < 25) v = v;
    else if (r < 70) v = v + 1;
    else if (r < 78) v = v + $urandom_range(2, 12);
    else if (r < 88) v = v - $urandom_range(1, 30);
    else if (r < 92) v = v + $urandom_range(100, 140);
    else if (r < 95) v = v - $urandom_range(120, 135);
    else if (r < 97) v = v + $urandom_range(200, 40000);
    else v = v + $urandom_range(125, 131);
    v = v & 16'hFFFF;
    if (r >= 25 && r < 78) sender[h] = v;
    return v;
  endfunction

  // One event on a port, with its hints planned before its arrival
  function automatic event_t new_event(int source, int kind, int handle, int seq);
    event_t ev;
    int lead = $urandom_range(2, 9);
    ev.source = source;
    ev.index = -1;
    ev.kind = kind;
    ev.handle = handle;
    ev.seq = seq;
    ev.wirelen = $urandom_range(64, 1518);
    ev.bad_check = (kind == KIND_COUNTED) && ($urandom_range(0, 1) == 0);
    now_ns += 1;
    ev.time_ns = now_ns;
    ev.arrive = cycle + lead;
    ev.sid_at = -1;
    ev.ph_at = -1;
    if (source < P && (kind == KIND_ANALYZED || kind == KIND_COUNTED) && !hint_off) begin
      int r = $urandom_range(0, 99);
      if (r < 80) begin
        ev.sid_at = cycle + $urandom_range(0, lead - 1);
        ev.ph_at = ev.sid_at + 1;
      end else if (r < 88) begin
        ev.ph_at = cycle + $urandom_range(0, lead);
      end else if (r < 92) begin
        ev.sid_at = ev.arrive + 1;
      end
    end
    ev.skip = 0;
    ev.overflow = 0;
    return ev;
  endfunction

  function automatic int pick_handle();
    return 100 + $urandom_range(0, handles - 1);
  endfunction

  // New events of one cycle
  int rate;
  function automatic void generate_events();
    int kind;
    int h;
    int seq;
    event_t ev;
    if ($urandom_range(0, 999) < 3) now_ns += (global_now < 100) ? 64'd2000 + $urandom_range(0, 4000) : 64'd50;
    for (int p = 0; p < P; p++) begin
      if ($urandom_range(0, 999) >= rate) continue;
      if (waiting[p].size() > 6) continue;
      kind = $urandom_range(0, 99);
      kind = (kind < 75) ? KIND_ANALYZED : (kind < 87) ? KIND_COUNTED :
             (kind < 92) ? KIND_NO_HANDLE : KIND_HEADER;
      h = pick_handle();
      seq = next_seq(h - 100);
      ev = new_event(p, kind, h, seq);
      waiting[p].push_back(ev);
      events.push_back(ev);
      // A replica on another port in the same cycle
      if (kind == KIND_ANALYZED && p < P - 1 && $urandom_range(0, 99) < 20 &&
          waiting[p+1].size() <= 6) begin
        event_t rep = new_event(p + 1, KIND_ANALYZED, h, seq);
        rep.arrive = ev.arrive;
        rep.sid_at = ev.sid_at;
        rep.ph_at = ev.ph_at;
        waiting[p+1].push_back(rep);
        events.push_back(rep);
      end
    end
    if ($urandom_range(0, 999) < rate / 2 && waiting[K-1].size() <= 6) begin
      ev = new_event(K - 1, KIND_HEADER, 0, 0);
      waiting[K-1].push_back(ev);
      events.push_back(ev);
    end
  endfunction

  // ===========================================================================
  // Expectations per batch
  // ===========================================================================
  typedef struct {
    int             count;
    int             valid[S];
    int             analyzed[S];
    int             counted[S];
    int             kinds[S];
    int             passed[S];
    int             reset[S];
    int             lost[S];
    int             handle[S];
    int             wirelen[S];
    longint unsigned time_ns[S];
    int             cmd;
    int             cmd_code;
    int             cmd_handle;
    int             cmd_snap;
    int             rows;
    int             row_handle[6];
    logic [STW-1:0] row[6];
  } expect_t;

  expect_t vd_wait[$];
  expect_t rq_wait[$];
  event_t  rel_next[$];
  event_t  batch_next[$];
  int      stat_kinds[4];
  int      stat_lost;
  int      stat_replicas;
  int      stat_arrival_reads;
  int      stat_skipped;
  int      stat_cmds[4];
  int      stat_requests;
  int      stat_cmd_meets;
  int      expect_skipped;
  int      stat_skipped_total;
  int      expect_overflow;
  int      stat_overflow;
  int      stat_overflow_total;
  int      stat_refused;
  int      expect_analyzed;

  function automatic logic [STW-1:0] model_row(int handle);
    int rec_seq, take_any, fill;
    longint unsigned last_ns, hist_lo, hist_hi;
    int unsigned timeout;
    logic [STW-1:0] row;
    frer_model_state(handle, rec_seq, take_any, fill, last_ns, timeout, hist_lo, hist_hi);
    row = '0;
    row[`ISL_FRER_ST_SEQ] = rec_seq[15:0];
    row[`ISL_FRER_ST_HIST] = {hist_hi, hist_lo};
    row[`ISL_FRER_ST_TAKE_ANY] = take_any[0];
    row[`ISL_FRER_ST_FILL] = fill[7:0];
    row[`ISL_FRER_ST_LAST] = last_ns;
    row[`ISL_FRER_ST_TMO] = timeout;
    return row;
  endfunction

  // Command pending in the unit
  int          cmd_code_now;
  int          cmd_handle_now;
  int          cmd_snap_now;
  int unsigned cmd_arg_now;
  logic [STW-1:0] read_state;
  longint unsigned read_counts[8];
  longint unsigned read_updated;
  int          read_expected;

  // Apply the batch of V1 to the model in lane order, then its command
  function automatic expect_t apply(event_t batch[$], bit admit, bit with_cmd, int unsigned global_value);
    expect_t e;
    e.count = batch.size();
    e.rows = 0;
    e.cmd = with_cmd;
    e.cmd_code = cmd_code_now;
    e.cmd_handle = cmd_handle_now;
    e.cmd_snap = cmd_snap_now;
    frer_model_global_timeout(global_value);
    for (int j = 0; j < S; j++) begin
      e.valid[j] = (j < batch.size());
      e.analyzed[j] = 0;
      e.counted[j] = 0;
      e.kinds[j] = 0;
      e.passed[j] = 0;
      e.reset[j] = 0;
      e.lost[j] = 0;
      e.handle[j] = 0;
      e.wirelen[j] = 0;
      e.time_ns[j] = 0;
    end
    for (int j = 0; j < batch.size(); j++) begin
      event_t ev = batch[j];
      bit counted = (ev.kind == KIND_ANALYZED || ev.kind == KIND_COUNTED) && !ev.skip &&
          !ev.overflow && admit;
      bit analyzed = counted && ev.kind == KIND_ANALYZED;
      if ((ev.kind == KIND_ANALYZED || ev.kind == KIND_COUNTED) && !ev.skip &&
          (ev.overflow || !admit)) begin
        expect_overflow++;
      end
      if (!admit && ev.kind != KIND_HEADER) stat_refused++;
      e.handle[j] = ev.handle;
      e.wirelen[j] = ev.wirelen;
      e.time_ns[j] = ev.time_ns;
      e.counted[j] = counted;
      e.analyzed[j] = analyzed;
      if (ev.skip && ev.kind != KIND_HEADER && ev.kind != KIND_NO_HANDLE) expect_skipped++;
      if (analyzed) begin
        longint unsigned passed0 = frer_model_count(ev.handle, 0, `ISL_FRER_CNT_PASSED);
        longint unsigned resets0 = frer_model_count(ev.handle, 0, `ISL_FRER_CNT_RESETS);
        longint unsigned lost0 = frer_model_count(ev.handle, 0, `ISL_FRER_CNT_LOST);
        e.kinds[j] = frer_model_frame(ev.handle, ev.seq, ev.wirelen, ev.time_ns);
        e.passed[j] = int'(frer_model_count(ev.handle, 0, `ISL_FRER_CNT_PASSED) - passed0);
        e.reset[j] = int'(frer_model_count(ev.handle, 0, `ISL_FRER_CNT_RESETS) - resets0);
        e.lost[j] = int'(frer_model_count(ev.handle, 0, `ISL_FRER_CNT_LOST) - lost0);
        for (int k = 0; k < FK; k++) if (e.kinds[j][k]) stat_kinds[k]++;
        stat_lost += e.lost[j];
        expect_analyzed++;
      end else if (counted) begin
        frer_model_tally(ev.handle, ev.wirelen, ev.time_ns);
      end
    end
    if (with_cmd) begin
      if (cmd_code_now == CODE_CLEAR) frer_model_clear(cmd_handle_now);
      if (cmd_code_now == CODE_TMO) frer_model_set_timeout(cmd_handle_now, cmd_arg_now);
      if (cmd_code_now == CODE_READ) begin
        read_state = model_row(cmd_handle_now);
        for (int k = 0; k < 8; k++) read_counts[k] = frer_model_count(cmd_handle_now, cmd_snap_now, k);
        read_updated = frer_model_updated(cmd_handle_now);
        read_expected = 1;
      end
      stat_cmds[cmd_code_now]++;
    end

    // Rows after the batch, one per stream, at the last slot of each stream
    for (int j = 0; j <= S; j++) begin
      int h;
      int later = 0;
      if (j < S && !e.analyzed[j]) continue;
      if (j == S && !with_cmd) continue;
      h = (j == S) ? cmd_handle_now : e.handle[j];
      for (int l = j + 1; l < S; l++) if (e.analyzed[l] && e.handle[l] == h) later = 1;
      if (j < S && with_cmd && cmd_handle_now == h) later = 1;
      if (later) continue;
      e.row_handle[e.rows] = h;
      e.row[e.rows] = model_row(h);
      e.rows++;
    end
    return e;
  endfunction

  task automatic check_verdicts(expect_t e, int at);
    int rows_seen = 0;
    for (int j = 0; j < S; j++) begin
      expect_eq(m_vd_valid[j], e.analyzed[j], $sformatf("cycle %0d slot %0d verdict valid", at, j));
      if (e.analyzed[j]) begin
        expect_eq(m_vd_kinds[j*FK+:FK], e.kinds[j], $sformatf("cycle %0d slot %0d verdict", at, j));
      end
    end
    for (int j = 0; j < 6; j++) begin
      if (!dut.u_verdict.m_wr_valid[j]) continue;
      for (int r = 0; r < e.rows; r++) begin
        if (e.row_handle[r] == dut.u_verdict.m_wr_handle[j*AW+:AW]) begin
          rows_seen++;
          for (int b = 0; b < STW; b += 64) begin
            expect_eq(dut.u_verdict.m_wr_row[j*STW+b+:64] & ((b + 64 > STW) ? ((64'd1 << (STW - b)) - 1) : '1),
                      e.row[r][b+:64] & ((b + 64 > STW) ? ((64'd1 << (STW - b)) - 1) : '1),
                      $sformatf("cycle %0d stream %0d row bits %0d", at, e.row_handle[r], b));
          end
        end
      end
    end
    expect_eq(rows_seen, e.rows, $sformatf("cycle %0d rows written", at));
  endtask

  task automatic check_requests(expect_t e, int at);
    logic [CQW-1:0] r;
    for (int j = 0; j < S; j++) begin
      expect_eq(dut.u_counts.s_rq_valid[j], e.counted[j], $sformatf("cycle %0d slot %0d request", at, j));
      if (!e.counted[j] || !dut.u_counts.s_rq_valid[j]) continue;
      stat_requests++;
      r = dut.u_counts.s_rq_data[j*CQW+:CQW];
      expect_eq(r[`ISL_FRER_CQ_OP], `ISL_FRER_CQ_OP_COUNT, $sformatf("cycle %0d slot %0d op", at, j));
      expect_eq(r[`ISL_FRER_CQ_HANDLE], e.handle[j], $sformatf("cycle %0d slot %0d handle", at, j));
      expect_eq(r[`ISL_FRER_CQ_TIME], e.time_ns[j], $sformatf("cycle %0d slot %0d time", at, j));
      expect_eq(r[`ISL_FRER_CQ_LEN], e.wirelen[j], $sformatf("cycle %0d slot %0d length", at, j));
      expect_eq(r[`ISL_FRER_CQ_PASSED], e.passed[j], $sformatf("cycle %0d slot %0d passed", at, j));
      expect_eq(r[`ISL_FRER_CQ_DUP], e.kinds[j][0], $sformatf("cycle %0d slot %0d duplicate", at, j));
      expect_eq(r[`ISL_FRER_CQ_OOO], e.kinds[j][2], $sformatf("cycle %0d slot %0d out of order", at, j));
      expect_eq(r[`ISL_FRER_CQ_ROGUE], e.kinds[j][3], $sformatf("cycle %0d slot %0d rogue", at, j));
      expect_eq(r[`ISL_FRER_CQ_RESET], e.reset[j], $sformatf("cycle %0d slot %0d reset", at, j));
      expect_eq(r[`ISL_FRER_CQ_LOST], e.lost[j], $sformatf("cycle %0d slot %0d lost", at, j));
    end
    expect_eq(dut.u_counts.s_rq_valid[S], e.cmd, $sformatf("cycle %0d command request", at));
    if (e.cmd) begin
      r = dut.u_counts.s_rq_data[S*CQW+:CQW];
      expect_eq(r[`ISL_FRER_CQ_OP], e.cmd_code, $sformatf("cycle %0d command op", at));
      expect_eq(r[`ISL_FRER_CQ_HANDLE], e.cmd_handle, $sformatf("cycle %0d command handle", at));
      expect_eq(r[`ISL_FRER_CQ_SNAP], e.cmd_snap, $sformatf("cycle %0d command snap", at));
    end
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================
  typedef struct {
    bit          write;
    logic [11:0] offset;
    logic [31:0] data;
  } access_t;

  access_t     bus_queue[$];
  bit          bus_busy;
  access_t     bus_now;
  logic [31:0] bus_result;
  bit          bus_done;
  int          cmd_write_cycle;
  int          stat_refused_cmds;

  // ===========================================================================
  // One cycle of the lane
  // ===========================================================================
  task automatic lane_cycle(bit traffic);
    event_t batch[$];
    expect_t e;
    bit admit;
    bit with_cmd;
    int released;

    // Outputs of this cycle
    if (vd_wait.size() >= 2) begin
      check_verdicts(vd_wait.pop_front(), cycle);
    end
    if (rq_wait.size() >= 4) check_requests(rq_wait.pop_front(), cycle);

    // Batch presented in this cycle, from the releases of the cycle before
    s_ev_valid = '0;
    s_ev_data = '0;
    batch = batch_next;
    for (int j = 0; j < batch.size(); j++) begin
      s_ev_valid[j] = 1'b1;
      s_ev_data[j*EVW+:EVW] = make_data(batch[j]);
    end
    batch_next = rel_next;

    // Releases seen in this cycle, chosen in the cycle before
    s_rel_valid = '0;
    s_rel_source = '0;
    s_rel_index = '0;
    for (int j = 0; j < rel_next.size(); j++) begin
      s_rel_valid[j] = 1'b1;
      s_rel_source[j*3+:3] = rel_next[j].source[2:0];
      s_rel_index[j*5+:5] = rel_next[j].index[4:0];
      entry_busy[rel_next[j].source][rel_next[j].index] = 0;
    end

    // Release select of this cycle, on the row-ready flags of this cycle
    rel_next.delete();
    released = ($urandom_range(0, 9) == 0 || hold) ? 0 : S;
    while (events.size() > 0 && rel_next.size() < released) begin
      event_t ev = events[0];
      if (ev.index < 0 || ev.arrive > cycle - 1) break;
      if (ev.kind == KIND_ANALYZED && !ev.skip && !m_row_ok[ev.source*Q+ev.index]) break;
      // The unit decided at the lookup whether the frame end found an entry
      if (ev.kind == KIND_ANALYZED && !ev.skip &&
          dut.u_lanes.side_code_reg[ev.source*Q+ev.index] == `ISL_FRER_SIDE_OVER) begin
        events[0].overflow = 1;
        stat_overflow++;
      end
      rel_next.push_back(events.pop_front());
    end

    // Arrivals seen in this cycle
    s_arr_valid = '0;
    s_arr_index = '0;
    s_arr_row = '0;
    s_arr_handle = '0;
    for (int k = 0; k < K; k++) begin
      int free = -1;
      if (waiting[k].size() == 0 || waiting[k][0].arrive > cycle) continue;
      for (int q = 0; q < Q; q++) if (!entry_busy[k][q] && free < 0) free = q;
      if (free < 0) continue;
      entry_busy[k][free] = 1;
      s_arr_valid[k] = 1'b1;
      s_arr_index[k*5+:5] = free[4:0];
      s_arr_row[k] = (waiting[k][0].kind == KIND_ANALYZED);
      s_arr_handle[k*AW+:AW] = (waiting[k][0].kind == KIND_ANALYZED ||
                                waiting[k][0].kind == KIND_COUNTED) ? waiting[k][0].handle[AW-1:0] : '0;
      // The unit looks the arrival up in this cycle
      for (int i = 0; i < events.size(); i++) begin
        if (events[i].source == k && events[i].time_ns == waiting[k][0].time_ns) begin
          events[i].index = free;
          events[i].arrive = cycle;
          events[i].skip = (cycle < walk_end);
          if (events[i].skip) stat_skipped++;
          if (events[i].kind == KIND_ANALYZED && events[i].sid_at < 0 && events[i].ph_at < 0) begin
            stat_arrival_reads++;
          end
        end
      end
      void'(waiting[k].pop_front());
    end

    // Hints of this cycle
    s_sid_valid = '0;
    s_sid_hit = '0;
    s_sid_handle = '0;
    s_ph_valid = '0;
    s_ph_data = '0;
    for (int i = 0; i < events.size(); i++) begin
      event_t ev = events[i];
      if (ev.source >= P) continue;
      if (ev.sid_at == cycle) begin
        s_sid_valid[ev.source] = 1'b1;
        s_sid_hit[ev.source] = 1'b1;
        s_sid_handle[ev.source*AW+:AW] = ev.handle[AW-1:0];
      end
      if (ev.ph_at == cycle) begin
        logic [EVW-1:0] d = make_data(ev);
        s_ph_valid[ev.source] = 1'b1;
        s_ph_data[ev.source*`ISL_PH_W+:`ISL_PH_W] = d[`ISL_EV_PH];
      end
    end

    if (traffic) generate_events();

    // Model of the batch in V1 in this cycle, with the command that joins it
    #0.1;
    admit = dut.admit;
    with_cmd = dut.v1_cmd_valid;
    e = apply(batch, admit, with_cmd, global_before);
    e.count = batch.size();
    for (int j = 0; j < batch.size(); j++) begin
      expect_eq(dut.v1_valid[j], e.analyzed[j], $sformatf("cycle %0d slot %0d analyzed", cycle, j));
      for (int l = 0; l < j; l++) if (batch[l].handle == batch[j].handle && e.analyzed[l] && e.analyzed[j]) stat_replicas++;
    end
    if (with_cmd) begin
      for (int j = 0; j < batch.size(); j++) if (e.analyzed[j] && batch[j].handle == cmd_handle_now) stat_cmd_meets++;
    end
    vd_wait.push_back(e);
    rq_wait.push_back(e);
  endtask

  // ===========================================================================
  // Commands and register accesses
  // ===========================================================================
  task automatic bus_cycle();
    if (bus_busy && rb_ack) begin
      bus_result = rb_rdata;
      bus_done = 1;
      bus_busy = 0;
      rb_valid = 1'b0;
    end else if (!bus_busy && bus_queue.size() > 0 && !rb_ack) begin
      bus_now = bus_queue.pop_front();
      rb_valid = 1'b1;
      rb_write = bus_now.write;
      rb_addr = BASE + bus_now.offset;
      rb_wdata = bus_now.data;
      bus_busy = 1;
      bus_done = 0;
      if (bus_now.write && bus_now.offset == `ISL_FRER_REG_TMO_GLOBAL) global_next = bus_now.data;
      if (bus_now.write && bus_now.offset == `ISL_FRER_REG_CMD) cmd_write_cycle = cycle;
    end
  endtask

  task automatic clock_cycle(bit traffic);
    @(negedge clk);
    global_before = global_now;
    global_now = global_next;
    bus_cycle();
    lane_cycle(traffic);
    cycle++;
  endtask

  task automatic bus_access(bit write, logic [11:0] offset, logic [31:0] data, output logic [31:0] result,
                            input bit traffic);
    access_t a;
    a.write = write;
    a.offset = offset;
    a.data = data;
    bus_queue.push_back(a);
    bus_done = 0;
    do clock_cycle(traffic); while (!(bus_done && bus_queue.size() == 0 && !bus_busy));
    result = bus_result;
  endtask

  // One command, waited for to the end, with the RES registers of a READ
  task automatic command(int code, int handle, int snap, int unsigned arg, bit traffic);
    logic [31:0] value;
    int guard = 0;
    if (code == CODE_TMO) bus_access(1, `ISL_FRER_REG_TMO_ARG, arg, value, traffic);
    cmd_code_now = code;
    cmd_handle_now = handle;
    cmd_snap_now = snap;
    cmd_arg_now = arg;
    read_expected = 0;
    bus_access(1, `ISL_FRER_REG_CMD, {4'd0, handle[11:0], 11'd0, snap[0], 2'd0, code[1:0]}, value, traffic);
    // A command written while the walk runs is refused
    if (cmd_write_cycle < walk_end) begin
      bus_access(0, `ISL_FRER_REG_STATUS, 0, value, traffic);
      expect_eq(value[`ISL_FRER_ST_REFUSED], 1, "command refused in the walk");
      expect_eq(value[`ISL_FRER_ST_BUSY], 0, "refused command not busy");
      stat_refused_cmds++;
      return;
    end
    do begin
      bus_access(0, `ISL_FRER_REG_STATUS, 0, value, traffic);
      guard++;
    end while (value[`ISL_FRER_ST_BUSY] && guard < 200);
    if (value[`ISL_FRER_ST_BUSY]) begin
      $display("DEBUG: cycle %0d command %0d stream %0d state %0d entry %0d ready %b room %0d", cycle,
               code, handle, dut.cmd_state_reg, dut.cmd_entry_reg, dut.table_ready, dut.room);
    end
    expect_eq(value[`ISL_FRER_ST_BUSY], 0, "command finished");
    expect_eq(value[`ISL_FRER_ST_DONE], 1, "command done");
    if (code == CODE_READ) begin
      expect_eq(read_expected, 1, "READ applied");
      bus_access(0, `ISL_FRER_REG_RES_SEQ, 0, value, traffic);
      expect_eq(value[15:0], read_state[`ISL_FRER_ST_SEQ], $sformatf("READ %0d SEQ", handle));
      expect_eq(value[16], read_state[`ISL_FRER_ST_TAKE_ANY], $sformatf("READ %0d TAKE_ANY", handle));
      expect_eq(value[31:24], read_state[`ISL_FRER_ST_FILL], $sformatf("READ %0d FILL", handle));
      bus_access(0, `ISL_FRER_REG_RES_TMO, 0, value, traffic);
      expect_eq(value, read_state[`ISL_FRER_ST_TMO], $sformatf("READ %0d TIMEOUT", handle));
      for (int i = 0; i < 4; i++) begin
        bus_access(0, `ISL_FRER_REG_RES_HIST0 + 4 * i, 0, value, traffic);
        expect_eq(value, read_state[`ISL_FRER_ST_HIST_LSB+32*i+:32], $sformatf("READ %0d HISTORY %0d", handle, i));
      end
      bus_access(0, `ISL_FRER_REG_RES_LAST, 0, value, traffic);
      expect_eq(value, read_state[`ISL_FRER_ST_LAST_LSB+:32], $sformatf("READ %0d LAST", handle));
      for (int k = 0; k < 8; k++) begin
        bus_access(0, `ISL_FRER_REG_RES_CNT0 + 8 * k, 0, value, traffic);
        expect_eq(value, read_counts[k][31:0], $sformatf("READ %0d counter %0d", handle, k));
      end
      bus_access(0, `ISL_FRER_REG_RES_UPD, 0, value, traffic);
      expect_eq(value, read_updated[31:0], $sformatf("READ %0d UPDATED", handle));
    end
  endtask

  task automatic run(int cycles, int cmd_every);
    int stop_at = cycle + cycles;
    while (cycle < stop_at) begin
      if (cmd_every > 0 && $urandom_range(0, cmd_every - 1) == 0) begin
        int code = $urandom_range(CODE_READ, CODE_TMO);
        int unsigned arg = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 6);
        // Often the stream of a frame end still in the lane, so that the
        // command meets its update
        int h = (events.size() > 0 && $urandom_range(0, 1) == 0 &&
                 events[events.size()-1].handle >= 100) ? events[events.size()-1].handle : pick_handle();
        command(code, h, $urandom_range(0, 1), arg, 1);
      end else begin
        clock_cycle(1);
      end
    end
  endtask

  task automatic drain(int cycles);
    repeat (cycles) clock_cycle(0);
  endtask

  task automatic start(int reset_cycles);
    // Everything of the lane is emptied with the unit
    events.delete();
    for (int k = 0; k < K; k++) begin
      waiting[k].delete();
      for (int q = 0; q < Q; q++) entry_busy[k][q] = 0;
    end
    rel_next.delete();
    batch_next.delete();
    vd_wait.delete();
    rq_wait.delete();
    frer_model_reset();
    global_now = `ISL_FRER_TMO_RESET;
    global_next = global_now;
    global_before = global_now;
    frer_model_global_timeout(global_now);
    expect_skipped = 0;
    expect_overflow = 0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (reset_cycles) clock_cycle(0);
    vd_wait.delete();
    rq_wait.delete();
    @(negedge clk);
    rst_n = 1'b1;
    walk_end = cycle + WALK_CYCLES;
    lane_cycle(0);
    cycle++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  logic [31:0] value;

  initial begin
    rst_n = 1'b0;
    profile = $urandom_range(0, 2);
    handles = (profile == 0) ? 4 : (profile == 1) ? 24 : 48;
    rate = (profile == 2) ? 85 : 75;
    $display("INFO: profile %0d, %0d streams", profile, handles);
    for (int h = 0; h < 256; h++) sender[h] = (h == 1) ? 16'hFFE0 : $urandom_range(0, 65535);
    now_ns = 64'd1000000;
    cycle = 0;
    rb_valid = 1'b0;
    rb_write = 1'b0;
    rb_addr = '0;
    rb_wdata = '0;
    snap_valid = 1'b0;
    snap_key = '0;
    core_time = '0;
    bus_busy = 0;
    start(4);

    // Traffic in the last cycles of the walk is skipped
    drain(WALK_CYCLES - 60);
    run(400, 0);
    bus_access(0, `ISL_FRER_REG_STATUS, 0, value, 1);
    expect_eq(value[`ISL_FRER_ST_INIT], 0, "walk over");

    // Random traffic with commands
    run(6000, 60);
    // A low global timeout, so that streams reset
    bus_access(1, `ISL_FRER_REG_TMO_GLOBAL, 3, value, 1);
    run(3000, 60);
    bus_access(1, `ISL_FRER_REG_TMO_GLOBAL, `ISL_FRER_TMO_RESET, value, 1);
    run(2000, 40);
    drain(40);

    // The lane holds every event while frame ends of many new streams
    // arrive with no hint, so that the table fills with held entries
    handles = 200;
    hold = 1;
    hint_off = 1;
    run(300, 0);
    hold = 0;
    run(300, 0);
    hint_off = 0;
    handles = (profile == 0) ? 4 : (profile == 1) ? 24 : 48;
    drain(200);
    expect_eq(events.size(), 0, "every event released after the table filled");
    bus_access(0, `ISL_FRER_REG_OVERFLOW, 0, value, 0);
    expect_eq(value, expect_overflow, "OVERFLOW after the table filled");
    stat_overflow_total += expect_overflow;

    bus_access(0, `ISL_FRER_REG_SKIPPED, 0, value, 0);
    expect_eq(value, expect_skipped, "SKIPPED before the reset");
    stat_skipped_total += expect_skipped;

    // Core reset with rows in flight, then traffic at the end of the walk
    run(50, 0);
    start(3);
    drain(WALK_CYCLES - 20);
    run(3000, 50);
    drain(40);

    // Reads of every stream at the end
    for (int h = 0; h < handles; h++) command(CODE_READ, 100 + h, 0, 0, 0);
    bus_access(0, `ISL_FRER_REG_SKIPPED, 0, value, 0);
    expect_eq(value, expect_skipped, "SKIPPED");
    stat_skipped_total += expect_skipped;
    bus_access(0, `ISL_FRER_REG_OVERFLOW, 0, value, 0);
    expect_eq(value, expect_overflow, "OVERFLOW");
    expect_eq(expect_overflow, 0, "no overflow at line rate");

    $display("INFO: duplicates %0d, lost %0d, out of order %0d, rogue %0d", stat_kinds[0],
             stat_kinds[1], stat_kinds[2], stat_kinds[3]);
    $display("INFO: numbers lost %0d, same-stream pairs in a batch %0d, frame ends with no hint %0d",
             stat_lost, stat_replicas, stat_arrival_reads);
    $display("INFO: analyzed %0d, skipped %0d, count requests %0d, commands READ %0d CLEAR %0d SET_TIMEOUT %0d",
             expect_analyzed, stat_skipped_total, stat_requests, stat_cmds[1], stat_cmds[2], stat_cmds[3]);
    $display("INFO: frame ends that found no entry %0d, events of refused batches %0d, commands refused in the walk %0d",
             stat_overflow, stat_refused, stat_refused_cmds);
    $display("INFO: commands behind a frame end of their stream in the same batch %0d", stat_cmd_meets);
    $display("RESULT: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 10000 && stat_kinds[1] > 0 && stat_replicas > 0 && stat_skipped_total > 0 &&
        stat_cmds[1] > 0 && stat_cmds[2] > 0 && stat_cmds[3] > 0 && stat_arrival_reads > 0 && stat_cmd_meets > 0 &&
        stat_overflow > 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #50ms;
    $error("watchdog");
    $finish;
  end

endmodule
