// =============================================================================
// tb.sv : FRER analyzer unit testbench
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module tb;

  localparam int S = `ISL_FRER_SLOTS;
  localparam int EW = `ISL_EV_W;
  localparam int TW = `ISL_TIME_W;
  localparam int INIT_CYCLES = 4096;
  localparam int LATENCY = 5;
  localparam int LATENCY_PASS = 1;
  localparam int LATENCY_WORST = 8;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam logic [19:0] BASE = 20'h07000;

  localparam int OP_READ = 1;
  localparam int OP_CLEAR = 2;
  localparam int OP_TIMEOUT = 3;

  // Time of slot 0 in a cycle, 2^-16 ns, and the step between slots
  localparam longint CYCLE_FRAC = 167772;
  localparam longint SLOT_FRAC = 1000;
  localparam longint START_FRAC = 64'd1000000 << 16;

  // =========================================================================
  // Reference model
  // =========================================================================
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

  // =========================================================================
  // Design under test
  // =========================================================================
  logic                  clk;
  logic                  rst_n;
  logic [      TW-1:0]   core_time;
  logic                  rb_valid;
  logic                  rb_write;
  logic [        19:0]   rb_addr;
  logic [        31:0]   rb_wdata;
  logic                  rb_ack;
  logic [        31:0]   rb_rdata;
  logic [       S-1:0]   s_ev_valid;
  logic [    S*EW-1:0]   s_ev_data;
  logic                  s_wm_valid;
  logic [      TW-1:0]   s_wm_time;
  logic [       S-1:0]   m_ev_valid;
  logic [    S*EW-1:0]   m_ev_data;
  logic                  m_wm_valid;
  logic [      TW-1:0]   m_wm_time;
  logic                  snap_valid;
  logic [        63:0]   snap_key;

  isl_frer u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .core_time (core_time),
      .rb_valid  (rb_valid),
      .rb_write  (rb_write),
      .rb_addr   (rb_addr),
      .rb_wdata  (rb_wdata),
      .rb_ack    (rb_ack),
      .rb_rdata  (rb_rdata),
      .s_ev_valid(s_ev_valid),
      .s_ev_data (s_ev_data),
      .s_wm_valid(s_wm_valid),
      .s_wm_time (s_wm_time),
      .m_ev_valid(m_ev_valid),
      .m_ev_data (m_ev_data),
      .m_wm_valid(m_wm_valid),
      .m_wm_time (m_wm_time),
      .snap_valid(snap_valid),
      .snap_key  (snap_key)
  );

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // =========================================================================
  // Results
  // =========================================================================
  int errors = 0;
  int checks = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endfunction

  function automatic void expect_eq(longint unsigned got, longint unsigned want, string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endfunction

  // =========================================================================
  // Cycle count and time
  // =========================================================================
  longint cycle;
  longint skew_frac;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  assign core_time = 80'(START_FRAC + cycle * CYCLE_FRAC);

  function automatic logic [TW-1:0] event_time(int slot);
    return 80'(START_FRAC + skew_frac + cycle * CYCLE_FRAC + slot * SLOT_FRAC);
  endfunction

  // =========================================================================
  // Event construction
  // =========================================================================
  typedef struct {
    int        port;
    bit        is_end;
    bit        frame_end;
    bit        hit;
    bit        rtag;
    logic [1:0] check;
    int        handle;
    int        seq;
    int        wirelen;
  } pev_t;

  function automatic pev_t frame(int port, int handle, int seq);
    pev_t ev;
    ev.port      = port;
    ev.is_end    = 1'b1;
    ev.frame_end = 1'b1;
    ev.hit       = 1'b1;
    ev.rtag      = 1'b1;
    ev.check     = `ISL_CHK_FCS;
    ev.handle    = handle;
    ev.seq       = seq & 16'hFFFF;
    ev.wirelen   = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 16383) : $urandom_range(64, 1522);
    return ev;
  endfunction

  // A frame end of a stream identified without an R-TAG
  function automatic pev_t untagged(int port, int handle);
    pev_t ev;
    ev      = frame(port, handle, $urandom);
    ev.rtag = 1'b0;
    return ev;
  endfunction

  function automatic pev_t header(int port);
    pev_t ev;
    ev        = frame(port, $urandom_range(0, 4095), $urandom);
    ev.is_end = 1'b0;
    return ev;
  endfunction

  function automatic bit qualifies(pev_t ev);
    return ev.is_end && ev.frame_end && ev.hit && ev.rtag && ev.check == `ISL_CHK_FCS;
  endfunction

  // Frame ends that update their stream's counters
  function automatic bit counted(pev_t ev);
    return ev.is_end && ev.frame_end && ev.hit;
  endfunction

  function automatic logic [EW-1:0] build(pev_t ev, logic [TW-1:0] t);
    logic [EW-1:0] data;
    logic [`ISL_PH_W-1:0] ph;
    logic [`ISL_CKEY_W-1:0] ckey;
    for (int w = 0; w < (EW + 31) / 32; w++) data[w*32+:32] = $urandom;
    data[`ISL_EV_TIME]      = t;
    data[`ISL_EV_PORT]      = ev.port[1:0];
    data[`ISL_EV_END]       = ev.is_end;
    data[`ISL_EV_WM]        = 1'b0;
    data[`ISL_EV_FRAME_END] = ev.frame_end;
    data[`ISL_EV_CHECK]     = ev.check;
    data[`ISL_EV_WIRELEN]   = ev.wirelen[13:0];
    ph                      = data[`ISL_EV_PH];
    ckey                    = ph[`ISL_PH_CKEY];
    ckey[`ISL_CKEY_RTAG]    = ev.rtag;
    ph[`ISL_PH_CKEY]        = ckey;
    ph[`ISL_PH_HIT]         = ev.hit;
    ph[`ISL_PH_HANDLE]      = ev.handle[11:0];
    ph[`ISL_PH_RSEQ]        = ev.seq[15:0];
    data[`ISL_EV_PH]        = ph;
    return data;
  endfunction

  // =========================================================================
  // Plan of one run, by cycle offset
  // =========================================================================
  typedef struct {
    int op;
    int handle;
    bit snap;
  } pcmd_t;

  pev_t   plan_ev   [int][$];
  longint plan_jump [int];
  pcmd_t  plan_cmd  [int];
  longint plan_snap [int];
  bit     plan_no_wm[int];
  longint plan_wm_ns[int];
  int     plan_len;

  function automatic void plan_clear();
    plan_ev.delete();
    plan_jump.delete();
    plan_cmd.delete();
    plan_snap.delete();
    plan_no_wm.delete();
    plan_wm_ns.delete();
    plan_len = 0;
  endfunction

  // Streams whose rows are read back after a scenario
  int touched[int];

  function automatic void add(int at, pev_t ev);
    plan_ev[at].push_back(ev);
    if (at + 1 > plan_len) plan_len = at + 1;
    if (counted(ev)) touched[ev.handle] = 1;
  endfunction

  // =========================================================================
  // Expected output and watermark bookkeeping
  // =========================================================================
  typedef struct {
    logic [EW-1:0] data;
    longint        cycle_in;
  } exp_t;

  typedef struct {
    logic [TW-1:0] time_value;
    longint        events_before;
  } wm_rec_t;

  exp_t    expected[$];
  wm_rec_t wm_sent[$];
  longint  events_in;
  longint  events_out;
  longint  wm_out_count;
  logic [TW-1:0] last_wm_out;
  bit      init_expected;
  longint  init_end_cycle;
  int      latency_max;
  int      latency_hist[int];
  int      verdicts[4];
  int      tallies;

  // =========================================================================
  // Driver
  // =========================================================================
  task automatic drive_idle();
    s_ev_valid = '0;
    s_wm_valid = 1'b0;
    snap_valid = 1'b0;
  endtask

  // Runs the plan. Register commands in the plan are executed in the cycle
  // in which they are raised, after that cycle's events.
  task automatic run_plan(int extra);
    bit rb_open = 1'b0;
    for (int c = 0; c < plan_len + extra; c++) begin
      @(negedge clk);
      drive_idle();
      if (rb_open && rb_ack) begin
        rb_valid = 1'b0;
        rb_open  = 1'b0;
      end
      if (plan_jump.exists(c)) skew_frac += plan_jump[c] << 16;
      if (plan_ev.exists(c)) begin
        int slot = 0;
        for (int i = 0; i < plan_ev[c].size(); i++) begin
          pev_t ev = plan_ev[c][i];
          logic [TW-1:0] t = event_time(slot);
          logic [EW-1:0] data = build(ev, t);
          exp_t x;
          int v = 0;
          if (qualifies(ev) && !(cycle < init_end_cycle)) begin
            v = frer_model_frame(ev.handle, ev.seq, ev.wirelen, t[TW-1:16]);
            for (int b = 0; b < 4; b++) if (v[b]) verdicts[b]++;
          end else if (counted(ev) && !(cycle < init_end_cycle)) begin
            frer_model_tally(ev.handle, ev.wirelen, t[TW-1:16]);
            tallies++;
          end
          s_ev_valid[slot]        = 1'b1;
          s_ev_data[slot*EW+:EW]  = data;
          data[`ISL_EV_FRER]      = v[3:0];
          x.data                  = data;
          x.cycle_in              = cycle;
          expected.push_back(x);
          events_in++;
          slot++;
        end
      end
      if (!plan_no_wm.exists(c)) begin
        wm_rec_t r;
        s_wm_valid   = 1'b1;
        s_wm_time    = event_time(0) - 80'(64'd50 << 16);
        if (plan_wm_ns.exists(c)) s_wm_time = 80'(plan_wm_ns[c] << 16);
        r.time_value = s_wm_time;
        r.events_before = events_in;
        wm_sent.push_back(r);
      end
      if (plan_snap.exists(c)) begin
        snap_valid = 1'b1;
        snap_key   = plan_snap[c];
        frer_model_key(plan_snap[c]);
      end
      if (plan_cmd.exists(c)) begin
        pcmd_t cmd = plan_cmd[c];
        if (rb_open || rb_ack) fail($sformatf("plan command at %0d overlaps a bus access", c));
        rb_valid = 1'b1;
        rb_write = 1'b1;
        rb_addr  = BASE + `ISL_FRER_REG_CMD;
        rb_wdata = cmd.op | (cmd.snap << 4) | (cmd.handle << 16);
        rb_open  = 1'b1;
        if (cmd.op == OP_CLEAR) frer_model_clear(cmd.handle);
      end
    end
    @(negedge clk);
    drive_idle();
    if (rb_open) begin
      while (!rb_ack) @(negedge clk);
      rb_valid = 1'b0;
    end
  endtask

  // =========================================================================
  // Output monitor
  // =========================================================================
  function automatic logic [3:0] fk_of(logic [EW-1:0] d);
    return d[`ISL_EV_FRER];
  endfunction

  function automatic logic [EW-1:0] without_fk(logic [EW-1:0] d);
    d[`ISL_EV_FRER] = '0;
    return d;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < S; k++) begin
        if (m_ev_valid[k]) begin
          if (expected.size() == 0) begin
            fail("event out with none expected");
          end else begin
            automatic exp_t x = expected.pop_front();
            automatic int lat = int'(cycle - x.cycle_in);
            checks++;
            if (m_ev_data[k*EW+:EW] !== x.data) begin
              fail($sformatf("event %0d slot %0d: FRER 0x%0h expected 0x%0h, time 0x%0h expected 0x%0h, other fields %s",
                             events_out, k, fk_of(m_ev_data[k*EW+:EW]), fk_of(x.data),
                             m_ev_data[k*EW+:TW], x.data[TW-1:0],
                             (without_fk(m_ev_data[k*EW+:EW]) === without_fk(x.data)) ?
                             "equal" : "differ"));
            end
            if (lat > latency_max) latency_max = lat;
            latency_hist[lat]++;
            events_out++;
          end
        end
      end
      if (m_wm_valid) begin
        automatic bit found = 1'b0;
        if (wm_out_count > 0 && m_wm_time < last_wm_out) fail("watermark went backwards");
        while (wm_sent.size() > 0 && !found) begin
          automatic wm_rec_t r = wm_sent.pop_front();
          if (r.time_value == m_wm_time) begin
            found = 1'b1;
            checks++;
            if (r.events_before > events_out)
              fail($sformatf("watermark 0x%0h left with %0d of %0d earlier events out",
                             m_wm_time, events_out, r.events_before));
          end
        end
        if (!found) fail($sformatf("watermark 0x%0h was never sent or left out of order", m_wm_time));
        last_wm_out = m_wm_time;
        wm_out_count++;
      end
    end
  end

  // =========================================================================
  // Probes: output cycles, issue cycles, token replacement
  // =========================================================================
  // The issue probe only measures the spacing that a scenario achieved, and
  // the replacement probe only shows that a scenario filled the token queue.
  // Expected values never come from the design.
  longint ev_out_cycle[longint];
  longint wm_out_cycle[longint];
  longint issue_log[int][$];
  int     wm_full_replacements;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < S; k++)
        if (m_ev_valid[k]) ev_out_cycle[longint'(m_ev_data[k*EW+:64])] = cycle;
      if (m_wm_valid) wm_out_cycle[longint'(m_wm_time[63:0])] = cycle;
      if (u_dut.u_pipe.issue && u_dut.u_pipe.rq_op != OP_READ && u_dut.u_pipe.rq_op != OP_CLEAR &&
          u_dut.u_pipe.rq_op != OP_TIMEOUT)
        issue_log[int'(u_dut.u_pipe.rq_handle)].push_back(cycle);
      if (s_wm_valid && u_dut.u_events.wm_merge && u_dut.u_events.wm_used == `ISL_FRER_WMQ)
        wm_full_replacements++;
    end
  end

  // =========================================================================
  // Register access
  // =========================================================================
  task automatic reg_write(logic [11:0] offset, logic [31:0] value);
    @(negedge clk);
    rb_valid = 1'b1;
    rb_write = 1'b1;
    rb_addr  = BASE + offset;
    rb_wdata = value;
    do @(negedge clk); while (!rb_ack);
    rb_valid = 1'b0;
  endtask

  task automatic reg_read(logic [11:0] offset, output logic [31:0] value);
    @(negedge clk);
    rb_valid = 1'b1;
    rb_write = 1'b0;
    rb_addr  = BASE + offset;
    do @(negedge clk); while (!rb_ack);
    value    = rb_rdata;
    rb_valid = 1'b0;
  endtask

  task automatic wait_done();
    logic [31:0] status;
    int tries = 0;
    do begin
      reg_read(`ISL_FRER_REG_STATUS, status);
      tries++;
    end while (status[`ISL_FRER_ST_BUSY] && tries < 100);
    if (!status[`ISL_FRER_ST_DONE]) fail($sformatf("command not done, STATUS 0x%0h", status));
  endtask

  task automatic command(int op, int handle, bit snap);
    reg_write(`ISL_FRER_REG_CMD, op | (snap << 4) | (handle << 16));
    wait_done();
  endtask

  // Reads one stream's state and counters and compares them with the model
  task automatic check_stream(int handle);
    logic [31:0] lo;
    logic [31:0] hi;
    int rec_seq;
    int take_any;
    int fill;
    longint unsigned last_ns;
    int unsigned timeout;
    longint unsigned hist_lo;
    longint unsigned hist_hi;
    string name;
    for (int snap = 0; snap < 2; snap++) begin
      command(OP_READ, handle, snap[0]);
      reg_read(`ISL_FRER_REG_RES_STREAM, lo);
      expect_eq(lo, (snap << 16) | handle, "RES_STREAM");
      for (int k = 0; k < `ISL_FRER_CNT_N; k++) begin
        reg_read(`ISL_FRER_REG_RES_CNT0 + 12'(8 * k), lo);
        reg_read(`ISL_FRER_REG_RES_CNT0 + 12'(8 * k + 4), hi);
        name = $sformatf("stream %0d %s counter %0d", handle, snap ? "snapshot" : "live", k);
        expect_eq({hi, lo}, frer_model_count(handle, snap, k), name);
      end
    end
    frer_model_state(handle, rec_seq, take_any, fill, last_ns, timeout, hist_lo, hist_hi);
    reg_read(`ISL_FRER_REG_RES_SEQ, lo);
    expect_eq(lo, rec_seq | (take_any << 16) | (fill << 24), $sformatf("stream %0d RES_SEQ", handle));
    reg_read(`ISL_FRER_REG_RES_TMO, lo);
    expect_eq(lo, timeout, $sformatf("stream %0d RES_TIMEOUT", handle));
    for (int w = 0; w < 4; w++) begin
      reg_read(`ISL_FRER_REG_RES_HIST0 + 12'(4 * w), lo);
      expect_eq(lo, (w < 2) ? hist_lo[32*w+:32] : hist_hi[32*(w-2)+:32],
                $sformatf("stream %0d history word %0d", handle, w));
    end
    reg_read(`ISL_FRER_REG_RES_LAST, lo);
    reg_read(`ISL_FRER_REG_RES_LAST + 12'd4, hi);
    expect_eq({hi, lo}, last_ns, $sformatf("stream %0d last-seen time", handle));
    reg_read(`ISL_FRER_REG_RES_UPD, lo);
    reg_read(`ISL_FRER_REG_RES_UPD + 12'd4, hi);
    expect_eq({hi, lo}, frer_model_updated(handle), $sformatf("stream %0d update time", handle));
  endtask

  // =========================================================================
  // Drain and check
  // =========================================================================
  task automatic drain();
    int guard = 0;
    while ((expected.size() != 0) && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    if (expected.size() != 0) fail($sformatf("%0d events never left", expected.size()));
    repeat (10) @(negedge clk);
  endtask

  task automatic check_touched();
    foreach (touched[h]) check_stream(h);
    touched.delete();
  endtask

  function automatic void note(int handle);
    touched[handle] = 1;
  endfunction

  // =========================================================================
  // Scenarios
  // =========================================================================
  // Replicas on two ports at line rate, one 64-octet frame every 10.5 cycles
  task automatic scenario_replicas(int handle, int first, int count);
    plan_clear();
    for (int n = 0; n < count; n++) begin
      int at = (n * 21) / 2;
      add(at, header(0));
      add(at + 1, frame(0, handle, first + n));
      add(at + 1 + (n % 3), frame(1, handle, first + n));
    end
    note(handle);
    run_plan(20);
    drain();
  endtask

  // Sequence number wrap with the window across it, with duplicates and
  // reordering on both sides of zero
  task automatic scenario_wrap(int handle);
    int seqs[$] = '{65500, 65510, 65520, 65530, 65535, 3, 65534, 1, 2, 0, 65533, 65400,
                    10, 65530, 100, 65500, 60, 120, 240, 200, 113, 112, 368, 241};
    plan_clear();
    foreach (seqs[i]) begin
      add(3 * i, frame(i % 4, handle, seqs[i]));
      add(3 * i + 1, frame((i + 1) % 4, handle, seqs[i]));
    end
    note(handle);
    run_plan(20);
    drain();
  endtask

  // Loss, reordering, rogue frames and the reset timeout
  task automatic scenario_loss_timeout(int handle);
    plan_clear();
    for (int n = 0; n < 20; n++) add(2 * n, frame(0, handle, 10 + n));
    add(45, frame(1, handle, 40));
    add(46, frame(2, handle, 35));
    add(47, frame(3, handle, 35));
    add(48, frame(0, handle, 300));
    add(49, frame(0, handle, 41));
    add(50, frame(0, handle, 200));
    add(51, frame(0, handle, 168));
    add(52, frame(1, handle, 171));
    // Idle past the per-stream timeout of 4 x 1,024 ns
    plan_jump[60] = 4096;
    add(60, frame(0, handle, 5000));
    add(61, frame(1, handle, 5000));
    plan_jump[70] = 4000;
    add(70, frame(0, handle, 5001));
    plan_jump[80] = 4200;
    add(80, frame(2, handle, 5003));
    // Rogue frames do not restart the timer
    add(90, frame(0, handle, 9000));
    plan_jump[100] = 4096;
    add(100, frame(0, handle, 9001));
    note(handle);
    run_plan(20);
    drain();
  endtask

  // Four replicas of one stream in one cycle, then back to back
  task automatic scenario_four(int handle, int first);
    plan_clear();
    for (int n = 0; n < 12; n++) begin
      for (int p = 0; p < 4; p++) add(n * 12, frame(p, handle, first + n));
    end
    for (int n = 0; n < 16; n++) add(150 + n, frame(n % 4, handle, first + 12 + n / 2));
    for (int n = 0; n < 4; n++) begin
      add(180 + n, frame(0, handle, first + 30 + n));
      add(180 + n, frame(1, handle, first + 30 + n));
      add(180 + n, header(2));
      add(180 + n, frame(3, handle + 1, first + n));
      add(180 + n, header(3));
    end
    note(handle);
    note(handle + 1);
    run_plan(20);
    drain();
  endtask

  // Replicas with other streams between them at every spacing from 1 to 8
  task automatic scenario_spacing(int handle, int other);
    int at = 0;
    int seq = 700;
    plan_clear();
    for (int gap = 1; gap <= 8; gap++) begin
      for (int rep = 0; rep < 3; rep++) begin
        add(at, frame(0, handle, seq));
        for (int k = 1; k < gap; k++) add(at + k, frame(k % 4, other + k, seq + k));
        add(at + gap, frame(1, handle, seq));
        if (gap > 2) add(at + 1, frame(2, handle, seq - 1 - rep));
        for (int k = 1; k < gap; k++) note(other + k);
        at += gap + 1 + 2 * gap;
        seq += (rep == 1) ? 3 : 1;
      end
    end
    note(handle);
    run_plan(20);
    drain();
  endtask

  // A clear written in every cycle from four before to four after an update
  task automatic scenario_clear_race(int handle);
    int base = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      pcmd_t cmd;
      plan_clear();
      base = 10;
      add(base, frame(0, handle, 100 + offset * 10));
      add(base + 1, frame(1, handle, 100 + offset * 10));
      add(base + 2, frame(2, handle, 101 + offset * 10));
      add(base + 2, frame(3, handle, 103 + offset * 10));
      cmd.op = OP_CLEAR;
      cmd.handle = handle;
      cmd.snap = 1'b0;
      plan_cmd[base + 1 + offset] = cmd;
      note(handle);
      run_plan(20);
      drain();
      wait_done();
      check_touched();
    end
  endtask

  // Snapshot armed for a key with updates just before and after it
  task automatic scenario_snapshot(int handle);
    longint key;
    plan_clear();
    for (int n = 0; n < 10; n++) add(40 + n, frame(n % 2, handle, 2000 + n / 2));
    for (int n = 0; n < 6; n++) add(40 + n, frame(2, handle + 1, 50 + n));
    // Key equals the time of cycle 45 of this run
    key = (START_FRAC + skew_frac + (cycle + 1 + 45) * CYCLE_FRAC) >>> 16;
    plan_snap[5] = key;
    for (int n = 0; n < 6; n++) add(60 + n, frame(3, handle + 2, 9 + n));
    note(handle);
    note(handle + 1);
    note(handle + 2);
    note(handle + 3);
    run_plan(20);
    drain();
  endtask

  // Replicas of one stream at every issue spacing from 1 to 12, with other
  // streams between them. Each pattern starts from an empty pipeline, with
  // the others all different, alternating between two, or one stream.
  int spacing_seen[int];

  task automatic note_spacings(int handle);
    for (int i = 1; i < issue_log[handle].size(); i++)
      spacing_seen[int'(issue_log[handle][i] - issue_log[handle][i-1])]++;
  endtask

  task automatic scenario_spacing_issue(int handle, int other);
    int seq = 4000;
    for (int variant = 0; variant < 3; variant++) begin
      for (int gap = 1; gap <= 12; gap++) begin
        plan_clear();
        issue_log.delete();
        add(0, frame(0, handle, seq));
        for (int k = 1; k < gap; k++) begin
          int o = (variant == 0) ? other + k : (variant == 1) ? other + (k % 2) : other;
          add(k, frame(k % 4, o, seq + k));
          note(o);
        end
        add(gap, frame(1, handle, seq));
        add(gap + 1, frame(2, handle, seq + 1));
        note(handle);
        run_plan(12);
        drain();
        note_spacings(handle);
        seq += 2;
      end
    end
  endtask

  // Replicas at line rate: four ports of 64-octet frames, one frame end per
  // port every 10.5 cycles. Port 1 carries the replica of port 0's frame
  // 1 to 12 cycles later, the lag growing by one every six frames, and ports
  // 2 and 3 end frames of other streams between them.
  task automatic scenario_spacing_line(int handle, int other);
    plan_clear();
    issue_log.delete();
    for (int n = 0; n < 72; n++) begin
      automatic int at = (n * 21) / 2;
      automatic int gap = 1 + n / 6;
      add(at, header(0));
      add(at + 1, frame(0, handle, 6000 + n));
      add(at + 1 + gap / 3, frame(2, other + (n % 5), n));
      add(at + 1 + (2 * gap) / 3, frame(3, other + 5 + (n % 3), n));
      add(at + 1 + gap, frame(1, handle, 6000 + n));
    end
    for (int k = 0; k < 8; k++) note(other + k);
    note(handle);
    run_plan(20);
    drain();
    note_spacings(handle);
  endtask

  // The case of spacing 4 exactly: replica A issued in cycle 0, three other
  // streams in cycles 1 to 3, replica B in cycle 4
  task automatic scenario_spacing_four(int handle, int other);
    plan_clear();
    issue_log.delete();
    add(0, frame(0, handle, 321));
    for (int k = 1; k < 4; k++) begin
      add(k, frame(k % 4, other + k, 7));
      note(other + k);
    end
    add(4, frame(1, handle, 321));
    note(handle);
    run_plan(12);
    drain();
    checks++;
    if (issue_log[handle].size() != 2 || issue_log[handle][1] - issue_log[handle][0] != 4)
      fail("spacing 4 case was not issued 4 cycles apart");
    else
      $display("INFO: spacing 4 case issued in cycles %0d and %0d", issue_log[handle][0],
               issue_log[handle][1]);
  endtask

  // Eight tokens wait with distinct positions behind a backlog of analyzed
  // frame ends. W8 waits at position p, frame end F enters at p and is held
  // for its read, and W9, later than F, arrives with the queue full. W9 must
  // not leave before F, and W8 is replaced.
  task automatic scenario_tokens(int handle);
    longint f_ns;
    longint w8_ns;
    longint w9_ns;
    longint f_key;
    int replaced_before;
    plan_clear();
    for (int c = 0; c < 4; c++) begin
      for (int p = 0; p < 4; p++) add(c, frame(p, handle + p, 100 + c));
      plan_no_wm[c] = 1'b1;
    end
    for (int c = 4; c < 12; c++) add(c, header(c % 4));
    add(12, frame(0, handle + 4, 55));
    for (int c = 13; c < 50; c++) plan_no_wm[c] = 1'b1;
    for (int c = 17; c < 24; c++) add(c, header(c % 4));
    f_key  = START_FRAC + skew_frac + (cycle + 1 + 12) * CYCLE_FRAC;
    f_ns   = f_key >>> 16;
    w8_ns  = f_ns - 10;
    w9_ns  = f_ns + 12;
    plan_wm_ns[11] = w8_ns;
    plan_wm_ns[12] = w9_ns;
    for (int p = 0; p < 5; p++) note(handle + p);
    replaced_before = wm_full_replacements;
    run_plan(40);
    drain();
    checks += 4;
    if (wm_full_replacements == replaced_before) fail("token scenario never replaced a token with eight waiting");
    if (wm_out_cycle.exists(w8_ns << 16)) fail("replaced token W8 left the unit");
    if (!wm_out_cycle.exists(w9_ns << 16)) fail("token W9 never left");
    else if (!ev_out_cycle.exists(f_key)) fail("frame end F never left");
    else if (wm_out_cycle[w9_ns << 16] < ev_out_cycle[f_key])
      fail($sformatf("token W9 left in cycle %0d, ahead of frame end F in cycle %0d",
                     wm_out_cycle[w9_ns << 16], ev_out_cycle[f_key]));
    else
      $display("INFO: token W9 left in cycle %0d, frame end F in cycle %0d, %0d replacements with eight waiting",
               wm_out_cycle[w9_ns << 16], ev_out_cycle[f_key], wm_full_replacements - replaced_before);
  endtask

  // Frame ends counted without analysis: a stream without R-TAG, and an
  // R-TAG stream whose frames fail the check, around a snapshot key and a
  // clear. Frame ends without a handle and end events that end no frame are
  // not counted.
  task automatic scenario_tally(int handle);
    longint key;
    pcmd_t cmd;
    plan_clear();
    for (int n = 0; n < 24; n++) begin
      pev_t ev;
      add(3 * n, untagged(n % 4, handle));
      ev = frame((n + 1) % 4, handle + 1, 10 + n);
      case (n % 6)
        1: ev.check = `ISL_CHK_BAD;
        2: ev.check = `ISL_CHK_MCRC;
        3: ev.check = `ISL_CHK_NONE;
        default: begin
        end
      endcase
      // A failed frame carries a number far ahead that would move the window
      if (ev.check != `ISL_CHK_FCS) ev.seq = 10 + n + 60;
      add(3 * n + 1, ev);
      ev = untagged((n + 2) % 4, handle + 2);
      ev.hit = 1'b0;
      add(3 * n + 1, ev);
      ev = frame((n + 3) % 4, handle + 3, n);
      ev.frame_end = 1'b0;
      add(3 * n + 2, ev);
    end
    // Key at the time of cycle 30 of this run
    key = (START_FRAC + skew_frac + (cycle + 1 + 30) * CYCLE_FRAC) >>> 16;
    plan_snap[4] = key;
    cmd.op = OP_CLEAR;
    cmd.handle = handle + 1;
    cmd.snap = 1'b0;
    plan_cmd[50] = cmd;
    note(handle + 2);
    note(handle + 3);
    run_plan(20);
    drain();
    wait_done();
    check_touched();

    // An isolated frame end that is only counted leaves without waiting
    plan_clear();
    add(0, untagged(2, handle));
    latency_max = 0;
    run_plan(10);
    drain();
    expect_eq(latency_max, LATENCY_PASS, "latency of a frame end counted only");
    check_touched();
  endtask

  // Four analyzed frame ends in one cycle leave 5, 6, 7 and 8 cycles after
  // they enter. Three counted-only frame ends ahead of an analyzed one leave
  // at once, and the analyzed one is issued fourth.
  task automatic scenario_four_latency(int handle);
    plan_clear();
    for (int p = 0; p < 4; p++) add(0, frame(p, handle + p, 9));
    latency_hist.delete();
    run_plan(10);
    drain();
    for (int lat = LATENCY; lat <= LATENCY_WORST; lat++)
      expect_eq(latency_hist.exists(lat) ? latency_hist[lat] : 0, 1,
                $sformatf("four in one cycle: frame ends leaving after %0d cycles", lat));
    expect_eq(latency_hist.size(), 4, "four in one cycle: latencies seen");

    plan_clear();
    for (int p = 0; p < 3; p++) add(0, untagged(p, handle + p));
    add(0, frame(3, handle + 3, 10));
    latency_hist.delete();
    run_plan(10);
    drain();
    expect_eq(latency_hist.exists(LATENCY_PASS) ? latency_hist[LATENCY_PASS] : 0, 3,
              "counted only ahead of an analyzed frame end: leaving at once");
    expect_eq(latency_hist.exists(LATENCY_WORST) ? latency_hist[LATENCY_WORST] : 0, 1,
              "analyzed frame end issued fourth");
    check_touched();
  endtask

  // Four ports of 64-octet frames at line rate with the four frame ends of
  // each period in one cycle, every frame end with a handle, and a READ
  // command every 37 cycles. Streams are drawn from a pool so that most
  // rows of a period are different.
  task automatic scenario_worst(int base_handle, int variant, output int worst);
    int next_seq[int];
    plan_clear();
    latency_max = 0;
    for (int h = 0; h < 64; h++) next_seq[h] = $urandom;
    for (int n = 0; n < 300; n++) begin
      automatic int at = (n * 21) / 2;
      for (int p = 0; p < 4; p++) begin
        automatic int h = (variant == 2) ? (n % 64) : $urandom_range(0, 63);
        pev_t ev;
        add(at + (p + n) % 3, header(p));
        ev = frame(p, base_handle + h, next_seq[h]);
        if (variant != 2) next_seq[h]++;
        if (variant == 1 && $urandom_range(0, 1) == 0) ev.rtag = 1'b0;
        if (variant == 1 && $urandom_range(0, 7) == 0) ev.check = `ISL_CHK_BAD;
        add(at + 5, ev);
      end
      if (variant == 2) next_seq[n % 64]++;
    end
    for (int c = 3 + variant; c < 3200; c += 37) begin
      pcmd_t cmd;
      cmd.op = OP_READ;
      cmd.handle = base_handle + $urandom_range(0, 63);
      cmd.snap = 1'b0;
      plan_cmd[c] = cmd;
    end
    run_plan(20);
    drain();
    worst = latency_max;
    check_touched();
  endtask

  // Sustained issue rate: one frame end a cycle, every one of a different
  // stream, so that no row merges in the write-back buffer
  task automatic scenario_rate(int base_handle);
    longint first;
    longint last;
    int n = 0;
    plan_clear();
    issue_log.delete();
    for (int c = 0; c < 48; c++) add(c, (c % 2) ? untagged(c % 4, base_handle + c) :
                                         frame(c % 4, base_handle + c, c));
    run_plan(10);
    drain();
    first = -1;
    last = 0;
    foreach (issue_log[h]) begin
      for (int i = 0; i < issue_log[h].size(); i++) begin
        if (first < 0 || issue_log[h][i] < first) first = issue_log[h][i];
        if (issue_log[h][i] > last) last = issue_log[h][i];
        n++;
      end
    end
    $display("MEASURE: %0d requests of different streams issued over %0d cycles", n, last - first + 1);
    checks++;
    if (n != 48 || 2 * (n - 1) < last - first)
      fail($sformatf("sustained rate below one request every two cycles: %0d over %0d cycles", n,
                     last - first + 1));
    check_touched();
  endtask

  // Random traffic over a few streams, with header events and replicas
  task automatic scenario_random(int cycles, int streams, int base_handle);
    int next_seq[int];
    plan_clear();
    for (int h = 0; h < streams; h++) next_seq[h] = $urandom;
    for (int c = 0; c < cycles; c++) begin
      int n = $urandom_range(0, 99) < 20 ? $urandom_range(1, 4) : 0;
      for (int k = 0; k < n; k++) begin
        int r = $urandom_range(0, 99);
        int h = $urandom_range(0, streams - 1);
        pev_t ev;
        if (r < 30) begin
          ev = header(k % 4);
        end else if (r < 36) begin
          ev = frame(k % 4, base_handle + h, next_seq[h]);
          case ($urandom_range(0, 3))
            0: ev.hit = 1'b0;
            1: ev.rtag = 1'b0;
            2: ev.check = `ISL_CHK_BAD;
            default: ev.frame_end = 1'b0;
          endcase
        end else begin
          int s = next_seq[h];
          int pick = $urandom_range(0, 99);
          if (pick < 55) s = next_seq[h]++;
          else if (pick < 70) s = next_seq[h] - $urandom_range(1, 3);
          else if (pick < 80) begin next_seq[h] += $urandom_range(2, 140); s = next_seq[h]++; end
          else if (pick < 90) s = next_seq[h] - $urandom_range(1, 130);
          else if (pick < 95) s = next_seq[h] + $urandom_range(126, 40000);
          else s = next_seq[h] - 1;
          ev = frame(k % 4, base_handle + h, s);
          note(base_handle + h);
        end
        add(c, ev);
      end
      if ($urandom_range(0, 199) == 0) plan_jump[c] = $urandom_range(0, 3) == 0 ? 3100000 : 2000;
      if ($urandom_range(0, 9) == 0) plan_no_wm[c] = 1'b1;
    end
    run_plan(20);
    drain();
  endtask

  // =========================================================================
  // Global counts
  // =========================================================================
  longint count_events;
  longint count_frames;
  longint count_untagged;
  longint count_bad_check;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < S; k++) begin
        if (s_ev_valid[k]) begin
          automatic logic [EW-1:0] d = s_ev_data[k*EW+:EW];
          automatic logic [`ISL_PH_W-1:0] ph = d[`ISL_EV_PH];
          automatic logic [`ISL_CKEY_W-1:0] ckey = ph[`ISL_PH_CKEY];
          automatic bit fe = d[`ISL_EV_END] && d[`ISL_EV_FRAME_END];
          automatic bit tag = ph[`ISL_PH_HIT] && ckey[`ISL_CKEY_RTAG];
          count_events++;
          if (fe && !tag) count_untagged++;
          if (fe && tag && d[`ISL_EV_CHECK] != `ISL_CHK_FCS) count_bad_check++;
          if (fe && tag && d[`ISL_EV_CHECK] == `ISL_CHK_FCS && cycle >= init_end_cycle) count_frames++;
        end
      end
    end
  end

  task automatic check_globals(int skipped);
    logic [31:0] v;
    reg_read(`ISL_FRER_REG_EVENTS, v);
    expect_eq(v, 32'(count_events), "EVENTS");
    reg_read(`ISL_FRER_REG_FRAMES, v);
    expect_eq(v, 32'(count_frames), "FRAMES");
    reg_read(`ISL_FRER_REG_UNTAGGED, v);
    expect_eq(v, 32'(count_untagged), "UNTAGGED");
    reg_read(`ISL_FRER_REG_BAD_CHECK, v);
    expect_eq(v, 32'(count_bad_check), "BAD_CHECK");
    reg_read(`ISL_FRER_REG_SKIPPED, v);
    expect_eq(v, skipped, "SKIPPED");
    reg_read(`ISL_FRER_REG_OVERFLOW, v);
    expect_eq(v, 0, "OVERFLOW");
  endtask

  // =========================================================================
  // Sequence
  // =========================================================================
  initial begin
    logic [31:0] v;
    int seed;
    if (!$value$plusargs("ntb_random_seed=%d", seed)) seed = 1;
    rst_n          = 1'b0;
    rb_valid       = 1'b0;
    rb_write       = 1'b0;
    rb_addr        = '0;
    rb_wdata       = '0;
    s_ev_data      = '0;
    s_wm_time      = '0;
    snap_key       = '0;
    skew_frac      = 0;
    events_in      = 0;
    events_out     = 0;
    wm_out_count   = 0;
    latency_max    = 0;
    init_end_cycle = INIT_CYCLES;
    drive_idle();
    frer_model_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Access in the first cycle after reset, and a frame during the walk
    reg_read(`ISL_FRER_REG_TMO_GLOBAL, v);
    expect_eq(v, `ISL_FRER_TMO_RESET, "TMO_GLOBAL reset value");
    reg_read(`ISL_FRER_REG_STATUS, v);
    expect_eq(v[`ISL_FRER_ST_INIT], 1, "STATUS.INIT during the walk");
    plan_clear();
    add(0, frame(0, 5, 77));
    add(2, untagged(1, 6));
    run_plan(10);
    drain();
    reg_write(`ISL_FRER_REG_CMD, OP_READ | (5 << 16));
    reg_read(`ISL_FRER_REG_STATUS, v);
    expect_eq(v[`ISL_FRER_ST_REFUSED], 1, "command refused during the walk");
    reg_read(`ISL_FRER_REG_EVENTS + 12'h800, v);
    expect_eq(v, 0, "unassigned offset reads 0");
    while (cycle < INIT_CYCLES + 2) @(negedge clk);
    reg_read(`ISL_FRER_REG_STATUS, v);
    expect_eq(v[`ISL_FRER_ST_INIT], 0, "STATUS.INIT after the walk");

    // Isolated frame: latency
    plan_clear();
    add(0, frame(0, 5, 78));
    run_plan(10);
    drain();
    expect_eq(latency_max, LATENCY, "uncontended latency");
    note(5);

    // Per-stream timeout for the loss test, global timeout for the others
    reg_write(`ISL_FRER_REG_TMO_ARG, 4);
    command(OP_TIMEOUT, 300, 1'b0);
    frer_model_set_timeout(300, 4);
    reg_write(`ISL_FRER_REG_TMO_GLOBAL, 32'd3000);
    frer_model_global_timeout(3000);

    scenario_replicas(100, 40, 40);
    scenario_replicas(101, 65530, 30);
    scenario_wrap(200);
    scenario_loss_timeout(300);
    scenario_four(400, 65520);
    scenario_spacing(500, 510);
    check_touched();
    scenario_clear_race(600);
    scenario_snapshot(700);
    check_touched();
    scenario_spacing_four(800, 810);
    scenario_spacing_issue(820, 830);
    scenario_spacing_line(850, 860);
    check_touched();
    for (int d = 1; d <= 12; d++) begin
      checks++;
      if (!spacing_seen.exists(d) || spacing_seen[d] < 2)
        fail($sformatf("replica spacing %0d issued fewer than twice", d));
    end
    $display("INFO: replica issue spacings 1-12 seen %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d times",
             spacing_seen[1], spacing_seen[2], spacing_seen[3], spacing_seen[4], spacing_seen[5],
             spacing_seen[6], spacing_seen[7], spacing_seen[8], spacing_seen[9], spacing_seen[10],
             spacing_seen[11], spacing_seen[12]);
    scenario_tokens(900);
    check_touched();
    $display("INFO: directed latency max %0d cycles", latency_max);
    scenario_tally(950);
    scenario_four_latency(960);
    scenario_rate(1900);

    // Random traffic, a few streams so that updates meet
    for (int round = 0; round < 6; round++) begin
      scenario_random(2000, 3 + round * 2, 1000 + 40 * round);
      check_touched();
    end

    // Line-rate burst: four ports of 64-octet frames, each with a header and
    // an end event, all on one stream pair and on different streams
    begin
      logic [31:0] peak;
      reg_write(`ISL_FRER_REG_PEAK, 0);
      latency_max = 0;
      plan_clear();
      for (int n = 0; n < 400; n++) begin
        automatic int at = (n * 21) / 2;
        for (int p = 0; p < 4; p++) begin
          add(at + p / 2, header(p));
          add(at + 2 + p / 2, frame(p, (n % 2) ? 3000 + p : 3000, 30000 + n));
        end
      end
      for (int p = 0; p < 4; p++) note(3000 + p);
      run_plan(20);
      drain();
      reg_read(`ISL_FRER_REG_PEAK, peak);
      $display("MEASURE: burst latency max %0d cycles, event queue peak %0d, request peak %0d, write-back peak %0d",
               latency_max, peak[7:0], peak[15:8], peak[23:16]);
      if (latency_max > 12) fail($sformatf("burst latency %0d cycles", latency_max));
      check_touched();
    end

    // Worst latency at line rate
    begin
      logic [31:0] peak;
      int worst;
      int worst_all;
      worst_all = 0;
      reg_write(`ISL_FRER_REG_PEAK, 0);
      for (int variant = 0; variant < 3; variant++) begin
        scenario_worst(3100 + 64 * variant, variant, worst);
        if (worst > worst_all) worst_all = worst;
      end
      reg_read(`ISL_FRER_REG_PEAK, peak);
      $display("MEASURE: line-rate latency max %0d cycles, event queue peak %0d, request peak %0d, write-back peak %0d",
               worst_all, peak[7:0], peak[15:8], peak[23:16]);
      checks++;
      if (worst_all > LATENCY_WORST) fail($sformatf("line-rate latency %0d cycles", worst_all));
    end

    check_globals(2);
    $display("INFO: verdicts dup %0d lost %0d out-of-order %0d rogue %0d, %0d frame ends counted only",
             verdicts[0], verdicts[1], verdicts[2], verdicts[3], tallies);
    if (tallies == 0) fail("no frame end was counted without analysis");
    if (verdicts[0] == 0 || verdicts[1] == 0 || verdicts[2] == 0 || verdicts[3] == 0)
      fail("a verdict kind never occurred");
    if (wm_out_count == 0) fail("no watermark left the unit");
    if (events_out != events_in) fail($sformatf("%0d events in, %0d out", events_in, events_out));

    $display("RESULT: %0d checks, %0d events, %0d errors", checks, events_out, errors);
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 2.56);
    $error("watchdog expired");
    $finish;
  end

endmodule
