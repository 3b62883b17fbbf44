// =============================================================================
// tb_top_load.svh : long-frame mix and core reset during a clock cut
// =============================================================================

  // ---------------------------------------------------------------------------
  // Long frames among short ones
  // ---------------------------------------------------------------------------
  // Back-to-back mPackets for a number of receive words: 64- or 65-octet
  // frames, and one express frame of 2,000 to 9,216 octets in twenty
  // Each /S/ is on lane 0 or 4, at least 12 octets after the last /T/
  function automatic void send_aligned(int port, int length);
    byte unsigned frame[];
    make_frame(length, frame);
    compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
    send_symbols(port, ((pcs_next_free(port) + IFG_SLOTS + 3) / 4) * 4);
  endfunction

  task automatic long_mix(int port, longint words);
    longint last_slot = pcs_next_free(port) + words * 8;
    while (pcs_next_free(port) < last_slot) begin
      while (pcs_backlog(port) > 6) @(posedge core_clk);
      if ($urandom_range(0, 99) < 5) send_aligned(port, $urandom_range(2000, 9216));
      else send_aligned(port, $urandom_range(64, 65));
    end
  endtask

  // The host memory takes 80% of beats and answers every burst after 2 us,
  // or with +ideal_slave every beat at once and answers after one cycle
  task automatic test_longmix();
    longint words = 16000;
    longint sent_before;
    real start_fs;
    real builder_markers;
    void'($value$plusargs("words=%d", words));
    default_clocks();
    if ($test$plusargs("ideal_slave")) begin
      u_mem.accept_percent = 100;
      u_mem.aw_accept_percent = 100;
      foreach (u_mem.min_resp_delay_fs[i]) u_mem.min_resp_delay_fs[i] = CORE_PERIOD;
      u_mem.max_resp_delay_fs = 0.0;
    end else begin
      u_mem.accept_percent = 80;
      u_mem.aw_accept_percent = 80;
      foreach (u_mem.min_resp_delay_fs[i]) u_mem.min_resp_delay_fs[i] = 2.0e9;
      u_mem.max_resp_delay_fs = 0.0;
    end
    bring_up();
    wait_locked(60000.0);

    sent_before = bursts_sent[0] + bursts_sent[1] + bursts_sent[2] + bursts_sent[3];
    start_fs = $realtime;
    fork
      long_mix(0, words);
      long_mix(1, words);
      long_mix(2, words);
      long_mix(3, words);
    join
    $display("MEASURE longmix: %0d mPackets on four ports in %0.1f us",
             bursts_sent[0] + bursts_sent[1] + bursts_sent[2] + bursts_sent[3] - sent_before,
             ($realtime - start_fs) / 1.0e9);
    drain();

    builder_markers = isl_model_stat(12);
    $display("MEASURE longmix: %0.0f records dropped, %0.0f of them by the builders",
             isl_model_stat(2), builder_markers);
    check(builder_markers == 0, $sformatf("%0.0f records in builder drop markers",
                                          builder_markers));
    check_no_drops();
    report_rates(real'(words) * pcs_period(0) / 1.0e6);
    finish_test(1000);
  endtask

  // ---------------------------------------------------------------------------
  // Core reset during a receive clock cut
  // ---------------------------------------------------------------------------
  // Idle word, a word of /E/, idle word
  function automatic void send_error_word(int port);
    compose_error_run(8);
    send_symbols(port, ((pcs_next_free(port) + 7) / 8) * 8 + 8);
  endfunction

  // Port 2 stops its receive clock between mPackets, the core is reset while
  // it is stopped, and the clock returns long after the core has been set up
  // again. With +no_cut the clock keeps running, which checks the sequence
  // itself.
  task automatic test_cut_reset();
    int port = 2;
    int stop_cycles = $urandom_range(300, 800);
    int reset_cycles = $urandom_range(3, 23);
    int return_cycles = $urandom_range(1000, 3000);
    bit cut = !$test$plusargs("no_cut");
    real stop_fs;
    real assert_fs;
    real return_fs;
    longint records_before;
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    isl_model_allow_unlocked(1);

    // Traffic, then four short frames each followed by an error word
    begin
      real until_fs = $realtime + 4000.0e6;
      fork
        line_rate(0, until_fs, 64, 300, 0);
        line_rate(1, until_fs, 64, 300, 0);
        line_rate(2, until_fs, 64, 300, 0);
        line_rate(3, until_fs, 64, 300, 0);
      join
    end
    for (int n = 0; n < 4; n++) begin
      void'(send_express(port, 64));
      send_error_word(port);
    end
    while (pcs_backlog(port) != 0) @(posedge core_clk);
    repeat (40) @(posedge core_clk);

    // The host stops polling before the reset
    host_stop = 1;
    wait (!host_running);
    records_before = records_parsed;

    // Cut between mPackets
    @(posedge rx_clk[port]);
    stop_fs = $realtime;
    if (cut) begin
      isl_model_clock_stop(port, stop_fs, stop_fs);
      pcs_halt(port, 1);
    end
    repeat (stop_cycles) @(posedge core_clk);

    // Core reset and set-up, as software does it
    assert_fs = $realtime;
    core_rst_n <= 1'b0;
    repeat (reset_cycles) @(posedge core_clk);
    core_rst_n <= 1'b1;
    core_release_fs = $realtime + 7.0 * CORE_PERIOD;
    repeat (3) @(posedge core_clk);
    isl_model_time_origin(core_release_fs, 1.0);

    // The clock returns while software sets the block up again
    fork
      begin
        while ($realtime < core_release_fs + real'(return_cycles) * CORE_PERIOD)
          @(posedge core_clk);
        return_fs = $realtime;
        if (cut) pcs_halt(port, 0);
      end
      begin
        host_stop = 0;
        buffers_seen = 0;
        configure_ports();
        isl_model_core_reset(assert_fs, real'(apply_key_ns));
        for (int i = 0; i < DESCRIPTORS; i++) u_mem.clear_range(desc_addr[i], 4096);
        reg_write(`SW_ISL_CLOSE_TIMEOUT, close_timeout_cycles);
        dma_setup(1, 256, DESCRIPTORS);
        reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN);
        reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN);
        fork
          host_loop();
        join_none
      end
    join
    $display("INFO port %0d clock stopped at %0.1f ns, core reset %0.1f ns for %0d cycles, clock back at %0.1f ns, set-up done at %0.1f ns%s",
             port, stop_fs / 1.0e6, assert_fs / 1.0e6, reset_cycles, return_fs / 1.0e6,
             $realtime / 1.0e6, cut ? "" : " (not cut)");

    // Frames on every port once the FIFO has reopened
    repeat (200) @(posedge core_clk);
    for (int n = 0; n < 20; n++)
      for (int p = 0; p < PORTS; p++) begin
        void'(send_express(p, 64 + 17 * n));
        if (n % 5 == 4) send_error_word(p);
        while (pcs_backlog(p) > 4) @(posedge core_clk);
      end
    drain();

    // Every frame sent after the clock returned is in the ring once, and the
    // model finds no record of an entry from before the reset
    $display("MEASURE cut_reset: %0d records before the reset, %0d after",
             records_before, records_parsed - records_before);
    check(records_parsed - records_before >= 4 * 20,
          $sformatf("%0d records after the reset, fewer than the %0d frames sent",
                    records_parsed - records_before, 4 * 20));
    check_no_drops();
    finish_test(500);
  endtask
