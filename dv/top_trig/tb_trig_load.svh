// =============================================================================
// tb_trig_load.svh : idle-port trigger records and LATCOMP spread tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // TRIGGER record while every port is idle
  // ---------------------------------------------------------------------------
  // The record must reach the ring within the lane's wait, the close timer and
  // the host path, with no frame after it to carry it along
  task automatic test_idle_trigger();
    int unsigned close_cycles = 1000;
    real idle_ns = 15000.0;
    real edge_ns;
    real seen_ns = -1.0;
    int scanned = 0;
    void'($value$plusargs("idle_ns=%f", idle_ns));
    seq_simple(0, CLASS_TIN, 4'h0, 4'h1, 100, 1, ON_TIME, "trigger input 0");
    bring_up(close_cycles);

    // A few frames on every port, then every port idle and the ring closed
    for (int n = 0; n < 3; n++)
      for (int p = 0; p < PORTS; p++) void'(send_mpacket(p, express(64 + 40 * n)));
    quiet_ports();
    wait_ns(2.0 * close_cycles * PERIOD_NS + 4000.0);

    arm(4'h1);
    wait_ns(300.0);
    tin_pulse(4'h1);
    edge_ns = tin_time[tin_time.size()-1];

    // Idle ports, watching the ring
    while (now_ns() < edge_ns + idle_ns) begin
      repeat (20) @(posedge core_clk);
      for (; scanned < ring.size(); scanned++)
        if (seen_ns < 0.0 && record_type(ring[scanned]) == `ISL_REC_TRIGGER) seen_ns = now_ns();
    end
    check(pulses[0].size() == 1, $sformatf("%0d pulses at trig_out[0] for one edge",
                                           pulses[0].size()));
    check(seen_ns >= 0.0, $sformatf("no TRIGGER record in the ring %0.0f ns after the edge, every port idle",
                                    idle_ns));
    if (seen_ns >= 0.0)
      $display("MEASURE %s: TRIGGER record in the ring %0.1f ns after the edge (close timer %0.1f ns)",
               test_name, seen_ns - edge_ns, close_cycles * PERIOD_NS);
    settle_and_check(1);
  endtask

  // ---------------------------------------------------------------------------
  // Ports with different LATCOMP
  // ---------------------------------------------------------------------------
  // Eight frames of a round, the last one among them, have a bad check
  // sequence, spread evenly over the round
  task automatic send_frames(int port, int frames, int min_length, int max_length, int extra_gap);
    int stride = frames / 8;
    for (int n = 0; n < frames; n++) begin
      mpacket_t m = express($urandom_range(min_length, max_length));
      m.bad_check = (frames - 1 - n) % stride == 0 && frames - 1 - n < 8 * stride;
      while (pcs_backlog(port) > 3) @(posedge core_clk);
      void'(send_mpacket(port, m, IFG_SLOTS + $urandom_range(0, extra_gap)));
    end
  endtask

  // Port 0 takes the whole spread and ports 1 to 3 none, all in the bring-up
  // apply. The eight stages of sequencer q each take one end event of port q
  // with a bad check sequence, so it fires at the eighth, the last frame of
  // a round, and an end event lost before it moves or removes the firing.
  // The comparators decide in every entry, which fills the lane queues.
  task automatic test_latcomp_spread();
    real spread_ns = 5000.0;
    int frames = 60;
    int rounds = 1;
    int min_length = 64;
    int max_length = 200;
    int extra_gap = 40;
    int unsigned delay;
    real arm_wait_ns;
    if ($test$plusargs("line_rate")) begin
      frames = 160;
      rounds = 4;
      max_length = 64;
      extra_gap = 0;
    end
    void'($value$plusargs("spread_ns=%f", spread_ns));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("rounds=%d", rounds));
    arm_wait_ns = spread_ns + 300.0;
    void'($value$plusargs("arm_wait_ns=%f", arm_wait_ns));
    port_latcomp = '{int'(spread_ns * 65536.0), 0, 0, 0};

    // The delay covers the decision latency, so every firing is due on time
    delay = int'(spread_ns) + 400;
    for (int q = 0; q < SEQS; q++) begin
      seq_simple(q, CLASS_ERR, 1 << q, ERR_CHK_BAD, delay, 1, ON_TIME,
                 $sformatf("eighth bad check sequence on port %0d", q));
      for (int s = 1; s < STAGES; s++) stage_match[q][s] = stage_match[q][0];
      seq_ctrl[q] = STAGES - 1;
    end
    bring_up();
    $display("MEASURE %s: LATCOMP %0.4f ns on port 0, 0 on ports 1 to 3, %0d rounds of %0d frames of %0d to %0d octets",
             test_name, real'(port_latcomp[0]) / 65536.0, rounds, frames, min_length, max_length);

    for (int r = 0; r < rounds; r++) begin
      int prior[SEQS];
      for (int q = 0; q < SEQS; q++) prior[q] = pulses[q].size();

      // No event may fall near the arm on any port
      quiet_ports();
      wait_ns(spread_ns + 300.0);
      arm(4'hF);
      wait_ns(arm_wait_ns);

      // Frames back to back, or with a few idle octets more
      fork
        send_frames(0, frames, min_length, max_length, extra_gap);
        send_frames(1, frames, min_length, max_length, extra_gap);
        send_frames(2, frames, min_length, max_length, extra_gap);
        send_frames(3, frames, min_length, max_length, extra_gap);
      join
      for (int q = 0; q < SEQS; q++) wait_pulse(q, prior[q], spread_ns + 20000.0);
    end

    // Quiet ports, then every firing and counter. Above the limit of the
    // TRIGGER marker order (100.9 ns) the records are not compared.
    quiet_ports();
    wait_ns(spread_ns + 4000.0);
    for (int p = 0; p < PORTS; p++) void'(send_mpacket(p, express(64)));
    wait_ns(spread_ns + 3000.0);
    compare_firings();
    check_counters(0);
    if (spread_ns <= 100.9) compare_trigger_records(1);
    check_ring_order();
  endtask
