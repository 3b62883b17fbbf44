// =============================================================================
// tb_top_adopt.svh : applies that no mPacket adopted
// =============================================================================

  import "DPI-C" function void isl_model_port_latcomp_at(int port, longint latcomp_fs);

  localparam int unsigned ADOPT_LATCOMP    = 32'hEA60_0000;
  localparam real         ADOPT_LATCOMP_NS = 60000.0;
  localparam int          ADOPT_PORTS      = 2;
  localparam int          ADOPT_LENGTH     = 300;

  int adopt_snap[ADOPT_PORTS];
  int unsigned adopt_latcomp[ADOPT_PORTS];

  // Template frame, so that the stream handle in word 3 shows the method
  function automatic void adopt_send(int port, real wire_ns);
    byte unsigned frame[];
    frame = new[ADOPT_LENGTH - 4];
    for (int i = 0; i < frame.size(); i++) frame[i] = byte'($urandom);
    foreach (templates[0].octet[i]) frame[i] = templates[0].octet[i];
    send_express_at(port, core_release_fs + wire_ns * 1.0e6, ADOPT_LENGTH, frame);
  endfunction

  // ---------------------------------------------------------------------------
  // Apply at a key ahead of now
  // ---------------------------------------------------------------------------
  // Ports 0 and 1 take a new snap length, preemption handling and stream
  // method, and port 0 the given latency compensation. Returns once the
  // activation has been reported, which is soon after the command.
  task automatic adopt_apply(int snap, int preempt, int method_step, int unsigned latcomp,
                             real lead_ns, output real key_ns);
    int unsigned value;
    longint key;
    key_ns = real'(longint'(mode_now_ns() + lead_ns));
    for (int p = 0; p < ADOPT_PORTS; p++) begin
      mode_method[p] = (mode_method[p] + method_step) % 4;
      if (p == 0) adopt_latcomp[p] = latcomp;
      adopt_snap[p] = snap;
      port_preempt[p] = preempt;
      isl_model_port_config_at(p, preempt, snap, 0, 0, mode_method[p], key_ns);
      isl_model_port_latcomp_at(p, (longint'(adopt_latcomp[p]) * 1000000) >>> 16);
      reg_write(`SW_ISL_PORT_SNAP_LEN(p), snap);
      reg_write(`SW_ISL_PORT_LATCOMP(p), adopt_latcomp[p]);
      reg_write(`SW_ISL_PORT_CTRL(p), `SW_ISL_PORT_CTRL_ENABLE |
                                      (preempt ? `SW_ISL_PORT_CTRL_PREEMPT : 0));
      reg_write(`SW_ISL_PARSE_PORT(p) + `SW_ISL_PARSE_SID,
                (`SW_ISL_PARSE_SID_RESET & ~`SW_ISL_PARSE_SID_METHOD_MASK) | mode_method[p]);
    end

    reg_write(`SW_ISL_APPLY_NS, longint'(key_ns) % 1000000000);
    reg_write(`SW_ISL_APPLY_SEC_LO, longint'(key_ns) / 1000000000);
    reg_write(`SW_ISL_APPLY_SEC_HI, 0);
    reg_write(`SW_ISL_APPLY_CMD, `SW_ISL_APPLY_CMD_GO | `SW_ISL_APPLY_CMD_AT_TIME);
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_APPLY_STATUS, value);
    end while (value & `SW_ISL_APPLY_STATUS_PENDING);
    check(!(value & `SW_ISL_APPLY_STATUS_REFUSED), $sformatf("apply refused, APPLY_STATUS %h", value));
    reg_read(`SW_ISL_APPLY_KEY_LO, value);
    key = value;
    reg_read(`SW_ISL_APPLY_KEY_HI, value);
    key |= longint'(value) << 32;
    check(key == longint'(key_ns), $sformatf("APPLY_KEY %0d, activation time %0.0f ns", key, key_ns));
    $display("INFO %s: key %0.0f ns, snap %0d, preempt %0d, methods %0d/%0d, port 0 LATCOMP %h",
             test_name, key_ns, snap, preempt, mode_method[0], mode_method[1], adopt_latcomp[0]);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  // Two applies with no mPacket between them on ports 0 and 1. The first
  // mPacket after the second activation is stamped 10 us before its key, so
  // the values of the first apply were in effect at its time. Port 0 takes
  // the latency compensation with the first apply, which tests the receiver's
  // word, and port 1 has it from the bring-up, which tests the core units.
  task automatic test_adopt_pending();
    real key1_ns;
    real key2_ns;
    default_clocks();
    port_latcomp[1] = ADOPT_LATCOMP;
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      mode_preempt[p] = port_preempt[p];
      mode_method[p] = `SW_ISL_PARSE_SID_RESET & `SW_ISL_PARSE_SID_METHOD_MASK;
    end
    for (int p = 0; p < ADOPT_PORTS; p++) adopt_latcomp[p] = port_latcomp[p];
    mode_load_streams();
    wait_locked(60000.0);
    mode_settle();

    // Every port adopts the bring-up values
    for (int p = 0; p < PORTS; p++) adopt_send(p, mode_now_ns() + 2000.0 + 500.0 * p);
    repeat (4000) @(posedge core_clk);

    adopt_apply(96, 0, 1, ADOPT_LATCOMP, 10000.0, key1_ns);
    mode_settle();
    adopt_apply(200, 1, 2, ADOPT_LATCOMP, 10000.0, key2_ns);

    // Stamped 10 us before the second key, then 20 us after it
    for (int p = 0; p < ADOPT_PORTS; p++) begin
      adopt_send(p, key2_ns + ADOPT_LATCOMP_NS - 10000.0 + 700.0 * p);
      adopt_send(p, key2_ns + ADOPT_LATCOMP_NS + 20000.0 + 700.0 * p);
    end

    // A record stamped without the compensation waits for the port's lag
    while (mode_now_ns() < key2_ns + 3.0 * ADOPT_LATCOMP_NS) repeat (100) @(posedge core_clk);
    drain();
    check(frame_records == PORTS + 2 * ADOPT_PORTS,
          $sformatf("%0d frame records, expected %0d", frame_records, PORTS + 2 * ADOPT_PORTS));
    finish_test(60);
  endtask

  // An apply made while port 0's receive domain is in reset, with its key
  // 1 ms ahead. The receiver gets the word in use again right after the
  // reset and the new word a few cycles later, and the mPacket 500 ns after
  // the reset must still run under the old word, with preemption handling
  // off, as the tracker does. A start fragment is bad SMD then.
  task automatic test_adopt_restart();
    real key_ns;
    real assert_fs;
    real release_fs;
    longint slot;
    byte unsigned frame[];
    default_clocks();
    port_preempt[0] = 0;
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      mode_preempt[p] = port_preempt[p];
      mode_method[p] = `SW_ISL_PARSE_SID_RESET & `SW_ISL_PARSE_SID_METHOD_MASK;
    end
    for (int p = 0; p < ADOPT_PORTS; p++) adopt_latcomp[p] = port_latcomp[p];
    wait_locked(60000.0);
    mode_settle();
    isl_model_allow_unlocked(1);

    // The port adopts the word of the bring-up
    slot = send_express(0, 200);
    while ($realtime < pcs_slot_time(0, slot) + 2000.0e6) @(posedge core_clk);

    @(posedge rx_clk[0]);
    rx_rst_n[0] <= 1'b0;
    assert_fs = $realtime;
    adopt_apply(128, 1, 0, port_latcomp[0], 1.0e6, key_ns);
    @(posedge rx_clk[0]);
    rx_rst_n[0] <= 1'b1;
    release_fs = $realtime + 3.0 * pcs_period(0);
    isl_model_port_reset(0, assert_fs, release_fs);
    $display("INFO adopt_restart: port 0 reset from %0.0f to %0.0f ns", assert_fs / 1.0e6,
             release_fs / 1.0e6);

    // One start fragment before the key, one after it
    make_frame(200, frame);
    compose(MP_START, 0, 0, frame, 0, frame.size(), 1'b1);
    send_symbols(0, (pcs_word_index(0) + 200) * 8);
    while (mode_now_ns() < key_ns + 2000.0) repeat (100) @(posedge core_clk);
    make_frame(200, frame);
    compose(MP_START, 1, 0, frame, 0, frame.size(), 1'b1);
    void'(send_next(0));
    drain();
    check(frame_records == 3, $sformatf("%0d frame records, expected 3", frame_records));
    finish_test(60);
  endtask

  // ---------------------------------------------------------------------------
  // Applies in force at their key
  // ---------------------------------------------------------------------------
  import "DPI-C" function void isl_model_adopt_at_key(int enable);

  localparam int SPLIT_SNAP    = 224;
  localparam int SPLIT_BEFORE  = 12;
  localparam int SPLIT_AFTER   = 12;
  localparam real SPLIT_GAP_NS = 260.0;

  // Ten line-event runs on every port, apart by idle words
  task automatic line_runs(int batch);
    bit [23:0] os_data[3] = '{24'h010000, 24'h020000, 24'h5A0F33};
    for (int n = 0; n < 10; n++)
      for (int p = 0; p < PORTS; p++) begin
        if ((n + batch) % 4 == 3) compose_error_run(8 * (1 + n % 3));
        else compose_ordered_set(os_data[(n + batch) % 4], 2 * (1 + n % 2));
        send_line(p);
        while (pcs_backlog(p) > 2) @(posedge core_clk);
      end
  endtask

  // Every port is enabled by the apply of the bring-up and then takes no
  // mPacket. Its line events follow the apply's key by microseconds, so each
  // run is reported, compensated by the port's LATCOMP. The first batch
  // comes 1,000 cycles after the apply and the second once the ports lock.
  // A timed apply then changes every LATCOMP, and the third and fourth
  // batches come 10 us before and 2 us after its key.
  task automatic test_line_idle();
    int unsigned line_latcomp[PORTS] = '{32'h0028_0000, 32'h0000_C000, 32'h0014_0000,
                                        32'h000A_0000};
    int unsigned value;
    real key_ns;
    default_clocks();
    port_latcomp = '{32'h0000_8000, 32'h0032_0000, 32'h0001_4000, 32'h0000_0000};
    unlocked_allowed = 1;
    bring_up();
    isl_model_adopt_at_key(1);
    repeat (1000) @(posedge core_clk);
    line_runs(0);
    wait_locked(60000.0);
    line_runs(1);

    // LATCOMP raised on ports 0, 2 and 3 and lowered on port 1
    do begin
      repeat (200) @(posedge core_clk);
      reg_read(`SW_ISL_APPLY_STATUS, value);
    end while (value & `SW_ISL_APPLY_STATUS_BUSY);
    key_ns = real'(longint'(mode_now_ns() + 12000.0));
    for (int p = 0; p < PORTS; p++) begin
      isl_model_port_config_at(p, port_preempt[p], port_snap[p], 0, 0,
                               `SW_ISL_PARSE_SID_RESET & `SW_ISL_PARSE_SID_METHOD_MASK, key_ns);
      isl_model_port_latcomp_at(p, (longint'(line_latcomp[p]) * 1000000) >>> 16);
      reg_write(`SW_ISL_PORT_LATCOMP(p), line_latcomp[p]);
    end
    reg_write(`SW_ISL_APPLY_NS, longint'(key_ns) % 1000000000);
    reg_write(`SW_ISL_APPLY_SEC_LO, longint'(key_ns) / 1000000000);
    reg_write(`SW_ISL_APPLY_SEC_HI, 0);
    reg_write(`SW_ISL_APPLY_CMD, `SW_ISL_APPLY_CMD_GO | `SW_ISL_APPLY_CMD_AT_TIME);
    do reg_read(`SW_ISL_APPLY_STATUS, value); while (value & `SW_ISL_APPLY_STATUS_PENDING);
    check(!(value & `SW_ISL_APPLY_STATUS_REFUSED), $sformatf("apply refused, APPLY_STATUS %h", value));
    while (mode_now_ns() < key_ns - 10000.0) @(posedge core_clk);
    line_runs(2);
    while (mode_now_ns() < key_ns + 2000.0) @(posedge core_clk);
    line_runs(3);

    repeat (2000) @(posedge core_clk);
    for (int p = 0; p < PORTS; p++) void'(send_express(p, 64 + p));
    drain();
    for (int p = 0; p < PORTS; p++)
      check(line_records[p] == 40, $sformatf("port %0d: %0d LINE records for 40 line-event runs",
                                             p, line_records[p]));
    check(frame_records == PORTS, $sformatf("%0d frame records, expected %0d", frame_records,
                                            PORTS));
    finish_test(100);
  endtask

  // A timed apply raises every port's LATCOMP from 0, its snap length from
  // 128 to 224 and its stream method by one, with mPackets of 300 octets
  // across the key. One mPacket of each port starts between the key and the
  // key plus its new LATCOMP and may run under either apply, but under one
  // only. Those clear of that span run under the apply their time gives.
  task automatic test_adopt_split();
    int unsigned split_latcomp[PORTS] = '{32'h0096_0000, 32'h0078_0000, 32'h005A_0000,
                                         32'h003C_0000};
    int method = `SW_ISL_PARSE_SID_RESET & `SW_ISL_PARSE_SID_METHOD_MASK;
    int unsigned value;
    real key_ns;
    longint key;
    default_clocks();
    bring_up();
    mode_load_streams();
    wait_locked(60000.0);
    isl_model_adopt_at_key(1);
    for (int p = 0; p < PORTS; p++) adopt_send(p, mode_now_ns() + 1000.0 + 300.0 * p);
    repeat (2000) @(posedge core_clk);

    // Apply 12 to 15 us ahead, once the bring-up's apply has settled
    do begin
      repeat (200) @(posedge core_clk);
      reg_read(`SW_ISL_APPLY_STATUS, value);
    end while (value & `SW_ISL_APPLY_STATUS_BUSY);
    key_ns = real'(longint'(mode_now_ns() + 12000.0 + real'($urandom_range(0, 3000))));
    for (int p = 0; p < PORTS; p++) begin
      isl_model_port_config_at(p, port_preempt[p], SPLIT_SNAP, 0, 0, (method + 1) % 4, key_ns);
      isl_model_port_latcomp_at(p, (longint'(split_latcomp[p]) * 1000000) >>> 16);
      reg_write(`SW_ISL_PORT_SNAP_LEN(p), SPLIT_SNAP);
      reg_write(`SW_ISL_PORT_LATCOMP(p), split_latcomp[p]);
      reg_write(`SW_ISL_PARSE_PORT(p) + `SW_ISL_PARSE_SID,
                (`SW_ISL_PARSE_SID_RESET & ~`SW_ISL_PARSE_SID_METHOD_MASK) | ((method + 1) % 4));
    end
    reg_write(`SW_ISL_APPLY_NS, longint'(key_ns) % 1000000000);
    reg_write(`SW_ISL_APPLY_SEC_LO, longint'(key_ns) / 1000000000);
    reg_write(`SW_ISL_APPLY_SEC_HI, 0);
    reg_write(`SW_ISL_APPLY_CMD, `SW_ISL_APPLY_CMD_GO | `SW_ISL_APPLY_CMD_AT_TIME);
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_APPLY_STATUS, value);
    end while (value & `SW_ISL_APPLY_STATUS_PENDING);
    check(!(value & `SW_ISL_APPLY_STATUS_REFUSED), $sformatf("apply refused, APPLY_STATUS %h", value));
    reg_read(`SW_ISL_APPLY_KEY_LO, value);
    key = value;
    reg_read(`SW_ISL_APPLY_KEY_HI, value);
    key |= longint'(value) << 32;
    check(key == longint'(key_ns), $sformatf("APPLY_KEY %0d, activation time %0.0f ns", key, key_ns));
    $display("INFO %s: key %0.0f ns", test_name, key_ns);

    // mPackets 260 ns apart, so that a record stamped with the new LATCOMP
    // never falls behind the one before it
    for (int k = -SPLIT_BEFORE; k <= SPLIT_AFTER; k++)
      for (int p = 0; p < PORTS; p++) begin
        real first_ns = key_ns + real'(split_latcomp[p]) / 131072.0 + 3.0 * p + SPLIT_GAP_NS * k;
        adopt_send(p, first_ns);
      end
    while (mode_now_ns() < key_ns + SPLIT_GAP_NS * SPLIT_AFTER + 2000.0)
      repeat (100) @(posedge core_clk);
    drain();
    check(frame_records == PORTS * (2 + SPLIT_BEFORE + SPLIT_AFTER),
          $sformatf("%0d frame records, expected %0d", frame_records,
                    PORTS * (2 + SPLIT_BEFORE + SPLIT_AFTER)));
    check(isl_model_stat(27) + isl_model_stat(28) == PORTS && isl_model_stat(29) == PORTS,
          $sformatf("stimulus: %0.0f mPackets matched next to the key, %0.0f with another stream handle under the new apply, %0d sent",
                    isl_model_stat(27) + isl_model_stat(28), isl_model_stat(29), PORTS));
    finish_test(100);
  endtask
