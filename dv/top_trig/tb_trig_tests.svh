// =============================================================================
// tb_trig_tests.svh : tests of the trigger testbench
// =============================================================================

  // ---------------------------------------------------------------------------
  // Model self-test
  // ---------------------------------------------------------------------------
  task automatic test_selftest();
    int failures = isl_trig_selftest();
    check(failures == 0, $sformatf("model self-test: %0d failures", failures));
    repeat (10) @(posedge core_clk);
    finish_test(1);
  endtask

  // Worst latency per class over the firings in a span of edge times
  function automatic void latency_stats(real from_ns, real to_ns, string phase, bit enforce);
    real worst[string];
    real sum[string];
    int  count[string];
    foreach (firings[i]) begin
      firing_t f = firings[i];
      string label = seq_label[f.seq];
      real latency = f.edge_ns - PERIOD_NS - f.event_ns;
      if (!f.late || f.edge_ns < from_ns || f.edge_ns >= to_ns) continue;
      if (!worst.exists(label)) begin
        worst[label] = 0.0;
        sum[label] = 0.0;
        count[label] = 0;
      end
      if (latency > worst[label]) worst[label] = latency;
      sum[label] += latency;
      count[label]++;
    end
    foreach (worst[label]) begin
      $display("MEASURE %s: decision latency from the deciding octet at the pins, %s, %s: worst %0.2f ns, mean %0.2f ns over %0d firings",
               test_name, label, phase, worst[label], sum[label] / count[label], count[label]);
      if (enforce)
        check(worst[label] < REQUIRED_NS,
              $sformatf("MISSED TARGET: worst decision latency %0.2f ns for %s (%s), the default delay is %0.0f ns",
                        worst[label], label, phase, REQUIRED_NS));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Markers sent at one instant on four ports at line rate, then FRER verdicts
  // of frame ends bunched on four ports
  // ---------------------------------------------------------------------------
  localparam int ONTIME_STREAMS = 4;

  task automatic test_ontime();
    int rounds = 24;
    int unsigned delays[SEQS] = '{115, 1000, 100, 100};
    int unsigned widths[SEQS] = '{1, 16, 4, 0};
    int prior[SEQS];
    int seq[ONTIME_STREAMS];
    int frer_fires[SEQS];
    void'($value$plusargs("rounds=%d", rounds));
    seq_simple(0, CLASS_CMP, 4'h5, 1 << MARKER_CMP, delays[0], widths[0], ON_TIME, "comparator");
    seq_simple(1, CLASS_CMP, 4'hA, 1 << MARKER_CMP, delays[1], widths[1], ON_TIME, "comparator",
               3);
    seq_simple(2, CLASS_FRER, 4'hF, FV_DUPLICATE, delays[2], widths[2], ON_TIME,
               "FRER duplicate");
    seq_simple(3, CLASS_FRER, 4'hF, FV_LOST | FV_OOO | FV_ROGUE, delays[3], widths[3], ON_TIME,
               "FRER loss, order, rogue");
    bring_up();
    stream_setup(1, ONTIME_STREAMS);
    foreach (seq[s]) seq[s] = 1000 * s;
    start_traffic(4'hF);
    wait_ns(2000.0);
    for (int r = 0; r < rounds; r++) begin
      bit [SEQS-1:0] which = 0;
      int id[PORTS];
      real at;
      real last = 0.0;
      int s = r % ONTIME_STREAMS;
      if (r == rounds / 2) mixed_lengths = 1;
      for (int q = 0; q < SEQS; q++) begin
        prior[q] = pulses[q].size();
        if (!armed[q]) which[q] = 1;
      end
      if (which != 0) arm(which);
      wait_ns(400.0);

      // Markers on four ports at one instant, then four frame ends of stream
      // s bunched: replicas on ports 0 and 1, on port 2 a number ahead or
      // behind, on port 3 a rogue number in every other round
      at = now_ns() + 300.0;
      for (int p = 0; p < PORTS; p++) id[p] = send_marker(p, 64, at);
      begin
        mpacket_t m[PORTS];
        int n = seq[s];
        m[0] = stream_mpacket(1 + s, n);
        m[1] = stream_mpacket(1 + s, n);
        m[2] = stream_mpacket(1 + s, (r % 4 < 2) ? n + 2 : n - 3);
        m[3] = stream_mpacket(1 + s, (r % 2 == 0) ? n + 4000 : n + 1);
        // Ends about 1 ns apart in port order, so the lane order of the
        // replicas does not rest on the servo error
        for (int p = 0; p < PORTS; p++) begin
          m[p].at_ns = at + 400.0 + 0.96 * p;
          void'(queue_special(p, m[p]));
        end
        seq[s] = n + 3;
      end
      for (int p = 0; p < PORTS; p++) begin
        wait_special(id[p]);
        if (special_time[id[p]] > last) last = special_time[id[p]];
      end
      wait_until_ns(last + 1700.0);
      for (int q = 0; q < SEQS; q++)
        if (pulses[q].size() > prior[q]) begin
          while (trig_out[q] === 1'b1) @(posedge core_clk);
          armed[q] = 0;
        end
    end
    mixed_lengths = 0;
    settle_and_check(1);
    foreach (frer_fires[q]) frer_fires[q] = 0;
    foreach (firings[i]) if (firings[i].verdict != 0) frer_fires[firings[i].seq]++;
    check(frer_fires[2] >= rounds / 2 && frer_fires[3] >= rounds / 2,
          $sformatf("stimulus: FRER stages fired %0d and %0d times in %0d rounds", frer_fires[2],
                    frer_fires[3], rounds));
    $display("MEASURE %s: %0d firings on FRER duplicates and %0d on losses, reordering or rogue frames, each checked to its cycle",
             test_name, frer_fires[2], frer_fires[3]);
  endtask

  // ---------------------------------------------------------------------------
  // Decision latency of every class at full load, every firing late (DELAY 0)
  // ---------------------------------------------------------------------------
  real mixed_from_ns;

  task automatic latency_loop(int q, int rounds);
    for (int r = 0; r < rounds; r++) begin
      int prior = pulses[q].size();
      int port;
      int id;
      if (q == 0 && r == rounds / 2) begin
        mixed_lengths = 1;
        mixed_from_ns = now_ns();
      end
      if (q == 2) begin
        // Arm well clear of the closed window, which every frame there decides on
        while (gate_phase(now_ns()) < 300.0 || gate_phase(now_ns()) > 900.0) @(posedge core_clk);
        arm(1 << q);
        wait_pulse(q, prior, 40000.0);
        continue;
      end
      arm(1 << q);
      wait_ns(300.0 + real'($urandom_range(0, 200)));
      case (q)
        0: id = send_marker($urandom_range(0, PORTS - 1));
        1: begin
          port = $urandom_range(0, 2);
          if (port == 2) port = 3;
          id = send_start_open(port);
        end
        default: begin
          int length = $urandom_range(64, 1518);
          id = send_code_error($urandom_range(0, PORTS - 1), length,
                               $urandom_range(0, length - 5));
        end
      endcase
      wait_special(id);
      wait_pulse(q, prior, 40000.0);
    end
  endtask

  task automatic test_latency();
    int rounds = 40;
    void'($value$plusargs("rounds=%d", rounds));
    seq_simple(0, CLASS_CMP, 4'hF, 1 << MARKER_CMP, 0, 1, LATE, "comparator");
    seq_simple(1, CLASS_PRE, 4'hB, PK_START_OPEN, 0, 1, LATE, "preemption");
    seq_simple(2, CLASS_GATE, 4'h4, GK_CLOSED, 0, 1, LATE, "gate");
    seq_simple(3, CLASS_ERR, 4'hF, ERR_CODE, 0, 1, LATE, "code error");
    bring_up();
    gate_setup(2, 2000.0, 1400.0);
    start_traffic(4'hF);
    mixed_from_ns = 1.0e12;
    fork
      latency_loop(0, rounds);
      latency_loop(1, rounds);
      latency_loop(2, rounds);
      latency_loop(3, rounds);
    join
    mixed_lengths = 0;
    settle_and_check(1);
    latency_stats(0.0, mixed_from_ns, "64-octet frames, a decision in every entry", 1);
    latency_stats(mixed_from_ns, 1.0e12, "64 to 9,216-octet frames", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Decisions inside long frames
  // ---------------------------------------------------------------------------
  task automatic test_midframe();
    int rounds = 3;
    void'($value$plusargs("rounds=%d", rounds));
    bunch_cmps = 0;
    seq_simple(0, CLASS_CMP, 4'h4, 1 << CMP_15, 100, 1, ON_TIME, "comparator at 15");
    seq_simple(1, CLASS_CMP, 4'h4, 1 << CMP_400, 100, 1, ON_TIME, "comparator at 400");
    seq_simple(2, CLASS_ERR, 4'h1, ERR_CODE, 100, 1, ON_TIME, "code error at 1000");
    seq_simple(3, CLASS_ERR, 4'h1, ERR_CHK_BAD, 100, 1, ON_TIME, "end of 9216");
    bring_up();
    start_traffic(4'hF);
    wait_ns(2000.0);
    for (int r = 0; r < rounds; r++) begin
      int prior[SEQS];
      mpacket_t m;
      int id_long;
      int id_cmp;
      for (int q = 0; q < SEQS; q++) prior[q] = pulses[q].size();
      arm(4'hF);
      wait_ns(300.0);
      id_long = send_code_error(0, 9216, 1000);
      m = express(1000);
      put_field(m.frame, 12, VALUE_15);
      put_field(m.frame, 397, VALUE_400);
      id_cmp = queue_special(2, m);
      wait_special(id_long);
      wait_special(id_cmp);
      for (int q = 0; q < SEQS; q++) wait_pulse(q, prior[q], 40000.0);
    end
    settle_and_check(1);
  endtask

  // ---------------------------------------------------------------------------
  // Windows and timers with every port idle
  // ---------------------------------------------------------------------------
  task automatic check_state(int q, int want, string what);
    int unsigned value;
    int model;
    reg_read(seq_reg(q, QR_STATE), value);
    model = isl_trig_stage_at(q, now_ns() - 200.0);
    check((value & 8'h17) == want, $sformatf("sequencer %0d %s: STATE %h, expected %h", q, what,
                                             value, want));
    check(model == want, $sformatf("sequencer %0d %s: model stage %h, expected %h", q, what,
                                   model, want));
  endtask

  task automatic window_round(real second_after_ns, int expected_stage);
    int id;
    real first;
    arm(1);
    wait_ns(300.0);
    id = send_marker(0);
    wait_special(id);
    first = special_time[id];
    wait_until_ns(first + 1000.0);
    check_state(0, 8'h11, "inside its window");
    wait_until_ns(first + second_after_ns - 300.0);
    id = send_marker(1, 64, first + second_after_ns);
    wait_special(id);
    wait_ns(2000.0);
    if (expected_stage >= 0) check_state(0, expected_stage, "after the second marker");
  endtask

  task automatic test_window();
    seq_simple(0, CLASS_CMP, 4'h1, 1 << MARKER_CMP, 100, 1, ON_TIME, "window");
    stage_match[0][1] = match_word(CLASS_CMP, 4'h2, 1 << MARKER_CMP);
    stage_time[0][1]  = 2000;
    stage_sctrl[0][1] = MODE_WINDOW | (3 << 4);
    stage_match[0][3] = match_word(CLASS_CMP, 4'h8, 1 << MARKER_CMP);
    seq_ctrl[0] = 1;
    seq_simple(1, CLASS_CMP, 4'h4, 1 << MARKER_CMP, 100, 1, ON_TIME, "timer");
    stage_match[1][1] = match_word(CLASS_CMP, 4'h8, 1 << MARKER_CMP);
    stage_time[1][1]  = 1000;
    stage_sctrl[1][1] = MODE_TIMER;
    seq_ctrl[1] = 1;
    bring_up();
    start_traffic(4'h0);
    wait_ns(2000.0);

    // Expiry by tokens alone, then an event judged against the jump stage
    begin
      int id;
      real first;
      arm(1);
      wait_ns(300.0);
      id = send_marker(0);
      wait_special(id);
      first = special_time[id];
      if (verbose) begin
        int unsigned value;
        do begin
          reg_read(seq_reg(0, QR_STATE), value);
          $display("INFO STATE %h at %0.1f ns after the first marker", value, now_ns() - first);
        end while (value[2:0] != 3 && now_ns() < first + 3000.0);
      end
      wait_until_ns(first + 1000.0);
      check_state(0, 8'h11, "inside its window, ports idle");
      wait_until_ns(first + 2000.0 + 400.0);
      check_state(0, 8'h13, "past its window, ports idle");
      id = send_marker(1);
      wait_special(id);
      wait_ns(1500.0);
      check_state(0, 8'h13, "after an event of the expired stage");
    end

    // Inside the window, just inside and just past its end
    window_round(1500.0, -1);
    wait_ns(1000.0);
    window_round(1997.0, -1);
    wait_ns(1000.0);
    window_round(2003.0, 8'h13);

    // Timer: an event before its end is ignored, one after it completes
    begin
      int id;
      int prior = pulses[1].size();
      real first;
      arm(2);
      wait_ns(300.0);
      id = send_marker(2);
      wait_special(id);
      first = special_time[id];
      id = send_marker(3, 64, first + 500.0);
      wait_special(id);
      wait_ns(600.0);
      check(pulses[1].size() == prior, "timer stage completed by an event before its end");
      id = send_marker(3, 64, first + 1500.0);
      wait_special(id);
      wait_pulse(1, prior);
    end
    settle_and_check(1);
  endtask

  // ---------------------------------------------------------------------------
  // Trigger inputs under load
  // ---------------------------------------------------------------------------
  task automatic test_tin();
    int rounds = 20;
    int alternative = 0;
    int exact = 0;
    void'($value$plusargs("rounds=%d", rounds));
    seq_simple(0, CLASS_TIN, 4'h0, 4'h1, 100, 1, ON_TIME, "trigger input 0");
    seq_simple(1, CLASS_TIN, 4'h0, 4'h2, 0, 1, LATENCY, "trigger input");
    seq_simple(2, CLASS_TIN, 4'h0, 4'hC, 333, 2, ON_TIME, "trigger inputs 2 and 3");
    seq_simple(3, CLASS_CMP, 4'hF, 1 << MARKER_CMP, 100, 1, ON_TIME, "comparator");
    bring_up();
    start_traffic(4'hF);
    wait_ns(2000.0);
    for (int r = 0; r < rounds; r++) begin
      int prior[SEQS];
      int id;
      for (int q = 0; q < SEQS; q++) prior[q] = pulses[q].size();
      arm(4'hF);
      wait_ns(300.0 + real'($urandom_range(0, 100)));
      fork
        tin_pulse(4'h1);
        begin
          repeat ($urandom_range(0, 3)) @(posedge core_clk);
          tin_pulse(4'h2);
        end
        begin
          repeat ($urandom_range(0, 5)) @(posedge core_clk);
          tin_pulse($urandom_range(0, 1) ? 4'h4 : 4'h8);
        end
      join
      id = send_marker($urandom_range(0, PORTS - 1));
      wait_special(id);
      for (int q = 0; q < SEQS; q++) wait_pulse(q, prior[q]);
    end
    settle_and_check(1);

    // Resolution of the stamps, from the TRIGGER records
    foreach (ring[i])
      if (record_type(ring[i]) == `ISL_REC_TRIGGER && ring[i].word[0][21:20] != 3) begin
        real t = record_mono(ring[i]);
        bit found = 0;
        foreach (tin_time[k])
          if (t > tin_time[k] - TOL_NS && t < tin_time[k] + TOL_NS) begin
            exact++;
            found = 1;
          end else if (t > tin_time[k] + PERIOD_NS - TOL_NS && t < tin_time[k] + PERIOD_NS + TOL_NS) begin
            alternative++;
            found = 1;
          end
        check(found, $sformatf("trigger input stamp %0.3f ns is no cycle start next to an edge", t));
      end
    $display("MEASURE tin: %0d stamps at the start of the cycle holding the edge, %0d one cycle later",
             exact, alternative);
    for (int i = 0; i < 4; i++) begin
      int unsigned value;
      reg_read(TIN_COUNT0 + 4 * i, value);
      check(value == tin_pulses[i], $sformatf("TIN_COUNT%0d %0d, edges %0d", i, value, tin_pulses[i]));
    end
    latency_stats(0.0, 1.0e12, "four ports at line rate", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Delays below the decision latency, and one firing per arm
  // ---------------------------------------------------------------------------
  task automatic test_late();
    int rounds = 6;
    int unsigned value;
    int unsigned delays[SEQS] = '{0, 40, 70, 100};
    for (int q = 0; q < SEQS; q++)
      seq_simple(q, CLASS_CMP, 1 << q, 1 << MARKER_CMP, delays[q], 1, (q == 3) ? ON_TIME : LATE,
                 $sformatf("comparator, DELAY %0d", delays[q]));
    bring_up();
    start_traffic(4'h0);
    wait_ns(2000.0);
    for (int r = 0; r <= rounds; r++) begin
      int prior[SEQS];
      int id[PORTS];
      for (int q = 0; q < SEQS; q++) prior[q] = pulses[q].size();
      if (r < rounds) arm(4'hF);
      wait_ns(300.0);
      for (int p = 0; p < PORTS; p++) id[p] = send_marker(p, 64, now_ns() + 200.0);
      for (int p = 0; p < PORTS; p++) wait_special(id[p]);
      if (r < rounds) for (int q = 0; q < SEQS; q++) wait_pulse(q, prior[q]);
      else wait_ns(2000.0);

      // A second marker without a new arm fires nothing
      for (int p = 0; p < PORTS; p++) id[p] = send_marker(p);
      for (int p = 0; p < PORTS; p++) wait_special(id[p]);
      wait_ns(1000.0);
      for (int q = 0; q < SEQS; q++)
        check(pulses[q].size() == prior[q] + ((r < rounds) ? 1 : 0),
              $sformatf("sequencer %0d: %0d pulses in round %0d", q, pulses[q].size() - prior[q], r));
    end
    settle_and_check(1);

    // Registers of the last firing of each sequencer
    for (int q = 0; q < SEQS; q++) begin
      int unsigned lo;
      int unsigned frac;
      int unsigned fire;
      real model = -1.0;
      foreach (firings[i]) if (firings[i].seq == q) model = firings[i].event_ns;
      reg_read(seq_reg(q, QR_EVENT_LO), lo);
      reg_read(seq_reg(q, QR_FIRE_LO), fire);
      reg_read(seq_reg(q, QR_FIRE_FRAC), frac);
      check(real'(lo) + real'(frac[15:0]) / 65536.0 > model - TOL_NS &&
            real'(lo) + real'(frac[15:0]) / 65536.0 < model + TOL_NS,
            $sformatf("sequencer %0d: EVENT %0d.%04h, model %0.3f ns", q, lo, frac[15:0], model));
      check(fire == lo + delays[q], $sformatf("sequencer %0d: FIRE %0d, EVENT %0d", q, fire, lo));
      check(frac[16] == (q != 3), $sformatf("sequencer %0d: FIRE_FRAC late bit %0d", q, frac[16]));
    end
    reg_read(TRG_STATUS, value);
    check(value == 0, $sformatf("STATUS %h after the last firing", value));
  endtask

  // ---------------------------------------------------------------------------
  // Steps of PTP time between two stage events
  // ---------------------------------------------------------------------------
  task automatic schedule_step(real at_mono_ns, longint offset_ns, longint old_offset_ns);
    longint ptp = longint'(at_mono_ns) + old_offset_ns;
    int unsigned value;
    reg_write(`SW_ISL_TB_STEP_NS, ptp % 1000000000);
    reg_write(`SW_ISL_TB_STEP_SEC_LO, ptp / 1000000000);
    reg_write(`SW_ISL_TB_STEP_SEC_HI, 0);
    reg_write(`SW_ISL_TB_STEP_OFFSET_LO, offset_ns[31:0]);
    reg_write(`SW_ISL_TB_STEP_OFFSET_HI, offset_ns[63:32]);
    reg_write(`SW_ISL_TB_COMMAND, `SW_ISL_TB_COMMAND_STEP);
    reg_read(`SW_ISL_TB_STATUS, value);
    check(!(value & `SW_ISL_TB_STATUS_REFUSED), $sformatf("step refused, STATUS %h", value));
  endtask

  task automatic test_step();
    int steps = 0;
    seq_simple(0, CLASS_CMP, 4'h1, 1 << MARKER_CMP, 100, 1, ON_TIME, "window across a step");
    stage_match[0][1] = match_word(CLASS_CMP, 4'h2, 1 << MARKER_CMP);
    stage_time[0][1]  = 20000;
    stage_sctrl[0][1] = MODE_WINDOW | (7 << 4);
    seq_ctrl[0] = 1;
    seq_simple(1, CLASS_CMP, 4'h4, 1 << MARKER_CMP, 100, 1, ON_TIME, "timer across a step");
    stage_match[1][1] = match_word(CLASS_CMP, 4'h8, 1 << MARKER_CMP);
    stage_time[1][1]  = 5000;
    stage_sctrl[1][1] = MODE_TIMER;
    seq_ctrl[1] = 1;
    epoch_offset[1] = 40000;
    epoch_offset[2] = 0;
    bring_up();
    start_traffic(4'h3);
    wait_ns(2000.0);

    // Forward step: in PTP time the second event would lie past the window
    begin
      int id;
      int prior = pulses[0].size();
      real first;
      arm(1);
      wait_ns(300.0);
      id = send_marker(0);
      wait_special(id);
      first = special_time[id];
      schedule_step(first + 3000.0, 40000, 0);
      id = send_marker(1, 64, first + 8000.0);
      wait_special(id);
      wait_pulse(0, prior);
    end

    // Backward step: in PTP time the second event would lie before the timer end
    begin
      int id;
      int prior = pulses[1].size();
      real first;
      wait_ns(3000.0);
      arm(2);
      wait_ns(300.0);
      id = send_marker(2);
      wait_special(id);
      first = special_time[id];
      schedule_step(first + 2000.0, -40000, 40000);
      id = send_marker(3, 64, first + 6000.0);
      wait_special(id);
      wait_pulse(1, prior);
    end
    settle_and_check(1);
    foreach (ring[i]) if (record_type(ring[i]) == `ISL_REC_STEP) steps++;
    check(steps == 2, $sformatf("%0d time-step markers in the ring", steps));
  endtask

  // ---------------------------------------------------------------------------
  // Gate lists, FRER streams and armed sequencers across a backward step
  // ---------------------------------------------------------------------------
  // Sequencer 0 fires on a closed gate of port 2 or 3, 1 on a FRER rogue or
  // out-of-order frame, 2 on a FRER duplicate once a 4 us timer from a marker
  // has run, 3 on a second marker within a 4 us window. The markers and the
  // timer straddle a step of -3 us, which moves the gates' phase by 1 us, so
  // a sequencer that judged PTP time would fire differently.
  localparam longint STEP_GATE_OFFSET = -3000;

  task automatic step_gate_arm(bit [SEQS-1:0] which);
    // Arm while the gates stay open for a while, so no closed-gate event lies
    // in the arm's uncertain span
    while (gate_phase(now_ns()) < 300.0 || gate_phase(now_ns()) > 900.0 ||
           (now_ns() > gate_step_at_ns - 400.0 && now_ns() < gate_step_at_ns + 400.0))
      @(posedge core_clk);
    arm(which);
  endtask

  task automatic test_step_gate();
    int rounds = 14;
    int seq = 7000;
    int steps = 0;
    int gate_fires = 0;
    int frer_fires = 0;
    real step_at;
    real request_ns;
    real marker_at;
    int id;
    int prior[SEQS];
    int after_step[PORTS];
    void'($value$plusargs("rounds=%d", rounds));
    seq_simple(0, CLASS_GATE, 4'hC, GK_CLOSED, 100, 1, ON_TIME, "closed gate");
    seq_simple(1, CLASS_FRER, 4'hF, FV_OOO | FV_ROGUE, 100, 2, ON_TIME, "FRER order, rogue");
    seq_simple(2, CLASS_CMP, 4'h1, 1 << MARKER_CMP, 100, 1, ON_TIME, "FRER after a timer");
    stage_match[2][1] = match_word(CLASS_FRER, 4'hF, FV_DUPLICATE);
    stage_time[2][1]  = 4000;
    stage_sctrl[2][1] = MODE_TIMER;
    seq_ctrl[2] = 1;
    seq_simple(3, CLASS_CMP, 4'h4, 1 << MARKER_CMP, 100, 1, ON_TIME, "window across the step");
    stage_match[3][1] = match_word(CLASS_CMP, 4'h8, 1 << MARKER_CMP);
    stage_time[3][1]  = 4000;
    stage_sctrl[3][1] = MODE_WINDOW | (7 << 4);
    seq_ctrl[3] = 1;
    epoch_offset[1] = STEP_GATE_OFFSET;
    bring_up();
    stream_setup(1, 1);
    gate_setup(2, 2000.0, 1400.0, 4'b1000);
    start_traffic(4'hF);

    // Step where the phase is 200 ns, after it 1,200 ns: both open, but the
    // gates close 1 us earlier than the old phase would give
    step_at = gate_anchor_ns + 2000.0 * $ceil((now_ns() + 16000.0 - gate_anchor_ns) / 2000.0) +
              200.0;
    request_ns = now_ns();
    schedule_step(step_at, STEP_GATE_OFFSET, 0);
    isl_trig_step(step_at, real'(STEP_GATE_OFFSET));
    isl_rec_gate_step(step_at, real'(STEP_GATE_OFFSET), request_ns);
    gate_step_at_ns = step_at;
    gate_step_offset_ns = real'(STEP_GATE_OFFSET);

    // Rounds of bunched stream frames from before the step to after it
    id = 0;
    for (int r = 0; r < rounds; r++) begin
      bit [SEQS-1:0] which = 0;
      real at;
      int n = seq;
      mpacket_t m[PORTS];
      for (int q = 0; q < 2; q++) begin
        if (armed[q] && pulses[q].size() > prior[q]) armed[q] = 0;
        if (!armed[q]) begin
          which[q] = 1;
          prior[q] = pulses[q].size();
        end
      end
      if (id == 0 && now_ns() > step_at - 5000.0) which[3:2] = 2'b11;
      if (which != 0) step_gate_arm(which);
      if (id == 0 && which[2]) begin
        marker_at = step_at - 1000.0;
        check(now_ns() < marker_at - 500.0, "stimulus: the markers ahead of the step are late");
        void'(send_marker(0, 64, marker_at));
        void'(send_marker(2, 64, marker_at + 1.0));
        id = send_marker(3, 64, marker_at + 5000.0);
      end
      wait_ns(300.0);
      at = now_ns() + 300.0;
      m[0] = stream_mpacket(1, n);
      m[1] = stream_mpacket(1, n);
      m[2] = stream_mpacket(1, (r % 4 < 2) ? n + 2 : n - 3);
      m[3] = stream_mpacket(1, (r % 2 == 0) ? n + 4000 : n + 1);
      for (int p = 0; p < PORTS; p++) begin
        m[p].at_ns = at + 0.96 * p;
        void'(queue_special(p, m[p]));
      end
      seq = n + 3;
      wait_ns(1400.0);
    end
    check(id != 0, "stimulus: the rounds ended before the markers of the step");
    if (id != 0) wait_special(id);
    settle_and_check(1);
    foreach (ring[i]) if (record_type(ring[i]) == `ISL_REC_STEP) steps++;
    check(steps == 1, $sformatf("%0d time-step markers in the ring", steps));
    foreach (firings[i]) begin
      if (firings[i].seq == 0) gate_fires++;
      if (firings[i].verdict != 0) frer_fires++;
    end
    check(gate_fires >= rounds / 2 && frer_fires >= rounds / 2,
          $sformatf("stimulus: %0d closed-gate and %0d FRER firings in %0d rounds", gate_fires,
                    frer_fires, rounds));
    check(pulses[2].size() == 1 && pulses[3].size() == 0,
          $sformatf("stimulus: the timer sequencer fired %0d times, the window sequencer %0d times",
                    pulses[2].size(), pulses[3].size()));

    // Gate bits of every record, and closed and guard cases on both gated
    // ports after the step
    check_gate_bits();
    foreach (ring[i])
      if (record_type(ring[i]) == `ISL_REC_FRAME && record_mono(ring[i]) > step_at + 100.0)
        after_step[ring[i].word[0][21:20]]++;
    for (int p = 2; p < PORTS; p++)
      check(gate_closed_seen[p] > 0 && gate_guard_seen[p] > 0 && after_step[p] > 100,
            $sformatf("stimulus: port %0d has %0d closed and %0d guard records, %0d after the step",
                      p, gate_closed_seen[p], gate_guard_seen[p], after_step[p]));
    $display("MEASURE %s: %0d closed-gate and %0d FRER firings around a step of %0d ns at %0.1f ns",
             test_name, gate_fires, frer_fires, STEP_GATE_OFFSET, step_at);
  endtask

  // ---------------------------------------------------------------------------
  // Triggered stop
  // ---------------------------------------------------------------------------
  task automatic test_stop(bit axi_error);
    int counts[$] = '{0, 1, 2, 3, 5, 8, 13, 21, 30, 34, 37, 39, 40, 41, 42, 43, 44, 45, 46, 47,
                      48, 50, 55, 60};
    real marker_at[$];
    int crossings = 0;
    int stops_checked = 0;
    int restart_markers = 0;
    capture_mode = `SW_ISL_CAPTURE_MODE_TRIGGERED;
    if (axi_error) counts = '{3, 21, 40, 44, 60};
    seq_simple(0, CLASS_CMP, 4'h1, 1 << MARKER_CMP, 100, 1, ON_TIME, "stop");
    seq_ctrl[0] = CTRL_STOP;
    bring_up();
    start_traffic(4'hF);
    wait_ns(2000.0);
    foreach (counts[k]) begin
      int prior = pulses[0].size();
      int id;
      reg_write(TRG_POST, counts[k]);
      reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN | (capture_mode << 4));
      wait_ns(1500.0 + real'($urandom_range(0, 400)));
      arm(1);
      wait_ns(300.0);
      if (axi_error) u_mem.error_burst = u_mem.bursts_by_id[0] + 1;
      id = send_marker(0);
      wait_special(id);
      marker_at.push_back(special_time[id]);
      wait_pulse(0, prior);
      wait_ns(4000.0);
      reg_write(`SW_ISL_CAPTURE_CTRL, capture_mode << 4);
      wait_ns(2000.0);
      if (axi_error) while (restarts < k + 1 && now_ns() < marker_at[k] + 60000.0) wait_ns(500.0);
    end
    reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN | (capture_mode << 4));
    wait_ns(2000.0);
    settle_and_check(!axi_error);

    // Each stop: TRIGGER, exactly POST_COUNT lane records, STOPPED, then the
    // stopped marker as the first record after capture is enabled again
    foreach (ring[i]) begin
      record_t r = ring[i];
      int k = -1;
      int counted = 0;
      int j;
      real t;
      if (record_type(r) != `ISL_REC_TRIGGER || !r.word[3][1]) continue;
      t = record_mono(r);
      foreach (marker_at[m]) if (t >= marker_at[m] - 1.0 && t < marker_at[m] + 20.0) k = m;
      if (k < 0) begin
        error($sformatf("stop TRIGGER at %0.3f ns matches no marker", t));
        continue;
      end
      for (j = i + 1; j < ring.size(); j++) begin
        if (record_type(ring[j]) == `ISL_REC_STOPPED) break;
        if (lane_record(ring[j])) counted++;
      end
      if (j == ring.size()) begin
        error($sformatf("stop %0d (POST_COUNT %0d): no STOPPED record", k, counts[k]));
        continue;
      end
      if (ring[j].session != r.session) continue;
      stops_checked++;
      check(counted == counts[k], $sformatf("stop %0d: %0d lane records between TRIGGER and STOPPED, POST_COUNT %0d",
                                            k, counted, counts[k]));
      check(ring[j].word[2][31:0] == counts[k], $sformatf("stop %0d: STOPPED word 2 %0d", k,
                                                          ring[j].word[2][31:0]));
      check(ring[j].word[3] == r.word[1], $sformatf("stop %0d: STOPPED word 3 %0d, trigger event %0d",
                                                    k, ring[j].word[3], r.word[1]));
      check(ring[j].word[0][21:20] == 0, "STOPPED PORT is not the sequencer");
      begin
        record_t last = r;
        for (int n = j - 1; n > i; n--) if (lane_record(ring[n])) begin
          last = ring[n];
          break;
        end
        check(ring[j].word[1] == last.word[1] && ring[j].word[0][63:48] == last.word[0][63:48],
              $sformatf("stop %0d: STOPPED time %0d, last counted record %0d", k, ring[j].word[1],
                        last.word[1]));
      end
      check(ring[j].last_in_buffer && ring[j].close_flags[1],
            $sformatf("stop %0d: STOPPED not the last record of a buffer closed by the stop (flags %h)",
                      k, ring[j].close_flags));
      if (r.buffer != ring[j].buffer) crossings++;
      if (j + 1 < ring.size() && ring[j+1].session == r.session) begin
        check(record_type(ring[j+1]) == `ISL_REC_DROP && ring[j+1].word[0][31:28] == `ISL_DROP_STOPPED &&
              ring[j+1].position == 0 && ring[j+1].word[2][31:0] != 0,
              $sformatf("stop %0d: record after STOPPED is type %0d source %0d at position %0d",
                        k, record_type(ring[j+1]), ring[j+1].word[0][31:28], ring[j+1].position));
      end
    end
    $display("MEASURE %s: %0d stops checked, %0d with the post-trigger count across a buffer boundary",
             test_name, stops_checked, crossings);
    if (!axi_error) begin
      check(stops_checked == counts.size(), $sformatf("%0d of %0d stops checked", stops_checked,
                                                      counts.size()));
      check(crossings > 0, "no post-trigger count crossed a buffer boundary");
    end else begin
      for (int i = 1; i < ring.size(); i++)
        if (ring[i].session != ring[i-1].session) begin
          restart_markers++;
          check(record_type(ring[i]) == `ISL_REC_DROP && ring[i].word[0][31:28] == `ISL_DROP_DMA_ERROR,
                $sformatf("first record after a DMA restart is type %0d source %0d",
                          record_type(ring[i]), ring[i].word[0][31:28]));
        end
      check(restarts > 0, "no AXI error was taken");
      $display("MEASURE %s: %0d DMA restarts, %0d rings resumed with a marker", test_name,
               restarts, restart_markers);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Latency compensation at the limits of the specification
  // ---------------------------------------------------------------------------
  task automatic test_latcomp();
    int unsigned latcomp = 32'h0000_E666;
    bit marker_limit;
    int rounds = 16;
    void'($value$plusargs("latcomp=%d", latcomp));
    void'($value$plusargs("rounds=%d", rounds));
    marker_limit = latcomp > 32'h0001_0000;
    for (int p = 0; p < PORTS; p++) port_latcomp[p] = latcomp;
    seq_simple(0, CLASS_CMP, 4'hF, 1 << MARKER_CMP, 100, 1, LATENCY, "comparator, DELAY 100");
    seq_simple(1, CLASS_CMP, 4'hF, 1 << MARKER_CMP, 200, 1, marker_limit ? LATENCY : ON_TIME,
               "comparator, DELAY 200");
    seq_simple(2, CLASS_ERR, 4'hF, ERR_CODE, 200, 1, marker_limit ? LATENCY : ON_TIME,
               "code error, DELAY 200");
    seq_simple(3, CLASS_CMP, 4'hF, 1 << MARKER_CMP, 0, 1, LATENCY, "comparator, DELAY 0");
    bring_up();
    $display("MEASURE %s: LATCOMP %0.4f ns on every port", test_name, real'(latcomp) / 65536.0);
    start_traffic(4'hF);
    wait_ns(2000.0);
    for (int r = 0; r < rounds; r++) begin
      int prior[SEQS];
      int id;
      int code;
      int length = $urandom_range(64, 600);
      if (r == rounds / 2) mixed_lengths = 1;
      for (int q = 0; q < SEQS; q++) prior[q] = pulses[q].size();
      arm(4'hF);
      wait_ns(300.0);
      id = send_marker($urandom_range(0, PORTS - 1));
      code = send_code_error($urandom_range(0, PORTS - 1), length, $urandom_range(0, length - 5));
      wait_special(id);
      wait_special(code);
      for (int q = 0; q < SEQS; q++) wait_pulse(q, prior[q]);
    end
    mixed_lengths = 0;

    // Event times raised by the lane for late events are later than the model's
    if (marker_limit) event_raise_ns = 120.0;
    settle_and_check(1, marker_limit);
    latency_stats(0.0, 1.0e12, "event time against the compensated stamp", 0);
  endtask
