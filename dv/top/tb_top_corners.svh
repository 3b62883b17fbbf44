// =============================================================================
// tb_top_corners.svh : fragment-count and drop-accounting corner tests
// =============================================================================

  import "DPI-C" function longint isl_model_tracker_count(int port, int index);

  localparam int TRACKER_COUNTERS = 12;

  // ---------------------------------------------------------------------------
  // Fragment runs
  // ---------------------------------------------------------------------------
  // A preemptable frame cut into equal fragments, one of which may be left
  // out (skip -1 sends them all), with an express frame after every fragment
  // but the last
  function automatic void send_fragment_run(int port, int fragments, int skip, int length);
    byte unsigned frame[];
    int step;
    make_frame(length, frame);
    step = frame.size() / fragments;
    for (int k = 0; k < fragments; k++) begin
      int lo = k * step;
      bit last = (k + 1 == fragments);
      int hi = last ? frame.size() : lo + step;
      if (k != skip) begin
        compose(k == 0 ? MP_START : MP_CONT, frame_number[port], (k - 1) & 3, frame, lo, hi,
                last);
        void'(send_next(port));
      end
      if (!last) void'(send_express(port, $urandom_range(64, 200)));
    end
    frame_number[port] = (frame_number[port] + 1) & 3;
  endfunction

  // Fragment counts wrapping from 3 to 0, with and without a continuation
  // missing on either side of the wrap, between line-rate traffic
  task automatic fragment_rounds(int port, int rounds);
    // fragments, left out
    int plan[5][2] = '{'{6, -1}, '{7, 5}, '{7, 4}, '{8, -1}, '{7, 6}};
    for (int n = 0; n < rounds; n++) begin
      int pick = (n + port) % 5;
      repeat ($urandom_range(200, 600)) @(posedge core_clk);
      hold_traffic[port] = 1;
      while (pcs_backlog(port) > 2) @(posedge core_clk);
      send_fragment_run(port, plan[pick][0], plan[pick][1], 100 * plan[pick][0] + 4);
      hold_traffic[port] = 0;
    end
  endtask

  task automatic test_fragwrap();
    int rounds = 10;
    void'($value$plusargs("rounds=%d", rounds));
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    fork
      traffic_all(25000.0, 4'b1111);
      fragment_rounds(0, rounds);
      fragment_rounds(1, rounds);
      fragment_rounds(2, rounds);
      fragment_rounds(3, rounds);
    join
    drain();

    // Tracker counters against the decisions the model made on every mPacket
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < TRACKER_COUNTERS; k++) begin
        int unsigned value;
        longint expected = isl_model_tracker_count(p, k);
        reg_read(`SW_ISL_PT_CNT(p, k), value);
        check(value == expected, $sformatf("port %0d tracker counter %0d is %0d, expected %0d", p,
                                           k, value, expected));
      end
      check(isl_model_tracker_count(p, `SW_ISL_PT_CNT_FRAG_COUNT) >= rounds / 5,
            $sformatf("port %0d: only %0d FRAG_COUNT decisions", p,
                      isl_model_tracker_count(p, `SW_ISL_PT_CNT_FRAG_COUNT)));
    end
    begin
      string text = "";
      int shown[3] = '{`SW_ISL_PT_CNT_FRAG_COUNT, `SW_ISL_PT_CNT_ASSEMBLED, `SW_ISL_PT_CNT_ABANDONED};
      foreach (shown[i])
        for (int p = 0; p < PORTS; p++) text = {text, $sformatf(" %0d", isl_model_tracker_count(p, shown[i]))};
      $display("MEASURE fragwrap: FRAG_COUNT, ASSEMBLED and ABANDONED by port:%s", text);
    end
    finish_test(2000);
  endtask

  // ---------------------------------------------------------------------------
  // Drops at the end of traffic
  // ---------------------------------------------------------------------------
  // Bound on a staging marker from its first counted record to the host: the
  // specification's CLOSE_TIMEOUT + 1,500 core cycles from the drop decision,
  // the longest wait in the record lane before that decision (D_rec, T_max,
  // L_max and 8 cycles), and an allowance of the testbench for the host
  // memory's write responses and the completion poll
  function automatic real marker_bound_ns(int close_cycles);
    real lane_ns = 192.0 + 2949.12 + 80.0 + 8.0 * 2.56;
    real host_ns = 2.0 * u_mem.max_resp_delay_fs / 1.0e6 + 2000.0;
    return real'(close_cycles + 1500) * 2.56 + lane_ns + host_ns;
  endfunction

  // Records longer than a 4 KiB buffer are dropped with nothing after them, one
  // at a time, with an open buffer or none, and each staging marker must reach
  // the host within the bound. No frame follows the last one.
  task automatic test_dropend();
    int close_cycles = 2000;
    int rounds = 8;
    real bound_ns;
    void'($value$plusargs("rounds=%d", rounds));
    default_clocks();
    port_snap = '{16344, 16344, 16344, 16344};
    trailing_frame = 0;
    bring_up(1, close_cycles);
    bound_ns = marker_bound_ns(close_cycles);
    isl_model_marker_bound(bound_ns);
    isl_model_strict_markers(1);
    wait_locked(60000.0);
    for (int n = 0; n < rounds; n++) begin
      int port = n % PORTS;
      // Odd rounds open a buffer first, so the marker goes ahead of its
      // timer close
      if (n % 2 == 1) begin
        void'(send_express(port, 200));
        void'(send_express(port, 300));
      end
      void'(send_express(port, 9000 + n));
      while (pcs_backlog(port) != 0) @(posedge core_clk);
      repeat (int'((bound_ns + 4000.0) / 2.56)) @(posedge core_clk);
    end
    drain();
    check(isl_model_stat(2) == rounds, $sformatf("%0.0f records counted as dropped, %0d sent too long",
                                                isl_model_stat(2), rounds));
    finish_test(200);
  endtask
