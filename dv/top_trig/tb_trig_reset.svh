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

  // Every trigger and event lane register at its reset value, read before
  // any event after a core reset (section 19.4)
  task automatic trigger_reset_values(string what);
    int unsigned address[$];
    int unsigned reset_value[$];
    int unsigned value;
    address = '{TRG_STATUS, TRG_FIRES, TRG_LATE, TRG_LAT_MAX, TRG_POST, EVL_LATE, EVL_DROPS};
    reset_value = '{0, 0, 0, 0, 0, 0, 0};
    for (int i = 0; i < 4; i++) begin
      address.push_back(TIN_COUNT0 + 4 * i);
      reset_value.push_back(0);
    end
    for (int q = 0; q < SEQS; q++) begin
      int unsigned offsets[9] = '{QR_CTRL, QR_DELAY, QR_WIDTH, QR_STATE, QR_EVENT_LO, QR_EVENT_HI,
                                  QR_FIRE_LO, QR_FIRE_HI, QR_FIRE_FRAC};
      int unsigned resets[9] = '{0, 100, 16, 0, 0, 0, 0, 0, 0};
      foreach (offsets[k]) begin
        address.push_back(seq_reg(q, offsets[k]));
        reset_value.push_back(resets[k]);
      end
      for (int s = 0; s < STAGES; s++)
        for (int k = 0; k < 4; k++) begin
          address.push_back(stage_reg(q, s, 4 * k));
          reset_value.push_back(k == 1 ? 1 : 0);
        end
    end
    foreach (address[i]) begin
      reg_read(address[i], value);
      check(value == reset_value[i], $sformatf("%s: register %h reads %h, reset value %h", what,
                                          address[i], value, reset_value[i]));
    end
  endtask

  // The first FRAME record of every port after a core reset has SEQ 0, and
  // each later one the next, because no mPacket is dropped and a disabled
  // port takes no START entry
  task automatic seq_from_zero(int first, string what);
    longint next_seq[PORTS] = '{0, 0, 0, 0};
    int records[PORTS] = '{0, 0, 0, 0};
    int wrong = 0;
    for (int i = first; i < ring.size(); i++) begin
      int port;
      if (record_type(ring[i]) != `ISL_REC_FRAME) continue;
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

  // Sequencer 0 counts closed-gate events of port 1 towards 10,000, and
  // sequencer 1 needs two edges of trig_in[1], sequencer 2 counts FRER
  // duplicates of a stream bunched on four ports. A core reset alone comes
  // while all three count, with events in the lane and FRER, a gate list
  // running and a statistics snapshot scheduled.
  task automatic test_reset_core();
    int unsigned value;
    int edges[SEQS];
    bit served;
    longint snap_ns;

    seq_simple(0, CLASS_GATE, 4'h2, GK_CLOSED, 100, 1, ON_TIME, "closed gate", 10000);
    seq_simple(1, CLASS_TIN, 4'h0, 4'h2, 100, 1, ON_TIME, "trigger input 1", 2);
    seq_simple(2, CLASS_FRER, 4'hF, FV_DUPLICATE, 100, 1, ON_TIME, "FRER duplicates", 10000);
    bring_up();
    stream_setup(1, 1);
    reg_write(TRG_POST, 7);
    gate_setup(1, 2000.0, 1200.0);
    start_traffic(4'hF);
    wait_ns(2000.0);
    arm(4'h7);
    tin_pulse(4'h2);
    snap_ns = longint'(now_ns()) + 30000;
    reg_write(`SW_ISL_STATS_SNAP_NS, int'(snap_ns % 1000000000));
    reg_write(`SW_ISL_STATS_SNAP_SEC_LO, int'(snap_ns / 1000000000));
    reg_write(`SW_ISL_STATS_SNAP_SEC_HI, 0);
    reg_write(`SW_ISL_STATS_CMD, `SW_ISL_STATS_CMD_ARM);
    for (int n = 0; n < 20; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        mpacket_t m = stream_mpacket(1, 9000 + n);
        m.at_ns = now_ns() + 300.0 + 0.96 * p;
        void'(queue_special(p, m));
      end
      wait_ns(400.0);
    end

    // State at the reset
    reg_read(seq_reg(0, QR_STATE), value);
    check(value[4], $sformatf("sequencer 0 STATE %h, not armed at the reset", value));
    reg_read(seq_reg(1, QR_STATE), value);
    check(value[4], $sformatf("sequencer 1 STATE %h, not armed at the reset", value));
    reg_read(seq_reg(2, QR_STATE), value);
    check(value[4], $sformatf("sequencer 2 STATE %h, not armed at the reset", value));
    reg_read(`SW_ISL_GM_BASE(1) + `SW_ISL_GM_STATUS, value);
    check((value & `SW_ISL_GM_STATUS_RUNNING) != 0, "gate list of port 1 not running at the reset");
    reg_read(`SW_ISL_STATS_STATUS, value);
    check(value[1:0] == 2'b11, $sformatf("statistics STATUS %h, snapshot not scheduled", value));
    reg_read(`SW_ISL_FRER_FRAMES, value);
    check(value > 40, $sformatf("FRER analyzed %0d frames before the reset", value));
    foreach (edges[q]) edges[q] = pulses[q].size();
    check(edges[0] == 0 && edges[1] == 0 && edges[2] == 0, "a sequencer fired before the reset");

    // Core reset alone with frames on every port. Bursts that have not
    // reached the pins are withdrawn, so no mPacket starts while the reset
    // values cross to the receivers.
    host_stop = 1;
    repeat (300) @(posedge core_clk);
    core_rst_n <= 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      background[p] = 0;
      special[p].delete();
    end
    void'(u_pcs0.withdraw_unstarted());
    void'(u_pcs1.withdraw_unstarted());
    void'(u_pcs2.withdraw_unstarted());
    void'(u_pcs3.withdraw_unstarted());

    // An mPacket on port 0 at the pins in the first cycle after the reset
    // ends, which the receiver does not take (section 3.2)
    begin
      mpacket_t first = express(64);
      first.at_ns = now_ns() + 23.0 * PERIOD_NS;
      void'(send_mpacket(0, first));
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
    ring.delete();
    trigger_reset_values("right after the core reset");
    reg_read(`SW_ISL_STATS_STATUS, value);
    check(value == 0, $sformatf("statistics STATUS %h after the core reset", value));
    reg_read(`SW_ISL_FRER_FRAMES, value);
    check(value == 0, $sformatf("FRER FRAMES %0d after the core reset", value));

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
    check(pulses[2].size() == edges[2], "trig_out[2] pulsed with no arm after the reset");
    seq_from_zero(0, "after the core reset");

    // The snapshot armed before the reset never comes
    wait_until_ns(real'(snap_ns) + 1000.0);
    reg_read(`SW_ISL_STATS_STATUS, value);
    check(value == 0, $sformatf("statistics STATUS %h past the snapshot time armed before the reset",
                                value));
  endtask
