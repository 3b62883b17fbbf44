// =============================================================================
// tb_trig_edge.svh : trigger edges at every increment of the time base
// =============================================================================

  // ---------------------------------------------------------------------------
  // Core time of every cycle, in 2^-16 ns
  // ---------------------------------------------------------------------------
  // Cycle n opens at the n-th rising edge after the one at which the
  // monotonic time is 0. Under the reset increment the time of cycle n is
  // n x 0x2_8F5C28F6 in 2^-32 ns, shown to 2^-16 ns. A whole increment of
  // 2^-16 ns units advances every cycle by the same amount.
  localparam longint unsigned RESET_INC    = 64'h2_8F5C_28F6;
  localparam longint          STEP_LOW     = 64'h2_8F5C;
  localparam longint          STEP_HIGH    = 64'h2_8F5D;
  localparam longint          UNITS_PER_NS = 65536;

  localparam int EDGE_RESET = 0;
  localparam int EDGE_LOW   = 1;
  localparam int EDGE_HIGH  = 2;

  // Delays: 50 cycles of the reset increment; the first whole ns that is a
  // whole number of 0x2_8F5C and of 0x2_8F5D steps
  localparam int EDGE_DELAY_SHORT = 128;
  localparam int EDGE_DELAY_LOW   = 41943;
  localparam int EDGE_DELAY_HIGH  = 167773;

  function automatic longint origin_time(longint n);
    return longint'((longint'(n) * RESET_INC) >> 16);
  endfunction

  function automatic longint cycle_at(real mono_ns);
    return longint'($floor(mono_ns / PERIOD_NS + 0.5));
  endfunction

  typedef struct {
    int     seq;
    int     mode;
    longint stamp_cycle;
  } edge_shot_t;

  edge_shot_t edge_shots[$];

  // One rising edge of trig_in[q] inside cycle k, armed before it, and the
  // trig_out pulse that follows
  task automatic edge_shot(int q, int mode, real timeout_ns = 20000.0);
    int prior = pulses[q].size();
    edge_shot_t shot;
    arm(1 << q);
    repeat ($urandom_range(3, 40)) @(posedge core_clk);
    shot.seq = q;
    shot.mode = mode;
    shot.stamp_cycle = cycle_at(now_ns());
    #(real'($urandom_range(200, 2300)) * 1000.0);
    trig_in[q] = 1'b1;
    repeat (3) @(posedge core_clk);
    trig_in[q] = 1'b0;
    edge_shots.push_back(shot);
    wait_pulse(q, prior, timeout_ns);

    // A TRIGGER record waits for the first lane record at or after its event
    // time, and the packer holds only eight such notices
    for (int p = 0; p < PORTS; p++) void'(send_mpacket(p, express(64)));
  endtask

  // Whole increment of 2^-16 ns units, from INC_NS and INC_FRAC
  task automatic edge_increment(longint step);
    reg_write(`SW_ISL_TB_INC_FRAC, int'(step[15:0]) << 16);
    reg_write(`SW_ISL_TB_INC_NS, int'(step >> 16));
    repeat (200) @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  // Trigger-input sequencers fire at their delay after an edge of trig_in.
  // The input event carries the time of the cycle that the edge fell in, so
  // every fire time sits at a known place in the cycles that follow. Under
  // the reset increment about one firing in six has its fire time exactly
  // one 0x2_8F5D step after the cycle before it, one unit above that
  // cycle's time plus 0x2_8F5C, and the others exactly 0x2_8F5C after it.
  task automatic test_edge_increment();
    int shots_reset = 60;
    int count[SEQS];
    int cases[3][2];
    int unsigned value;
    void'($value$plusargs("rounds=%d", shots_reset));
    seq_simple(0, CLASS_TIN, 4'h0, 4'h1, EDGE_DELAY_SHORT, 1, ON_TIME, "short delay");
    seq_simple(1, CLASS_TIN, 4'h0, 4'h2, EDGE_DELAY_LOW, 1, ON_TIME, "0x2_8F5C steps");
    seq_simple(2, CLASS_TIN, 4'h0, 4'h4, EDGE_DELAY_HIGH, 1, ON_TIME, "0x2_8F5D steps");
    bring_up();

    for (int i = 0; i < shots_reset; i++) edge_shot(0, EDGE_RESET);

    edge_increment(STEP_LOW);
    for (int i = 0; i < 8; i++) edge_shot(0, EDGE_LOW);
    edge_shot(1, EDGE_LOW, real'(EDGE_DELAY_LOW) + 20000.0);

    edge_increment(STEP_HIGH);
    for (int i = 0; i < 8; i++) edge_shot(0, EDGE_HIGH);
    edge_shot(2, EDGE_HIGH, real'(EDGE_DELAY_HIGH) + 20000.0);

    // Past the close timer
    wait_ns(8000.0);

    foreach (count[q]) count[q] = 0;
    foreach (edge_shots[i]) begin
      edge_shot_t shot = edge_shots[i];
      int         q = shot.seq;
      int         index = -1;
      int         seen = 0;
      longint     event_units;
      longint     fire;
      longint     expect_cycle;
      longint     edge_cycle;
      longint     before_fire;
      longint     step;
      record_t    r;
      foreach (ring[j])
        if (record_type(ring[j]) == `ISL_REC_TRIGGER && ring[j].word[0][21:20] == q) begin
          if (seen == count[q]) index = j;
          seen++;
        end
      if (index < 0 || count[q] >= pulses[q].size()) begin
        error($sformatf("sequencer %0d, firing %0d: %0d TRIGGER records, %0d pulses", q,
                        count[q], seen, pulses[q].size()));
        continue;
      end
      r = ring[index];
      event_units = longint'(r.word[1]) * UNITS_PER_NS + longint'(r.word[0][63:48]);
      fire = event_units + longint'(seq_delay[q]) * UNITS_PER_NS;
      check(r.word[2] == r.word[1] + seq_delay[q] && !r.word[3][0],
            $sformatf("sequencer %0d, firing %0d: fire time %0d for event %0d, late bit %0d",
                      q, count[q], r.word[2], r.word[1], r.word[3][0]));

      // The cycle whose time is first at or after the fire time
      if (shot.mode == EDGE_RESET) begin
        check(event_units == origin_time(shot.stamp_cycle),
              $sformatf("sequencer %0d, firing %0d: event time %0.5f ns, the time of cycle %0d is %0.5f ns (section 18.3)",
                        q, count[q], real'(event_units) / 65536.0, shot.stamp_cycle,
                        real'(origin_time(shot.stamp_cycle)) / 65536.0));
        expect_cycle = shot.stamp_cycle;
        while (origin_time(expect_cycle) < fire) expect_cycle++;
        before_fire = origin_time(expect_cycle - 1);
        step = origin_time(expect_cycle) - before_fire;
      end else begin
        step = (shot.mode == EDGE_LOW) ? STEP_LOW : STEP_HIGH;
        check(real'(event_units) / 65536.0 > real'(shot.stamp_cycle) * PERIOD_NS - 2.0 &&
              real'(event_units) / 65536.0 < real'(shot.stamp_cycle) * PERIOD_NS + 2.0,
              $sformatf("sequencer %0d, firing %0d: event time %0.5f ns for an edge in cycle %0d",
                        q, count[q], real'(event_units) / 65536.0, shot.stamp_cycle));
        expect_cycle = shot.stamp_cycle + (fire - event_units + step - 1) / step;
        before_fire = event_units + (expect_cycle - 1 - shot.stamp_cycle) * step;
      end
      edge_cycle = cycle_at(pulses[q][count[q]].edge_ns);
      exact_checked++;
      check(edge_cycle == expect_cycle,
            $sformatf("sequencer %0d, firing %0d: trig_out in cycle %0d, fire time %0.5f ns is first reached in cycle %0d (%0.5f ns after a step of %h from %0.5f ns)",
                      q, count[q], edge_cycle, real'(fire) / 65536.0, expect_cycle,
                      real'(before_fire + step) / 65536.0, step, real'(before_fire) / 65536.0));
      if (fire - before_fire == STEP_LOW) cases[shot.mode][0]++;
      if (fire - before_fire == STEP_HIGH) cases[shot.mode][1]++;
      count[q]++;
    end
    for (int q = 0; q < SEQS; q++)
      check(count[q] == pulses[q].size(), $sformatf("sequencer %0d: %0d pulses, %0d edges made",
                                                    q, pulses[q].size(), count[q]));
    reg_read(TRG_LATE, value);
    check(value == 0, $sformatf("LATE %0d", value));
    check(cases[EDGE_RESET][0] > 0 && cases[EDGE_RESET][1] > 1 && cases[EDGE_LOW][0] == 1 &&
          cases[EDGE_HIGH][1] == 1,
          $sformatf("stimulus: fire times 0x2_8F5C and 0x2_8F5D above the cycle before: %0d and %0d under the reset increment, %0d and %0d at 0x2_8F5C, %0d and %0d at 0x2_8F5D",
                    cases[0][0], cases[0][1], cases[1][0], cases[1][1], cases[2][0], cases[2][1]));
    $display("MEASURE %s: %0d edges in their exact cycles, fire times 0x2_8F5C and 0x2_8F5D above the cycle before: %0d and %0d under the reset increment, %0d and %0d at 0x2_8F5C, %0d and %0d at 0x2_8F5D",
             test_name, exact_checked, cases[0][0], cases[0][1], cases[1][0], cases[1][1],
             cases[2][0], cases[2][1]);
  endtask

  // ---------------------------------------------------------------------------
  // Arm after an apply on idle ports
  // ---------------------------------------------------------------------------
  // The bring-up applies the sequencer at once and no port sends a frame, so
  // no event follows the apply before the arm. Sequencer 0 must still count
  // COUNT edges of trig_in[0] with the applied values and fire once, on the
  // last of them.
  task automatic test_arm_idle();
    int unsigned count = $urandom_range(2, 5);
    int unsigned delay = $urandom_range(100, 300);
    longint stamp_cycle[$];
    longint event_units;
    longint fire;
    longint expect_cycle;
    longint edge_cycle;
    int unsigned value;
    seq_simple(0, CLASS_TIN, 4'h0, 4'h1, delay, 1, ON_TIME, "trigger input 0 after an idle apply",
               count);
    bring_up();
    repeat (8000) @(posedge core_clk);
    arm(4'h1);

    // Edges about 1 us apart, each well inside its cycle
    for (int i = 0; i < count + 2; i++) begin
      repeat (390 + $urandom_range(0, 10)) @(posedge core_clk);
      stamp_cycle.push_back(cycle_at(now_ns()));
      #(real'($urandom_range(800, 1800)) * 1000.0);
      trig_in[0] = 1'b1;
      isl_trig_tin(4'h1, stamp_cycle[i] * PERIOD_NS);
      tin_pulses[0]++;
      $display("INFO %s: edge %0d in cycle %0d at %0.2f ns", test_name, i + 1, stamp_cycle[i],
               now_ns());
      repeat (3) @(posedge core_clk);
      trig_in[0] = 1'b0;
    end
    wait_ns(2000.0);

    // One firing, on edge COUNT, in the first cycle at or after its fire time
    check(pulses[0].size() == 1, $sformatf("trig_out[0] rose %0d times for %0d edges at COUNT %0d",
                                           pulses[0].size(), count + 2, count));
    reg_read(TRG_FIRES, value);
    check(value == 1, $sformatf("FIRES %0d, expected 1", value));
    reg_read(seq_reg(0, QR_EVENT_LO), value);
    event_units = longint'(value) * UNITS_PER_NS;
    reg_read(seq_reg(0, QR_FIRE_FRAC), value);
    event_units += longint'(value[15:0]);
    if (event_units != origin_time(stamp_cycle[count-1]) &&
        event_units != origin_time(stamp_cycle[count-1] + 1)) begin
      error($sformatf("EVENT %0.5f ns, edge %0d lies in cycle %0d at %0.5f ns (section 18.3)",
                      real'(event_units) / 65536.0, count, stamp_cycle[count-1],
                      real'(origin_time(stamp_cycle[count-1])) / 65536.0));
      event_units = origin_time(stamp_cycle[count-1]);
    end
    fire = event_units + longint'(delay) * UNITS_PER_NS;
    expect_cycle = stamp_cycle[count-1];
    while (origin_time(expect_cycle) < fire) expect_cycle++;
    if (pulses[0].size() > 0) begin
      edge_cycle = cycle_at(pulses[0][0].edge_ns);
      exact_checked++;
      check(edge_cycle == expect_cycle,
            $sformatf("trig_out[0] rose in cycle %0d at %0.2f ns, edge %0d at %0.2f ns plus DELAY %0d is first reached in cycle %0d at %0.2f ns",
                      edge_cycle, pulses[0][0].edge_ns, count, real'(event_units) / 65536.0,
                      delay, expect_cycle,
                      real'(origin_time(expect_cycle)) / 65536.0));
    end
    $display("MEASURE %s: COUNT %0d, DELAY %0d ns, %0d edges, %0d firings", test_name, count,
             delay, count + 2, pulses[0].size());

    // Lane records after the event place the TRIGGER record, and the close
    // timer then hands the buffer to the host
    for (int p = 0; p < PORTS; p++) void'(send_mpacket(p, express(64)));
    wait_ns(8000.0);
    settle_and_check(1);
  endtask
