// =============================================================================
// tb_anl_roles.svh : port roles switched by applies in mid-traffic
// =============================================================================

  // Roles of the three phases: both pairs valid; port 1 independent, so only
  // pair 1 is valid and its keys change lanes; both pairs reversed
  localparam int  ROLE_PHASES     = 3;
  localparam real ROLE_LATENCY_NS = 3192.0;
  localparam real ROLE_SPACING_NS = 3.0 * GRID_NS;
  localparam real ROLE_WINDOW_NS  = 8000.0;
  localparam real ROLE_QUIET_NS   = 600.0;
  localparam int  ROLE_TIMEOUT    = 4;

  int unsigned role_phase[ROLE_PHASES][PORTS] = '{
    '{32'h10, 32'h20, 32'h50, 32'h60},
    '{32'h10, 32'h00, 32'h50, 32'h60},
    '{32'h20, 32'h10, 32'h60, 32'h50}
  };

  // Sending port of each pair in each phase
  int role_first[ROLE_PHASES][2] = '{'{0, 2}, '{0, 2}, '{1, 3}};

  task automatic roles_settings();
    for (int q = 0; q < 2; q++) begin
      reg_write(`SW_ISL_CORR_CTRL(q), `SW_ISL_CORR_CTRL_ENABLE | (q << 1));
      reg_write(`SW_ISL_CORR_TIMEOUT(q), ROLE_TIMEOUT);
      reg_write(`SW_ISL_CORR_HIST_SHIFT(q), 12);
      isl_corr_pair(q, 1, q, ROLE_TIMEOUT, 0, 12);
    end
  endtask

  // Shadow roles of a phase, applied at PTP time key_ns
  task automatic roles_apply(int phase, longint key_ns);
    int unsigned value;
    for (int p = 0; p < PORTS; p++) begin
      reg_write(`SW_ISL_PORT_CTRL(p), `SW_ISL_PORT_CTRL_ENABLE | `SW_ISL_PORT_CTRL_PREEMPT |
                                      role_phase[phase][p]);
      isl_corr_port(p, int'(role_phase[phase][p][5:4]), int'(role_phase[phase][p][6]));
    end
    isl_corr_apply(key_ns);
    reg_write(`SW_ISL_APPLY_NS, int'(key_ns % 1000000000));
    reg_write(`SW_ISL_APPLY_SEC_LO, int'(key_ns / 1000000000));
    reg_write(`SW_ISL_APPLY_SEC_HI, 0);
    reg_write(`SW_ISL_APPLY_CMD, `SW_ISL_APPLY_CMD_GO | `SW_ISL_APPLY_CMD_AT_TIME);
    reg_read(`SW_ISL_APPLY_STATUS, value);
    check((value & `SW_ISL_APPLY_STATUS_PENDING) && !(value & `SW_ISL_APPLY_STATUS_REFUSED),
          $sformatf("apply of phase %0d at %0d ns: APPLY_STATUS %h", phase, key_ns, value));
  endtask

  // Frames of one pair around a key: the sending port of the phase at the
  // frame's own time, its copy a latency later on the other port, and no
  // /S/ on any port within the quiet span of the key. The latency exceeds
  // that span, so some 23 frames of each pair are in flight at the key. It
  // also puts each copy 44.7 ns after a frame of the same pair, so that a
  // port which both sends and takes copies after a key never delays one.
  function automatic bit near_key(real t_ns, real key_ns);
    return t_ns > key_ns - ROLE_QUIET_NS - 100.0 && t_ns < key_ns + ROLE_QUIET_NS;
  endfunction

  int role_seq[2];

  task automatic roles_window(int phase_before, real key_ns);
    real      start = key_ns - ROLE_WINDOW_NS;
    int       slots = int'(2.0 * ROLE_WINDOW_NS / ROLE_SPACING_NS);
    mpacket_t planned[PORTS][$];
    for (int k = 0; k < slots; k++)
      for (int q = 0; q < 2; q++) begin
        real      at = start + real'(k) * ROLE_SPACING_NS + 11.0 * q;
        int       phase = (at < key_ns) ? phase_before : phase_before + 1;
        int       first = role_first[phase][q];
        mpacket_t m = stream_frame(1 + 4 * q + k % 4, role_seq[q]++);
        if (near_key(at, key_ns)) continue;
        m.at_ns = at;
        planned[first].push_back(m);
        if (near_key(at + ROLE_LATENCY_NS, key_ns)) continue;
        m.at_ns = at + ROLE_LATENCY_NS;
        planned[first ^ 1].push_back(m);
      end

    // A port that turns from receiving copies to sending first has both in
    // its plan, so each port's jobs are queued in time order
    for (int p = 0; p < PORTS; p++) begin
      planned[p].sort() with (item.at_ns);
      foreach (planned[p][i]) void'(queue_job(p, planned[p][i]));
    end
  endtask

  // Counters of both pairs, for the log
  task automatic roles_report(string what);
    string text = "";
    for (int q = 0; q < 2; q++)
      foreach (corr_names[k]) begin
        int unsigned value;
        reg_read(`SW_ISL_CORR_CNT(q, k), value);
        if (value != 0) text = {text, $sformatf(" pair %0d %s %0d", q, corr_names[k], value)};
      end
    $display("INFO %s %s:%s", test_name, what, text);
  endtask

  // Each frame end takes the roles adopted at the first event at or above
  // the key, so the model runs every frame with the roles of its own phase
  task automatic test_roles();
    longint key_ns[ROLE_PHASES];
    int unsigned value;
    longint unsigned wide;

    port_role = role_phase[0];
    bring_up();
    isl_corr_apply(0);
    sid_streams(1, 8, 4'hF);

    // A plusarg sends one pair of frames on each pair right after the
    // bring-up, so that its apply is adopted long before the first window
    if ($test$plusargs("early_frames"))
      for (int q = 0; q < 2; q++) begin
        mpacket_t m = stream_frame(1 + 4 * q, 60000);
        m.at_ns = now_ns() + 2000.0;
        void'(queue_job(2 * q, m));
        m.at_ns += ROLE_LATENCY_NS;
        void'(queue_job(2 * q + 1, m));
      end
    start_traffic();
    reg_read(`SW_ISL_ROLE_STATUS, value);
    check(value[1:0] == 2'b11, $sformatf("ROLE_STATUS %h in phase 0", value));

    // A GO is refused until the bring-up apply has settled
    do begin
      repeat (200) @(posedge core_clk);
      reg_read(`SW_ISL_APPLY_STATUS, value);
    end while (value & `SW_ISL_APPLY_STATUS_BUSY);
    key_ns[1] = longint'(now_ns()) + 20000;
    key_ns[2] = key_ns[1] + `SW_ISL_APPLY_SETTLE_NS + 20000;
    for (int phase = 1; phase < ROLE_PHASES; phase++) begin
      wait_until_ns(real'(key_ns[phase]) - 15000.0);
      roles_apply(phase, key_ns[phase]);
      roles_window(phase - 1, real'(key_ns[phase]));
      wait_until_ns(real'(key_ns[phase]) - 500.0);
      roles_report($sformatf("before the key of phase %0d", phase));
      wait_until_ns(real'(key_ns[phase]) + 1000.0);
      reg_read64(`SW_ISL_APPLY_KEY_LO, wide);
      check(wide == key_ns[phase], $sformatf("APPLY_KEY %0d, applied at %0d ns", wide,
                                             key_ns[phase]));
      reg_read(`SW_ISL_ROLE_STATUS, value);
      check(value[1:0] == ((phase == 1) ? 2'b10 : 2'b11),
            $sformatf("ROLE_STATUS %h in phase %0d", value, phase));
      drain_ports(ROLE_WINDOW_NS + 2000.0);
      if (phase + 1 < ROLE_PHASES)
        do begin
          repeat (200) @(posedge core_clk);
          reg_read(`SW_ISL_APPLY_STATUS, value);
        end while (value & `SW_ISL_APPLY_STATUS_BUSY);
    end

    // Every entry of the first phases has expired by now
    wait_ns(8000.0);
    void'(isl_corr_run(now_ns() - 2000.0));
    check(isl_corr_margin_ns() >= 4.0, $sformatf("stimulus: a latency of %0.3f ns, %0.2f ns from a bin edge",
                                                isl_corr_margin_latency_ns(), isl_corr_margin_ns()));
    check(isl_corr_ambiguous() == 0, $sformatf("stimulus: %0d expiry decisions within the servo allowance",
                                               isl_corr_ambiguous()));
    check(isl_corr_expect(0, CX_COUNT) > 100 && isl_corr_expect(1, CX_COUNT) > 100 &&
          isl_corr_expect(0, 5) > 20 && isl_corr_expect(1, 4) > 3,
          "stimulus: the model sees too few samples, timeouts or misses");
    corr_check();
    $display("MEASURE %s: pair 0 %0d samples %0d timeouts %0d misses, pair 1 %0d samples %0d timeouts %0d misses",
             test_name, isl_corr_expect(0, CX_COUNT), isl_corr_expect(0, 5), isl_corr_expect(0, 4),
             isl_corr_expect(1, CX_COUNT), isl_corr_expect(1, 5), isl_corr_expect(1, 4));
    finish_test(2000);
  endtask
