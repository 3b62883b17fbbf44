// =============================================================================
// tb_anl_step.svh : backward step with the analysis path active
// =============================================================================

  localparam int  STEP_ALL_DELAY = 300;
  localparam int  STEP_ALL_COUNT = 3;

  // Pair 0 (ports 0 to 1) by stream and sequence. Sequencer 0 fires on the
  // third FRER loss after its arm, 300 ns after it.
  task automatic step_settings();
    reg_write(`SW_ISL_CORR_CTRL(0), `SW_ISL_CORR_CTRL_ENABLE);
    reg_write(`SW_ISL_CORR_TIMEOUT(0), `SW_ISL_CORR_TIMEOUT_RESET);
    reg_write(`SW_ISL_CORR_HIST_SHIFT(0), 12);
    isl_corr_pair(0, 1, 0, `SW_ISL_CORR_TIMEOUT_RESET, 0, 12);
    reg_write(`SW_ISL_TRG_MATCH(0, 0), `SW_ISL_TRG_MATCH_CLASS(`SW_ISL_TRG_CLASS_FRER) |
                                       `SW_ISL_TRG_MATCH_PORTS(4'hF) | `SW_ISL_TRG_MATCH_MASK(2));
    reg_write(`SW_ISL_TRG_COUNT(0, 0), STEP_ALL_COUNT);
    reg_write(`SW_ISL_TRG_CTRL(0), `SW_ISL_TRG_CTRL_LAST(0));
    reg_write(`SW_ISL_TRG_DELAY(0), STEP_ALL_DELAY);
  endtask

  // A backward step of 3 us while frames are between the tap ports, FRER
  // counts replicas and losses, sequencer 0 counts losses across the step
  // and a snapshot is set behind it. The grid of reset_grid loses both
  // replicas every 64th slot, so losses come 1.7 us apart.
  task automatic test_step_all();
    longint offset = -3000;
    longint step_at;
    longint snap_t;
    longint snap_key;
    longint unsigned key_seen;
    int unsigned value;
    real t0;
    real arm_ns;
    real event_ns = -1.0;
    real edge_ns;
    int prior;
    int index = -1;
    int analyzed;
    int triggers = 0;

    port_role = '{32'h10, 32'h20, 32'h00, 32'h00};
    bring_up();
    sid_streams(1, 8, 4'hF);
    for (int s = 1; s <= 8; s++) frer_command(`SW_ISL_FRER_CMD_CLEAR, s);
    t0 = now_ns() + 3000.0;
    reset_grid(t0, 1200, 0);
    start_traffic();

    // Arm halfway between two losses, step after the first loss that counts
    arm_ns = t0 + real'(64 * 4 + 40) * GRID_NS;
    step_at = longint'(arm_ns + 2500.0);
    snap_t = step_at + 6000;
    snap_key = snap_t - offset;
    wait_until_ns(arm_ns - 2000.0);
    reg_write(`SW_ISL_TB_STEP_NS, int'(step_at % 1000000000));
    reg_write(`SW_ISL_TB_STEP_SEC_LO, int'(step_at / 1000000000));
    reg_write(`SW_ISL_TB_STEP_SEC_HI, 0);
    reg_write(`SW_ISL_TB_STEP_OFFSET_LO, offset[31:0]);
    reg_write(`SW_ISL_TB_STEP_OFFSET_HI, offset[63:32]);
    reg_write(`SW_ISL_TB_COMMAND, 2);
    stats_arm(snap_t);
    wait_until_ns(arm_ns);
    prior = pulse_edge[0].size();
    reg_write(TRG_ARM, 1);
    arm_ns = last_write_ack_ns;
    wait_until_ns(real'(step_at) + 500.0);
    reg_read(`SW_ISL_TB_STATUS, value);
    check(value[1] == 0, $sformatf("step refused, time base STATUS %h", value));
    wait_until_ns(real'(snap_key) + 500.0);
    stats_wait_complete("snapshot behind the step");
    reg_read64(`SW_ISL_STATS_SNAP_KEY_LO, key_seen);
    check(key_seen == snap_key, $sformatf("SNAP_KEY %0d after the step, expected T - O' = %0d",
                                          key_seen, snap_key));
    drain_ports(3000.0);

    // FRER, statistics and the correlator against their models
    analyzed = isl_frer_run();
    isl_frer_snap_key(snap_key);
    void'(isl_frer_run());
    for (int s = 1; s <= 8; s++) frer_compare(s, 0, "FRER across the step");
    for (int s = 1; s <= 8; s++) frer_compare(s, 1, "FRER snapshot behind the step", 1);
    reg_read(`SW_ISL_FRER_FRAMES, value);
    check(value == analyzed, $sformatf("FRER FRAMES %0d, model %0d", value, analyzed));
    isl_stats_key(snap_key);
    void'(isl_stats_run());
    check(isl_stats_margin_ns() > 3.0, $sformatf("stimulus: an end event %0.2f ns from the key",
                                                isl_stats_margin_ns()));
    stats_compare(1, "snapshot behind the step");
    stats_compare(0, "live after the step");
    void'(isl_corr_run(now_ns() - 2000.0));
    corr_check();

    // The firing on monotonic time, on the third loss after the arm
    for (int n = 0; n < STEP_ALL_COUNT; n++) begin
      index = isl_frer_next_verdict(n == 0 ? arm_ns : event_ns + 0.001, 2);
      if (index < 0) break;
      event_ns = isl_frame_time(index);
    end
    check(index >= 0, "stimulus: fewer than three losses after the arm");
    check(event_ns > real'(step_at), $sformatf("stimulus: the deciding loss at %0.1f ns is not after the step at %0d ns",
                                               event_ns, step_at));
    check(pulse_edge[0].size() == prior + 1, $sformatf("trig_out[0] pulsed %0d times for one arm",
                                                       pulse_edge[0].size() - prior));
    if (pulse_edge[0].size() > prior && index >= 0) begin
      edge_ns = pulse_edge[0][prior];
      check(edge_ns >= event_ns + STEP_ALL_DELAY - TOL_NS &&
            edge_ns <= event_ns + STEP_ALL_DELAY + PERIOD_NS + TOL_NS,
            $sformatf("trig_out[0] at %0.2f ns, loss at %0.2f ns plus %0d ns (section 19.2.4)",
                      edge_ns, event_ns, STEP_ALL_DELAY));
    end
    foreach (ring[i])
      if (ring[i].word[0][19:16] == `ISL_REC_TRIGGER) begin
        longint event_linear = longint'(ring[i].word[1]);
        triggers++;
        check(ring[i].word[0][25:22] == 1, $sformatf("TRIGGER record in epoch %0d, after the step",
                                                     ring[i].word[0][25:22]));
        check(longint'(ring[i].word[2]) - event_linear == STEP_ALL_DELAY,
              $sformatf("TRIGGER fire time %0d, event time %0d", ring[i].word[2], event_linear));
        check(real'(event_linear - offset) > event_ns - TOL_NS - 1.0 &&
              real'(event_linear - offset) < event_ns + TOL_NS,
              $sformatf("TRIGGER event time %0d linear, loss at %0.2f ns monotonic", event_linear,
                        event_ns));
      end
    check(triggers == 1, $sformatf("%0d TRIGGER records for one firing", triggers));
    reg_read(TRG_FIRES, value);
    check(value == 1, $sformatf("FIRES %0d for one arm", value));
    $display("MEASURE %s: %0d analyzed frame ends, deciding loss %0.1f ns after the step, pair 0 %0d samples",
             test_name, analyzed, event_ns - real'(step_at), isl_corr_expect(0, CX_COUNT));
    finish_test(600);
  endtask
