// =============================================================================
// tb.sv : event lane unit testbench
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_lane.vh"

module tb;

  localparam int P = `ISL_PORTS;
  localparam int S = `ISL_EVL_SOURCES;
  localparam int TW = `ISL_TIME_W;
  localparam int EW = `ISL_EV_W;
  localparam int CW = `ISL_EVC_W;

  // =========================================================================
  // Constants from the event lane specification
  // =========================================================================
  localparam logic [TW-1:0] NS = 80'd65536;
  localparam logic [TW-1:0] CYCLE = 80'd167772;
  localparam logic [TW-1:0] OCTET = 80'd20972;
  localparam logic [TW-1:0] L_EVT = 80'd68 * NS;
  localparam logic [TW-1:0] LAG_STEP = 80'h2_8000;
  localparam int LAG_DELAY = 4;
  localparam int OUT_LAT = 2;
  localparam int LATE_LAT = 3;
  localparam int DEPTH = 32;
  localparam int TIN_ID_BASE = 32'h4000_0000;
  localparam int AW = `ISL_EVL_AW;
  localparam int SW = `ISL_EVL_SRC_W;
  localparam int HDW = `ISL_HANDLE_W;

  // A frame end that needs a row leaves no earlier than two cycles after its
  // arrival, and only from the cycle in which its row_ok is seen.
  localparam int ROW_MIN = 2;

  // Waits are bounded by WAIT_MAX outside the long-hold phase, and by this
  // within it, cycles after the event's earliest release
  localparam int HOLD_WAIT_MAX = 40;

  // Queueing allowance for line rate with worst-case bunching, cycles
  localparam int WAIT_MAX = 6;

  // Receive-side latency of the stimulus, first octet of an entry to its take
  localparam logic [TW-1:0] TAKE_LAT = 80'd20 * NS;
  localparam int BLD_LAT = `ISL_ANL_LAT;

  // Phases
  localparam int PH_ISOLATED = 0;
  localparam int PH_RANDOM = 1;
  localparam int PH_BUNCH = 2;
  localparam int PH_SILENT = 3;
  localparam int PH_LATE = 4;
  localparam int PH_LATCOMP = 5;
  localparam int PH_HOLD = 6;
  localparam int PH_FULL = 7;
  localparam int PH_DRAIN = 8;
  localparam int PH_REGS = 9;
  localparam int PHASES = 10;
  localparam int FULL_PORT = 1;
  localparam int PHASE_CYCLES = 12000;

  // =========================================================================
  // Design under test
  // =========================================================================
  logic                                          clk;
  logic                                          rst_n;
  logic [                                TW-1:0] core_time;
  logic [                                 P-1:0] s_ev_valid;
  logic [                              P*EW-1:0] s_ev_data;
  logic                                          s_tin_valid;
  logic [                                EW-1:0] s_tin_data;
  logic [                                 S-1:0] m_ev_valid;
  logic [                              S*EW-1:0] m_ev_data;
  logic                                          m_wm_valid;
  logic [                                CW-1:0] m_wm_data;
  logic [                   P*`ISL_CNT_W-1:0] bld_drop_count;
  logic [        P*`ISL_EVB_QUEUE_CNT_W-1:0] bld_queue_peak;
  logic [             P*`ISL_LATCOMP_W-1:0] cfg_latcomp;
  logic                                          rb_valid;
  logic                                          rb_write;
  logic [                   `ISL_REG_ADDR_W-1:0] rb_addr;
  logic [                   `ISL_REG_DATA_W-1:0] rb_wdata;
  logic                                          rb_ack;
  logic [                   `ISL_REG_DATA_W-1:0] rb_rdata;
  logic [                                 S-1:0] m_arr_valid;
  logic [                              S*AW-1:0] m_arr_index;
  logic [                                 S-1:0] m_arr_row;
  logic [                             S*HDW-1:0] m_arr_handle;
  logic [                                 S-1:0] m_rel_valid;
  logic [                              S*SW-1:0] m_rel_source;
  logic [                              S*AW-1:0] m_rel_index;
  logic [                           S*DEPTH-1:0] s_row_ok;

  isl_event_lane u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time),
      .cfg_latcomp   (cfg_latcomp),
      .s_ev_valid    (s_ev_valid),
      .s_ev_data     (s_ev_data),
      .s_tin_valid   (s_tin_valid),
      .s_tin_data    (s_tin_data),
      .m_ev_valid    (m_ev_valid),
      .m_ev_data     (m_ev_data),
      .m_wm_valid    (m_wm_valid),
      .m_wm_data     (m_wm_data),
      .m_arr_valid   (m_arr_valid),
      .m_arr_index   (m_arr_index),
      .m_arr_row     (m_arr_row),
      .m_arr_handle  (m_arr_handle),
      .m_rel_valid   (m_rel_valid),
      .m_rel_source  (m_rel_source),
      .m_rel_index   (m_rel_index),
      .s_row_ok      (s_row_ok),
      .bld_drop_count(bld_drop_count),
      .bld_queue_peak(bld_queue_peak),
      .rb_valid      (rb_valid),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_ack        (rb_ack),
      .rb_rdata      (rb_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  // =========================================================================
  // Reference model
  // =========================================================================
  typedef struct {
    logic [EW-1:0] data;
    logic [TW-1:0] t;
    bit            late;
    int            src;
    int            due;
    int            arrival;
    bit            need_row;
    int            row_cycle;
    int            index;
  } expect_t;

  expect_t         expected        [int];
  logic    [TW-1:0] ct_hist        [int];
  logic    [TW-1:0] lag_hist       [int];
  logic    [TW-1:0] lc_max_hist    [int];
  logic    [TW-1:0] src_last       [S];
  int               reorders;
  int               lowered_at;
  logic    [31:0]   latcomp_set    [P];
  int               cycle;
  int               phase;
  int               errors;
  int               checks;
  int               next_id;
  int               released;
  int               late_expected;
  int               tin_expected   [4];
  int               wait_max_seen  [PHASES];
  int               late_phase     [PHASES];
  int               wait_hist      [0:15];
  int               on_time;
  logic    [TW-1:0] last_wm;
  logic    [TW-1:0] last_time;
  int               last_src;
  bit               seen_any;
  int               wm_count;

  task automatic error(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d phase %0d: %s", cycle, phase, what);
  endtask

  // Lag of cycle n: L_evt plus the largest LATCOMP of cycle n - 4, rising by
  // at most 2.5 ns a cycle
  task automatic lag_step(int n);
    logic [TW-1:0] target;
    target = L_EVT + (lc_max_hist.exists(n - LAG_DELAY) ? lc_max_hist[n-LAG_DELAY] : 80'd0);
    if (!lag_hist.exists(n - 1) || target <= lag_hist[n-1] + LAG_STEP) lag_hist[n] = target;
    else lag_hist[n] = lag_hist[n-1] + LAG_STEP;
  endtask

  function automatic logic [TW-1:0] bound_of(int b);
    return ct_hist[b-1] - lag_hist[b-1];
  endfunction

  // First cycle whose bound is at or above t
  function automatic int first_bound_at(logic [TW-1:0] t, int from);
    int c;
    c = from;
    while (bound_of(c) < t) c++;
    return c;
  endfunction

  // Row side as FRER drives it
  int   arr_last        [S];
  int   entry_id        [S][DEPTH];
  int   next_index      [S];
  int   set_at          [S][DEPTH];
  int   clear_at        [S][DEPTH];
  bit   row_ok_bit      [S][DEPTH];
  int   rel_id          [S];
  bit   rel_pending     [S];
  int   hold_floor;
  int   row_events;
  int   row_held;
  int   young_held;
  int   stale_at_arrival;
  int   row_percent;

  // Full-queue rounds on one port: a held frame end, the queue filled behind
  // it, and a frame end written into the entry released the cycle before
  int   full_state;
  int   full_occupancy;
  int   full_head_id;
  int   full_rounds;
  int   full_refills;
  bit   full_released  [DEPTH];

  // Analyzed frame end, section 20.2.1 of the specification
  function automatic bit need_row_of(int src, logic [EW-1:0] data);
    logic [`ISL_PH_W-1:0] ph;
    ph = data[`ISL_EV_PH];
    return src < P && data[`ISL_EV_END] && data[`ISL_EV_FRAME_END] && ph[`ISL_PH_HIT] &&
        ph[`ISL_CKEY_RTAG] && data[`ISL_EV_CHECK] == `ISL_CHK_FCS;
  endfunction

  // Every expected value follows from the arrival cycle and the rules of the
  // specification, the due cycle once core time is known.
  task automatic register_event(int id, int src, logic [EW-1:0] data, int b);
    expect_t       e;
    logic [TW-1:0] t;
    logic [TW-1:0] r;
    t         = data[`ISL_EV_TIME];
    r         = bound_of(b);
    e.data    = data;
    e.src     = src;
    e.arrival = b;
    e.late    = (t <= r) || (t > ct_hist[b-1]);
    e.t       = e.late ? r : t;
    e.due     = -1;
    e.need_row = need_row_of(src, data);
    e.row_cycle = -1;
    e.index   = -1;
    // An event below the newest queued event of its source is raised to it.
    // The stimulus sends one only while that event is certainly queued.
    if (e.t < src_last[src]) begin
      if (bound_of(b) >= src_last[src]) error("stimulus: out-of-order event behind a released one");
      e.late = 1'b1;
      e.t    = src_last[src];
      reorders++;
    end
    if (e.late) begin
      e.due = b + LATE_LAT;
      late_expected++;
      late_phase[phase]++;
    end
    src_last[src] = e.t;
    expected[id]  = e;
    arr_last[src] = id;
  endtask

  // Cycle in which core time is expected to reach t, at the nominal step
  function automatic int future_cycle(logic [TW-1:0] t);
    if (t <= core_time) return cycle;
    return cycle + int'((t - core_time + CYCLE - 1) / CYCLE);
  endfunction

  // =========================================================================
  // Port stimulus: entries on the wire, events at take + ISL_ANL_LAT
  // =========================================================================
  typedef struct {
    logic [TW-1:0] t;
    int            take;
  } pend_t;

  pend_t         pend          [P] [$];
  logic [TW-1:0] wire_time     [P];
  int            port_last_out [P];
  bit            port_on       [P];
  int            octet_mode;
  int            ev_permille;
  int            len_fixed;

  function automatic int pick(int lo, int hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // Makes an event an analyzed frame end in percent of the cases, and in
  // another tenth misses exactly one of the five conditions
  task automatic mark_row(inout logic [EW-1:0] ev, input int percent);
    int r;
    int miss;
    r    = $urandom % 100;
    miss = (r < percent) ? -1 : ((r < percent + 10) ? pick(0, 4) : -2);
    if (miss == -2) return;
    ev[`ISL_EV_END]       = (miss != 0);
    ev[`ISL_EV_FRAME_END] = (miss != 1);
    ev[`ISL_EV_CHECK]     = (miss != 2) ? `ISL_CHK_FCS : 2'(pick(2, 3));
    ev[`ISL_EV_PH][`ISL_PH_HIT]    = (miss != 3);
    ev[`ISL_EV_PH][`ISL_CKEY_RTAG] = (miss != 4);
  endtask

  // One mPacket of a port, starting at the port's wire time
  task automatic make_mpacket(int p);
    int            len;
    int            entries;
    logic [TW-1:0] t0;
    logic [TW-1:0] te;
    logic [TW-1:0] entry_end;
    int            take;
    int            oct;
    int            last_oct;
    int            nb;
    len     = (len_fixed != 0) ? len_fixed : (($urandom % 4 == 0) ? pick(65, 1518) : pick(64, 80));
    entries = (len + 7) / 8;
    t0      = wire_time[p] + 80'd8 * OCTET;
    if (($urandom % 1000) < ev_permille) begin
      take = future_cycle(t0 + TAKE_LAT + ($urandom % CYCLE));
      pend[p].push_back('{t0, take + BLD_LAT});
    end
    for (int k = 0; k < entries; k++) begin
      nb        = (k == entries - 1) ? len - 8 * k : 8;
      entry_end = t0 + 80'(k) * 80'd167772 + 80'(nb - 1) * OCTET;
      take      = future_cycle(entry_end + TAKE_LAT + ($urandom % CYCLE));
      last_oct  = -1;
      if (($urandom % 1000) < ev_permille) begin
        if (octet_mode == 1) oct = (k % 2 == 0) ? 7 : 0;
        else oct = $urandom % 8;
        if (oct > nb - 1 && k == entries - 1) oct = nb - 1;
        te = t0 + 80'(k) * 80'd167772 + 80'(oct) * OCTET;
        pend[p].push_back('{te, take + BLD_LAT});
        last_oct = oct;
      end
      if (k == entries - 1) begin
        oct = (last_oct > nb - 1) ? last_oct : nb - 1;
        te  = t0 + 80'(k) * 80'd167772 + 80'(oct) * OCTET;
        pend[p].push_back('{te, take + BLD_LAT});
      end
    end
    wire_time[p] = t0 + 80'(len + 12) * OCTET;
  endtask

  // =========================================================================
  // Register access
  // =========================================================================
  task automatic reg_read(logic [19:0] addr, output logic [31:0] value, output bit acked);
    int waited;
    @(negedge clk);
    rb_valid = 1'b1;
    rb_write = 1'b0;
    rb_addr  = addr;
    waited   = 0;
    acked    = 1'b0;
    value    = 32'd0;
    while (waited < 8) begin
      @(posedge clk);
      #0.1;
      if (rb_ack) begin
        acked = 1'b1;
        value = rb_rdata;
        break;
      end
      if (rb_rdata != 32'd0) error("read data outside an acknowledge");
      waited++;
    end
    @(negedge clk);
    rb_valid = 1'b0;
  endtask

  task automatic reg_write(logic [19:0] addr, logic [31:0] value);
    @(negedge clk);
    rb_valid = 1'b1;
    rb_write = 1'b1;
    rb_addr  = addr;
    rb_wdata = value;
    do @(posedge clk); while (!rb_ack);
    @(negedge clk);
    rb_valid = 1'b0;
    rb_write = 1'b0;
  endtask

  // =========================================================================
  // Output checks
  // =========================================================================
  task automatic check_outputs();
    logic [EW-1:0] d;
    logic [EW-1:0] want;
    logic [TW-1:0] wm;
    int            id;
    int            src;
    int            found;
    int            wait_cycles;
    int            src_count [S];
    bit            gap;

    if (m_wm_valid) begin
      wm = m_wm_data[`ISL_EV_TIME];
      if (!m_wm_data[`ISL_EV_WM]) error("watermark token without its WM bit");
      if (wm_count > 0 && wm < last_wm) error("watermark token went backwards");
      last_wm = wm;
      wm_count++;
    end

    foreach (src_count[i]) src_count[i] = 0;
    gap      = 1'b0;
    for (int s = 0; s < S; s++) begin
      if (!m_ev_valid[s]) begin
        if (rel_pending[s]) error($sformatf("release of slot %0d without an event", s));
        gap = 1'b1;
        continue;
      end
      if (gap) error("slots not packed from slot 0");
      d   = m_ev_data[s*EW+:EW];
      src = d[`ISL_EV_TIN] != 4'd0 ? 4 : int'(d[`ISL_EV_PORT]);
      id  = (src == 4) ? TIN_ID_BASE + int'(d[`ISL_EV_CMP]) : int'(d[`ISL_EV_PH][151:120]);
      found = expected.exists(id);
      if (!found) begin
        error($sformatf("unknown or repeated event id %0d", id));
        continue;
      end
      if (!rel_pending[s]) error($sformatf("event %0d in slot %0d without a release", id, s));
      else if (rel_id[s] != id)
        error($sformatf("slot %0d holds event %0d, release named event %0d", s, id, rel_id[s]));
      if (src_count[src] == 2) error("three events of one source in one cycle");
      src_count[src]++;
      if (expected[id].src != src) error("event left on the wrong source");

      want               = expected[id].data;
      want[`ISL_EV_TIME] = expected[id].t;
      want[`ISL_EV_LATE] = expected[id].late;
      if (src == 4) want[EW-1:CW] = '0;
      if (d !== want) error($sformatf("event %0d payload, time or late flag differs", id));

      // order against the previous event and the token
      if (seen_any && (d[`ISL_EV_TIME] < last_time ||
                       (d[`ISL_EV_TIME] == last_time && src < last_src && !expected[id].late)))
        error($sformatf("event %0d src %0d time %0d late %0d after src %0d time %0d (arrival %0d)",
                        id, src, d[`ISL_EV_TIME], expected[id].late, last_src, last_time,
                        expected[id].arrival));
      if (wm_count > 0 && d[`ISL_EV_TIME] < last_wm) error("event behind an earlier token");
      seen_any  = 1'b1;
      last_time = d[`ISL_EV_TIME];
      last_src  = src;

      // release time
      if (!expected[id].late) begin
        expected[id].due = first_bound_at(expected[id].t, expected[id].arrival) + OUT_LAT;
        if (expected[id].due < expected[id].arrival + LATE_LAT)
          expected[id].due = expected[id].arrival + LATE_LAT;
      end
      wait_cycles = cycle - expected[id].due;
      if (wait_cycles < 0) error($sformatf("event %0d released %0d cycles early", id, -wait_cycles));

      // row hold, and the wait that holds of lower keys add
      if (expected[id].need_row) begin
        row_events++;
        if (expected[id].row_cycle < 0) begin
          error($sformatf("event %0d needs a row and was never announced", id));
        end else begin
          if (cycle - OUT_LAT < expected[id].arrival + ROW_MIN)
            error($sformatf("event %0d released %0d cycles after its arrival", id,
                            cycle - OUT_LAT - expected[id].arrival));
          if (cycle - OUT_LAT < expected[id].row_cycle)
            error($sformatf("event %0d released %0d cycles before its row_ok", id,
                            expected[id].row_cycle - cycle + OUT_LAT));
          if (expected[id].row_cycle + OUT_LAT > expected[id].due) row_held++;
          if (expected[id].arrival + ROW_MIN + OUT_LAT > expected[id].due) young_held++;
          if (expected[id].row_cycle + OUT_LAT > hold_floor)
            hold_floor = expected[id].row_cycle + OUT_LAT;
          if (expected[id].arrival + ROW_MIN + OUT_LAT > hold_floor)
            hold_floor = expected[id].arrival + ROW_MIN + OUT_LAT;
        end
      end
      if (hold_floor > expected[id].due) wait_cycles = cycle - hold_floor;
      if (wait_cycles > ((phase == PH_HOLD || phase == PH_FULL) ? HOLD_WAIT_MAX : WAIT_MAX) && cycle > lowered_at + 200)
        error($sformatf("event %0d waited %0d cycles", id, wait_cycles));
      if (phase == PH_ISOLATED && wait_cycles != 0) error("isolated event not released on time");
      if (wait_cycles >= 0 && wait_cycles < 16) wait_hist[wait_cycles]++;
      if (wait_cycles > wait_max_seen[phase]) wait_max_seen[phase] = wait_cycles;
      if (wait_cycles == 0) on_time++;
      checks++;
      released++;
      expected.delete(id);
    end
  endtask

  // =========================================================================
  // Row side: arrival and release registers, row_ok
  // =========================================================================
  // row_ok of an analyzed frame end is set after a random delay from the
  // cycle in which its arrival is seen. A release clears its entry's row_ok
  // in half of the cases, the other entries keep it until the next arrival
  // there, so a stale row_ok is still seen in the cycle after that arrival.
  function automatic int row_delay();
    int r;
    r = $urandom % 10;
    if (phase == PH_HOLD) return pick(0, 16);
    if (phase == PH_LATE) return (r < 8) ? 0 : 1;
    if (r < 6) return 0;
    if (r < 9) return pick(1, 2);
    return pick(3, 4);
  endfunction

  task automatic check_row_side();
    int            id;
    int            src;
    int            index;
    int            delay;
    bit            gap;
    logic [EW-1:0] data;

    for (int k = 0; k < S; k++) begin
      if (m_arr_valid[k] !== (arr_last[k] != -1)) begin
        error($sformatf("arrival register of source %0d is %0b", k, m_arr_valid[k]));
      end
      if (m_arr_valid[k] && arr_last[k] != -1) begin
        id    = arr_last[k];
        index = int'(m_arr_index[k*AW+:AW]);
        data  = expected[id].data;
        if (index != next_index[k]) error($sformatf("arrival index %0d of source %0d, expected %0d",
                                                   index, k, next_index[k]));
        next_index[k] = (next_index[k] + 1) % DEPTH;
        if (m_arr_row[k] !== expected[id].need_row)
          error($sformatf("arrival of event %0d: need_row %0b", id, m_arr_row[k]));
        if (k < P && m_arr_handle[k*HDW+:HDW] !== data[`ISL_EV_PH][`ISL_PH_HANDLE])
          error($sformatf("arrival of event %0d: handle differs", id));
        if (k == P && m_arr_handle[k*HDW+:HDW] !== '0) error("trigger-input arrival with a handle");
        entry_id[k][index]   = id;
        expected[id].index   = index;
        set_at[k][index]     = -1;
        clear_at[k][index]   = cycle + 1;
        if (id == full_head_id) begin
          expected[id].row_cycle = 1 << 30;
        end else if (expected[id].need_row) begin
          if (row_ok_bit[k][index]) stale_at_arrival++;
          delay                  = row_delay();
          set_at[k][index]       = cycle + 1 + delay;
          expected[id].row_cycle = cycle + 1 + delay;
        end else if ($urandom % 2 == 0) begin
          set_at[k][index] = cycle + 1 + pick(0, 3);
        end
      end
      arr_last[k] = -1;
    end

    gap = 1'b0;
    foreach (full_released[e]) full_released[e] = 1'b0;
    for (int j = 0; j < S; j++) begin
      rel_pending[j] = m_rel_valid[j];
      if (!m_rel_valid[j]) begin
        gap = 1'b1;
        continue;
      end
      if (gap) error("release slots not packed from slot 0");
      src   = int'(m_rel_source[j*SW+:SW]);
      index = int'(m_rel_index[j*AW+:AW]);
      if (src >= S) begin
        error($sformatf("release of source %0d", src));
        continue;
      end
      rel_id[j] = entry_id[src][index];
      entry_id[src][index] = -1;
      if (phase == PH_FULL && src == FULL_PORT && full_head_id >= 0) begin
        full_occupancy--;
        full_released[index] = 1'b1;
      end else if ($urandom % 2 == 0) begin
        clear_at[src][index] = cycle + 1;
      end
    end

    // row_ok seen in this cycle, a set winning over a clear
    for (int k = 0; k < S; k++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (clear_at[k][e] == cycle) row_ok_bit[k][e] = 1'b0;
        if (set_at[k][e] == cycle) row_ok_bit[k][e] = 1'b1;
        s_row_ok[k*DEPTH+e] = row_ok_bit[k][e];
      end
    end
  endtask

  // =========================================================================
  // Cycle loop
  // =========================================================================
  int            phase_cycle;
  logic [TW-1:0] base_time;
  int            tin_id;
  logic [EW-1:0] ev;
  logic [TW-1:0] r;
  logic [31:0]   value;
  bit            acked;
  int            quiet;

  initial begin
    rst_n          = 1'b0;
    core_time      = 80'd1_000_000 * NS;
    s_ev_valid     = '0;
    s_ev_data      = '0;
    s_tin_valid    = 1'b0;
    s_tin_data     = '0;
    rb_valid       = 1'b0;
    rb_write       = 1'b0;
    rb_addr        = '0;
    rb_wdata       = '0;
    bld_drop_count = {32'd44, 32'd33, 32'd22, 32'd11};
    bld_queue_peak = {3'd4, 3'd3, 3'd2, 3'd1};
    cycle          = 0;
    phase          = PH_ISOLATED;
    phase_cycle    = 0;
    errors         = 0;
    checks         = 0;
    next_id        = 1;
    tin_id         = 0;
    late_expected  = 0;
    wm_count       = 0;
    seen_any       = 1'b0;
    on_time        = 0;
    quiet          = 0;
    foreach (tin_expected[i]) tin_expected[i] = 0;
    foreach (src_last[i]) src_last[i] = '0;
    foreach (arr_last[i]) arr_last[i] = -1;
    foreach (next_index[i]) next_index[i] = 0;
    foreach (rel_pending[i]) rel_pending[i] = 1'b0;
    foreach (rel_id[i]) rel_id[i] = -1;
    foreach (entry_id[k, e]) entry_id[k][e] = -1;
    foreach (set_at[k, e]) set_at[k][e] = -1;
    foreach (clear_at[k, e]) clear_at[k][e] = -1;
    foreach (row_ok_bit[k, e]) row_ok_bit[k][e] = 1'b0;
    s_row_ok         = '0;
    hold_floor       = 0;
    row_events       = 0;
    row_held         = 0;
    young_held       = 0;
    stale_at_arrival = 0;
    row_percent      = 15;
    full_state       = 0;
    full_occupancy   = 0;
    full_head_id     = -1;
    full_rounds      = 0;
    full_refills     = 0;
    foreach (latcomp_set[i]) latcomp_set[i] = 32'd0;
    cfg_latcomp    = '0;
    reorders       = 0;
    lowered_at     = -1000;
    foreach (wait_max_seen[i]) wait_max_seen[i] = 0;
    foreach (late_phase[i]) late_phase[i] = 0;
    foreach (wait_hist[i]) wait_hist[i] = 0;
    for (int p = 0; p < P; p++) begin
      wire_time[p]     = core_time;
      port_last_out[p] = 0;
      port_on[p]       = 1'b0;
    end
    octet_mode  = 0;
    ev_permille = 300;
    len_fixed   = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cycle++;
      phase_cycle++;

      // outputs of this cycle
      check_outputs();
      check_row_side();

      // core time and its history
      core_time      = core_time + CYCLE + (($urandom % 16 == 0) ? 80'd3 : 80'd0);
      ct_hist[cycle] = core_time;

      // latency compensation: raised on one port, then lowered on all
      if (phase == PH_LATCOMP && phase_cycle == 1) latcomp_set = '{32'h0000_E666, 32'h001E_0000, 32'd0, 32'h0005_0000};
      if (phase == PH_LATCOMP && phase_cycle == 4000) latcomp_set[0] = 32'h0032_0000;
      if (phase == PH_LATCOMP && phase_cycle == 8000) begin
        latcomp_set = '{32'd0, 32'd0, 32'd0, 32'h0001_8000};
        lowered_at  = cycle;
      end
      lc_max_hist[cycle] = '0;
      for (int p = 0; p < P; p++) begin
        cfg_latcomp[p*32+:32] = latcomp_set[p];
        if (80'(latcomp_set[p]) > lc_max_hist[cycle]) lc_max_hist[cycle] = 80'(latcomp_set[p]);
      end
      lag_step(cycle);

      // phase changes
      if (phase_cycle == PHASE_CYCLES && phase < PH_DRAIN) begin
        phase       = phase + 1;
        phase_cycle = 0;
        $display("INFO cycle %0d phase %0d", cycle, phase);
        base_time = core_time - TAKE_LAT;
        for (int p = 0; p < P; p++) if (wire_time[p] > base_time) base_time = wire_time[p];
        for (int p = 0; p < P; p++) wire_time[p] = base_time;
        case (phase)
          PH_RANDOM: begin
            octet_mode = 0;
            ev_permille = 500;
            len_fixed = 0;
          end
          PH_BUNCH: begin
            octet_mode = 1;
            ev_permille = 1000;
            len_fixed = 64;
            for (int p = 0; p < P; p++) wire_time[p] = base_time + 80'(p) * 80'd7;
          end
          PH_SILENT: begin
            octet_mode = 1;
            ev_permille = 600;
            len_fixed = 0;
          end
          PH_LATE: begin
            ev_permille = 200;
            len_fixed = 0;
          end
          PH_LATCOMP: begin
            octet_mode = 1;
            ev_permille = 1000;
            len_fixed = 64;
          end
          PH_HOLD: begin
            octet_mode = 0;
            ev_permille = 400;
            len_fixed = 0;
            row_percent = 30;
          end
          default: ;
        endcase
      end

      // port events
      s_ev_valid = '0;
      for (int p = 0; p < P; p++) begin
        bit active;
        active = (phase == PH_RANDOM) || (phase == PH_BUNCH) || (phase == PH_LATCOMP) ||
                 (phase == PH_HOLD) ||
                 (phase == PH_SILENT && p != 2) || (phase == PH_LATE && p != 3);
        if (phase == PH_ISOLATED) active = (p == (phase_cycle / 200) % P) && (phase_cycle % 200 == 0);
        if (active && pend[p].size() < 64 &&
            (phase != PH_ISOLATED || pend[p].size() == 0)) begin
          if (phase == PH_ISOLATED) begin
            ev_permille = 0;
            len_fixed   = 64;
            wire_time[p] = core_time - TAKE_LAT;
            make_mpacket(p);
          end else begin
            while (wire_time[p] < core_time + 80'd20 * NS) make_mpacket(p);
          end
        end

        // one event a cycle, in order, at its take cycle plus ISL_ANL_LAT
        if (pend[p].size() > 0 && pend[p][0].take <= cycle) begin
          ev                          = {$urandom, $urandom, $urandom, $urandom, $urandom,
                                         $urandom, $urandom, $urandom, $urandom, $urandom,
                                         $urandom, $urandom, $urandom, $urandom, $urandom};
          ev[`ISL_EV_TIME]            = pend[p][0].t;
          ev[`ISL_EV_PORT]            = p[1:0];
          ev[`ISL_EV_LATE]            = 1'b0;
          ev[`ISL_EV_WM]              = 1'b0;
          ev[`ISL_EV_TIN]             = 4'd0;
          ev[`ISL_EV_PH][151:120]     = 32'(next_id);
          mark_row(ev, row_percent);
          void'(pend[p].pop_front());
          s_ev_valid[p]               = 1'b1;
          s_ev_data[p*EW+:EW]         = ev;
          register_event(next_id, p, ev, cycle);
          next_id++;
        end
      end

      // an event of port 2 below its previous one, while that one is queued
      if (phase == PH_LATE && !s_ev_valid[2] && src_last[2] > bound_of(cycle) + 80'd2 * CYCLE &&
          phase_cycle % 7 == 0) begin
        ev                   = '0;
        ev[`ISL_EV_TIME]     = src_last[2] - 80'(pick(1, 3000));
        ev[`ISL_EV_PORT]     = 2'd2;
        ev[`ISL_EV_PH][151:120] = 32'(next_id);
        mark_row(ev, 30);
        s_ev_valid[2]        = 1'b1;
        s_ev_data[2*EW+:EW]  = ev;
        register_event(next_id, 2, ev, cycle);
        next_id++;
      end

      // full-queue rounds on one port, the others quiet
      if (phase == PH_FULL && phase_cycle > 300 && !s_ev_valid[FULL_PORT] &&
          pend[FULL_PORT].size() == 0) begin
        bit send;
        send = 1'b0;
        ev   = '0;
        case (full_state)
          0: if (full_occupancy == 0) begin
            mark_row(ev, 100);
            full_head_id = next_id;
            send         = 1'b1;
            full_state   = 1;
          end
          1: if (full_occupancy < DEPTH) begin
            send = 1'b1;
          end else begin
            set_at[FULL_PORT][expected[full_head_id].index] = cycle + 1;
            expected[full_head_id].row_cycle = cycle + 1;
            full_state = 2;
          end
          2: if (full_occupancy < DEPTH) begin
            mark_row(ev, 100);
            if (full_released[next_index[FULL_PORT]]) full_refills++;
            send       = 1'b1;
            full_state = 3;
            full_rounds++;
          end
          default: if (full_occupancy == 0) full_state = 0;
        endcase
        if (send) begin
          ev[`ISL_EV_TIME]                = ct_hist[cycle-1] - 80'd30 * NS;
          ev[`ISL_EV_PORT]                = 2'(FULL_PORT);
          ev[`ISL_EV_PH][151:120]         = 32'(next_id);
          ev[`ISL_EV_PH][`ISL_PH_HANDLE]  = 12'($urandom);
          s_ev_valid[FULL_PORT]           = 1'b1;
          s_ev_data[FULL_PORT*EW+:EW]     = ev;
          register_event(next_id, FULL_PORT, ev, cycle);
          full_occupancy++;
          next_id++;
        end
      end

      // late and future events on port 3 while it is otherwise quiet
      if (phase == PH_LATE && phase_cycle % 97 == 50 && pend[3].size() == 0) begin
        r  = bound_of(cycle);
        ev = '0;
        case ((phase_cycle / 97) % 3)
          0: ev[`ISL_EV_TIME] = r - 80'(pick(1, 400)) * NS;
          1: ev[`ISL_EV_TIME] = r;
          default: ev[`ISL_EV_TIME] = ct_hist[cycle-1] + 80'(pick(1, 1000)) * 80'(pick(1, 70000));
        endcase
        ev[`ISL_EV_PORT]     = 2'd3;
        ev[`ISL_EV_PH][151:120] = 32'(next_id);
        ev[`ISL_EV_PH][`ISL_PH_HANDLE] = 12'($urandom);
        mark_row(ev, 50);
        s_ev_valid[3]        = 1'b1;
        s_ev_data[3*EW+:EW]  = ev;
        register_event(next_id, 3, ev, cycle);
        next_id++;
      end

      // trigger inputs, stamped three cycles back
      s_tin_valid = 1'b0;
      if (phase != PH_ISOLATED && phase != PH_FULL && phase != PH_DRAIN && phase != PH_REGS &&
          ($urandom % 20 == 0)) begin
        ev                   = '0;
        ev[`ISL_EV_TIME]     = ct_hist[cycle-3];
        ev[`ISL_EV_TIN]      = 4'($urandom % 15 + 1);
        ev[`ISL_EV_CMP]      = 16'(tin_id);
        for (int i = 0; i < 4; i++) tin_expected[i] += int'(ev[`ISL_EV_TIN] >> i) & 1;
        s_tin_valid = 1'b1;
        s_tin_data  = ev;
        register_event(TIN_ID_BASE + (tin_id & 16'hFFFF), 4, ev, cycle);
        tin_id++;
      end

      if (phase == PH_DRAIN) begin
        quiet++;
        if (expected.size() == 0 || quiet > 2000) break;
      end
    end

    // =======================================================================
    // Registers
    // =======================================================================
    phase = PH_REGS;
    reg_read(20'h06000, value, acked);
    if (!acked) error("LATE not acknowledged");
    if (value != 32'(late_expected)) error($sformatf("LATE %0d, model %0d", value, late_expected));
    reg_read(20'h06004, value, acked);
    if (!acked || value != 0) error("lane queue drops at line rate");
    for (int p = 0; p < P; p++) begin
      reg_read(20'h06010 + 20'(4 * p), value, acked);
      if (!acked || value == 0 || value > DEPTH) error($sformatf("PEAK%0d %0d", p, value));
      $display("MEASURE lane queue peak port %0d: %0d", p, value);
    end
    reg_read(20'h06020, value, acked);
    if (!acked || value == 0 || value > DEPTH) error("TIN peak");
    $display("MEASURE lane queue peak trigger inputs: %0d", value);
    reg_write(20'h06010, 32'd0);
    reg_read(20'h06010, value, acked);
    if (value != 0) error("PEAK0 not cleared by a write on an empty queue");
    reg_read(20'h06024, value, acked);
    if (value != 32'h04030201) error($sformatf("BLD_PEAK %08x", value));
    for (int p = 0; p < P; p++) begin
      reg_read(20'h06050 + 20'(4 * p), value, acked);
      if (value != 32'(11 * (p + 1))) error("BLD_DROP");
    end
    for (int i = 0; i < 4; i++) begin
      reg_read(20'h06030 + 20'(4 * i), value, acked);
      if (value != 32'(tin_expected[i])) error($sformatf("TIN%0d %0d, model %0d", i, value,
                                                          tin_expected[i]));
    end
    reg_read(20'h06040, value, acked);
    if (value != 32'h0044_0000) error("L_EVT register");
    reg_read(20'h06100, value, acked);
    if (acked) error("an access above 0x060FF was acknowledged");
    reg_read(20'h06FFC, value, acked);
    if (acked) error("an access at 0x06FFC was acknowledged");

    // =======================================================================
    // Summary
    // =======================================================================
    if (expected.size() != 0) error($sformatf("%0d events never left the lane", expected.size()));
    for (int i = 0; i < PH_DRAIN; i++)
      $display("MEASURE phase %0d longest wait %0d cycles, late events %0d", i, wait_max_seen[i],
               late_phase[i]);
    for (int i = 0; i < 8; i++) $display("MEASURE wait %0d cycles: %0d events", i, wait_hist[i]);
    $display("RESULT checks %0d released %0d late %0d tokens %0d on time %0d errors %0d", checks,
             released, late_expected, wm_count, on_time, errors);
    if (checks < 20000) error($sformatf("only %0d checks ran", checks));
    if (late_expected < 50) error("too few late events");
    if (reorders < 50) error($sformatf("only %0d events below their source's previous one", reorders));
    $display("MEASURE frame ends needing a row: %0d, held by row_ok %0d, held by age %0d, stale row_ok at arrival %0d",
             row_events, row_held, young_held, stale_at_arrival);
    if (row_events < 2000) error($sformatf("only %0d frame ends needing a row", row_events));
    if (row_held < 200) error($sformatf("only %0d frame ends held by their row_ok", row_held));
    if (young_held < 20) error($sformatf("only %0d frame ends held in the cycle after arrival", young_held));
    if (stale_at_arrival < 20) error($sformatf("only %0d arrivals saw a stale row_ok", stale_at_arrival));
    $display("MEASURE full-queue rounds %0d, frame ends written into the entry released the cycle before %0d",
             full_rounds, full_refills);
    if (full_refills < 20) error($sformatf("only %0d full queues refilled in the next cycle", full_refills));
    $display("MEASURE events raised to their source's previous time: %0d", reorders);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #5_000_000;
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
