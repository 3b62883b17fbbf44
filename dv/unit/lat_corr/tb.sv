// =============================================================================
// tb.sv : latency correlator testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

`include "isl_defs.vh"
`include "isl_lat_corr.vh"

module tb;

  // -------------------------------------------------------------------------
  // Parameters
  // -------------------------------------------------------------------------
  localparam longint NS = 65536;
  localparam longint CYCLE = 167772;  // 2.56 ns in 2^-16 ns
  localparam longint START = 64'd5_000_000_000 * NS;
  localparam [19:0] WIN = {`ISL_WIN_CORR, 12'h000};
  localparam int EW = `ISL_EV_W;
  localparam MIN_CHECKS = 3000;

  reg clk = 0;
  always #1.28 clk = ~clk;

  reg          rst_n;
  reg          rb_valid;
  reg          rb_write;
  reg  [ 19:0] rb_addr;
  reg  [ 31:0] rb_wdata;
  wire         rb_ack;
  wire [ 31:0] rb_rdata;
  reg  [  4:0] s_ev_valid;
  reg  [5*EW-1:0] s_ev_data;
  reg          s_wm_valid;
  reg  [ 79:0] s_wm_time;
  reg  [  7:0] cfg_role;
  reg  [  3:0] cfg_pair;
  reg  [  1:0] cfg_pair_valid;
  reg          cfg_apply;
  reg          snap_valid;
  reg  [ 63:0] snap_key;
  reg  [ 79:0] core_time;

  isl_lat_corr dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time),
      .rb_valid      (rb_valid),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_ack        (rb_ack),
      .rb_rdata      (rb_rdata),
      .s_ev_valid    (s_ev_valid),
      .s_ev_data     (s_ev_data),
      .s_wm_valid    (s_wm_valid),
      .s_wm_time     (s_wm_time),
      .cfg_role      (cfg_role),
      .cfg_pair      (cfg_pair),
      .cfg_pair_valid(cfg_pair_valid),
      .cfg_apply     (cfg_apply),
      .snap_valid    (snap_valid),
      .snap_key      (snap_key)
  );

  int errors = 0;
  int checks = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  task automatic check_eq(input string what, input longint unsigned got, input longint unsigned want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, want, want));
  endtask

  // =========================================================================
  // Events
  // =========================================================================
  typedef struct {
    longint unsigned t;      // event time, 2^-16 ns
    int              port;
    bit              is_end;
    bit              frame_end;
    bit              good;
    longint unsigned first;  // first-octet time of the frame, 2^-16 ns
    bit              hit;
    bit              rtag;
    int              handle;
    int              rseq;
    bit [63:0]       sig;
    bit              sig_valid;
  } ev_t;

  ev_t evq[$];

  function automatic bit [EW-1:0] encode(input ev_t e);
    bit [EW-1:0] d = '0;
    bit [`ISL_PH_W-1:0] ph = '0;
    d[79:0]              = {16'h0, e.t};
    d[`ISL_EV_PORT]      = e.port[1:0];
    d[`ISL_EV_END]       = e.is_end;
    d[`ISL_EV_FIRST_TIME] = {16'h0, e.first};
    d[`ISL_EV_CHECK]     = e.good ? `ISL_CHK_FCS : (e.frame_end ? `ISL_CHK_BAD : `ISL_CHK_MCRC);
    d[`ISL_EV_FRAME_END] = e.frame_end;
    ph[`ISL_CKEY_RTAG]   = e.rtag;
    ph[`ISL_PH_HIT]      = e.hit;
    ph[`ISL_PH_HANDLE]   = e.handle[11:0];
    ph[`ISL_PH_RSEQ]     = e.rseq[15:0];
    ph[`ISL_PH_SIG]      = e.sig;
    ph[`ISL_PH_SIG_VALID] = e.sig_valid;
    d[`ISL_EV_PH]        = ph;
    return d;
  endfunction

  // =========================================================================
  // Reference model
  // =========================================================================
  typedef struct {
    bit        en;
    bit        method;
    int        tmo;
    bit [47:0] base;
    int        shift;
  } pset_t;

  typedef struct {
    pset_t     pr[2];
    bit [7:0]  role;
    bit [3:0]  pair;
    bit [1:0]  pv;
  } cfg_t;

  typedef struct {
    bit        valid;
    bit        pair;
    bit        method;
    bit [63:0] key;
    bit [47:0] time48;
    bit [23:0] deadline;
  } ent_t;

  typedef struct {
    cfg_t            cfg;
    longint unsigned key;
    bit              bank;
  } apply_t;

  cfg_t  m_shadow;
  cfg_t  m_active;
  apply_t m_waiting[$];
  // The testbench stands in for the receivers: an apply is in force for the
  // events from its key on, and they name the bank it filled. Every apply
  // fills the bank that the one before it did not.
  bit    m_active_bank;
  bit    m_last_bank;
  ent_t  m_tab[2][2][128][4];
  int    m_count[2];
  longint unsigned m_cnt[2][`ISL_CORR_CNT_N];
  longint unsigned m_hist_live[2][1026];
  longint unsigned m_hist_snap[2][1026];
  longint unsigned m_st_live[2][4];  // count, sum, min, max
  longint unsigned m_st_snap[2][4];
  longint unsigned m_snap_key = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned m_lat_seen[$];

  function automatic pset_t reset_pset();
    pset_t s;
    s.en = 1;
    s.method = 0;
    s.tmo = `ISL_CORR_TMO_RESET;
    s.base = 0;
    s.shift = `ISL_CORR_SHIFT_RESET;
    return s;
  endfunction

  function automatic void model_reset();
    m_shadow.pr[0] = reset_pset();
    m_shadow.pr[1] = reset_pset();
    m_shadow.role = 0;
    m_shadow.pair = 0;
    m_shadow.pv = 0;
    m_active = m_shadow;
    m_active_bank = 0;
    m_last_bank = 0;
    m_waiting.delete();
    foreach (m_tab[l, b, r, w]) m_tab[l][b][r][w].valid = 0;
    m_count[0] = 0;
    m_count[1] = 0;
    for (int p = 0; p < 2; p++) model_clear(p);
    for (int p = 0; p < 2; p++) m_cnt[p][`ISL_CORR_CNT_OUTSTANDING] = 0;
  endfunction

  function automatic void model_clear(input int p);
    for (int k = 0; k < `ISL_CORR_CNT_N; k++)
      if (k != `ISL_CORR_CNT_OUTSTANDING) m_cnt[p][k] = 0;
    for (int b = 0; b < 1026; b++) begin
      m_hist_live[p][b] = 0;
      m_hist_snap[p][b] = 0;
    end
    m_st_live[p] = '{0, 0, 48'hFFFF_FFFF_FFFF, 0};
    m_st_snap[p] = '{0, 0, 48'hFFFF_FFFF_FFFF, 0};
  endfunction

  function automatic bit [15:0] crc16(input bit [65:0] k, input bit [15:0] poly);
    bit [15:0] c = 0;
    for (int i = 65; i >= 0; i--) begin
      bit f = c[15] ^ k[i];
      c = {c[14:0], 1'b0} ^ (f ? poly : 16'h0);
    end
    return c;
  endfunction

  function automatic void locate(input bit pr, input bit method, input bit [63:0] key, input bit two,
                                 output int lane, output int row0, output int row1);
    bit [15:0] c0 = crc16({pr, method, key}, `ISL_CORR_POLY0);
    bit [15:0] c1 = crc16({pr, method, key}, `ISL_CORR_POLY1);
    row0 = c0[6:0];
    row1 = c1[6:0];
    lane = two ? pr : c1[15];
  endfunction

  // Expired once the tick of the time passes the entry's deadline
  function automatic bit expired(input ent_t e, input bit [23:0] tick);
    bit [23:0] d = e.deadline - tick;
    return e.valid && d[23];
  endfunction

  function automatic void model_sample(input int p, input bit [47:0] lat, input longint unsigned ns);
    bit [48:0] diff = {1'b0, lat} - {1'b0, m_active.pr[p].base};
    bit [47:0] scaled = diff[47:0] >> m_active.pr[p].shift;
    int bin = diff[48] ? 1024 : (scaled[47:10] != 0 ? 1025 : int'(scaled[9:0]));
    m_lat_seen.push_back(lat);
    m_hist_live[p][bin]++;
    m_st_live[p][0]++;
    m_st_live[p][1] += lat;
    if (lat < m_st_live[p][2]) m_st_live[p][2] = lat;
    if (lat > m_st_live[p][3]) m_st_live[p][3] = lat;
    if (ns < m_snap_key) begin
      m_hist_snap[p][bin]++;
      m_st_snap[p][0]++;
      m_st_snap[p][1] += lat;
      if (lat < m_st_snap[p][2]) m_st_snap[p][2] = lat;
      if (lat > m_st_snap[p][3]) m_st_snap[p][3] = lat;
    end
  endfunction

  // Applies wait in order, each in force from its key on
  function automatic void model_in_force(input longint unsigned ns);
    while (m_waiting.size() > 0 && ns >= m_waiting[0].key) begin
      m_active = m_waiting[0].cfg;
      m_active_bank = m_waiting[0].bank;
      void'(m_waiting.pop_front());
    end
  endfunction

  // One event of the stream, in stream order
  function automatic void model_event(input ev_t e);
    int role, lane, row0, row1, pr;
    bit method, usable, key_ok, two, is_ins, found;
    bit [63:0] key;
    bit [23:0] tick;
    bit [47:0] first48;
    longint unsigned ns = e.t >> 16;
    model_in_force(ns);
    if (!(e.is_end && e.frame_end && e.good)) return;
    role = m_active.role[2*e.port+:2];
    pr = m_active.pair[e.port];
    usable = m_active.pv[pr] && m_active.pr[pr].en && (role == 1 || role == 2);
    if (!usable) return;
    method = m_active.pr[pr].method;
    key_ok = method ? e.sig_valid : (e.hit && e.rtag);
    if (!key_ok) begin
      m_cnt[pr][`ISL_CORR_CNT_SKIPPED]++;
      return;
    end
    key = method ? e.sig : {36'd0, e.handle[11:0], e.rseq[15:0]};
    two = m_active.pv == 2'b11;
    locate(pr[0], method, key, two, lane, row0, row1);
    tick = ns[33:10];
    first48 = {e.first[55:16], e.first[15:8]};
    is_ins = role == 1;

    // Retire expired ways in both buckets
    for (int b = 0; b < 2; b++) begin
      int row = b ? row1 : row0;
      for (int w = 0; w < 4; w++) begin
        if (expired(m_tab[lane][b][row][w], tick)) begin
          m_tab[lane][b][row][w].valid = 0;
          m_count[lane]--;
          m_cnt[m_tab[lane][b][row][w].pair][`ISL_CORR_CNT_TIMEOUTS]++;
          m_cnt[m_tab[lane][b][row][w].pair][`ISL_CORR_CNT_OUTSTANDING]--;
        end
      end
    end

    if (!is_ins) begin
      found = 0;
      for (int b = 0; b < 2 && !found; b++) begin
        int row = b ? row1 : row0;
        for (int w = 0; w < 4 && !found; w++) begin
          ent_t x = m_tab[lane][b][row][w];
          if (x.valid && x.key == key && x.method == method && x.pair == pr[0]) begin
            bit [47:0] lat = first48 - x.time48;
            found = 1;
            m_tab[lane][b][row][w].valid = 0;
            m_count[lane]--;
            m_cnt[pr][`ISL_CORR_CNT_HITS]++;
            m_cnt[pr][`ISL_CORR_CNT_OUTSTANDING]--;
            if (lat[47]) m_cnt[pr][`ISL_CORR_CNT_NEGATIVE]++;
            else model_sample(pr, lat, ns);
          end
        end
      end
      if (!found) m_cnt[pr][`ISL_CORR_CNT_MISSES]++;
    end else begin
      int nfree[2];
      for (int b = 0; b < 2; b++) begin
        nfree[b] = 0;
        for (int w = 0; w < 4; w++) if (!m_tab[lane][b][b ? row1 : row0][w].valid) nfree[b]++;
      end
      if (m_count[lane] >= 512) m_cnt[pr][`ISL_CORR_CNT_LIMIT]++;
      else if (nfree[0] == 0 && nfree[1] == 0) m_cnt[pr][`ISL_CORR_CNT_FULL]++;
      else begin
        int b = nfree[1] > nfree[0] ? 1 : 0;
        int row = b ? row1 : row0;
        for (int w = 0; w < 4; w++) begin
          if (!m_tab[lane][b][row][w].valid) begin
            m_tab[lane][b][row][w] = '{1, pr[0], method, key, first48,
                                       first48[41:18] + 24'(m_active.pr[pr].tmo)};
            break;
          end
        end
        m_count[lane]++;
        m_cnt[pr][`ISL_CORR_CNT_INSERTS]++;
        m_cnt[pr][`ISL_CORR_CNT_OUTSTANDING]++;
      end
    end
  endfunction

  // Every entry expired at the final stream time, as the scrubber leaves it
  function automatic void model_scrub_all(input longint unsigned ns);
    bit [23:0] tick = ns[33:10];
    foreach (m_tab[l, b, r, w]) begin
      if (expired(m_tab[l][b][r][w], tick)) begin
        m_tab[l][b][r][w].valid = 0;
        m_count[l]--;
        m_cnt[m_tab[l][b][r][w].pair][`ISL_CORR_CNT_TIMEOUTS]++;
        m_cnt[m_tab[l][b][r][w].pair][`ISL_CORR_CNT_OUTSTANDING]--;
      end
    end
  endfunction

  // Whether a new key would be stored now
  function automatic bit model_fits(input bit pr, input bit method, input bit [63:0] key, input bit two);
    int lane, row0, row1, n;
    locate(pr, method, key, two, lane, row0, row1);
    if (m_count[lane] >= 512) return 0;
    n = 0;
    for (int w = 0; w < 4; w++) n += !m_tab[lane][0][row0][w].valid + !m_tab[lane][1][row1][w].valid;
    return n != 0;
  endfunction

  // =========================================================================
  // Stream driver: global order, one event per port per cycle
  // =========================================================================
  longint unsigned vnow = START;
  longint unsigned wm_last = 0;
  bit              apply_req = 0;
  longint unsigned apply_key;
  bit              snap_armed = 0;
  longint unsigned snap_at;
  int              max_per_cycle = 0;

  always @(posedge clk) begin
    ev_t picked[$];
    bit [3:0] used;
    longint unsigned wm;
    if (!rst_n) begin
      s_ev_valid <= 0;
      s_wm_valid <= 0;
      cfg_apply  <= 0;
      snap_valid <= 0;
    end else begin
      picked.delete();
      vnow = vnow + CYCLE;
      core_time <= {16'h0, vnow};
      cfg_apply  <= 0;
      snap_valid <= 0;
      used = 0;
      if (apply_req) begin
        // No event in the apply cycle, so the model's cut is exact
        apply_req = 0;
        cfg_apply <= 1;
        cfg_role  <= m_shadow.role;
        cfg_pair  <= m_shadow.pair;
        cfg_pair_valid <= m_shadow.pv;
        model_in_force(vnow >> 16);
        m_last_bank = !m_last_bank;
        m_waiting.push_back('{m_shadow, apply_key, m_last_bank});
      end else begin
        while (evq.size() > 0 && evq[0].t <= vnow && !used[evq[0].port]) begin
          used[evq[0].port] = 1;
          picked.push_back(evq.pop_front());
        end
      end
      if (snap_armed && vnow >= (snap_at << 16)) begin
        snap_armed = 0;
        snap_valid <= 1;
        snap_key   <= snap_at;
        m_snap_key = snap_at;
      end
      s_ev_valid <= 0;
      for (int k = 0; k < picked.size(); k++) begin
        bit [EW-1:0] d;
        model_in_force(picked[k].t >> 16);
        d = encode(picked[k]);
        d[`ISL_EV_BANK] = m_active_bank;
        s_ev_valid[k] <= 1;
        s_ev_data[k*EW+:EW] <= d;
        model_event(picked[k]);
      end
      if (picked.size() > max_per_cycle) max_per_cycle = picked.size();
      wm = (evq.size() > 0 && evq[0].t < vnow) ? evq[0].t : vnow;
      if (wm < wm_last) wm = wm_last;
      wm_last = wm;
      s_wm_valid <= 1;
      s_wm_time  <= {16'h0, wm};
    end
  end

  // =========================================================================
  // Register access
  // =========================================================================
  task automatic reg_write(input int offset, input bit [31:0] data);
    @(negedge clk);
    rb_valid = 1;
    rb_write = 1;
    rb_addr  = WIN + offset;
    rb_wdata = data;
    @(posedge clk);
    while (!rb_ack) @(posedge clk);
    #0.1;
    rb_valid = 0;
  endtask

  task automatic reg_read(input int offset, output bit [31:0] data);
    @(negedge clk);
    rb_valid = 1;
    rb_write = 0;
    rb_addr  = WIN + offset;
    @(posedge clk);
    while (!rb_ack) @(posedge clk);
    data = rb_rdata;
    #0.1;
    rb_valid = 0;
  endtask

  function automatic int pbase(input int p);
    return 12'h100 + 12'h100 * p;
  endfunction

  task automatic set_pair(input int p, input bit en, input bit method, input int tmo,
                          input bit [47:0] base, input int shift);
    reg_write(pbase(p) + `ISL_CORR_REG_CTRL, {30'd0, method, en});
    reg_write(pbase(p) + `ISL_CORR_REG_TIMEOUT, tmo);
    reg_write(pbase(p) + `ISL_CORR_REG_BASE_LO, base[31:0]);
    reg_write(pbase(p) + `ISL_CORR_REG_BASE_HI, {16'd0, base[47:32]});
    reg_write(pbase(p) + `ISL_CORR_REG_SHIFT, shift);
    m_shadow.pr[p] = '{en, method, tmo, base, shift};
  endtask

  task automatic apply(input longint unsigned key);
    apply_key = key;
    apply_req = 1;
    while (apply_req) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic drain(input int cycles);
    while (evq.size() > 0) @(posedge clk);
    repeat (cycles) @(posedge clk);
  endtask

  // =========================================================================
  // Comparison with the model
  // =========================================================================
  task automatic compare_all(input string phase, input bit with_bins);
    bit [31:0] lo, hi, v;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < `ISL_CORR_CNT_N; k++) begin
        reg_read(pbase(p) + `ISL_CORR_REG_CNT + 4 * k, v);
        check_eq($sformatf("%s pair %0d counter %0d", phase, p, k), v, m_cnt[p][k] & 32'hFFFF_FFFF);
      end
      for (int view = 0; view < 2; view++) begin
        for (int k = 0; k < 4; k++) begin
          longint unsigned want = view ? m_st_snap[p][k] : m_st_live[p][k];
          reg_read(pbase(p) + (view ? `ISL_CORR_REG_STAT_SNAP : `ISL_CORR_REG_STAT_LIVE) + 8 * k, lo);
          reg_read(pbase(p) + (view ? `ISL_CORR_REG_STAT_SNAP : `ISL_CORR_REG_STAT_LIVE) + 8 * k + 4, hi);
          check_eq($sformatf("%s pair %0d view %0d statistic %0d", phase, p, view, k), {hi, lo}, want);
        end
        if (with_bins) begin
          for (int b = 0; b < 1026; b++) begin
            reg_write(`ISL_CORR_REG_HIST_INDEX, (view << 24) | (p << 16) | b);
            reg_read(`ISL_CORR_REG_HIST_DATA, v);
            check_eq($sformatf("%s pair %0d view %0d bin %0d", phase, p, view, b), v,
                     view ? m_hist_snap[p][b] : m_hist_live[p][b]);
          end
        end
      end
    end
  endtask

  // =========================================================================
  // Traffic
  // =========================================================================
  function automatic ev_t frame_end(input int port, input longint unsigned t, input longint unsigned first);
    ev_t e;
    e.t = t;
    e.port = port;
    e.is_end = 1;
    e.frame_end = 1;
    e.good = 1;
    e.first = first;
    e.hit = 1;
    e.rtag = 1;
    e.handle = 0;
    e.rseq = 0;
    e.sig = 0;
    e.sig_valid = 1;
    return e;
  endfunction

  longint unsigned sig_next = 64'h1234_5678_9ABC_DEF0;
  int seq_of_handle[8];

  // Random frames of both pairs from now on; returns the time of the last event
  task automatic make_traffic(input int frames, input int dense, output longint unsigned last);
    ev_t list[$];
    longint unsigned t_in[2];
    longint unsigned t_out[2];
    last = vnow;
    for (int p = 0; p < 2; p++) begin
      t_in[p] = vnow + 100 * NS;
      for (int n = 0; n < frames; n++) begin
        ev_t in_e, out_e;
        longint unsigned dur = ($urandom_range(20, 120) * NS) + $urandom_range(0, 65535);
        longint unsigned gap = dense ? $urandom_range(437000, 1300000) : $urandom_range(440000, 4000000);
        longint unsigned lat;
        int r = $urandom_range(0, 99);
        t_in[p] += gap;
        in_e = frame_end(2 * p, t_in[p], t_in[p] - dur);
        if (m_shadow.pr[p].method == 0) begin
          int h = $urandom_range(0, 7);
          in_e.handle = 100 + h;
          in_e.rseq = seq_of_handle[h];
          seq_of_handle[h] = (seq_of_handle[h] + 1) % 65536;
        end else begin
          sig_next = sig_next * 64'd6364136223846793005 + 64'd1442695040888963407;
          in_e.sig = sig_next;
        end
        // Preempted: the start fragment's end event first, then the final fragment
        if (r < 10) begin
          ev_t frag = in_e;
          longint unsigned gap2 = $urandom_range(30, 300) * NS;
          frag.t = in_e.first + (dur >> 1);
          frag.frame_end = 0;
          frag.good = 0;
          in_e.first = in_e.first - gap2;
          list.push_back(frag);
        end
        // Header event in the middle of the frame
        if (r >= 10 && r < 15) begin
          ev_t hdr = in_e;
          hdr.t = in_e.first + NS;
          hdr.is_end = 0;
          hdr.frame_end = 0;
          list.push_back(hdr);
        end
        if (r >= 15 && r < 18) begin
          in_e.hit = 0;
          in_e.sig_valid = 0;
        end
        if (r == 18) in_e.good = 0;
        list.push_back(in_e);
        // Egress copy, lost, late or missing
        out_e = in_e;
        out_e.port = 2 * p + 1;
        lat = $urandom_range(300, 5000) * NS + $urandom_range(0, 65535);
        if (r >= 19 && r < 21) lat = $urandom_range(12000, 20000) * NS;
        if (r >= 21 && r < 25) continue;
        out_e.first = in_e.first + lat;
        out_e.t = out_e.first + dur;
        out_e.hit = 1;
        out_e.sig_valid = 1;
        out_e.good = 1;
        if (r == 25) begin
          out_e.rseq = out_e.rseq + 30000;
          out_e.sig = ~out_e.sig;
        end
        list.push_back(out_e);
        if (out_e.t > last) last = out_e.t;
      end
    end
    foreach (list[i]) evq.push_back(list[i]);
    evq.sort(x) with ({x.t, x.port});
  endtask

  // =========================================================================
  // Test sequence
  // =========================================================================
  bit [31:0] v;
  longint unsigned last_t;

  initial begin
    rst_n = 0;
    rb_valid = 0;
    rb_write = 0;
    rb_addr = 0;
    rb_wdata = 0;
    s_ev_valid = 0;
    s_ev_data = 0;
    s_wm_valid = 0;
    s_wm_time = 0;
    cfg_role = 0;
    cfg_pair = 0;
    cfg_pair_valid = 0;
    cfg_apply = 0;
    snap_valid = 0;
    snap_key = 0;
    core_time = 0;
    model_reset();
    for (int h = 0; h < 8; h++) seq_of_handle[h] = $urandom_range(0, 65535);

    // Access in the first cycle after reset
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    rb_valid = 1;
    rb_write = 0;
    rb_addr = WIN + pbase(0) + `ISL_CORR_REG_CTRL;
    @(posedge clk);
    while (!rb_ack) @(posedge clk);
    check_eq("CTRL read in the first cycle after reset", rb_rdata, 1);
    #0.1;
    rb_valid = 0;
    reg_read(`ISL_CORR_REG_HIST_DATA, v);
    check_eq("bin 0 read during initialization", v, 0);
    reg_read(pbase(1) + `ISL_CORR_REG_TIMEOUT, v);
    check_eq("TIMEOUT reset value", v, `ISL_CORR_TMO_RESET);
    reg_read(12'hFF0, v);
    check_eq("unassigned offset", v, 0);

    // Two pairs: port 0 to 1 by sequence, port 2 to 3 by signature
    m_shadow.role = 8'b10_01_10_01;
    m_shadow.pair = 4'b1100;
    m_shadow.pv = 2'b11;
    set_pair(0, 1, 0, 10, 48'd400 * 256, 10);
    set_pair(1, 1, 1, 8, 48'd0, 12);
    apply(0);

    // A preempted frame counted once with its true start, and a backward
    // step between ingress and egress: the stream carries monotonic time, so
    // the linear times below are converted before they are presented.
    begin
      ev_t frag, fin, expr, out_e;
      automatic longint unsigned t0 = vnow + 200 * NS;
      automatic longint unsigned step = 1_000_000 * NS;  // linear time steps back 1 ms
      frag = frame_end(0, t0 + 100 * NS, t0);
      frag.handle = 7;
      frag.rseq = 77;
      frag.frame_end = 0;
      frag.good = 0;
      expr = frame_end(0, t0 + 300 * NS, t0 + 120 * NS);
      expr.handle = 7;
      expr.rseq = 78;
      fin = frame_end(0, t0 + 500 * NS, t0);
      fin.handle = 7;
      fin.rseq = 77;
      evq.push_back(frag);
      evq.push_back(expr);
      evq.push_back(fin);
      out_e = frame_end(1, t0 + 2900 * NS, t0 + 2300 * NS);
      out_e.handle = 7;
      out_e.rseq = 77;
      evq.push_back(out_e);
      // Linear egress time t0 + 2,300 ns - 1 ms, monotonic t0 + 2,300 ns
      out_e = frame_end(1, (t0 + 3200 * NS - step) + step, (t0 + 2600 * NS - step) + step);
      out_e.handle = 7;
      out_e.rseq = 78;
      evq.push_back(out_e);
      m_lat_seen.delete();
      drain(50);
      check_eq("preempted frame latency", m_lat_seen.size() == 2 ? m_lat_seen[0] : 0, 2300 * 256);
      check_eq("latency across a backward step", m_lat_seen.size() == 2 ? m_lat_seen[1] : 0, 2480 * 256);
      compare_all("directed", 0);
    end

    // Line-rate traffic with a settings change and a snapshot
    make_traffic(3000, 1, last_t);
    snap_at = (vnow + (last_t - vnow) / 2) >> 16;
    snap_armed = 1;
    while (vnow < START + (last_t - START) / 3) @(posedge clk);
    set_pair(0, 1, 0, 14, 48'd300 * 256, 9);
    apply((vnow >> 16) + 2000);
    make_traffic(2000, 0, last_t);
    drain(100);
    vnow = vnow + 200_000 * NS;
    repeat (1500) @(posedge clk);
    model_scrub_all(vnow >> 16);
    compare_all("traffic", 1);
    $display("INFO most events in one cycle: %0d", max_per_cycle);

    // Clear, and a clear refused while the walk runs
    reg_write(`ISL_CORR_REG_CMD, 1);
    model_clear(0);
    reg_write(`ISL_CORR_REG_CMD, 1);
    reg_read(`ISL_CORR_REG_REFUSED, v);
    check_eq("clear refused while walking", v, 1);
    reg_write(`ISL_CORR_REG_REFUSED, 1);
    repeat (1200) @(posedge clk);
    reg_read(`ISL_CORR_REG_STATUS, v);
    check_eq("walk done", v[1:0], 0);
    compare_all("cleared", 1);

    // One pair, 1,024 outstanding, a full bucket, refusals and the scrubber
    m_shadow.role = 8'b00_00_10_01;
    m_shadow.pv = 2'b01;
    set_pair(0, 1, 1, 300, 48'd0, 12);
    apply(0);
    begin
      bit [63:0] target;
      bit [63:0] keys[$];
      bit [63:0] kernel[$];
      automatic longint unsigned t = vnow + 100 * NS;
      ev_t e;
      // Keys that differ from the target by a kernel vector of the hash land
      // in both of its buckets, so eight of them fill the buckets.
      target = 64'hFEED_0000_0000_0001;
      hash_kernel(kernel);
      for (int j = 0; j < 8; j++) begin
        t = (t > vnow + 10 * NS) ? t : vnow + 10 * NS;
        e = frame_end(0, t, t - 50 * NS);
        e.sig = target ^ kernel[j];
        evq.push_back(e);
        keys.push_back(e.sig);
        t += 8 * NS;
      end
      e = frame_end(0, t, t - 50 * NS);
      e.sig = target;
      evq.push_back(e);
      t += 8 * NS;
      drain(30);
      check_eq("full bucket refusal", m_cnt[0][`ISL_CORR_CNT_FULL], 1);
      // Fill both lanes to the limit with keys that fit
      for (longint k = 1; m_count[0] + m_count[1] < 1024 && k < 100000; k++) begin
        automatic bit [63:0] key = 64'h5150_0000_0000_0000 + k * 977;
        if (model_fits(0, 1, key, 0)) begin
          t = (t > vnow + 10 * NS) ? t : vnow + 10 * NS;
          e = frame_end(0, t, t - 50 * NS);
          e.sig = key;
          evq.push_back(e);
          t += 3 * NS;
          keys.push_back(key);
          while (evq.size() > 0) @(posedge clk);
        end
      end
      t = (t > vnow + 10 * NS) ? t : vnow + 10 * NS;
      for (int k = 0; k < 6; k++) begin
        e = frame_end(0, t, t - 50 * NS);
        e.sig = 64'h7777_0000_0000_0000 + k;
        evq.push_back(e);
        t += 3 * NS;
      end
      drain(50);
      reg_read(pbase(0) + `ISL_CORR_REG_CNT + 4 * `ISL_CORR_CNT_OUTSTANDING, v);
      check_eq("outstanding at the limit", v, 1024);
      check_eq("limit refusals", m_cnt[0][`ISL_CORR_CNT_LIMIT], 6);
      // Match 100 of them, then let the rest expire
      t = (t > vnow + 10 * NS) ? t : vnow + 10 * NS;
      for (int k = 0; k < 100; k++) begin
        e = frame_end(1, t + 1000 * NS, t + 900 * NS);
        e.sig = keys[k];
        evq.push_back(e);
        t += 3 * NS;
      end
      drain(50);
      compare_all("limit", 0);
      vnow = vnow + 400_000 * NS;
      repeat (1500) @(posedge clk);
      model_scrub_all(vnow >> 16);
      reg_read(pbase(0) + `ISL_CORR_REG_CNT + 4 * `ISL_CORR_CNT_OUTSTANDING, v);
      check_eq("outstanding after the scrubber", v, 0);
      // The table still accepts
      t = vnow + 100 * NS;
      for (int k = 0; k < 200; k++) begin
        e = frame_end(0, t, t - 50 * NS);
        e.sig = 64'h9999_0000_0000_0000 + k;
        evq.push_back(e);
        e = frame_end(1, t + 1500 * NS, t + 1400 * NS);
        e.sig = 64'h9999_0000_0000_0000 + k;
        evq.push_back(e);
        t += 5 * NS;
      end
      evq.sort(x) with ({x.t, x.port});
      drain(100);
      compare_all("after scrub", 1);
    end

    // Back-to-back operations on one bucket pair. Every key lands in the
    // same rows of one lane, operations follow each other in consecutive
    // cycles and two can arrive in one cycle, and the first-octet times vary
    // so that an entry may already be expired for the next operation.
    m_shadow.role = 8'b00_00_10_01;
    m_shadow.pv = 2'b01;
    set_pair(0, 1, 1, 2, 48'd0, 12);
    apply(0);
    begin
      bit [63:0] kernel[$];
      bit [63:0] same_keys[$];
      longint unsigned start_cnt[`ISL_CORR_CNT_N];
      longint unsigned t;
      ev_t e;
      hash_kernel(kernel);
      same_keys.push_back(64'hB0B0_0000_0000_0005);
      for (int j = 0; j < 8 && j < kernel.size(); j++) same_keys.push_back(same_keys[0] ^ kernel[j]);
      for (int k = 0; k < `ISL_CORR_CNT_N; k++) start_cnt[k] = m_cnt[0][k];
      for (int burst = 0; burst < 12; burst++) begin
        t = vnow;
        for (int n = 0; n < 30; n++) begin
          automatic int port = $urandom_range(0, 1);
          automatic longint unsigned age = $urandom_range(0, 4000) * NS;
          e = frame_end(port, t, t - age);
          e.sig = same_keys[$urandom_range(0, same_keys.size() - 1)];
          evq.push_back(e);
          t += (CYCLE * 3) / 4;
        end
        drain(20);
      end
      compare_all("same bucket", 0);
      $display("INFO same bucket: %0d inserts, %0d full, %0d hits, %0d misses, %0d timeouts",
               m_cnt[0][`ISL_CORR_CNT_INSERTS] - start_cnt[`ISL_CORR_CNT_INSERTS],
               m_cnt[0][`ISL_CORR_CNT_FULL] - start_cnt[`ISL_CORR_CNT_FULL],
               m_cnt[0][`ISL_CORR_CNT_HITS] - start_cnt[`ISL_CORR_CNT_HITS],
               m_cnt[0][`ISL_CORR_CNT_MISSES] - start_cnt[`ISL_CORR_CNT_MISSES],
               m_cnt[0][`ISL_CORR_CNT_TIMEOUTS] - start_cnt[`ISL_CORR_CNT_TIMEOUTS]);
    end

    // An apply at once that no frame follows, then a second apply with its key
    // ahead. Only watermark tokens pass the first key, and the frames before
    // the second key must still be paired under the first apply.
    quiet_apply();

    // An apply that changes the method of pair 0 with copies in flight
    method_apply();

    // Overload of the lane queues. The table model does not follow dropped
    // operations, so these bursts run last and are checked by conservation.
    overload_burst("one pair on four ports", 8'b01_01_01_01, 4'b0000, 2'b01, 40);
    overload_burst("two pairs", 8'b01_01_01_01, 4'b1100, 2'b11, 60);

    $display("RESULT checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks >= MIN_CHECKS) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors, %0d checks (minimum %0d)", errors, checks, MIN_CHECKS);
    $finish;
  end

  // =========================================================================
  // Lane queue overload
  // =========================================================================
  // Every port sends one insert per cycle for the given number of cycles, and
  // the keys are chosen so that the frame ends of pair p go to lane p. Each
  // operation is either executed, and counted as an insert, refusal, hit or
  // miss, or dropped at its lane queue, so QUEUE_DROPS must grow by exactly
  // the difference. A queue holds 16 operations and its lane executes one per
  // cycle, so a lane given n operations a cycle loses at least
  // (n - 1) x cycles - 16 of them.
  task automatic overload_burst(input string what, input bit [7:0] role, input bit [3:0] pair,
                                input bit [1:0] pv, input int cycles);
    int        kinds[6] = '{`ISL_CORR_CNT_INSERTS, `ISL_CORR_CNT_FULL, `ISL_CORR_CNT_LIMIT,
                            `ISL_CORR_CNT_HITS, `ISL_CORR_CNT_MISSES, `ISL_CORR_CNT_SKIPPED};
    bit [31:0] start_count[2][6];
    bit [31:0] start_drops[2];
    bit [31:0] value;
    bit [31:0] delta;
    bit [31:0] executed;
    bit [31:0] drops;
    bit [31:0] sent[2];
    int        per_cycle[2];
    int        lane;
    int        row0;
    int        row1;
    int        least;
    bit        pr;
    longint unsigned t;
    ev_t       e;

    m_shadow.role = role;
    m_shadow.pair = pair;
    m_shadow.pv = pv;
    apply(0);
    drain(20);
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 6; k++) reg_read(cnt_offset(p, kinds[k]), start_count[p][k]);
      reg_read(cnt_offset(p, `ISL_CORR_CNT_QUEUE_DROPS), start_drops[p]);
      sent[p] = 0;
      per_cycle[p] = 0;
    end

    // One event per port and cycle
    for (int port = 0; port < 4; port++) per_cycle[pair[port]]++;
    t = vnow + 20 * NS;
    for (int c = 0; c < cycles; c++) begin
      for (int port = 0; port < 4; port++) begin
        pr = pair[port];
        e = frame_end(port, t, t - 50 * NS);
        do begin
          sig_next = sig_next * 64'd6364136223846793005 + 64'd1442695040888963407;
          locate(pr, 1'b1, sig_next, pv == 2'b11, lane, row0, row1);
        end while (lane != int'(pr));
        e.sig = sig_next;
        evq.push_back(e);
        sent[pr]++;
      end
      t += CYCLE;
    end

    // Queue drops are expected for this phase only
    dut.u_checker.overload_test = 1'b1;
    drain(100);
    dut.u_checker.overload_test = 1'b0;

    for (int p = 0; p < 2; p++) begin
      executed = 0;
      for (int k = 0; k < 6; k++) begin
        reg_read(cnt_offset(p, kinds[k]), value);
        delta = value - start_count[p][k];
        if (kinds[k] == `ISL_CORR_CNT_SKIPPED) check_eq($sformatf("%s pair %0d skipped", what, p), 64'(delta), 0);
        else executed += delta;
      end
      reg_read(cnt_offset(p, `ISL_CORR_CNT_QUEUE_DROPS), value);
      drops = value - start_drops[p];
      check_eq($sformatf("%s pair %0d queue drops", what, p), 64'(drops), 64'(sent[p] - executed));
      least = (per_cycle[p] - 1) * cycles - 16;
      checks++;
      if (int'(drops) < least)
        fail($sformatf("%s pair %0d: %0d queue drops, at least %0d expected", what, p, drops, least));
      $display("INFO %s pair %0d: %0d frame ends, %0d executed, %0d dropped", what, p, sent[p],
               executed, drops);
    end
  endtask

  // =========================================================================
  // Apply in force from its key with no frame at the key
  // =========================================================================
  task automatic quiet_apply();
    localparam longint LATENCY = 3192;
    localparam longint SPACING = 60;
    longint unsigned key;
    longint unsigned at;
    longint unsigned start_hits[2];
    ev_t             e;

    m_shadow.role = 8'b10_01_10_01;
    m_shadow.pair = 4'b1100;
    m_shadow.pv = 2'b11;
    set_pair(0, 1, 0, 4, 48'd0, 12);
    set_pair(1, 1, 1, 4, 48'd0, 12);
    apply(vnow >> 16);
    drain(4000);

    // Second apply reverses the roles
    key = (vnow >> 16) + 12000;
    m_shadow.role = 8'b01_10_01_10;
    apply(key);
    for (int p = 0; p < 2; p++) start_hits[p] = m_cnt[p][`ISL_CORR_CNT_HITS];

    // Frames from 8 us before the key to 4 us after it, copies a fixed
    // latency later on the partner port
    for (int n = 0; n < 200; n++) begin
      for (int p = 0; p < 2; p++) begin
        at = key - 8000 + SPACING * n + 11 * p;
        e = frame_end(at < key ? 2 * p : 2 * p + 1, (at + 50) * NS, at * NS);
        e.handle = 5;
        e.rseq = n;
        e.sig = 64'hC0DE_0000_0000_0000 + n;
        evq.push_back(e);
        e.port = e.port ^ 1;
        e.t = (at + LATENCY + 50) * NS;
        e.first = (at + LATENCY) * NS;
        evq.push_back(e);
      end
    end
    evq.sort(x) with ({x.t, x.port});
    drain(100);

    for (int p = 0; p < 2; p++) begin
      checks++;
      if (m_cnt[p][`ISL_CORR_CNT_HITS] - start_hits[p] < 100)
        fail($sformatf("quiet apply: the model pairs only %0d frames of pair %0d",
                       m_cnt[p][`ISL_CORR_CNT_HITS] - start_hits[p], p));
    end
    vnow = vnow + 200_000 * NS;
    repeat (1500) @(posedge clk);
    model_scrub_all(vnow >> 16);
    compare_all("quiet apply", 0);
  endtask

  // =========================================================================
  // Method changed by an apply with frames in flight
  // =========================================================================
  // Every frame end is judged under its own apply, so a frame taken before the
  // key under sequence keys finds no copy taken after it under signatures,
  // while frames wholly on one side of the key pair as usual.
  task automatic method_apply();
    localparam longint LATENCY = 3192;
    localparam longint SPACING = 60;
    longint unsigned key;
    longint unsigned at;
    longint unsigned start_hits;
    longint unsigned start_misses;
    ev_t             e;

    m_shadow.role = 8'b10_01_10_01;
    m_shadow.pair = 4'b1100;
    m_shadow.pv = 2'b11;
    set_pair(0, 1, 0, 40, 48'd0, 12);
    set_pair(1, 1, 1, 40, 48'd0, 12);
    apply(vnow >> 16);
    drain(4000);

    key = (vnow >> 16) + 12000;
    set_pair(0, 1, 1, 40, 48'd0, 12);
    apply(key);
    start_hits = m_cnt[0][`ISL_CORR_CNT_HITS];
    start_misses = m_cnt[0][`ISL_CORR_CNT_MISSES];

    for (int n = 0; n < 150; n++) begin
      at = key - 6000 + SPACING * n;
      e = frame_end(0, (at + 50) * NS, at * NS);
      e.handle = 6;
      e.rseq = n;
      e.sig = 64'hBEEF_0000_0000_0000 + n;
      evq.push_back(e);
      e.port = 1;
      e.t = (at + LATENCY + 50) * NS;
      e.first = (at + LATENCY) * NS;
      evq.push_back(e);
    end
    evq.sort(x) with ({x.t, x.port});
    drain(100);

    checks++;
    if (m_cnt[0][`ISL_CORR_CNT_HITS] - start_hits < 40 ||
        m_cnt[0][`ISL_CORR_CNT_MISSES] - start_misses < 20)
      fail($sformatf("method apply: the model pairs %0d frames and misses %0d, too few of either",
                     m_cnt[0][`ISL_CORR_CNT_HITS] - start_hits,
                     m_cnt[0][`ISL_CORR_CNT_MISSES] - start_misses));
    $display("INFO method apply: pair 0 %0d frames paired, %0d frame ends missed",
             m_cnt[0][`ISL_CORR_CNT_HITS] - start_hits, m_cnt[0][`ISL_CORR_CNT_MISSES] - start_misses);
    vnow = vnow + 200_000 * NS;
    repeat (1500) @(posedge clk);
    model_scrub_all(vnow >> 16);
    compare_all("method apply", 0);
  endtask

  function automatic int cnt_offset(input int p, input int counter);
    return pbase(p) + int'(`ISL_CORR_REG_CNT) + 4 * counter;
  endfunction

  // Key differences that leave the bank rows and the lane unchanged
  function automatic void hash_kernel(output bit [63:0] kernel[$]);
    bit [14:0] pv[$];
    bit [63:0] pc[$];
    for (int i = 0; i < 64; i++) begin
      bit [15:0] c0 = crc16({2'b00, 64'd1 << i}, `ISL_CORR_POLY0);
      bit [15:0] c1 = crc16({2'b00, 64'd1 << i}, `ISL_CORR_POLY1);
      bit [14:0] h = {c1[15], c1[6:0], c0[6:0]};
      bit [63:0] c = 64'd1 << i;
      foreach (pv[j]) begin
        bit [14:0] low = pv[j] & -pv[j];
        if ((h & low) != 0) begin
          h = h ^ pv[j];
          c = c ^ pc[j];
        end
      end
      if (h == 0) kernel.push_back(c);
      else begin
        pv.push_back(h);
        pc.push_back(c);
      end
    end
  endfunction

  initial begin
    #50_000_000;
    fail("timeout");
    $finish;
  end

endmodule
