// =============================================================================
// tb_trig_step.svh : firings and stops across a step of PTP time
// =============================================================================

  // ---------------------------------------------------------------------------
  // Epoch fields of TRIGGER and STOPPED records
  // ---------------------------------------------------------------------------
  // Linear time of a monotonic instant under the steps the test made
  function automatic longint offset_at(real mono_ns);
    longint offset = 0;
    foreach (step_instants[i]) if (mono_ns >= step_instants[i]) offset = step_offsets[i];
    return offset;
  endfunction

  function automatic real marker_time(record_t r);
    return real'(r.word[1]) + real'(r.word[0][63:48]) / 65536.0;
  endfunction

  // Word 3 of TRIGGER record i, and the PTP time of its firing found by
  // walking the time-step markers after it, against the steps of the test
  function automatic void check_trigger_epoch(int i, int q);
    record_t r = ring[i];
    int      event_epoch = int'(r.word[3][7:4]);
    int      epoch = event_epoch;
    real     fraction = real'(r.word[3][31:16]) / 65536.0;
    real     walked = real'(r.word[2]) + fraction;
    real     fire_mono = real'(longint'(r.word[2]) - epoch_offset[event_epoch]) + fraction;
    real     expected = fire_mono + real'(offset_at(fire_mono));
    check(r.word[3][63:32] == seq_delay[q] && r.word[3][3:2] == 0 && r.word[3][15:8] == 0,
          $sformatf("TRIGGER of sequencer %0d at %0.3f ns: word 3 %h, DELAY %0d (section 19.6.1)",
                    q, record_mono(r), r.word[3], seq_delay[q]));
    if (!r.word[0][26])
      check(event_epoch == r.word[0][25:22] && r.word[3][31:16] == r.word[0][63:48] &&
            r.word[2] == r.word[1] + seq_delay[q],
            $sformatf("TRIGGER of sequencer %0d at %0.3f ns: EVENT_EPOCH %0d and event FRAC %h, EPOCH %0d and FRAC %h, fire time %0d for event %0d",
                      q, record_mono(r), event_epoch, r.word[3][31:16], r.word[0][25:22],
                      r.word[0][63:48], r.word[2], r.word[1]));
    for (int j = i + 1; j < ring.size(); j++) begin
      real    instant;
      longint change;
      if (record_type(ring[j]) != `ISL_REC_STEP || ring[j].word[0][25:22] != ((epoch + 1) & 15))
        continue;
      instant = marker_time(ring[j]);
      change = longint'(ring[j].word[2]);
      if (walked + real'(change) < instant) break;
      walked += real'(change);
      epoch = (epoch + 1) & 15;
    end
    walks_checked++;
    check(walked > expected - CYCLE_EPS_NS && walked < expected + CYCLE_EPS_NS,
          $sformatf("TRIGGER of sequencer %0d: firing at PTP %0.4f ns by the markers after it, %0.4f ns by the steps made (monotonic %0.4f ns)",
                    q, walked, expected, fire_mono));
  endfunction

  // ---------------------------------------------------------------------------
  // Steps between the deciding event and the firing
  // ---------------------------------------------------------------------------
  // Sequencers 0 to 2 fire 3 us after a marker on ports 0 to 2. A forward
  // and a backward step fall between event and firing for sequencers 0 and
  // 1, and a step after the firing for sequencer 2. Sequencer 3 stops the
  // capture with a step inside its post-trigger count and before its firing.
  localparam int     STEP_FIRE_DELAY = 3000;
  localparam int     STEP_FIRE_POST  = 120;
  localparam longint STEP_FIRE_SIZE  = 40000;

  task automatic step_fire_round(int q, real event_after_ns, real step_after_ns,
                                 longint change);
    int  prior = pulses[q].size();
    real at = now_ns() + 2500.0;
    real step_ns = at + step_after_ns;
    longint offset_before = offset_at(now_ns());
    int  id;
    arm(1 << q);
    schedule_step(step_ns, change, offset_before);
    isl_trig_step(real'(longint'(step_ns)), real'(offset_before + change));
    step_instants.push_back(real'(longint'(step_ns)));
    step_offsets.push_back(offset_before + change);
    id = send_marker(q, 64, at + event_after_ns);
    wait_special(id);
    check(special_time[id] > at + event_after_ns - 3.0 &&
          special_time[id] < at + event_after_ns + 3.0,
          $sformatf("stimulus: the marker of sequencer %0d at %0.3f ns, planned %0.3f ns", q,
                    special_time[id], at + event_after_ns));
    wait_pulse(q, prior);
    wait_until_ns(step_ns + 500.0);
  endtask

  task automatic test_step_fire();
    int steps = 0;
    int stops = 0;
    capture_mode = `SW_ISL_CAPTURE_MODE_TRIGGERED;
    for (int q = 0; q < SEQS; q++)
      seq_simple(q, CLASS_CMP, 1 << q, 1 << MARKER_CMP, STEP_FIRE_DELAY, 1, ON_TIME,
                 $sformatf("marker %0d", q));
    seq_ctrl[3] = CTRL_STOP;
    epoch_offset[1] = STEP_FIRE_SIZE;
    epoch_offset[2] = 0;
    epoch_offset[3] = STEP_FIRE_SIZE / 2;
    epoch_offset[4] = 0;
    epoch_fields = 1;
    bring_up();
    start_traffic(4'hF);
    wait_ns(2000.0);

    // Forward, backward, after the firing
    step_fire_round(0, 0.0, 1000.0, STEP_FIRE_SIZE);
    step_fire_round(1, 0.0, 2000.0, -STEP_FIRE_SIZE);
    step_fire_round(2, 0.0, real'(STEP_FIRE_DELAY) + 800.0, STEP_FIRE_SIZE / 2);

    // A backward step 150 ns after the stopping event, inside the count
    reg_write(TRG_POST, STEP_FIRE_POST);
    step_fire_round(3, 0.0, 150.0, -STEP_FIRE_SIZE / 2);
    wait_ns(2000.0);
    reg_write(`SW_ISL_CAPTURE_CTRL, capture_mode << 4);
    wait_ns(1000.0);
    reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN | (capture_mode << 4));
    wait_ns(2000.0);
    settle_and_check(1);

    // The STOPPED record: the event time in the trigger's own epoch
    foreach (ring[i]) begin
      record_t r = ring[i];
      int j;
      int counted = 0;
      int markers = 0;
      if (record_type(r) == `ISL_REC_STEP) steps++;
      if (record_type(r) != `ISL_REC_TRIGGER || !r.word[3][1]) continue;
      stops++;
      for (j = i + 1; j < ring.size() && record_type(ring[j]) != `ISL_REC_STOPPED; j++) begin
        if (lane_record(ring[j])) counted++;
        if (record_type(ring[j]) == `ISL_REC_STEP) markers++;
      end
      if (j == ring.size()) begin
        error("no STOPPED record after the stopping TRIGGER record");
        continue;
      end
      check(counted == STEP_FIRE_POST && markers == 1,
            $sformatf("%0d lane records and %0d time-step markers between TRIGGER and STOPPED, POST_COUNT %0d",
                      counted, markers, STEP_FIRE_POST));
      check(ring[j].word[2][31:0] == STEP_FIRE_POST && ring[j].word[2][35:32] == r.word[3][7:4] &&
            ring[j].word[2][63:36] == 0,
            $sformatf("STOPPED word 2 %h, POST_COUNT %0d, EVENT_EPOCH of the trigger %0d (section 19.6.3)",
                      ring[j].word[2], STEP_FIRE_POST, r.word[3][7:4]));
      check(ring[j].word[3] == r.word[1] && ring[j].word[0][25:22] != r.word[0][25:22],
            $sformatf("STOPPED word 3 %0d in epoch %0d, trigger event %0d in epoch %0d (section 19.6.3)",
                      ring[j].word[3], ring[j].word[0][25:22], r.word[1], r.word[0][25:22]));
    end
    check(steps == 4 && stops == 1 && walks_checked == 4,
          $sformatf("%0d time-step markers, %0d stops and %0d firing times walked in the ring",
                    steps, stops, walks_checked));
    $display("MEASURE %s: %0d TRIGGER records walked across %0d steps", test_name, walks_checked,
             steps);
  endtask
