// =============================================================================
// tb_trig_reset.svh : core reset with events and arms in flight
// =============================================================================

  // Ports, comparators and sequencers as the bring-up writes them, taken by
  // one apply after a core reset alone
  task automatic trig_reconfigure();
    int unsigned value;
    int unsigned want = 0;
    isl_trig_init(verbose);
    isl_rec_gate_reset();
    for (int p = 0; p < PORTS; p++) begin
      reg_write(`SW_ISL_PORT_MAX_LEN(p), 9216);
      reg_write(`SW_ISL_PORT_SNAP_LEN(p), 128);
      reg_write(`SW_ISL_PORT_CTRL(p), `SW_ISL_PORT_CTRL_ENABLE | `SW_ISL_PORT_CTRL_PREEMPT);
      isl_trig_preempt(p, 1);
      cmp_write(p, MARKER_CMP, CMP_ENABLE | MARKER_OFFSET, 32'hFFFF_FFFF, MARKER_VALUE);
    end
    for (int q = 0; q < SEQS; q++) begin
      reg_write(seq_reg(q, QR_CTRL), seq_ctrl[q]);
      reg_write(seq_reg(q, QR_DELAY), seq_delay[q]);
      reg_write(seq_reg(q, QR_WIDTH), seq_width[q]);
      isl_trig_seq_ctrl(q, seq_ctrl[q], seq_delay[q], seq_width[q]);
      for (int s = 0; s < STAGES; s++) begin
        reg_write(stage_reg(q, s, 0), stage_match[q][s]);
        reg_write(stage_reg(q, s, 4), stage_count[q][s]);
        reg_write(stage_reg(q, s, 8), stage_time[q][s]);
        reg_write(stage_reg(q, s, 12), stage_sctrl[q][s]);
        isl_trig_stage(q, s, stage_match[q][s], stage_count[q][s], stage_time[q][s],
                       stage_sctrl[q][s]);
      end
    end
    apply_now();
    reg_write(`SW_ISL_CLOSE_TIMEOUT, 2000);
    dma_setup(1);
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
    repeat (400) @(posedge core_clk);
  endtask

  // Sequencer 0 counts closed-gate events of port 1 towards 10,000, and
  // sequencer 1 needs two edges of trig_in[1]. A core reset alone comes while
  // both count, with events in the lane and a gate list running.
  task automatic test_reset_core();
    int unsigned value;
    int edges[SEQS];
    bit served;

    seq_simple(0, CLASS_GATE, 4'h2, GK_CLOSED, 100, 1, ON_TIME, "closed gate", 10000);
    seq_simple(1, CLASS_TIN, 4'h0, 4'h2, 100, 1, ON_TIME, "trigger input 1", 2);
    bring_up();
    gate_setup(1, 2000.0, 1200.0);
    start_traffic(4'hF);
    wait_ns(2000.0);
    arm(4'h3);
    tin_pulse(4'h2);
    wait_ns(8000.0);

    // State at the reset
    reg_read(seq_reg(0, QR_STATE), value);
    check(value[4], $sformatf("sequencer 0 STATE %h, not armed at the reset", value));
    reg_read(seq_reg(1, QR_STATE), value);
    check(value[4], $sformatf("sequencer 1 STATE %h, not armed at the reset", value));
    reg_read(`SW_ISL_GM_BASE(1) + `SW_ISL_GM_STATUS, value);
    check((value & `SW_ISL_GM_STATUS_RUNNING) != 0, "gate list of port 1 not running at the reset");
    foreach (edges[q]) edges[q] = pulses[q].size();
    check(edges[0] == 0 && edges[1] == 0, "a sequencer fired before the reset");

    // Core reset alone with frames on every port. Bursts that have not
    // reached the pins are withdrawn, so no mPacket starts while the reset
    // values cross to the receivers.
    host_stop = 1;
    repeat (300) @(posedge core_clk);
    core_rst_n <= 1'b0;
    for (int p = 0; p < PORTS; p++) background[p] = 0;
    void'(u_pcs0.withdraw_unstarted());
    void'(u_pcs1.withdraw_unstarted());
    void'(u_pcs2.withdraw_unstarted());
    void'(u_pcs3.withdraw_unstarted());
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
    ring.delete();
    reg_read(TRG_LAT_MAX, value);
    check(value == 0, $sformatf("LAT_MAX %0d right after the core reset", value));

    // The second edge of the pre-reset arm, and traffic on ports that hold
    // their reset values: nothing fires and nothing is counted
    wait_ns(1000.0);
    start_traffic(4'hF);
    tin_pulse(4'h2);
    wait_ns(5000.0);
    foreach (edges[q])
      check(pulses[q].size() == edges[q], $sformatf("trig_out[%0d] pulsed after the core reset", q));
    reg_read(TRG_STATUS, value);
    check(value == 0, $sformatf("trigger STATUS %h after the core reset", value));
    reg_read(TRG_FIRES, value);
    check(value == 0, $sformatf("FIRES %0d after the core reset", value));
    reg_read(TRG_LATE, value);
    check(value == 0, $sformatf("LATE %0d after the core reset", value));
    reg_read(TRG_LAT_MAX, value);
    check(value <= SPEC_DECISION_NS, $sformatf("LAT_MAX %0d after one trigger input edge", value));
    reg_read(TIN_COUNT0 + 4, value);
    check(value == 1, $sformatf("TIN_COUNT1 %0d, one edge since the reset", value));
    reg_read(EVL_LATE, value);
    check(value == 0, $sformatf("EVL_LATE %0d after the core reset", value));
    reg_read(EVL_DROPS, value);
    check(value == 0, $sformatf("EVL_DROPS %0d after the core reset", value));
    for (int p = 0; p < PORTS; p++) begin
      reg_read(EVB_DROPS0 + 4 * p, value);
      check(value == 0, $sformatf("EVB_DROPS%0d %0d after the core reset", p, value));
      reg_read(`SW_ISL_GM_BASE(p) + `SW_ISL_GM_STATUS, value);
      check((value & `SW_ISL_GM_STATUS_RUNNING) == 0,
            $sformatf("gate list of port %0d running after the core reset, STATUS %h", p, value));
      for (int k = 0; k < 5; k++) begin
        reg_read(`SW_ISL_BLD_CNT(p, k), value);
        check(value == 0, $sformatf("port %0d builder counter %0d is %0d after the core reset", p,
                                    k, value));
      end
    end
    quiet_ports();
    check(ring.size() == 0, $sformatf("%0d records after the core reset with capture off",
                                     ring.size()));

    // Counting from zero against a model that starts at the reset: one arm
    // of sequencer 0 fires once on the first of three marker frames
    seq_simple(0, CLASS_CMP, 4'hF, 1 << MARKER_CMP, 100, 1, ON_TIME, "marker");
    trig_reconfigure();
    gate_setup(1, 2000.0, 1200.0);
    start_traffic(4'hF);
    wait_ns(2000.0);
    arm(4'h1);
    for (int n = 0; n < 3; n++) begin
      int id = send_marker(n % PORTS);
      wait_special(id);
      wait_ns(1000.0);
    end
    wait_pulse(0, edges[0]);
    tin_pulse(4'h2);
    tin_pulse(4'h2);
    settle_and_check(1);
    reg_read(TRG_FIRES, value);
    check(value == 1, $sformatf("FIRES %0d for one arm after the reset", value));
    check(pulses[1].size() == edges[1], "trig_out[1] pulsed with no arm after the reset");
    reg_read(TIN_COUNT0 + 4, value);
    check(value == 3, $sformatf("TIN_COUNT1 %0d, three edges since the reset", value));
  endtask
