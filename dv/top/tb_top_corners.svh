// =============================================================================
// tb_top_corners.svh : fragment-count and drop-accounting corner tests
// =============================================================================

  import "DPI-C" function longint isl_model_tracker_count(int port, int index);

  localparam int TRACKER_COUNTERS = 12;

  // Model statistics (isl_model_stat)
  localparam int MSTAT_FRAG_BREAK  = 22;
  localparam int MSTAT_ANL_CHECKED = 23;
  localparam int MSTAT_ANL_SKIPPED = 24;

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

  // Fragment runs of the rounds: fragments, and the one left out
  localparam int FRAGMENT_PLAN[5][2] = '{'{6, -1}, '{7, 5}, '{7, 4}, '{8, -1}, '{7, 6}};

  // Fragment counts wrapping from 3 to 0, with and without a continuation
  // missing on either side of the wrap, between line-rate traffic
  task automatic fragment_rounds(int port, int rounds);
    int plan[5][2] = FRAGMENT_PLAN;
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
    int breaks = 0;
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

    // A continuation left out breaks the count, and with it the mCRC chain,
    // so every later continuation of the frame has FRAG_BREAK
    for (int p = 0; p < PORTS; p++)
      for (int n = 0; n < rounds; n++) begin
        int pick = (n + p) % 5;
        if (FRAGMENT_PLAN[pick][1] >= 0) breaks += FRAGMENT_PLAN[pick][0] - 1 - FRAGMENT_PLAN[pick][1];
      end
    check(isl_model_stat(MSTAT_FRAG_BREAK) == breaks,
          $sformatf("%0.0f records with FRAG_BREAK, %0d continuations after a missing one",
                    isl_model_stat(MSTAT_FRAG_BREAK), breaks));
    check(isl_model_stat(MSTAT_ANL_SKIPPED) == 0,
          $sformatf("tracker fields of %0.0f records not checked", isl_model_stat(MSTAT_ANL_SKIPPED)));
    check(isl_model_stat(MSTAT_ANL_CHECKED) == isl_model_stat(1),
          $sformatf("tracker fields checked on %0.0f of %0.0f frame records",
                    isl_model_stat(MSTAT_ANL_CHECKED), isl_model_stat(1)));
    check_no_drops();
    finish_test(2000);
  endtask

  // ---------------------------------------------------------------------------
  // Starts received without data
  // ---------------------------------------------------------------------------
  localparam int MSTAT_WITHOUT_DATA = 25;
  localparam int MSTAT_DISCARDED    = 26;

  // Express mPacket of a few random data octets and its check octets
  function automatic void compose_short(int octets);
    byte unsigned frame[] = new[octets];
    foreach (frame[i]) frame[i] = byte'($urandom);
    compose(MP_EXPRESS, 0, 0, frame, 0, octets, 1'b1);
  endfunction

  // A 64-octet frame A from lane 0 of a word, so its /T/ is on lane 0 nine
  // words on, and in that word the /S/ of a short mPacket B, which the
  // same-word rule refuses. The /S/ of C follows in the first or second word
  // after B's, and a frame D starts after C's delivery words.
  function automatic void send_hidden_start(int port, int word_after, bit short_c);
    byte unsigned frame[];
    longint word_a = (pcs_next_free(port) + IFG_SLOTS + 7) / 8;
    longint word_b = word_a + 9;
    longint slot_b;
    longint end_b;
    longint lowest;
    longint slot_c;
    int octets_b;

    make_frame(64, frame);
    compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
    send_symbols(port, 8 * word_a);

    // B ends in time for C's word
    do begin
      slot_b = 8 * word_b + $urandom_range(1, 7);
      octets_b = $urandom_range(0, 3);
      end_b = slot_b + 12 + octets_b;
      lowest = end_b + 1 > 8 * (word_b + word_after) ? end_b + 1 : 8 * (word_b + word_after);
    end while (lowest > 8 * (word_b + word_after) + 7);
    compose_short(octets_b);
    send_symbols(port, slot_b);

    slot_c = $urandom_range(int'(lowest - 8 * (word_b + word_after)), 7) +
             8 * (word_b + word_after);
    if (short_c) begin
      compose_short($urandom_range(0, 8));
    end else begin
      make_frame($urandom_range(64, 300), frame);
      compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
    end
    send_symbols(port, slot_c);

    make_frame($urandom_range(64, 200), frame);
    compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
    send_symbols(port, pcs_next_free(port) + IFG_SLOTS > 8 * (word_b + 5) ?
                       pcs_next_free(port) + IFG_SLOTS : 8 * (word_b + 5));
  endfunction

  // Express mPacket of its header alone, ended by /T/
  function automatic void compose_header_only();
    sym_octet.delete();
    sym_ctrl.delete();
    put_ctrl(`ISL_CC_START);
    for (int i = 0; i < 6; i++) put_data(`ISL_PREAMBLE);
    put_data(code_table[0]);
    put_ctrl(`ISL_CC_TERM);
  endfunction

  // As send_hidden_start, with B and C of their headers alone, so that a
  // third /S/ (E) falls in B's second delivery word while C waits. E starts
  // nothing and is counted in an error line event, and the word after C's
  // delivery words carries that event, so D starts a word later.
  function automatic void send_discarded_start(int port);
    byte unsigned frame[];
    longint word_a = (pcs_next_free(port) + IFG_SLOTS + 7) / 8;
    longint word_b = word_a + 9;

    make_frame(64, frame);
    compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
    send_symbols(port, 8 * word_a);
    compose_header_only();
    send_symbols(port, 8 * word_b + 1);
    compose_header_only();
    send_symbols(port, 8 * word_b + 10);
    compose_short($urandom_range(0, 4));
    send_symbols(port, 8 * word_b + 19 + $urandom_range(0, 4));

    make_frame($urandom_range(64, 200), frame);
    compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
    send_symbols(port, pcs_next_free(port) + IFG_SLOTS > 8 * (word_b + 6) ?
                       pcs_next_free(port) + IFG_SLOTS : 8 * (word_b + 6));
  endfunction

  // Rounds 0 to 3 of every six try each combination of C's word and length,
  // and rounds 4 and 5 a discarded start
  task automatic hidden_start_rounds(int port, int rounds);
    for (int n = 0; n < rounds; n++) begin
      repeat ($urandom_range(200, 600)) @(posedge core_clk);
      hold_traffic[port] = 1;
      while (pcs_backlog(port) > 2) @(posedge core_clk);
      if (n % 6 < 4) send_hidden_start(port, 1 + n % 2, n % 6 < 2);
      else send_discarded_start(port);
      hold_traffic[port] = 0;
    end
  endtask

  // Every combination of C's word and length on every port between
  // line-rate traffic. B and C are each recorded with length 0 and a code
  // error, and D with its data. A start discarded while another waits is
  // counted in an error line event.
  task automatic test_hidden_start();
    int rounds = 12;
    int discards = 0;
    void'($value$plusargs("rounds=%d", rounds));
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    fork
      traffic_all(25000.0, 4'b1111);
      hidden_start_rounds(0, rounds);
      hidden_start_rounds(1, rounds);
      hidden_start_rounds(2, rounds);
      hidden_start_rounds(3, rounds);
    join
    drain();
    check(isl_model_stat(MSTAT_WITHOUT_DATA) == 2 * rounds * PORTS,
          $sformatf("%0.0f starts received without data, %0d sent",
                    isl_model_stat(MSTAT_WITHOUT_DATA), 2 * rounds * PORTS));
    for (int n = 0; n < rounds; n++) discards += (n % 6 >= 4) * PORTS;
    check(isl_model_stat(MSTAT_DISCARDED) == discards,
          $sformatf("%0.0f starts discarded, %0d sent", isl_model_stat(MSTAT_DISCARDED),
                    discards));
    check_no_drops();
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

  // ---------------------------------------------------------------------------
  // Builder drop markers dropped in staging
  // ---------------------------------------------------------------------------
  import "DPI-C" function void isl_model_builder_markers_dropped(int possible);
  import "DPI-C" function real isl_model_marker_octets();
  import "DPI-C" function real isl_model_builder_octets();
  import "DPI-C" function real isl_model_unseen(int record_type);

  // Line events every third word on every port, faster than the record lane
  // takes them, so the builders drop records and write their own markers.
  // With frame_every set, every such item is a 64-octet frame instead.
  task automatic line_storm(int port, real until_fs, int frame_every = 0);
    int n = 0;
    while ($realtime < until_fs) begin
      while (pcs_backlog(port) > 6) @(posedge core_clk);
      if (frame_every != 0 && n % frame_every == frame_every - 1) begin
        void'(send_express(port, 64));
      end else begin
        if (n % 2 == 0) compose_error_run(8);
        else compose_ordered_set(n % 4 == 1 ? 24'h010000 : 24'h020000, 2);
        send_line(port);
      end
      n++;
    end
  endtask

  // The host memory stops taking beats under the storm, as in the stall
  // test, so staging fills and the packer drops builder markers with the
  // records around them. Each dropped builder marker must count as the
  // records it stands for. Staging admits nothing while the memory is
  // stopped, so the bound on a staging marker does not apply here.
  task automatic test_dropmix();
    int unsigned value;
    int unsigned builder_drops = 0;
    real until_fs;
    default_clocks();
    bring_up();
    isl_model_builder_markers_dropped(1);
    wait_locked(60000.0);

    // Every port takes its configuration with an mPacket first
    for (int p = 0; p < PORTS; p++) void'(send_express(p, 64));
    repeat (400) @(posedge core_clk);

    u_mem.accept_percent = 0;
    u_mem.aw_accept_percent = 0;
    $display("INFO dropmix: host memory stopped at %0.0f ns", $realtime / 1.0e6);
    until_fs = $realtime + 20000.0e6;
    fork
      line_storm(0, until_fs);
      line_storm(1, until_fs);
      line_storm(2, until_fs);
      line_storm(3, until_fs);
    join

    // The builders write their markers once the lane has drained their
    // record buffers, about 21 us after the storm, and staging must still be
    // full then
    repeat (12000) @(posedge core_clk);
    u_mem.accept_percent = 80;
    u_mem.aw_accept_percent = 80;
    $display("INFO dropmix: host memory resumed at %0.0f ns", $realtime / 1.0e6);
    drain();

    // Drops by the builders that no builder marker in the ring shows were
    // counted in packer markers
    for (int p = 0; p < PORTS; p++) begin
      reg_read(`SW_ISL_BLD_CNT(p, `SW_ISL_BLD_CNT_DROPS), value);
      builder_drops += value;
    end
    $display("MEASURE dropmix: %0d records dropped by the builders, %0.0f of them in builder markers in the ring, %0.0f records in packer markers",
             builder_drops, isl_model_stat(12), isl_model_stat(2) - isl_model_stat(12));
    check(builder_drops > isl_model_stat(12),
          "no builder marker was dropped in staging, so the case was not exercised");
    reg_read(`SW_ISL_PK_DROPS, value);
    check(value == isl_model_stat(2) - isl_model_stat(12),
          $sformatf("PK_DROPS %0d, packer markers count %0.0f", value,
                    isl_model_stat(2) - isl_model_stat(12)));

    // A line event's record is 32 octets and its WIRELEN 0, so only the
    // records that the packer dropped itself add octets
    reg_read(`SW_ISL_PK_DROP_OCTETS, value);
    check(value == isl_model_marker_octets() &&
          real'(value) == 32.0 * (isl_model_stat(2) - isl_model_stat(12) - builder_drops),
          $sformatf("PK_DROP_OCTETS %0d, packer markers hold %0.0f octets, expected %0.0f", value,
                    isl_model_marker_octets(),
                    32.0 * (isl_model_stat(2) - isl_model_stat(12) - builder_drops)));
    finish_test(1000);
  endtask

  // The records and octets that builder markers missing from the ring stood
  // for, split from the packer's own drops. Every frame has WIRELEN 64 and
  // LEN 96 at the snap length of 128, and every line event WIRELEN 0 and LEN
  // 32. The frames and line events that never reached the ring were dropped
  // either by the packer, counting their LEN, or by a builder whose marker
  // was then lost, counting their WIRELEN. The builder counters give how many
  // frames the second group holds. PK_DROPS and PK_DROP_OCTETS must count
  // both groups, and equal what the packer's markers in the ring count.
  task automatic check_hidden_markers(output real hidden_records, output real hidden_frames);
    int unsigned value;
    int unsigned builder_drops = 0;
    int unsigned builder_octets = 0;
    real hidden_octets;
    real own_frames;
    real own_lines;
    real expected;
    for (int p = 0; p < PORTS; p++) begin
      reg_read(`SW_ISL_BLD_CNT(p, `SW_ISL_BLD_CNT_DROPS), value);
      builder_drops += value;
      reg_read(`SW_ISL_BLD_CNT(p, `SW_ISL_BLD_CNT_DROP_OCTETS), value);
      builder_octets += value;
    end
    hidden_records = real'(builder_drops) - isl_model_stat(12);
    hidden_octets = real'(builder_octets) - isl_model_builder_octets();
    hidden_frames = hidden_octets / 64.0;
    own_frames = isl_model_unseen(0) - hidden_frames;
    own_lines = isl_model_unseen(1) - (hidden_records - hidden_frames);
    $display("MEASURE %s: %0d records and %0d octets dropped by the builders, %0.0f records (%0.0f frames) in builder markers in the ring, %0.0f records and %0.0f octets in builder markers lost, %0.0f frames and %0.0f line events dropped by the packer",
             test_name, builder_drops, builder_octets, isl_model_stat(12),
             isl_model_builder_octets() / 64.0, hidden_records, hidden_octets, own_frames,
             own_lines);
    check(hidden_octets >= 0.0 && hidden_frames == real'(longint'(hidden_frames)),
          $sformatf("octets of the lost builder markers %0.0f, not a multiple of 64",
                    hidden_octets));
    check(hidden_records >= hidden_frames && own_frames >= 0.0 && own_lines >= 0.0,
          $sformatf("records unseen in the ring (%0.0f frames, %0.0f line events) do not cover the lost builder markers",
                    isl_model_unseen(0), isl_model_unseen(1)));

    reg_read(`SW_ISL_PK_DROPS, value);
    expected = own_frames + own_lines + hidden_records;
    check(value == expected && value == isl_model_stat(2) - isl_model_stat(12),
          $sformatf("PK_DROPS %0d, expected %0.0f, packer markers count %0.0f", value, expected,
                    isl_model_stat(2) - isl_model_stat(12)));
    reg_read(`SW_ISL_PK_DROP_OCTETS, value);
    expected = 96.0 * own_frames + 32.0 * own_lines + hidden_octets;
    check(value == expected && value == isl_model_marker_octets(),
          $sformatf("PK_DROP_OCTETS %0d, expected %0.0f, packer markers hold %0.0f", value,
                    expected, isl_model_marker_octets()));
  endtask

  // The storm of test-top-dropmix with a 64-octet frame as every 16th item,
  // so that the builder markers dropped in staging count frames
  task automatic test_dropwire();
    real until_fs;
    real hidden_records;
    real hidden_frames;
    default_clocks();
    bring_up();
    isl_model_builder_markers_dropped(1);
    wait_locked(60000.0);

    for (int p = 0; p < PORTS; p++) void'(send_express(p, 64));
    repeat (400) @(posedge core_clk);

    u_mem.accept_percent = 0;
    u_mem.aw_accept_percent = 0;
    until_fs = $realtime + 20000.0e6;
    fork
      line_storm(0, until_fs, 16);
      line_storm(1, until_fs, 16);
      line_storm(2, until_fs, 16);
      line_storm(3, until_fs, 16);
    join
    repeat (12000) @(posedge core_clk);
    u_mem.accept_percent = 80;
    u_mem.aw_accept_percent = 80;
    drain();
    check_hidden_markers(hidden_records, hidden_frames);
    check(hidden_frames > 0.0, "no builder marker that counted frames was dropped in staging");
    finish_test(1000);
  endtask

  // The storm with frames while the host memory runs, stopped for 25.6 us
  // as in the stall test once builder markers reach staging, about 25 us
  // into the storm. Builder markers before and after the stop reach the ring
  // and are checked alone, and those placed while staging is full are
  // dropped with the records around them.
  task automatic test_dropstall();
    real until_fs;
    real hidden_records;
    real hidden_frames;
    default_clocks();
    bring_up();
    isl_model_builder_markers_dropped(1);
    wait_locked(60000.0);

    for (int p = 0; p < PORTS; p++) void'(send_express(p, 64));
    repeat (400) @(posedge core_clk);

    until_fs = $realtime + 50000.0e6;
    fork
      line_storm(0, until_fs, 16);
      line_storm(1, until_fs, 16);
      line_storm(2, until_fs, 16);
      line_storm(3, until_fs, 16);
      begin
        repeat (10000) @(posedge core_clk);
        u_mem.accept_percent = 0;
        $display("INFO host memory stopped at %0.0f ns", $realtime / 1.0e6);
        repeat (10000) @(posedge core_clk);
        u_mem.accept_percent = 80;
        $display("INFO host memory resumed at %0.0f ns", $realtime / 1.0e6);
      end
    join
    drain();
    check_hidden_markers(hidden_records, hidden_frames);
    check(isl_model_builder_octets() > 0.0, "no builder marker in the ring counted a frame");
    check(hidden_frames > 0.0, "no builder marker that counted frames was dropped in staging");
    finish_test(1000);
  endtask

  // An error response on a data burst in the middle of the storm with
  // frames, while the host memory runs. The buffers lost to the error hold
  // builder markers, and the DMA error marker must count the records and
  // octets they stood for.
  task automatic test_axierr_markers();
    real until_fs;
    real hidden_records;
    real hidden_frames;
    default_clocks();
    bring_up();
    isl_model_builder_markers_dropped(1);
    wait_locked(60000.0);

    for (int p = 0; p < PORTS; p++) void'(send_express(p, 64));
    repeat (400) @(posedge core_clk);

    // The builders fall behind about 15 us into the storm, and their markers
    // reach staging every few hundred ns from about 30 us on, behind the
    // record lane's backlog
    until_fs = $realtime + 40000.0e6;
    fork
      line_storm(0, until_fs, 16);
      line_storm(1, until_fs, 16);
      line_storm(2, until_fs, 16);
      line_storm(3, until_fs, 16);
      begin
        repeat (14000) @(posedge core_clk);
        u_mem.error_burst = u_mem.bursts_by_id[0] + 4;
      end
    join

    // Frames over 10 us after the restart, so capture is seen to run again.
    // Those that arrive before staging restarts are dropped into the error
    // marker. They are 64 octets long, as the storm's, for the octet count
    // of the drops.
    while (restarts == 0 && $realtime < until_fs + 40000.0e6) @(posedge core_clk);
    for (int n = 0; n < 20; n++) begin
      for (int p = 0; p < PORTS; p++) void'(send_express(p, 64));
      repeat (200) @(posedge core_clk);
    end
    drain();
    check(u_mem.errors_sent == 1, $sformatf("%0d error responses sent", u_mem.errors_sent));
    check(buffers_error == 1, $sformatf("%0d error completions", buffers_error));
    check(restarts == 1, $sformatf("%0d restarts", restarts));
    check(markers_after_restart == 1, "no drop marker first after the restart");
    check_hidden_markers(hidden_records, hidden_frames);
    check(hidden_records > 0.0, "no builder marker was lost to the error");
    check(hidden_frames > 0.0, "no builder marker lost to the error counted a frame");
    finish_test(1000);
  endtask

  // ---------------------------------------------------------------------------
  // Port reset with a preemptable frame open
  // ---------------------------------------------------------------------------
  // A start fragment opens a frame, an express frame is cut by the port's
  // reset, and the frame's continuation follows the reset. The tracker must
  // count the open frame as abandoned and the continuation as CONT_NO_OPEN
  // (section 17.10), and the receiver flags it FRAG_BREAK.
  task automatic port_reset_open(int port, output int unsigned delta_no_open,
                                 output int unsigned delta_abandoned);
    byte unsigned frame[];
    int unsigned before_no_open;
    int unsigned before_abandoned;
    int unsigned value;
    longint slot;
    real assert_fs;
    real release_fs;

    hold_traffic[port] = 1;
    while (pcs_backlog(port) != 0) @(posedge core_clk);
    repeat (200) @(posedge core_clk);
    reg_read(`SW_ISL_PT_CNT(port, `SW_ISL_PT_CNT_CONT_NO_OPEN), before_no_open);
    reg_read(`SW_ISL_PT_CNT(port, `SW_ISL_PT_CNT_ABANDONED), before_abandoned);

    make_frame(600, frame);
    compose(MP_START, frame_number[port], 0, frame, 0, 200, 1'b0);
    void'(send_next(port));
    slot = send_express(port, 1518);
    while ($realtime < pcs_slot_time(port, slot) + 250.0e6) @(posedge core_clk);
    @(posedge rx_clk[port]);
    rx_rst_n[port] <= 1'b0;
    assert_fs = $realtime;
    repeat (120) @(posedge rx_clk[port]);
    rx_rst_n[port] <= 1'b1;
    release_fs = $realtime + 3.0 * pcs_period(port);
    isl_model_port_reset(port, assert_fs, release_fs);

    // The continuation at the first word after the reset
    compose(MP_CONT, frame_number[port], 0, frame, 200, frame.size(), 1'b1);
    send_symbols(port, (pcs_word_index(port) + 4) * 8);
    frame_number[port] = (frame_number[port] + 1) & 3;
    while (pcs_backlog(port) != 0) @(posedge core_clk);
    repeat (200) @(posedge core_clk);
    reg_read(`SW_ISL_PT_CNT(port, `SW_ISL_PT_CNT_CONT_NO_OPEN), value);
    delta_no_open = value - before_no_open;
    reg_read(`SW_ISL_PT_CNT(port, `SW_ISL_PT_CNT_ABANDONED), value);
    delta_abandoned = value - before_abandoned;
    hold_traffic[port] = 0;
    $display("INFO port %0d reset from %0.0f to %0.0f ns with a frame open", port,
             assert_fs / 1.0e6, release_fs / 1.0e6);
  endtask

  task automatic test_reset_open();
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    isl_model_allow_unlocked(1);
    fork
      traffic_all(40000.0, 4'b1111);
      for (int p = 0; p < PORTS; p++) begin
        int unsigned no_open;
        int unsigned abandoned;
        repeat (2000) @(posedge core_clk);
        port_reset_open(p, no_open, abandoned);
        check(no_open == 1, $sformatf("port %0d: CONT_NO_OPEN rose by %0d for the continuation after the reset",
                                      p, no_open));
        check(abandoned == 1, $sformatf("port %0d: ABANDONED rose by %0d for the frame open at the reset",
                                        p, abandoned));
      end
    join
    drain();
    check(isl_model_stat(7) >= PORTS, $sformatf("%0.0f records truncated by the resets",
                                                isl_model_stat(7)));
    finish_test(1000);
  endtask
