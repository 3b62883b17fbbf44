// =============================================================================
// tb_top_modes.svh : run-time mode switches under traffic
// =============================================================================

  import "DPI-C" function void isl_model_port_config_at(int port, int preempt, int snap,
                                                        int filter_en, int filter_mask,
                                                        int sid_method, real key_ns);
  import "DPI-C" function void isl_model_key_frame_clear();
  import "DPI-C" function void isl_model_key_frame_octets(longint octets, int count);
  import "DPI-C" function int isl_model_key_of_frame(int port, int method, output longint key_lo,
                                                     output longint key_hi);
  import "DPI-C" function void isl_model_sid_add(int port, longint key_lo, longint key_hi,
                                                 int handle);
  import "DPI-C" function void isl_model_trigger_expect(int sequencer, real event_ns, int stops,
                                                        int post_count);
  import "DPI-C" function int isl_model_mode_check();

  // Span around an activation key in which no /S/ may fall (the model's guard)
  localparam real MODE_GUARD_BEFORE_NS = 150.0;
  localparam real MODE_GUARD_AFTER_NS  = 450.0;
  localparam int  MODE_TEMPLATES       = 12;

  real mode_key_ns;
  real mode_dense_from_ns;
  real mode_dense_until_ns;
  bit  mode_traffic_stop;
  int  mode_role[PORTS];
  int  mode_pair[PORTS];
  int  mode_preempt[PORTS];
  int  mode_method[PORTS];

  function automatic real mode_now_ns();
    return ($realtime - core_release_fs) / 1.0e6;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream table
  // ---------------------------------------------------------------------------
  // Keys of the first templates under every method on every port, so the
  // handle in word 3 shows which method a port had adopted
  task automatic mode_load_streams();
    int inserted = 0;
    for (int t = 0; t < MODE_TEMPLATES && t < templates.size(); t++) begin
      isl_model_key_frame_clear();
      for (int i = 0; i < templates[t].octet.size(); i += 8) begin
        longint chunk = 0;
        int n = (templates[t].octet.size() - i < 8) ? templates[t].octet.size() - i : 8;
        for (int j = 0; j < n; j++) chunk |= longint'(templates[t].octet[i+j]) << (8 * j);
        isl_model_key_frame_octets(chunk, n);
      end
      for (int method = 0; method < 4; method++)
        for (int p = 0; p < PORTS; p++) begin
          longint key_lo;
          longint key_hi;
          int unsigned status;
          int handle = 1 + 64 * t + 16 * method + p;
          if (!isl_model_key_of_frame(p, method, key_lo, key_hi)) continue;
          reg_write(`SW_ISL_SID_KEY0, key_lo[31:0]);
          reg_write(`SW_ISL_SID_KEY1, key_lo[63:32]);
          reg_write(`SW_ISL_SID_KEY2, key_hi[31:0]);
          reg_write(`SW_ISL_SID_KEY_CTRL, int'(key_hi[33:32]) | (p << 4));
          reg_write(`SW_ISL_SID_HANDLE, handle);
          reg_write(`SW_ISL_SID_CMD, `SW_ISL_SID_CMD_INSERT);
          do reg_read(`SW_ISL_SID_STATUS, status); while (status & `SW_ISL_SID_STATUS_BUSY);
          check((status & `SW_ISL_SID_STATUS_DONE) && (status & `SW_ISL_SID_STATUS_FOUND) &&
                !(status & `SW_ISL_SID_STATUS_FULL),
                $sformatf("INSERT of template %0d method %0d port %0d: STATUS %h", t, method, p,
                          status));
          isl_model_sid_add(p, key_lo, key_hi, handle);
          inserted++;
        end
    end
    $display("INFO modes: %0d stream keys inserted", inserted);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  // Frame from one of the templates whose keys are in the table, or any frame
  function automatic void mode_frame(int length, output byte unsigned frame[]);
    int t = $urandom_range(0, MODE_TEMPLATES - 1);
    if ($urandom_range(0, 3) == 0 || templates[t].octet.size() > length - 4) begin
      make_frame(length, frame);
      return;
    end
    frame = new[length - 4];
    for (int i = 0; i < frame.size(); i++) frame[i] = byte'($urandom);
    foreach (templates[t].octet[i]) frame[i] = templates[t].octet[i];
  endfunction

  // Slots from the port's next free slot to a time
  function automatic int slots_until(int port, real t_ns);
    real slot_fs = pcs_period(port) / 8.0;
    real from_fs = pcs_slot_time(port, pcs_next_free(port));
    real to_fs = core_release_fs + t_ns * 1.0e6;
    return (to_fs > from_fs) ? int'((to_fs - from_fs) / slot_fs) + 1 : 0;
  endfunction

  // Line rate while dense, sparse otherwise, and never a /S/ in the guard of
  // the next activation key
  task automatic mode_traffic(int port);
    while (!mode_traffic_stop) begin
      real start_ns;
      int gap = IFG_SLOTS;
      int draw = $urandom_range(0, 99);
      int length = $urandom_range(0, 3) == 0 ? $urandom_range(64, 1518) : $urandom_range(64, 300);
      int flags = $urandom_range(0, 99) < error_percent ? 1 << $urandom_range(0, 3) : 0;
      bit preempted = draw < 15;
      real span_ns = (preempted ? 2.0 * length + 700.0 : length + 40.0) * 0.32 + 50.0;
      byte unsigned frame[];

      // Queue at most 2 us ahead, so a key 10 us ahead is never overtaken
      while ((pcs_backlog(port) > 3 ||
              pcs_slot_time(port, pcs_next_free(port)) > $realtime + 2.0e9) && !mode_traffic_stop)
        @(posedge core_clk);
      start_ns = (pcs_slot_time(port, pcs_next_free(port) + IFG_SLOTS) - core_release_fs) / 1.0e6;
      if (start_ns < mode_dense_from_ns || start_ns > mode_dense_until_ns)
        gap = $urandom_range(2000, 12000);
      start_ns += real'(gap - IFG_SLOTS) * pcs_period(port) / 8.0e6;

      // Move the whole group past the guard when it would reach into it
      if (mode_key_ns > 0.0 && start_ns < mode_key_ns + MODE_GUARD_AFTER_NS &&
          start_ns + span_ns > mode_key_ns - MODE_GUARD_BEFORE_NS)
        gap = slots_until(port, mode_key_ns + MODE_GUARD_AFTER_NS + real'($urandom_range(0, 200)));
      if (gap < IFG_SLOTS) gap = IFG_SLOTS;

      if (preempted) begin
        // A spacer express frame carries the gap, then the fragments follow
        void'(send_express(port, 64, 0, gap));
        send_preempted(port, length < 200 ? 200 : length, $urandom_range(2, 3),
                       $urandom_range(0, 1) ? 64 : 0);
      end else begin
        mode_frame(length, frame);
        compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1, flags,
                $urandom_range(0, frame.size() - 1));
        void'(send_next(port, gap));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Switches
  // ---------------------------------------------------------------------------
  // ROLE_STATUS from the roles of 10.5: a pair is valid with exactly one
  // ingress and one egress, and in conflict with more than one of either
  function automatic int unsigned expected_role_status();
    int unsigned value = 0;
    for (int n = 0; n < 2; n++) begin
      int ingress = 0;
      int egress = 0;
      for (int p = 0; p < PORTS; p++)
        if (mode_pair[p] == n) begin
          if (mode_role[p] == 1) ingress++;
          if (mode_role[p] == 2) egress++;
        end
      if (ingress == 1 && egress == 1) value |= 1 << n;
      if (ingress > 1 || egress > 1) value |= 1 << (2 + n);
    end
    return value;
  endfunction

  // New roles, preemption handling, snap, filter and stream method on every
  // port, applied at a key 10 us ahead of the traffic. Every switch changes
  // each port's role, preemption handling and stream method.
  task automatic mode_switch(int step);
    int unsigned value;
    longint key;
    real key_ns = real'(longint'(mode_now_ns() + 10000.0));
    int preempt[PORTS];
    int snap[PORTS];
    int filter_en[PORTS];
    int filter_mask[PORTS];
    int method[PORTS];
    string text = "";

    // Nothing already queued may start at or after the key
    for (int p = 0; p < PORTS; p++)
      check(pcs_slot_time(p, pcs_next_free(p)) < core_release_fs +
            (key_ns - MODE_GUARD_BEFORE_NS) * 1.0e6,
            $sformatf("port %0d traffic already queued past the key %0.0f ns", p, key_ns));
    mode_key_ns = key_ns;
    mode_dense_from_ns = key_ns - 3000.0;
    mode_dense_until_ns = key_ns + 3000.0;

    // The model learns the new settings before any burst can be queued past
    // the key
    for (int p = 0; p < PORTS; p++) begin
      preempt[p] = !mode_preempt[p];
      snap[p] = $urandom_range(0, 2) == 0 ? $urandom_range(1, 400) : 128;
      filter_en[p] = $urandom_range(0, 3) == 0;
      filter_mask[p] = $urandom_range(1, 15);
      method[p] = (mode_method[p] + $urandom_range(1, 3)) % 4;
      mode_role[p] = (mode_role[p] + $urandom_range(1, 3)) % 4;
      mode_pair[p] = $urandom_range(0, 1);
      mode_preempt[p] = preempt[p];
      mode_method[p] = method[p];
      isl_model_port_config_at(p, preempt[p], snap[p], filter_en[p], filter_mask[p], method[p],
                               key_ns);
      text = {text, $sformatf(" %0d:%0d/%0d/%0d/%0d/%0d", p, mode_role[p], preempt[p], snap[p],
                              filter_en[p] ? filter_mask[p] : 0, method[p])};
    end

    for (int p = 0; p < PORTS; p++) begin
      reg_write(`SW_ISL_PORT_SNAP_LEN(p), snap[p]);
      reg_write(`SW_ISL_PORT_FILTER_MASK(p), filter_mask[p]);
      reg_write(`SW_ISL_PORT_CTRL(p), `SW_ISL_PORT_CTRL_ENABLE |
                                      (preempt[p] ? `SW_ISL_PORT_CTRL_PREEMPT : 0) |
                                      (filter_en[p] ? `SW_ISL_PORT_CTRL_FILTER_EN : 0) |
                                      (mode_role[p] << `SW_ISL_PORT_CTRL_ROLE_SHIFT) |
                                      (mode_pair[p] ? `SW_ISL_PORT_CTRL_PAIR : 0));
      reg_write(`SW_ISL_PARSE_PORT(p) + `SW_ISL_PARSE_SID,
                (`SW_ISL_PARSE_SID_RESET & ~`SW_ISL_PARSE_SID_METHOD_MASK) | method[p]);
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
    reg_read(`SW_ISL_ROLE_STATUS, value);
    check(value == expected_role_status(),
          $sformatf("ROLE_STATUS %h, expected %h", value, expected_role_status()));
    $display("INFO modes: step %0d key %0.0f ns, port:role/preempt/snap/filter/method%s", step,
             key_ns, text);
  endtask

  // Wait for the settling of the last apply to end
  task automatic mode_settle();
    int unsigned value;
    do begin
      repeat (500) @(posedge core_clk);
      reg_read(`SW_ISL_APPLY_STATUS, value);
    end while (value & `SW_ISL_APPLY_STATUS_BUSY);
    mode_key_ns = 0.0;
  endtask

  // A trigger input edge that the armed sequencer 0 turns into a triggered
  // stop, then capture enabled again in continuous mode
  task automatic mode_triggered_stop(int post_count);
    real edge_ns;
    int unsigned value;
    int unsigned markers;
    reg_read(`SW_ISL_PK_MARKERS, markers);
    reg_write(`SW_ISL_TRG_POST_COUNT, post_count);
    reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN | (1 << `SW_ISL_CAPTURE_CTRL_MODE_SHIFT));
    reg_write(`SW_ISL_TRG_ARM, 1);
    reg_read(`SW_ISL_TRG_STATUS, value);
    check(value[0], $sformatf("sequencer 0 not armed, STATUS %h", value));

    // Edge in mid-cycle, high for four cycles
    @(posedge core_clk);
    #(real'($urandom_range(300, 2200)) * 1000.0);
    trig_in[0] = 1'b1;
    edge_ns = mode_now_ns();
    isl_model_trigger_expect(0, edge_ns, 1, post_count);
    repeat (4) @(posedge core_clk);
    trig_in[0] = 1'b0;
    while (trig_out[0] !== 1'b1 && mode_now_ns() < edge_ns + 1000.0) @(posedge core_clk);
    check(trig_out[0] === 1'b1, "trig_out[0] did not rise after the trigger input edge");
    $display("INFO modes: trigger input edge at %0.1f ns, POST_COUNT %0d", edge_ns, post_count);

    // The specification leaves open what a cleared capture enable does to a
    // count in progress, so the enable is cleared only after the STOPPED
    // record has been placed (PK_MARKERS counts it with the TRIGGER record).
    // Records after it go to a stop marker until capture is enabled again.
    mode_dense_until_ns = edge_ns + 8000.0;
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_PK_MARKERS, value);
    end while (value < markers + 2 && mode_now_ns() < edge_ns + 30000.0);
    check(value >= markers + 2, $sformatf("PK_MARKERS %0d, no STOPPED record within 30 us", value));
    repeat (2000) @(posedge core_clk);
    reg_write(`SW_ISL_CAPTURE_CTRL, 1 << `SW_ISL_CAPTURE_CTRL_MODE_SHIFT);
    repeat (1000) @(posedge core_clk);
    reg_read(`SW_ISL_TRG_FIRES, value);
    check(value == 1, $sformatf("FIRES %0d after one trigger input edge", value));
    reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN);
  endtask

  task automatic test_modes();
    int steps = 3;
    void'($value$plusargs("steps=%d", steps));
    default_clocks();
    error_percent = 10;
    unlocked_allowed = 0;
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      mode_preempt[p] = port_preempt[p];
      mode_method[p] = `SW_ISL_PARSE_SID_RESET & `SW_ISL_PARSE_SID_METHOD_MASK;
      mode_role[p] = 0;
    end
    mode_load_streams();
    wait_locked(60000.0);

    // Sequencer 0 stops capture on trig_in[0], active from the first key on
    reg_write(`SW_ISL_TRG_MATCH(0, 0), `SW_ISL_TRG_MATCH_CLASS(`SW_ISL_TRG_CLASS_TIN) |
                                       `SW_ISL_TRG_MATCH_MASK(1));
    reg_write(`SW_ISL_TRG_COUNT(0, 0), 1);
    reg_write(`SW_ISL_TRG_CTRL(0), `SW_ISL_TRG_CTRL_LAST(0) | `SW_ISL_TRG_CTRL_STOP);

    // The apply of the bring-up settles for 262,144 ns after its key
    mode_settle();
    mode_dense_from_ns = 0.0;
    mode_dense_until_ns = mode_now_ns() + 3000.0;
    fork
      mode_traffic(0);
      mode_traffic(1);
      mode_traffic(2);
      mode_traffic(3);
      begin
        for (int step = 0; step < steps; step++) begin
          repeat (1500) @(posedge core_clk);
          mode_switch(step);
          case (step % 3)
            0: reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN |
                                               (2 << `SW_ISL_CAPTURE_CTRL_MODE_SHIFT));
            1: begin
              while (mode_now_ns() < mode_key_ns + 1000.0) @(posedge core_clk);
              mode_triggered_stop($urandom_range(20, 120));
            end
            default: ;
          endcase
          if (step + 1 < steps) mode_settle();
        end
        while (mode_now_ns() < mode_key_ns + 5000.0) @(posedge core_clk);
        mode_traffic_stop = 1;
      end
    join
    drain();
    check(isl_model_mode_check() == 0, "TRIGGER or STOPPED records differ from the model");
    finish_test(5000);
  endtask
