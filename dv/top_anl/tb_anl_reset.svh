// =============================================================================
// tb_anl_reset.svh : core reset with the analysis path active
// =============================================================================

  // Phase 0 runs before the reset, phase 1 after it
  int  reset_phase;
  real reset_latency_ns = 1208.0;

  // ---------------------------------------------------------------------------
  // Settings taken by the apply of each bring-up
  // ---------------------------------------------------------------------------
  // Pair 0 (ports 0 to 1) by stream and sequence with the reset timeout, so
  // frames are outstanding at the reset. Sequencer 0 counts FRER verdicts,
  // 5,000 before the reset and 5 after it; sequencer 1 needs two edges of
  // trig_in[1].
  task automatic reset_settings();
    reg_write(`SW_ISL_CORR_CTRL(0), `SW_ISL_CORR_CTRL_ENABLE);
    reg_write(`SW_ISL_CORR_TIMEOUT(0), `SW_ISL_CORR_TIMEOUT_RESET);
    reg_write(`SW_ISL_CORR_HIST_SHIFT(0), 12);
    isl_corr_pair(0, 1, 0, `SW_ISL_CORR_TIMEOUT_RESET, 0, 12);
    reg_write(`SW_ISL_TRG_MATCH(0, 0), `SW_ISL_TRG_MATCH_CLASS(`SW_ISL_TRG_CLASS_FRER) |
                                       `SW_ISL_TRG_MATCH_PORTS(4'hF) | `SW_ISL_TRG_MATCH_MASK(3));
    reg_write(`SW_ISL_TRG_COUNT(0, 0), reset_phase == 0 ? 5000 : 5);
    reg_write(`SW_ISL_TRG_CTRL(0), `SW_ISL_TRG_CTRL_LAST(0));
    reg_write(`SW_ISL_TRG_MATCH(1, 0), `SW_ISL_TRG_MATCH_CLASS(`SW_ISL_TRG_CLASS_TIN) |
                                       `SW_ISL_TRG_MATCH_MASK(2));
    reg_write(`SW_ISL_TRG_COUNT(1, 0), 2);
    reg_write(`SW_ISL_TRG_CTRL(1), `SW_ISL_TRG_CTRL_LAST(0));
  endtask

  // The register part of the bring-up, after a core reset alone
  task automatic reset_reconfigure();
    int unsigned value;
    int unsigned want = 0;
    isl_anl_reset(verbose);
    isl_corr_reset();
    for (int p = 0; p < PORTS; p++) begin
      reg_write(`SW_ISL_PORT_MAX_LEN(p), 9216);
      reg_write(`SW_ISL_PORT_SNAP_LEN(p), 128);
      reg_write(`SW_ISL_PORT_CTRL(p), `SW_ISL_PORT_CTRL_ENABLE | `SW_ISL_PORT_CTRL_PREEMPT |
                                      port_role[p]);
      isl_corr_port(p, int'(port_role[p][5:4]), int'(port_role[p][6]));
    end
    reset_settings();
    apply_now();
    reg_write(`SW_ISL_CLOSE_TIMEOUT, 2000);
    dma_setup();
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN);
    reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN);
    host_stop = 0;
    fork
      host_loop();
    join_none
    for (int p = 0; p < PORTS; p++) want |= 1 << (`SW_ISL_STATUS_PORT_LOCKED_SHIFT + p);
    do begin
      repeat (100) @(posedge core_clk);
      reg_read(`SW_ISL_STATUS, value);
    end while ((value & want) != want && now_ns() < 80000.0);
    check((value & want) == want, $sformatf("ports not locked after the core reset, STATUS %h",
                                           value));
  endtask

  // Unit walks and initializations over
  task automatic reset_wait_walks();
    int unsigned value;
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_SID_STATUS, value);
    end while (value & `SW_ISL_SID_STATUS_BUSY);
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_FRER_STATUS, value);
    end while (value & `SW_ISL_FRER_STATUS_INIT);
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_CORR_STATUS, value);
    end while (value & (`SW_ISL_CORR_STATUS_WALK0 | `SW_ISL_CORR_STATUS_WALK1 |
                        `SW_ISL_CORR_STATUS_INIT));
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  // One rising edge of trig_in[1] in mid-cycle, high for four cycles
  task automatic reset_tin_pulse();
    @(posedge core_clk);
    #(real'($urandom_range(300, 2200)) * 1000.0);
    trig_in[1] = 1'b1;
    repeat (4) @(posedge core_clk);
    trig_in[1] = 1'b0;
    repeat (4) @(posedge core_clk);
  endtask

  // Replicas of streams 1 to 4 on ports 2 and 3, both lost every 64th slot;
  // streams 5 to 8 on port 0 with their copies on port 1 a latency later,
  // every 50th lost
  task automatic reset_grid(real t0, int slots, int seq_base);
    for (int k = 0; k < slots; k++) begin
      real at = t0 + real'(k) * GRID_NS;
      mpacket_t replica = stream_frame(1 + k % 4, seq_base + k / 4);
      mpacket_t tapped = stream_frame(5 + k % 4, seq_base + k / 4);
      if (k % 64 != 7) begin
        replica.at_ns = at;
        void'(queue_job(2, replica));
        replica.at_ns = at + 5.0;
        void'(queue_job(3, replica));
      end
      tapped.at_ns = at;
      void'(queue_job(0, tapped));
      if (k % 50 != 3) begin
        tapped.at_ns = at + reset_latency_ns;
        void'(queue_job(1, tapped));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Every counter that software can read is back at zero
  task automatic reset_check_zero(string what);
    int unsigned value;
    longint unsigned wide;
    longint unsigned row[FX_FIELDS];
    int nonzero = 0;

    for (int r = 0; r < `SW_ISL_STATS_ROWS; r++) begin
      stats_read(r, 0, wide);
      if (wide != 0 && nonzero++ < 8) error($sformatf("%s: statistics row %0d live %0d", what, r, wide));
      stats_read(r, 1, wide);
      if (wide != 0 && nonzero++ < 8) error($sformatf("%s: statistics row %0d snapshot %0d", what, r, wide));
      checks++;
    end
    reg_read(`SW_ISL_STATS_STATUS, value);
    check(value == 0, $sformatf("%s: statistics STATUS %h, the snapshot armed before the reset survived",
                                what, value));
    reg_read(`SW_ISL_FRER_FRAMES, value);
    check(value == 0, $sformatf("%s: FRER FRAMES %0d", what, value));
    for (int s = 1; s <= 8; s++) begin
      frer_read(s, 0, row);
      for (int k = 0; k < 8; k++)
        check(row[k] == 0, $sformatf("%s: stream %0d %s %0d", what, s, frer_names[k], row[k]));
    end
    for (int k = 0; k < 11; k++) begin
      reg_read(`SW_ISL_CORR_CNT(0, k), value);
      check(value == 0, $sformatf("%s: pair 0 %s %0d", what, corr_names[k], value));
    end
    for (int k = 0; k < 4; k++) begin
      reg_read64(`SW_ISL_CORR_STAT_LIVE(0, k), wide);
      check(wide == 0 || k == 2, $sformatf("%s: pair 0 statistic %0d is %0d", what, k, wide));
    end
    for (int b = 0; b < 1026; b++) begin
      reg_write(`SW_ISL_CORR_HIST_INDEX, b);
      reg_read(`SW_ISL_CORR_HIST_DATA, value);
      if (value != 0 && nonzero++ < 8) error($sformatf("%s: pair 0 bin %0d holds %0d", what, b, value));
      checks++;
    end
    reg_read(`SW_ISL_FRER_OVERFLOW, value);
    check(value == 0, $sformatf("%s: FRER OVERFLOW %0d", what, value));
    reg_read(TRG_STATUS, value);
    check(value == 0, $sformatf("%s: trigger STATUS %h, a sequencer armed before the reset", what,
                                value));
    reg_read(TRG_FIRES, value);
    check(value == 0, $sformatf("%s: FIRES %0d", what, value));
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < `SW_ISL_PT_CNT_COUNT; k++) begin
        reg_read(`SW_ISL_PT_CNT(p, k), value);
        check(value == 0, $sformatf("%s: port %0d tracker counter %0d is %0d", what, p, k, value));
      end
      for (int k = 0; k < 5; k++) begin
        reg_read(`SW_ISL_BLD_CNT(p, k), value);
        check(value == 0, $sformatf("%s: port %0d builder counter %0d is %0d", what, p, k, value));
      end
    end
    for (int k = 0; k < 4; k++) begin
      reg_read(`SW_ISL_PK_RECORDS + 4 * k, value);
      check(value == 0, $sformatf("%s: packer counter %0d is %0d", what, k, value));
    end
  endtask

  // Every trigger and event lane register at its reset value, read before
  // any event after the reset (section 19.4)
  task automatic trigger_reset_values(string what);
    int unsigned address[$];
    int unsigned reset_value[$];
    int unsigned value;
    address = '{`SW_ISL_TRG_STATUS, `SW_ISL_TRG_FIRES, `SW_ISL_TRG_LATE, `SW_ISL_TRG_LAT_MAX,
                `SW_ISL_TRG_POST_COUNT, `SW_ISL_EVL_LATE, `SW_ISL_EVL_DROPS};
    reset_value = '{0, 0, 0, 0, 0, 0, 0};
    for (int i = 0; i < 4; i++) begin
      address.push_back(`SW_ISL_TIN_COUNT(i));
      reset_value.push_back(0);
    end
    for (int q = 0; q < SEQS; q++) begin
      address = {address, `SW_ISL_TRG_CTRL(q), `SW_ISL_TRG_DELAY(q), `SW_ISL_TRG_WIDTH(q),
                 `SW_ISL_TRG_STATE(q), `SW_ISL_TRG_EVENT_LO(q), `SW_ISL_TRG_EVENT_HI(q),
                 `SW_ISL_TRG_FIRE_LO(q), `SW_ISL_TRG_FIRE_HI(q), `SW_ISL_TRG_FIRE_FRAC(q)};
      reset_value = {reset_value, 0, 100, 16, 0, 0, 0, 0, 0, 0};
      for (int s = 0; s < `SW_ISL_TRG_STAGES; s++) begin
        address = {address, `SW_ISL_TRG_MATCH(q, s), `SW_ISL_TRG_COUNT(q, s),
                   `SW_ISL_TRG_TIME(q, s), `SW_ISL_TRG_SCTRL(q, s)};
        reset_value = {reset_value, 0, 1, 0, 0};
      end
    end
    foreach (address[i]) begin
      reg_read(address[i], value);
      check(value == reset_value[i], $sformatf("%s: register %h reads %h, reset value %h", what,
                                          address[i], value, reset_value[i]));
    end
  endtask

  // The first FRAME record of every port from ring index first on has SEQ 0,
  // and each later one the next, because nothing is dropped and a disabled
  // port takes no START entry
  task automatic seq_from_zero(int first, string what);
    longint next_seq[PORTS] = '{0, 0, 0, 0};
    int records[PORTS] = '{0, 0, 0, 0};
    int wrong = 0;
    for (int i = first; i < ring.size(); i++) begin
      int port;
      if (ring[i].word[0][19:16] != `ISL_REC_FRAME) continue;
      port = int'(ring[i].word[0][21:20]);
      checks++;
      if (ring[i].word[2][63:32] != next_seq[port] && wrong++ < 8)
        error($sformatf("%s: port %0d record %0d has SEQ %0d, expected %0d (section 6.3)", what,
                        port, records[port], ring[i].word[2][63:32], next_seq[port]));
      next_seq[port] = ring[i].word[2][63:32] + 1;
      records[port]++;
    end
    check(wrong == 0, $sformatf("%s: %0d records with an unexpected SEQ", what, wrong));
    for (int p = 0; p < PORTS; p++)
      check(records[p] > 0, $sformatf("%s: no record of port %0d", what, p));
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task automatic test_reset_core();
    int unsigned value;
    int edges_before[SEQS];
    int records_before;
    real t0;
    real snap_ns;
    longint snap_key;
    bit served;
    int analyzed;

    // Phase 0: analysis running when the core reset arrives
    port_role = '{32'h10, 32'h20, 32'h00, 32'h00};
    reset_phase = 0;
    bring_up();
    sid_streams(1, 8, 4'hF);
    for (int s = 1; s <= 8; s++) frer_command(`SW_ISL_FRER_CMD_CLEAR, s);
    t0 = now_ns() + 3000.0;
    reset_grid(t0, 900, 0);
    start_traffic();

    // The sequencer settings become active with the first event or token at
    // or after the apply's key, and an arm takes the threshold then active
    wait_until_ns(t0 + 500.0);
    reg_write(TRG_ARM, 3);
    reg_read(TRG_STATUS, value);
    check(value[1:0] == 2'b11, $sformatf("trigger STATUS %h after arming", value));
    stats_arm(longint'(t0) + 40000);
    wait_until_ns(t0 + 5000.0);
    reset_tin_pulse();

    // Analysis state at the reset
    wait_until_ns(t0 + 14000.0);
    reg_read(TRG_FIRES, value);
    check(value == 0, $sformatf("FIRES %0d before the reset, pulses %0d %0d", value,
                                pulse_edge[0].size(), pulse_edge[1].size()));
    reg_read(`SW_ISL_CORR_CNT(0, 8), value);
    check(value > 0, "no frame outstanding in the correlator at the reset");
    reg_read(`SW_ISL_CORR_CNT(0, 3), value);
    check(value > 0, "no correlator sample before the reset");
    $display("INFO reset_core: %0d frames outstanding in pair 0 at the reset", value);
    reg_read(`SW_ISL_FRER_FRAMES, value);
    check(value > 0, "FRER analyzed no frame before the reset");
    reg_read(`SW_ISL_STATS_STATUS, value);
    check(value[1:0] == 2'b11, $sformatf("statistics STATUS %h, snapshot not scheduled", value));
    for (int q = 0; q < 2; q++) begin
      reg_read(`SW_ISL_TRG_STATE(q), value);
      check(value[4], $sformatf("sequencer %0d STATE %h, not armed before the reset", q, value));
    end
    foreach (edges_before[q]) edges_before[q] = pulse_edge[q].size();
    records_before = ring.size();
    host_stop = 1;
    repeat (300) @(posedge core_clk);

    // Core reset alone with frames on every port. Bursts that have not
    // started are withdrawn, so no mPacket starts while the reset values
    // cross to the receivers, except one on port 2 placed at the first cycle
    // after the reset ends.
    core_rst_n <= 1'b0;
    for (int p = 0; p < PORTS; p++) jobs[p].delete();
    void'(u_pcs0.withdraw_unstarted());
    void'(u_pcs1.withdraw_unstarted());
    void'(u_pcs2.withdraw_unstarted());
    void'(u_pcs3.withdraw_unstarted());
    begin
      mpacket_t first = stream_frame(1, 60000);
      first.at_ns = now_ns() + 23.0 * PERIOD_NS;
      void'(send_mpacket(2, first));
    end
    repeat (20) @(posedge core_clk);
    core_rst_n <= 1'b1;
    core_release_fs = $realtime + 7.0 * CORE_PERIOD;
    repeat (3) @(posedge core_clk);

    // A read in the first cycle after the reset
    s_axil_araddr  <= `SW_ISL_ID;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    @(posedge core_clk);
    served = s_axil_arready;
    s_axil_arvalid <= 1'b0;
    while (!s_axil_rvalid) @(posedge core_clk);
    check(served, "read in the first cycle after the core reset was not accepted");
    check(s_axil_rdata == `SW_ISL_ID_VALUE, $sformatf("ID reads %h after the reset", s_axil_rdata));
    s_axil_rready <= 1'b0;
    trigger_reset_values("right after the core reset");

    // Frames on every port while the port registers hold their reset values
    reset_grid(now_ns() + 1000.0, 100, 50000);

    // Phase 0 checks: nothing survives, nothing fires
    reset_wait_walks();
    reset_tin_pulse();
    wait_ns(3000.0);
    foreach (edges_before[q])
      check(pulse_edge[q].size() == edges_before[q],
            $sformatf("trig_out[%0d] pulsed after the core reset", q));
    reg_read(`SW_ISL_TIN_COUNT(1), value);
    check(value == 1, $sformatf("TIN_COUNT1 %0d, one edge since the reset", value));
    drain_ports(2000.0);
    reset_check_zero("after the core reset");
    wait_until_ns(45000.0);
    reg_read(`SW_ISL_STATS_STATUS, value);
    check(value == 0, $sformatf("statistics STATUS %h past the snapshot time armed before the reset",
                                value));
    check(ring.size() == records_before, $sformatf("%0d records after the core reset with capture off",
                                                  ring.size() - records_before));

    // Phase 1: counting from zero against models that start with the reset
    reset_phase = 1;
    reset_reconfigure();
    reset_wait_walks();
    sid_streams(1, 8, 4'hF);
    for (int s = 1; s <= 8; s++) frer_command(`SW_ISL_FRER_CMD_CLEAR, s);
    foreach (edges_before[q]) edges_before[q] = pulse_edge[q].size();
    records_before = ring.size();
    t0 = now_ns() + 3000.0;
    reset_grid(t0, 900, 1000);
    snap_ns = t0 + 450.5 * GRID_NS;
    snap_key = longint'(snap_ns);
    stats_arm(snap_key);
    start_traffic();
    wait_until_ns(t0 + 500.0);
    reg_write(TRG_ARM, 1);
    reset_tin_pulse();
    wait_until_ns(snap_ns + 500.0);
    stats_wait_complete("snapshot after the reset");
    reset_tin_pulse();
    drain_ports(3000.0);

    isl_stats_key(snap_key);
    void'(isl_stats_run());
    check(isl_stats_margin_ns() > 3.0, $sformatf("stimulus: an end event %0.2f ns from the key",
                                                isl_stats_margin_ns()));
    stats_compare(1, "snapshot after the reset");
    stats_compare(0, "live after the reset");
    isl_frer_snap_key(snap_key);
    analyzed = isl_frer_run();
    for (int s = 1; s <= 8; s++) frer_compare(s, 0, "FRER after the reset");
    for (int s = 1; s <= 8; s++) frer_compare(s, 1, "FRER snapshot after the reset", 1);
    reg_read(`SW_ISL_FRER_FRAMES, value);
    check(value == analyzed, $sformatf("FRER FRAMES %0d, model %0d", value, analyzed));
    void'(isl_corr_run(now_ns() - 2000.0));
    corr_check();

    reg_read(TRG_FIRES, value);
    check(value == 1, $sformatf("FIRES %0d, one arm of sequencer 0 after the reset", value));
    check(pulse_edge[0].size() == edges_before[0] + 1,
          $sformatf("trig_out[0] pulsed %0d times after one arm", pulse_edge[0].size() - edges_before[0]));
    check(pulse_edge[1].size() == edges_before[1], "trig_out[1] pulsed without an arm after the reset");
    reg_read(`SW_ISL_TIN_COUNT(1), value);
    check(value == 3, $sformatf("TIN_COUNT1 %0d, three edges since the reset", value));
    seq_from_zero(records_before, "after the core reset");
    $display("MEASURE %s: %0d analyzed frame ends after the reset, pair 0 %0d samples", test_name,
             analyzed, isl_corr_expect(0, CX_COUNT));
    finish_test(600);
  endtask

  // ---------------------------------------------------------------------------
  // Port reset alone with FRER streams active on the port
  // ---------------------------------------------------------------------------
  localparam int RP_SLOTS = 2200;
  localparam int RP_STOP  = 360;

  // The reset port and its partner carry stream 1, the other pair stream 2
  int reset_port = 0;
  int gate_ports[2];

  function automatic bit other_pair(int port);
    return port == (reset_port ^ 1) || port == (reset_port ^ 3);
  endfunction

  // Sequencers 0 and 1 fire 100 ns after a FRER duplicate on the other pair
  task automatic reset_port_settings();
    bit [PORTS-1:0] ports = 0;
    for (int p = 0; p < PORTS; p++) ports[p] = other_pair(p);
    for (int q = 0; q < 2; q++) begin
      reg_write(`SW_ISL_TRG_MATCH(q, 0), `SW_ISL_TRG_MATCH_CLASS(`SW_ISL_TRG_CLASS_FRER) |
                                         `SW_ISL_TRG_MATCH_PORTS(ports) |
                                         `SW_ISL_TRG_MATCH_MASK(1));
      reg_write(`SW_ISL_TRG_COUNT(q, 0), 1);
      reg_write(`SW_ISL_TRG_CTRL(q), `SW_ISL_TRG_CTRL_LAST(0));
      reg_write(`SW_ISL_TRG_WIDTH(q), 1);
    end
  endtask

  // A firing of sequencer q armed at arm_ns against the model's duplicates on
  // the other pair, with its edge in the first cycle at or after its fire time
  task automatic reset_port_firing(int q, real arm_ns);
    int records[$];
    record_t r;
    real event_rtl;
    real fire;
    int index;
    foreach (ring[i])
      if (ring[i].word[0][19:16] == `ISL_REC_TRIGGER && ring[i].word[0][21:20] == q)
        records.push_back(i);
    check(records.size() == 1 && pulse_edge[q].size() == 1,
          $sformatf("sequencer %0d: %0d TRIGGER records and %0d pulses for one arm", q,
                    records.size(), pulse_edge[q].size()));
    if (records.size() == 0 || pulse_edge[q].size() == 0) return;
    r = ring[records[0]];
    event_rtl = real'(r.word[1]) + real'(r.word[0][63:48]) / 65536.0;
    fire = real'(r.word[2]) + real'(r.word[0][63:48]) / 65536.0;
    index = isl_frer_verdict_near(event_rtl, 0.5, 1);
    check(index >= 0 && other_pair(isl_frame_port(index)),
          $sformatf("sequencer %0d: event at %0.3f ns is no duplicate of ports %0d or %0d in the model",
                    q, event_rtl, reset_port ^ 1, reset_port ^ 3));
    check(event_rtl > arm_ns - 140.0 && event_rtl < arm_ns + 60.0,
          $sformatf("sequencer %0d: event at %0.3f ns, armed at %0.3f ns, duplicates every %0.1f ns",
                    q, event_rtl, arm_ns, GRID_NS));
    check(r.word[2] == r.word[1] + 100 && r.word[3][0] == 0,
          $sformatf("sequencer %0d: fire time %0.3f ns for the event at %0.3f ns, late bit %0d",
                    q, fire, event_rtl, r.word[3][0]));
    check(pulse_edge[q][0] >= fire - 0.001 && pulse_edge[q][0] < fire + PERIOD_NS - 0.001,
          $sformatf("sequencer %0d: trig_out at %0.3f ns, not the first cycle at or after %0.3f ns (section 19.2.4)",
                    q, pulse_edge[q][0], fire));
  endtask

  // Classes 1 to 3 closed for the last 700 ns of every 2,000 ns cycle, on the
  // reset port and on one port of the other pair, running from start_ns
  localparam real RP_CYCLE_NS = 2000.0;
  localparam real RP_OPEN_NS  = 1300.0;

  task automatic reset_port_gates(output longint start_ns);
    gate_list_t list;
    int unsigned earlier;
    int unsigned value;
    start_ns = longint'($ceil((now_ns() + 20000.0) / RP_CYCLE_NS)) * longint'(RP_CYCLE_NS);
    list.entries = 2;
    list.gates = '{8'hFF, 8'hF1};
    list.interval = '{int'(RP_OPEN_NS), int'(RP_CYCLE_NS - RP_OPEN_NS)};
    list.cycle = int'(RP_CYCLE_NS);
    list.extension = 0;
    list.base = start_ns;
    foreach (gate_ports[i]) begin
      int p = gate_ports[i];
      real commit_ns;
      gate_write(p, list);
      commit_ns = now_ns();
      gate_go(p, start_ns, earlier, value);
      check((value & `SW_ISL_GM_STATUS_PENDING) != 0 && (value & `SW_ISL_GM_STATUS_REFUSED) == 0,
            $sformatf("gate commit on port %0d: STATUS %h", p, value));
      isl_rec_gate_entry(p, 0, 8'hFF, RP_OPEN_NS);
      isl_rec_gate_entry(p, 1, 8'hF1, RP_CYCLE_NS - RP_OPEN_NS);
      isl_rec_gate_commit(p, 2, RP_CYCLE_NS, 0.0, real'(start_ns), real'(start_ns), commit_ns,
                          now_ns());
    end
  endtask

  // Stream 2 on the other pair and stream 1 on the reset port and its
  // partner, replicas at line rate, with a gate list on the reset port and on
  // one port of the other pair. The reset port stops before its reset, with
  // a start fragment of stream 3 open and an express frame cut by the reset;
  // the continuation starts in the first word after the reset, and stream 1
  // comes back on the reset port once its time is locked again.
  task automatic test_reset_port();
    real t0;
    real cut_ns;
    real arm_ns[2];
    int id_start;
    int id_cut;
    int id_cont;
    longint first_word;
    int cut_index;
    int relock_slot;
    int analyzed;
    int seen[PORTS];
    int trunc_seen;
    int start_seen;
    int cont_seen;
    bit seq_seen[longint];
    int unsigned value;
    int unsigned locked;
    int unsigned pt_before[2];
    longint gate_start;
    longint unsigned wide;
    mpacket_t frame_a;
    mpacket_t cut;
    int cont_word = 4;
    int cont_lane = 0;

    void'($value$plusargs("cont_word=%d", cont_word));
    void'($value$plusargs("cont_lane=%d", cont_lane));
    void'($value$plusargs("reset_port=%d", reset_port));
    gate_ports = '{reset_port, reset_port ^ 1};
    locked = 1 << (`SW_ISL_STATUS_PORT_LOCKED_SHIFT + reset_port);
    bring_up();
    sid_streams(1, 3, 4'hF);
    for (int s = 1; s <= 3; s++) frer_command(`SW_ISL_FRER_CMD_CLEAR, s);
    reg_read(`SW_ISL_PT_CNT(reset_port, `SW_ISL_PT_CNT_ABANDONED), pt_before[0]);
    reg_read(`SW_ISL_PT_CNT(reset_port, `SW_ISL_PT_CNT_CONT_NO_OPEN), pt_before[1]);
    reset_port_gates(gate_start);

    t0 = real'(gate_start) + 200.0;
    grid_t0 = t0;
    grid_skew = '{0.0, 0.0, 0.0, 0.0};
    for (int k = 0; k < RP_SLOTS; k++) begin
      void'(grid_put(reset_port ^ 1, k, stream_frame(2, 3000 + k)));
      void'(grid_put(reset_port ^ 3, k, stream_frame(2, 3000 + k)));
      void'(grid_put(reset_port ^ 2, k, stream_frame(1, 100 + k)));
      if (k < RP_STOP) void'(grid_put(reset_port, k, stream_frame(1, 100 + k)));
    end
    frame_a = stream_frame(3, 500, 0.0, 600);
    frame_a.kind = MP_START;
    frame_a.final_fragment = 0;
    frame_a.hi = 200;
    frame_a.at_ns = t0 + real'(RP_STOP + 2) * GRID_NS;
    id_start = queue_job(reset_port, frame_a);
    cut = express(1518, 0, 0, 0, 0, 0);
    id_cut = queue_job(reset_port, cut);
    start_traffic();

    // Reset asserted 250 ns into the express frame, held for 120 receive cycles
    wait_job(id_cut);
    cut_ns = sent_first_ns[id_cut] + 250.0;
    cut_index = sent_index[id_cut];
    wait_until_ns(cut_ns);
    @(posedge rx_clk[reset_port]);
    rx_rst_n[reset_port] <= 1'b0;
    reg_write(TRG_ARM, 1);
    arm_ns[0] = last_write_ack_ns;
    repeat (120) @(posedge rx_clk[reset_port]);
    rx_rst_n[reset_port] <= 1'b1;

    // The receive side is released at the third edge, so the word at the
    // fourth edge is the first that it takes. A plusarg moves the
    // continuation's /S/ to a later word and lane.
    first_word = pcs_word_index(reset_port) + cont_word;
    isl_frame_truncate(cut_index, cut_ns);
    isl_frame_port_reset(reset_port);
    frame_a.kind = MP_CONT;
    frame_a.frag = 0;
    frame_a.final_fragment = 1;
    frame_a.lo = 200;
    frame_a.hi = frame_a.frame.size();
    frame_a.at_ns = mono_ns(pcs_slot_time(reset_port, 8 * first_word + cont_lane + 8));
    frame_a.exact = 1;
    id_cont = queue_job(reset_port, frame_a);
    reg_write(TRG_ARM, 2);
    arm_ns[1] = last_write_ack_ns;

    wait_job(id_cont);
    check(sent_first_ns[id_cont] > frame_a.at_ns - 0.2 && sent_first_ns[id_cont] < frame_a.at_ns + 0.2,
          $sformatf("stimulus: the continuation starts at %0.3f ns, not at %0.3f ns in word %0d after the reset",
                    sent_first_ns[id_cont], frame_a.at_ns, cont_word));

    // Stream 1 again on port 0 once its time is locked
    do begin
      repeat (100) @(posedge core_clk);
      reg_read(`SW_ISL_STATUS, value);
    end while ((value & locked) == 0 && now_ns() < cut_ns + 60000.0);
    check((value & locked) != 0, $sformatf("port %0d not locked again 60 us after its reset, STATUS %h",
                                          reset_port, value));
    relock_slot = int'((now_ns() - t0) / GRID_NS) + 40;
    check(relock_slot < RP_SLOTS - 200, $sformatf("stimulus: port %0d locked at slot %0d of %0d",
                                                  reset_port, relock_slot, RP_SLOTS));
    for (int k = relock_slot; k < RP_SLOTS; k++)
      void'(grid_put(reset_port, k, stream_frame(1, 100 + k)));

    // Past the buffer close timer, so every record is in the ring
    drain_ports(8000.0);
    analyzed = isl_frer_run();

    // FRER: stream 1 lost its port 0 copies, stream 2 untouched, the open
    // frame of stream 3 never completed
    for (int s = 1; s <= 3; s++) frer_compare(s, 0, "FRER after the port reset");
    reg_read(`SW_ISL_FRER_FRAMES, value);
    check(value == analyzed, $sformatf("FRER FRAMES %0d, model %0d", value, analyzed));
    reg_read(`SW_ISL_FRER_OVERFLOW, value);
    check(value == 0, $sformatf("FRER OVERFLOW %0d", value));

    // Records: the other ports' frames each once at their times, the reset
    // port's mPackets each once with one truncated
    foreach (seen[p]) seen[p] = 0;
    trunc_seen = 0;
    start_seen = 0;
    cont_seen = 0;
    foreach (ring[i]) begin
      record_t r = ring[i];
      int p;
      real t;
      if (r.word[0][19:16] != `ISL_REC_FRAME) continue;
      p = int'(r.word[0][21:20]);
      t = real'(r.word[1]) + real'(r.word[0][63:48]) / 65536.0;
      if (!r.word[2][28])
        check(other_pair(p) ? r.word[3][31:29] == 2 :
              p != reset_port ? r.word[3][31:29] == 1 : r.word[3][31:29] inside {0, 1, 3},
              $sformatf("port %0d record at %0.3f ns: class %0d", p, t, r.word[3][31:29]));
      if (p == reset_port) begin
        checks++;
        if (seq_seen.exists(r.word[2][63:32]))
          error($sformatf("port %0d: two records with SEQ %0d", p, r.word[2][63:32]));
        seq_seen[r.word[2][63:32]] = 1;
        if (r.word[2][28]) begin
          trunc_seen++;
          check(r.word[2][15:14] == 3 && r.word[2][18:16] == MP_EXPRESS,
                $sformatf("port %0d: the cut record has CHECK %0d and KIND %0d (section 6.7)", p,
                          r.word[2][15:14], r.word[2][18:16]));
        end
        if (r.word[2][18:16] == MP_START) begin
          start_seen++;
          check(r.word[2][15:14] == CHECK_MCRC && !r.word[2][31],
                $sformatf("port %0d: the open start fragment's record has CHECK %0d, FRAME_END %0d",
                          p, r.word[2][15:14], r.word[2][31]));
        end
        if (r.word[2][18:16] == MP_CONT) begin
          cont_seen++;
          check(r.word[2][29] && !r.word[2][31],
                $sformatf("port %0d: the continuation after the reset has PT_SEQ %0d and FRAME_END %0d (section 17.10)",
                          p, r.word[2][29], r.word[2][31]));
        end
      end else begin
        checks++;
        if (seen[p] < sent_first_by_port[p].size())
          check(t > sent_first_by_port[p][seen[p]] - TOL_NS &&
                t < sent_first_by_port[p][seen[p]] + TOL_NS && !r.word[2][28] && !r.word[0][27],
                $sformatf("port %0d record %0d at %0.3f ns, flags %h, sent at %0.3f ns", p,
                          seen[p], t, r.word[2][31:23], sent_first_by_port[p][seen[p]]));
      end
      seen[p]++;
    end
    for (int p = 0; p < PORTS; p++)
      check(seen[p] == mpackets_sent[p], $sformatf("port %0d: %0d FRAME records, %0d mPackets sent",
                                                   p, seen[p], mpackets_sent[p]));
    check(trunc_seen == 1, $sformatf("port %0d: %0d truncated records for one cut mPacket", reset_port,
                                     trunc_seen));
    check(start_seen == 1 && cont_seen == 1,
          $sformatf("port %0d: %0d start fragment and %0d continuation records, one of each sent",
                    reset_port, start_seen, cont_seen));

    // End events: the other ports' counters as the model gives them, the
    // reset port's mPackets and truncations counted once
    void'(isl_stats_run());
    for (int row = 0; row < 128; row++) begin
      int p = (row < 64) ? row / 16 : (row - 64) / 16;
      longint unsigned want = isl_stats_expect(row, 0);
      if (p == reset_port) continue;
      stats_read(row, 0, wide);
      checks++;
      check(wide == want, $sformatf("statistics row %0d (port %0d) %0d, model %0d (section 21.2)",
                                    row, p, wide, want));
    end
    stats_read(16 * reset_port + 2, 0, wide);
    check(wide == mpackets_sent[reset_port], $sformatf("port %0d MPACKETS %0d, %0d sent", reset_port,
                                                   wide, mpackets_sent[reset_port]));
    stats_read(16 * reset_port + 10, 0, wide);
    check(wide == 1, $sformatf("port %0d TRUNC %0d", reset_port, wide));
    reg_read(`SW_ISL_PT_CNT(reset_port, `SW_ISL_PT_CNT_ABANDONED), value);
    check(value - pt_before[0] == 1, $sformatf("port %0d: ABANDONED rose by %0d (section 17.10)",
                                               reset_port, value - pt_before[0]));
    reg_read(`SW_ISL_PT_CNT(reset_port, `SW_ISL_PT_CNT_CONT_NO_OPEN), value);
    check(value - pt_before[1] == 1, $sformatf("port %0d: CONT_NO_OPEN rose by %0d (section 17.10)",
                                               reset_port, value - pt_before[1]));

    // Gate lists still running, and the gate bits of every record
    foreach (gate_ports[i]) begin
      reg_read(`SW_ISL_GM_BASE(gate_ports[i]) + `SW_ISL_GM_STATUS, value);
      check((value & `SW_ISL_GM_STATUS_RUNNING) != 0,
            $sformatf("gate list of port %0d not running after the reset of port %0d, STATUS %h",
                      gate_ports[i], reset_port, value));
    end
    check_gate_bits(real'(gate_start));
    foreach (gate_ports[i])
      check(gate_closed_seen[gate_ports[i]] > 20 && gate_guard_seen[gate_ports[i]] > 5,
            $sformatf("stimulus: port %0d has %0d closed and %0d guard records", gate_ports[i],
                      gate_closed_seen[gate_ports[i]], gate_guard_seen[gate_ports[i]]));

    // Triggers on the other ports, one armed in the reset and one after it
    for (int q = 0; q < 2; q++) reset_port_firing(q, arm_ns[q]);
    for (int q = 2; q < SEQS; q++)
      check(pulse_edge[q].size() == 0, $sformatf("trig_out[%0d] pulsed without an arm", q));
    $display("MEASURE %s: %0d analyzed frame ends, port %0d locked again %0.1f us after its reset, %0d records",
             test_name, analyzed, reset_port, (t0 + relock_slot * GRID_NS - cut_ns) / 1000.0,
             ring.size());
    finish_test(500);
  endtask
