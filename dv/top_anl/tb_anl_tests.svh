// =============================================================================
// tb_anl_tests.svh : tests of the analysis testbench
// =============================================================================

  // ---------------------------------------------------------------------------
  // Model self-test
  // ---------------------------------------------------------------------------
  task automatic test_selftest();
    int failures = isl_frer_selftest() + isl_corr_selftest();
    check(failures == 0, $sformatf("model self-test: %0d failures", failures));
    repeat (10) @(posedge core_clk);
    finish_test(1);
  endtask

  // Frame on a timed grid: slot k of port p at t0 + k x GRID_NS + skew
  real grid_t0;
  real grid_skew[PORTS];

  function automatic int grid_put(int port, int k, mpacket_t m);
    m.at_ns = grid_t0 + real'(k) * GRID_NS + grid_skew[port];
    return queue_job(port, m);
  endfunction

  // ---------------------------------------------------------------------------
  // FRER: wrap, replicas at line rate, losses, reordering, rogue frames,
  // timeouts, four ports back to back and a clear meeting updates
  // ---------------------------------------------------------------------------
  task automatic test_frer();
    int seq[16];
    int phase_a = 1200;
    int phase_b = 560;
    int clear_slot;
    int unsigned value;
    longint unsigned row[FX_FIELDS];
    int analyzed;
    int bad_check;

    bring_up();
    reg_write(`SW_ISL_FRER_GLOBAL_TMO, 30);
    isl_frer_global_tmo(30);
    sid_streams(1, 12, 4'hF);
    reg_write(`SW_ISL_FRER_TIMEOUT_ARG, 10);
    frer_command(`SW_ISL_FRER_CMD_SET_TIMEOUT, 5);
    isl_frer_stream_tmo(5, 10);

    // State after the reset walk, for the report only
    frer_read(100, 0, row);
    $display("INFO %s: unused stream 100 after reset: SEQ %0d TAKE_ANY %0d FILL %0d FRAMES %0d",
             test_name, row[FX_SEQ], row[FX_TAKE_ANY], row[FX_FILL], row[6]);
    for (int s = 1; s <= 12; s++) frer_command(`SW_ISL_FRER_CMD_CLEAR, s);

    foreach (seq[s]) seq[s] = 100 * s;
    seq[1] = 65400;
    grid_t0 = now_ns() + 3000.0;
    grid_skew = '{0.0, 5.0, 10.0, 15.0};

    // Phase A: replicas of streams 1 to 4 on ports 0 and 1, streams 5, 8, 9, 10 on 2 and 3
    for (int k = 0; k < phase_a; k++) begin
      int s = 1 + k % 4;
      int j = k / 4;
      int t = (k % 4 == 0) ? 5 : (k % 4 == 1) ? 8 : 8 + k % 4;
      int n = seq[s];
      bit send0 = 1, send1 = 1;
      mpacket_t m0 = stream_frame(s, n);
      mpacket_t m1 = stream_frame(s, n);
      // losses on both paths, and one on a single path
      if (s == 2 && (j == 50 || j == 51 || j == 52 || j == 120)) begin
        send0 = 0;
        send1 = 0;
      end
      if (s == 2 && j == 80) send0 = 0;
      // reordering on port 0 with port 1 silent, and a rogue frame
      if (s == 3 && j == 60) begin
        m0 = stream_frame(s, n + 1);
        send1 = 0;
      end
      if (s == 3 && j == 61) begin
        m0 = stream_frame(s, n - 1);
        send1 = 0;
      end
      if (s == 3 && j == 150) m0 = stream_frame(s, n + 1000);
      // counted but not analyzed: bad FCS, no R-TAG
      if (s == 4 && j >= 10 && j <= 12) m0.bad_check = 1;
      if (s == 4 && j == 20) m1 = express(64, 1, s, 0, 0, 0);
      if (send0) void'(grid_put(0, k, m0));
      if (send1) void'(grid_put(1, k, m1));
      seq[s]++;
      void'(grid_put(2, k, stream_frame(t, seq[t])));
      void'(grid_put(3, k, stream_frame(t, seq[t])));
      seq[t]++;
    end

    // Phase B: streams 6 and 7 from four ports 3.2 ns apart, replicas and distinct
    // numbers in turn; streams 5 and 8 idle for 15 us
    grid_skew = '{0.0, 3.2, 6.4, 9.6};
    for (int k = phase_a; k < phase_a + phase_b; k++) begin
      int s = 6 + k % 2;
      bit distinct = ((k / 2) % 2) == 1;
      for (int p = 0; p < PORTS; p++)
        void'(grid_put(p, k, stream_frame(s, distinct ? seq[s] + p : seq[s])));
      seq[s] += distinct ? 4 : 1;
    end
    clear_slot = phase_a + phase_b / 2;

    // Phase C: streams 5 and 8 come back, 5 past its own timeout, 8 inside the global one
    grid_skew = '{0.0, 5.0, 10.0, 15.0};
    seq[5] += 500;
    seq[8] += 500;
    for (int k = phase_a + phase_b; k < phase_a + phase_b + 200; k++) begin
      int t = (k % 2 == 0) ? 5 : 8;
      void'(grid_put(2, k, stream_frame(t, seq[t])));
      void'(grid_put(3, k, stream_frame(t, seq[t])));
      seq[t]++;
    end

    start_traffic();

    // CLEAR of stream 7 while its frames arrive from four ports
    wait_until_ns(grid_t0 + real'(clear_slot) * GRID_NS);
    reg_write(`SW_ISL_FRER_CMD, `SW_ISL_FRER_CMD_CLEAR | (7 << 16));
    isl_frer_clear(7, last_write_ack_ns - 140.0, last_write_ack_ns - 40.0);
    do reg_read(`SW_ISL_FRER_STATUS, value); while (value & `SW_ISL_FRER_STATUS_BUSY);
    check((value & `SW_ISL_FRER_STATUS_REFUSED) == 0, $sformatf("CLEAR refused, STATUS %h", value));

    drain_ports(3000.0);
    analyzed = isl_frer_run();
    for (int s = 1; s <= 12; s++) frer_compare(s, 0, "after traffic");

    reg_read(`SW_ISL_FRER_FRAMES, value);
    check(value == analyzed, $sformatf("FRAMES (frame ends analyzed) %0d, model %0d", value, analyzed));
    bad_check = 3;
    reg_read(`SW_ISL_FRER_BAD_CHECK, value);
    check(value == bad_check, $sformatf("BAD_CHECK %0d, sent %0d frames with a bad FCS", value, bad_check));
    reg_read(`SW_ISL_FRER_OVERFLOW, value);
    check(value == 0, $sformatf("OVERFLOW %0d", value));
    reg_read(`SW_ISL_FRER_SKIPPED, value);
    check(value == 0, $sformatf("SKIPPED %0d", value));
    reg_read(`SW_ISL_FRER_PEAK, value);
    $display("MEASURE %s: peak occupancy, event queue %0d, request queue %0d, write-back buffer %0d",
             test_name, value[7:0], value[15:8], value[23:16]);
    $display("MEASURE %s: %0d analyzed frame ends, stream 7 has %0d possible clear positions",
             test_name, analyzed, isl_frer_candidates(7));
    finish_test(40);
  endtask

  // ---------------------------------------------------------------------------
  // Decision latency of every FRER verdict kind, frame ends bunched on four ports
  // ---------------------------------------------------------------------------
  // Sequencer q fires 1 ns after a verdict with bit q, so every firing is late
  // and its edge follows the decision cycle.
  localparam int FT_LOST  = 0;
  localparam int FT_OOO   = 1;
  localparam int FT_ROGUE = 2;

  bit ft_rearm;

  // Arm every sequencer that is neither armed nor owes a firing
  task automatic ft_rearm_loop();
    int unsigned status;
    while (ft_rearm) begin
      repeat (16) @(posedge core_clk);
      reg_read(TRG_STATUS, status);
      if ((~status[3:0] & ~status[7:4] & 4'hF) != 0 && ft_rearm)
        reg_write(TRG_ARM, ~status[3:0] & ~status[7:4] & 4'hF);
    end
  endtask

  task automatic test_frer_trig();
    int rounds = 18;
    int spacing = 150;
    int first = 200;
    int slots;
    int seq[2];
    int inject_slot[$];
    int inject_kind[$];
    int fired[SEQS];
    int caught[SEQS];
    int expected[SEQS];
    real worst[SEQS];
    real total[SEQS];
    real worst_all = 0.0;
    real from_ns;
    real to_ns;
    int triggers[SEQS][$];
    string kind_names[SEQS] = '{"duplicate", "loss", "out of order", "rogue"};
    int unsigned value;
    void'($value$plusargs("rounds=%d", rounds));
    slots = first + rounds * spacing + 50;

    bring_up();
    sid_streams(20, 2, 4'hF);

    // Stream 20 on ports 0 and 1, stream 21 on ports 2 and 3, replicas in every
    // slot, the four frame ends of a slot at one instant. Injections rotate
    // over the pairs and over a loss on both paths, a frame out of order on
    // both paths and a rogue number on one path.
    grid_t0 = now_ns() + 3000.0;
    grid_skew = '{0.0, 0.0, 0.0, 0.0};
    seq = '{100, 30000};
    for (int r = 0; r < rounds; r++) begin
      inject_slot.push_back(first + r * spacing);
      inject_kind.push_back(r % 3);
    end
    for (int k = 0; k < slots; k++)
      for (int pair = 0; pair < 2; pair++) begin
        int n = seq[pair];
        int n_first = n;
        int n_second = n;
        int advance = 1;
        foreach (inject_slot[r])
          if (r % 2 == pair)
            case (inject_kind[r])
              FT_LOST:
                if (k == inject_slot[r] - 127) begin
                  n_first = n + 1;
                  n_second = n + 1;
                  advance = 2;
                end
              FT_OOO:
                if (k == inject_slot[r]) begin
                  n_first = n + 1;
                  n_second = n + 1;
                  advance = 0;
                end else if (k == inject_slot[r] + 1) begin
                  n_first = n;
                  n_second = n;
                  advance = 2;
                end
              default:
                if (k == inject_slot[r]) n_second = n + 5000;
            endcase
        void'(grid_put(2 * pair, k, stream_frame(20 + pair, n_first)));
        void'(grid_put(2 * pair + 1, k, stream_frame(20 + pair, n_second)));
        seq[pair] = n + advance;
      end
    start_traffic();

    // Sequencers armed from before the first injection until after the last
    reg_write(TRG_LAT_MAX, 0);
    wait_until_ns(grid_t0 + real'(first - 100) * GRID_NS);
    from_ns = now_ns() + 200.0;
    ft_rearm = 1;
    fork
      ft_rearm_loop();
    join_none
    wait_until_ns(grid_t0 + real'(slots - 20) * GRID_NS);
    ft_rearm = 0;
    to_ns = now_ns() - 200.0;
    drain_ports(3000.0);
    void'(isl_frer_run());

    // Every firing against a verdict of the model, from the TRIGGER record's
    // event time; the latency is taken from the frame end's time at the pins
    foreach (ring[i])
      if (ring[i].word[0][19:16] == `ISL_REC_TRIGGER)
        triggers[int'(ring[i].word[0][21:20])].push_back(i);
    for (int q = 0; q < SEQS; q++) begin
      fired[q] = 0;
      caught[q] = 0;
      worst[q] = 0.0;
      total[q] = 0.0;
      check(triggers[q].size() == pulse_edge[q].size(),
            $sformatf("sequencer %0d: %0d TRIGGER records, %0d pulses", q, triggers[q].size(),
                      pulse_edge[q].size()));
      for (int k = 0; k < triggers[q].size() && k < pulse_edge[q].size(); k++) begin
        record_t r = ring[triggers[q][k]];
        real event_rtl = real'(r.word[1]) + real'(r.word[0][63:48]) / 65536.0;
        int index = isl_frer_verdict_near(event_rtl, TOL_NS, 1 << q);
        real latency;
        checks++;
        if (index < 0) begin
          error($sformatf("sequencer %0d firing %0d: event at %0.3f ns, the model has no %s verdict there (section 20.2.2)",
                          q, k, event_rtl, kind_names[q]));
          continue;
        end
        latency = pulse_edge[q][k] - PERIOD_NS - isl_frame_time(index);
        fired[q]++;
        if (isl_frame_time(index) >= from_ns && isl_frame_time(index) < to_ns) caught[q]++;
        total[q] += latency;
        if (latency > worst[q]) worst[q] = latency;
        if (latency > worst_all) worst_all = latency;
        check(r.word[3][0] == 1, $sformatf("sequencer %0d firing %0d: TRIGGER record without the late bit at a delay of 1 ns",
                                           q, k));
        check(latency > 0.0 && latency < 100.0,
              $sformatf("MISSED TARGET: sequencer %0d firing %0d, %s verdict of port %0d at %0.3f ns decided %0.2f ns after it, the default delay is 100 ns",
                        q, k, kind_names[q], isl_frame_port(index), isl_frame_time(index), latency));
      end
    end

    // Every loss, reordering and rogue verdict of the armed span fired
    for (int q = 1; q < SEQS; q++) begin
      expected[q] = isl_frer_verdict_count(from_ns, to_ns, 1 << q);
      check(expected[q] >= rounds / 3, $sformatf("stimulus: %0d %s verdicts in the model", expected[q],
                                                kind_names[q]));
      check(caught[q] == expected[q],
            $sformatf("sequencer %0d: %0d firings on the %0d %s verdicts of the armed span", q,
                      caught[q], expected[q], kind_names[q]));
    end
    check(fired[0] >= 100, $sformatf("stimulus: %0d firings on duplicates", fired[0]));
    for (int q = 0; q < SEQS; q++)
      if (fired[q] > 0)
        $display("MEASURE %s: FRER %s verdicts, decision latency from the deciding octet at the pins: worst %0.2f ns, mean %0.2f ns over %0d firings",
                 test_name, kind_names[q], worst[q], total[q] / fired[q], fired[q]);
    reg_read(TRG_LAT_MAX, value);
    $display("MEASURE %s: worst FRER decision latency %0.2f ns over %0d firings, four ports of 64-octet frames with frame ends bunched, LATCOMP 0; LAT_MAX %0d ns",
             test_name, worst_all, fired[0] + fired[1] + fired[2] + fired[3], value);
    check(value < 100, $sformatf("MISSED TARGET: LAT_MAX %0d ns, an event decided 100 ns or more after its time (section 19.2.5)",
                                 value));
    reg_read(TRG_FIRES, value);
    check(value == pulse_edge[0].size() + pulse_edge[1].size() + pulse_edge[2].size() +
                   pulse_edge[3].size(),
          $sformatf("FIRES %0d, %0d pulses", value, pulse_edge[0].size() + pulse_edge[1].size() +
                    pulse_edge[2].size() + pulse_edge[3].size()));
    finish_test(200);
  endtask

  // ---------------------------------------------------------------------------
  // Statistics: snapshot at a PTP time at line rate, then one behind a backward step
  // ---------------------------------------------------------------------------
  // Back-to-back jobs with timed starts, none ending within 5 ns of a key
  real plan_ns[PORTS];

  task automatic plan_mixed(int port, real until_ns, real key0, real key1);
    while (plan_ns[port] < until_ns) begin
      int draw = $urandom_range(0, 99);
      int length = (draw < 50) ? 64 : (draw < 95) ? $urandom_range(65, 1518) : 9216;
      int stream = $urandom_range(1, 80);
      bit with_tag = $urandom_range(0, 9) != 0;
      mpacket_t m = express(length, with_tag, stream, $urandom_range(0, 7), 1,
                            $urandom_range(0, 65535));
      real end_ns = plan_ns[port] + 0.32 * (length - 1);
      if ($urandom_range(0, 19) == 0) m.bad_check = 1;
      if ((end_ns > key0 - 5.0 && end_ns < key0 + 5.0) || (end_ns > key1 - 5.0 && end_ns < key1 + 5.0))
        plan_ns[port] += 16.0;
      m.at_ns = plan_ns[port];
      void'(queue_job(port, m));
      plan_ns[port] += 0.32 * 1.0003 * (length + 20) + 0.33;
    end
  endtask

  task automatic stats_compare(bit snap, string what);
    int bad = 0;
    for (int row = 0; row < 128; row++) begin
      longint unsigned value;
      longint unsigned want = isl_stats_expect(row, snap);
      stats_read(row, snap, value);
      checks++;
      if (value != want) begin
        bad++;
        if (bad <= 12)
          error($sformatf("%s: row %0d (%s) %s %0d, model %0d (section 21.2, 21.4.2)", what, row,
                          row < 64 ? $sformatf("port %0d counter %0d", row / 16, row % 16)
                                   : $sformatf("port %0d class %0d %s", (row - 64) / 16,
                                               ((row - 64) % 16) / 2, row % 2 ? "octets" : "frames"),
                          snap ? "snapshot" : "live", value, want));
      end
    end
    if (bad > 12) error($sformatf("%s: %0d rows differ in all", what, bad));
  endtask

  task automatic stats_arm(longint t_ns);
    reg_write(`SW_ISL_STATS_SNAP_NS, int'(t_ns % 1000000000));
    reg_write(`SW_ISL_STATS_SNAP_SEC_LO, int'(t_ns / 1000000000));
    reg_write(`SW_ISL_STATS_SNAP_SEC_HI, 0);
    reg_write(`SW_ISL_STATS_CMD, `SW_ISL_STATS_CMD_ARM);
  endtask

  task automatic stats_wait_complete(string what);
    int unsigned status;
    real limit = now_ns() + 60000.0;
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_STATS_STATUS, status);
    end while (!(status & `SW_ISL_STATS_ST_COMPLETE) && now_ns() < limit);
    check((status & 32'hF) == 32'hF, $sformatf("%s: STATUS %h, expected ARMED, KEY_VALID, TAKEN, COMPLETE",
                                              what, status));
  endtask

  task automatic test_stats();
    longint t1;
    longint t2;
    longint step_at;
    longint key2;
    longint unsigned key_seen;
    int unsigned value;
    longint offset = -5000;

    bring_up();
    sid_streams(1, 64, 4'hF);
    t1 = longint'(now_ns()) + 40000;
    t2 = t1 + 40000;
    step_at = t2 - 15000;
    key2 = t2 - offset;
    foreach (plan_ns[p]) plan_ns[p] = now_ns() + 3000.0 + 7.0 * p;
    for (int p = 0; p < PORTS; p++) plan_mixed(p, real'(key2) + 3000.0, real'(t1), real'(key2));
    start_traffic();

    // Snapshot at t1, four ports at line rate
    wait_until_ns(real'(t1) - 20000.0);
    stats_arm(t1);
    wait_until_ns(real'(t1) + 500.0);
    stats_wait_complete("first snapshot");
    reg_read64(`SW_ISL_STATS_SNAP_KEY_LO, key_seen);
    check(key_seen == t1, $sformatf("SNAP_KEY %0d, armed at PTP time %0d with offset 0", key_seen, t1));
    isl_stats_key(t1);
    void'(isl_stats_run());
    check(isl_stats_margin_ns() > 3.0, $sformatf("stimulus: an end event %0.2f ns from the key",
                                                isl_stats_margin_ns()));
    stats_compare(1, "snapshot at t1");
    isl_frer_snap_key(t1);
    void'(isl_frer_run());
    for (int s = 1; s <= 8; s++) frer_compare(s, 1, "FRER snapshot at t1", 1);

    // Second snapshot, then a backward step of 5 us before its time
    stats_arm(t2);
    repeat (60) @(posedge core_clk);
    reg_write(`SW_ISL_TB_STEP_NS, int'(step_at % 1000000000));
    reg_write(`SW_ISL_TB_STEP_SEC_LO, int'(step_at / 1000000000));
    reg_write(`SW_ISL_TB_STEP_SEC_HI, 0);
    reg_write(`SW_ISL_TB_STEP_OFFSET_LO, offset[31:0]);
    reg_write(`SW_ISL_TB_STEP_OFFSET_HI, offset[63:32]);
    reg_write(`SW_ISL_TB_COMMAND, 2);
    wait_until_ns(real'(step_at) + 500.0);
    reg_read(`SW_ISL_TB_STATUS, value);
    check(value[1] == 0, $sformatf("step refused, time base STATUS %h", value));
    wait_until_ns(real'(key2) + 500.0);
    stats_wait_complete("snapshot behind the step");
    reg_read64(`SW_ISL_STATS_SNAP_KEY_LO, key_seen);
    check(key_seen == key2, $sformatf("SNAP_KEY %0d after the step, expected T - O' = %0d (section 21.4.1)",
                                      key_seen, key2));
    drain_ports(2000.0);
    isl_stats_key(key2);
    void'(isl_stats_run());
    check(isl_stats_margin_ns() > 3.0, $sformatf("stimulus: an end event %0.2f ns from the key",
                                                isl_stats_margin_ns()));
    stats_compare(1, "snapshot behind the step");
    stats_compare(0, "live after traffic");
    isl_frer_snap_key(key2);
    void'(isl_frer_run());
    for (int s = 1; s <= 8; s++) frer_compare(s, 1, "FRER snapshot behind the step");
    for (int s = 1; s <= 8; s++) frer_compare(s, 0, "FRER live");
    finish_test(300);
  endtask

  // ---------------------------------------------------------------------------
  // Correlator: pair 0 (ports 0 to 1) by stream and sequence, pair 1 (2 to 3) by
  // signature
  // ---------------------------------------------------------------------------
  task automatic corr_check();
    for (int q = 0; q < 2; q++) begin
      int unsigned value;
      longint unsigned wide;
      longint unsigned want;
      for (int k = 0; k < 11; k++) begin
        reg_read(`SW_ISL_CORR_CNT(q, k), value);
        want = isl_corr_expect(q, k);
        check(value == want[31:0], $sformatf("pair %0d %s %0d, model %0d (section 22.2, 22.4)", q,
                                             corr_names[k], value, want));
      end
      reg_read64(`SW_ISL_CORR_STAT_LIVE(q, 0), wide);
      want = isl_corr_expect(q, CX_COUNT);
      check(wide == want, $sformatf("pair %0d COUNT %0d, model %0d (section 22.5)", q, wide, want));
      reg_read64(`SW_ISL_CORR_STAT_LIVE(q, 1), wide);
      want = isl_corr_expect(q, CX_COUNT + 1);
      check(wide + 512 * isl_corr_expect(q, CX_COUNT) >= want &&
            wide <= want + 512 * isl_corr_expect(q, CX_COUNT),
            $sformatf("pair %0d SUM %0d, model %0d, beyond 2 ns a sample (section 22.5)", q, wide, want));
      for (int k = 2; k < 4; k++) begin
        reg_read64(`SW_ISL_CORR_STAT_LIVE(q, k), wide);
        want = isl_corr_expect(q, CX_COUNT + k);
        check(wide + 512 >= want && wide <= want + 512,
              $sformatf("pair %0d %s %0d (%0.2f ns), model %0d (%0.2f ns) (section 22.5)", q,
                        k == 2 ? "MIN" : "MAX", wide, real'(wide) / 256.0, want, real'(want) / 256.0));
      end
      for (int b = 0; b < 1026; b++) begin
        reg_write(`SW_ISL_CORR_HIST_INDEX, b | (q << 16));
        reg_read(`SW_ISL_CORR_HIST_DATA, value);
        want = isl_corr_bin(q, b);
        check(value == want, $sformatf("pair %0d bin %0d holds %0d, model %0d (section 22.5)", q, b,
                                       value, want));
      end
    end
  endtask

  task automatic test_corr();
    int slots = 1800;
    int seq = 0;
    int lost_every = 3;
    int late_at = 900;
    real latency_ns[4] = '{808.0, 1208.0, 1608.0, 2008.0};
    longint step_at;
    longint offset = -3000;
    int unsigned value;

    port_role = '{32'h10, 32'h20, 32'h50, 32'h60};
    bring_up();
    reg_read(`SW_ISL_ROLE_STATUS, value);
    check(value == 3, $sformatf("ROLE_STATUS %h, both pairs expected valid", value));
    for (int q = 0; q < 2; q++) begin
      reg_read(`SW_ISL_CORR_APPLIED(`SW_ISL_CORR_CTRL(q)), value);
      check(value == (1 | (q << 1)), $sformatf("pair %0d applied CTRL %h", q, value));
    end
    sid_streams(1, 16, 4'h3);
    reg_read(`SW_ISL_CORR_STATUS, value);
    check(value[2:0] == 0, $sformatf("correlator STATUS %h after bring-up, walks and initialization expected over (section 22.9)",
                                     value));

    // Ingress at line rate; egress copies 808 to 2,008 ns later (mid-bin of 16 ns bins),
    // rising by block so the egress port keeps its order; every third one lost in the
    // middle block
    grid_t0 = now_ns() + 3000.0;
    grid_skew = '{0.0, 0.0, 11.0, 11.0};
    for (int k = 0; k < slots; k++) begin
      int block = k / 600;
      mpacket_t m = stream_frame(1 + k % 16, seq);
      mpacket_t g = express(64, 0, 0, 0, 0, 0);
      real at = grid_t0 + real'(k) * GRID_NS;
      bit lost = (k >= 600 && k < 1200 && k % lost_every == 0);
      seq++;
      if (k % 97 == 5) m = express(64, 0, 0, 0, 0, 0);
      m.at_ns = at;
      void'(queue_job(0, m));
      g.at_ns = at + grid_skew[2];
      void'(queue_job(2, g));
      if (!lost && k != late_at) begin
        m.at_ns = at + latency_ns[block];
        void'(queue_job(1, m));
        g.at_ns = g.at_ns + latency_ns[block + 1];
        void'(queue_job(3, g));
      end
    end

    // A preempted frame on port 0: start fragment, an express frame, the final fragment;
    // its copy arrives whole on port 1
    begin
      real at = grid_t0 + real'(slots) * GRID_NS + 2500.0;
      mpacket_t whole = stream_frame(3, 40000, 0.0, 300);
      mpacket_t start = whole;
      mpacket_t cont = whole;
      mpacket_t express_frame = stream_frame(4, 40001);
      start.kind = MP_START;
      start.final_fragment = 0;
      start.hi = 120;
      start.at_ns = at;
      express_frame.at_ns = at + 60.0;
      cont.kind = MP_CONT;
      cont.frag = 0;
      cont.lo = 120;
      cont.at_ns = at + 100.0;
      void'(queue_job(0, start));
      void'(queue_job(0, express_frame));
      void'(queue_job(0, cont));
      express_frame.at_ns = at + 1076.0;
      void'(queue_job(1, express_frame));
      whole.at_ns = at + 1176.0;
      void'(queue_job(1, whole));
    end

    // The egress copy of slot late_at comes after the ingress entry expired
    begin
      mpacket_t m = stream_frame(1 + late_at % 16, late_at);
      m.at_ns = grid_t0 + real'(slots) * GRID_NS + 8000.0;
      void'(queue_job(1, m));
    end

    start_traffic();

    // Backward step of 3 us while frames are between ingress and egress
    step_at = longint'(grid_t0 + 500.0 * GRID_NS);
    wait_until_ns(real'(step_at) - 5000.0);
    reg_write(`SW_ISL_TB_STEP_NS, int'(step_at % 1000000000));
    reg_write(`SW_ISL_TB_STEP_SEC_LO, int'(step_at / 1000000000));
    reg_write(`SW_ISL_TB_STEP_SEC_HI, 0);
    reg_write(`SW_ISL_TB_STEP_OFFSET_LO, offset[31:0]);
    reg_write(`SW_ISL_TB_STEP_OFFSET_HI, offset[63:32]);
    reg_write(`SW_ISL_TB_COMMAND, 2);

    drain_ports(12000.0);
    void'(isl_corr_run(now_ns() - 2000.0));
    check(isl_corr_margin_ns() >= 4.0, $sformatf("stimulus: a latency %0.2f ns from a bin edge",
                                                isl_corr_margin_ns()));
    check(isl_corr_ambiguous() == 0, $sformatf("stimulus: %0d expiry decisions within the servo allowance",
                                               isl_corr_ambiguous()));
    check(isl_corr_peak_live() < 512, $sformatf("stimulus: %0d live entries in a lane", isl_corr_peak_live()));
    check(isl_corr_expect(0, CX_COUNT) > 1000 && isl_corr_expect(1, CX_COUNT) > 1000 &&
          isl_corr_expect(0, 5) > 150 && isl_corr_expect(0, 4) > 0,
          "stimulus: the model sees too few samples, timeouts or misses");
    corr_check();
    $display("MEASURE %s: pair 0 %0d samples, %0d timeouts; pair 1 %0d samples; peak live entries of a lane %0d",
             test_name, isl_corr_expect(0, CX_COUNT), isl_corr_expect(0, 5),
             isl_corr_expect(1, CX_COUNT), isl_corr_peak_live());
    finish_test(2000);
  endtask

  // ---------------------------------------------------------------------------
  // Stream table: 4,096 streams on four ports, identified at line rate
  // ---------------------------------------------------------------------------
  task automatic test_sid();
    int streams = 4096;
    int per_port;
    int frames_seen[PORTS];
    int bad = 0;
    int unsigned value;
    void'($value$plusargs("streams=%d", streams));
    per_port = streams;

    bring_up();
    sid_streams(0, streams, 4'hF, 12'h5A5);
    check(isl_sid_live() == 4 * streams, $sformatf("model holds %0d keys", isl_sid_live()));
    $display("MEASURE %s: %0d keys inserted, %0d refused at first and placed after %0d moves",
             test_name, isl_sid_live(), sid_full, sid_moves);

    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < per_port; k++) begin
        int s = (k + 1024 * p) % streams;
        void'(queue_job(p, stream_frame(s, k)));
      end
    start_traffic();
    drain_ports(4000.0);
    repeat (8000) @(posedge core_clk);

    // Every FRAME record: SEQ n of port p is its n-th frame, which carries sequence number n
    foreach (frames_seen[p]) frames_seen[p] = 0;
    foreach (ring[i]) begin
      record_t r = ring[i];
      int port;
      int n;
      int s;
      int handle;
      if (r.word[0][19:16] != `ISL_REC_FRAME) continue;
      port = int'(r.word[0][21:20]);
      n = int'(r.word[2][63:32]);
      frames_seen[port]++;
      s = (n + 1024 * port) % streams;
      handle = s ^ 12'h5A5;
      checks++;
      if (!(r.word[3][28] && r.word[3][27:16] == handle && r.word[3][48] &&
            r.word[3][47:32] == (n & 16'hFFFF))) begin
        bad++;
        if (bad <= 10)
          error($sformatf("port %0d mPacket %0d (stream %0d): word 3 %h, expected HIT with handle %0d and RSEQ %0d (section 6.3)",
                          port, n, s, r.word[3], handle, n));
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      check(frames_seen[p] == per_port, $sformatf("port %0d: %0d FRAME records, %0d frames sent", p,
                                                  frames_seen[p], per_port));
      reg_read(`SW_ISL_SID_MISS(p), value);
      check(value == 0, $sformatf("port %0d: MISS %0d", p, value));
    end
    $display("MEASURE %s: %0d FRAME records checked, %0d without their handle", test_name,
             frames_seen[0] + frames_seen[1] + frames_seen[2] + frames_seen[3], bad);
    finish_test(100);
  endtask

  // ---------------------------------------------------------------------------
  // Stream table: nine keys of one bucket pair, the ninth refused
  // ---------------------------------------------------------------------------
  task automatic test_sid_full();
    bit [32:0] product = 0;
    bit [95:0] base_key = 96'h1234_5678_9ABC_DEF0_1357_9BDF;
    bit [95:0] key[9];
    int unsigned status;
    int unsigned value;
    int rows;

    // Product of the two generators: keys differing by a multiple share both buckets
    for (int i = 0; i <= 16; i++)
      if ((17'h11021 >> i) & 1) product ^= 33'(17'h18005) << i;
    for (int i = 0; i < 9; i++) key[i] = base_key ^ (96'(product) << (7 * i));

    bring_up();
    rows = isl_sid_rows(2, 1, key[0][31:0], key[0][63:32], key[0][95:64]);
    for (int i = 0; i < 9; i++) begin
      check(isl_sid_rows(2, 1, key[i][31:0], key[i][63:32], key[i][95:64]) == rows,
            $sformatf("model: key %0d does not share the bucket pair", i));
      sid_insert(2, 1, key[i][31:0], key[i][63:32], key[i][95:64], 100 + i, 0, status);
      reg_read(`SW_ISL_SID_RES_HASH, value);
      check(value == rows, $sformatf("key %0d: RES_HASH %h, model rows %h (section 15.2.2)", i,
                                     value, rows));
      if (i < 8)
        check(status == (`SW_ISL_SID_STATUS_DONE | `SW_ISL_SID_STATUS_FOUND),
              $sformatf("key %0d: STATUS %h", i, status));
      else
        check(status == (`SW_ISL_SID_STATUS_DONE | `SW_ISL_SID_STATUS_FULL),
              $sformatf("ninth key: STATUS %h, expected DONE and FULL (section 15.4.1)", status));
    end

    // The refused key is absent, a delete makes room, the key then fits
    sid_command(`SW_ISL_SID_CMD_LOOKUP, status);
    check(status == (`SW_ISL_SID_STATUS_DONE | `SW_ISL_SID_STATUS_NOT_FOUND),
          $sformatf("LOOKUP of the refused key: STATUS %h", status));
    sid_param(0, key[3][31:0]);
    sid_param(1, key[3][63:32]);
    sid_param(2, key[3][95:64]);
    sid_command(`SW_ISL_SID_CMD_DELETE, status);
    check(status == (`SW_ISL_SID_STATUS_DONE | `SW_ISL_SID_STATUS_FOUND),
          $sformatf("DELETE: STATUS %h", status));
    reg_read(`SW_ISL_SID_RES_HANDLE, value);
    check(value == 103, $sformatf("DELETE: RES_HANDLE %0d, expected 103", value));
    begin
      int unsigned slot;
      reg_read(`SW_ISL_SID_RES_SLOT, slot);
      isl_sid_write_slot(int'(slot), 0, 2, 1, key[3][31:0], key[3][63:32], key[3][95:64], 103);
    end
    sid_insert(2, 1, key[8][31:0], key[8][63:32], key[8][95:64], 108, 0, status);
    check(status == (`SW_ISL_SID_STATUS_DONE | `SW_ISL_SID_STATUS_FOUND),
          $sformatf("ninth key after the delete: STATUS %h", status));
    finish_test(30);
  endtask

  // ---------------------------------------------------------------------------
  // Shadow settings of a test, taken by the apply of the bring-up
  // ---------------------------------------------------------------------------
  task automatic extra_settings();
    case (test_name)
      "corr":
        for (int q = 0; q < 2; q++) begin
          reg_write(`SW_ISL_CORR_CTRL(q), 1 | (q << 1));
          reg_write(`SW_ISL_CORR_TIMEOUT(q), 4);
          reg_write(`SW_ISL_CORR_HIST_SHIFT(q), 12);
          isl_corr_pair(q, 1, q, 4, 0, 12);
        end
      // Sequencer q: one FRER verdict with bit q on any port, fired 1 ns after it
      "frer_trig":
        for (int q = 0; q < SEQS; q++) begin
          reg_write(`SW_ISL_TRG_MATCH(q, 0), `SW_ISL_TRG_MATCH_CLASS(`SW_ISL_TRG_CLASS_FRER) |
                                             `SW_ISL_TRG_MATCH_PORTS(4'hF) |
                                             `SW_ISL_TRG_MATCH_MASK(1 << q));
          reg_write(`SW_ISL_TRG_COUNT(q, 0), 1);
          reg_write(`SW_ISL_TRG_CTRL(q), `SW_ISL_TRG_CTRL_LAST(0));
          reg_write(`SW_ISL_TRG_DELAY(q), 1);
          reg_write(`SW_ISL_TRG_WIDTH(q), 1);
        end
      "reset_core": reset_settings();
      "reset_port": reset_port_settings();
      "roles":      roles_settings();
      "step_all":   step_settings();
      default: ;
    endcase
  endtask
