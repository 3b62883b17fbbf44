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
  // Apply at a key 10 us ahead
  // ---------------------------------------------------------------------------
  // Ports 0 and 1 take a new snap length, preemption handling and stream
  // method, and port 0 the given latency compensation. Returns once the
  // activation has been reported.
  task automatic adopt_apply(int snap, int preempt, int method_step, int unsigned latcomp,
                             output real key_ns);
    int unsigned value;
    longint key;
    key_ns = real'(longint'(mode_now_ns() + 10000.0));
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
    $display("INFO adopt_pending: key %0.0f ns, snap %0d, preempt %0d, methods %0d/%0d, port 0 LATCOMP %h",
             key_ns, snap, preempt, mode_method[0], mode_method[1], adopt_latcomp[0]);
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

    adopt_apply(96, 0, 1, ADOPT_LATCOMP, key1_ns);
    mode_settle();
    adopt_apply(200, 1, 2, ADOPT_LATCOMP, key2_ns);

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
