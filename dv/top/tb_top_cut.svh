// =============================================================================
// tb_top_cut.svh : receive clock cut across the first apply
// =============================================================================

  import "DPI-C" function int isl_model_expected(int port);

  // ---------------------------------------------------------------------------
  // Clock stop after the apply command
  // ---------------------------------------------------------------------------
  // Stops the receive clock the given number of core cycles after the W
  // handshake of the next APPLY_CMD write with GO set
  task automatic stop_after_apply(int port, int offset, output real stop_fs);
    do @(posedge core_clk);
    while (!(s_axil_wvalid && s_axil_wready && s_axil_awaddr == `SW_ISL_APPLY_CMD &&
             (s_axil_wdata & `SW_ISL_APPLY_CMD_GO)));
    repeat (offset) @(posedge core_clk);
    stop_fs = $realtime;
    isl_model_clock_stop(port, stop_fs, stop_fs);
    pcs_halt(port, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic after the clock returns
  // ---------------------------------------------------------------------------
  // The first frame follows the given number of idle words, counted from the
  // first edge of the returned clock, and the rest follow at line rate
  task automatic cut_port_frames(int port, int idle_words, real until_fs);
    byte unsigned frame[];
    make_frame(64, frame);
    compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
    send_symbols(port, (pcs_word_index(port) + 1 + idle_words) * 8);
    while (pcs_slot_time(port, pcs_next_free(port)) < until_fs) begin
      while (pcs_backlog(port) > 6) @(posedge core_clk);
      send_aligned(port, 64);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Core reset during a cut that holds the first apply
  // ---------------------------------------------------------------------------
  // Each round resets the block, enables every port and applies at once.
  // The receive clock of the cut port stops a stepped number of core cycles
  // after the W handshake of that apply, the core is reset during the cut,
  // and software sets the block up again with the cut port disabled. After
  // the clock returns the port must report nothing until software enables
  // it with a later apply. +cut_port, +cut_first and +cut_last change the
  // port and the range of offsets.
  task automatic test_cut_apply();
    int port = 2;
    int first_offset = 2;
    int last_offset = 10;
    int enabled_frames = 10;
    int failed_rounds = 0;
    string failed = "";
    void'($value$plusargs("cut_port=%d", port));
    void'($value$plusargs("cut_first=%d", first_offset));
    void'($value$plusargs("cut_last=%d", last_offset));
    default_clocks();
    for (int p = 0; p < PORTS; p++) begin
      pcs_configure(p, port_ppm[p], port_phase[p]);
      pcs_start(p);
    end
    close_timeout_cycles = 2000;

    for (int offset = first_offset; offset <= last_offset; offset++) begin
      int stop_cycles = $urandom_range(300, 800);
      int reset_cycles = $urandom_range(3, 23);
      int return_cycles = $urandom_range(1000, 3000);
      int idle_words = $urandom_range(2, 5);
      int errors_before = errors;
      int model_errors;
      int unsigned built;
      real stop_fs;
      real assert_fs;
      real apply_fs;
      real return_fs;
      longint frames_at_reset[PORTS];
      longint sent_at_reset[PORTS];
      longint lines_at_reset;
      longint frames_disabled;
      longint frames_enabled;
      longint sent_enabled;
      int expected_disabled;
      int expected_enabled;
      string others = "";

      // Reset of both domains
      host_stop = 1;
      wait (!host_running);
      if (offset != first_offset) checks += isl_model_checks();
      isl_model_init(verbose);
      isl_model_allow_unlocked(1);
      rx_rst_n = '0;
      core_rst_n = 1'b0;
      repeat (8) @(posedge core_clk);
      rx_rst_n = '1;
      core_reset_pulse(4);
      isl_model_time_origin(core_release_fs, 1.0);

      // First apply, every port enabled
      foreach (port_enable[p]) port_enable[p] = 1;
      fork
        stop_after_apply(port, offset, stop_fs);
        configure_ports();
      join
      while ($realtime < stop_fs + real'(stop_cycles) * CORE_PERIOD) @(posedge core_clk);

      // Core reset during the cut
      assert_fs = $realtime;
      core_rst_n <= 1'b0;
      repeat (reset_cycles) @(posedge core_clk);
      core_rst_n <= 1'b1;
      core_release_fs = $realtime + 7.0 * CORE_PERIOD;
      repeat (3) @(posedge core_clk);
      isl_model_time_origin(core_release_fs, 1.0);
      foreach (port_frames[p]) frames_at_reset[p] = port_frames[p];
      foreach (bursts_sent[p]) sent_at_reset[p] = bursts_sent[p];
      lines_at_reset = line_records[port];

      // Set-up again with the cut port disabled. The ring is set up ahead of
      // the apply so that capture runs before the clock returns.
      buffers_seen = 0;
      for (int i = 0; i < DESCRIPTORS; i++) u_mem.clear_range(desc_addr[i], 4096);
      reg_write(`SW_ISL_CLOSE_TIMEOUT, close_timeout_cycles);
      dma_setup(1, 256, DESCRIPTORS);
      reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN);
      port_enable[port] = 0;
      configure_ports();
      apply_fs = $realtime;
      isl_model_core_reset(assert_fs, real'(apply_key_ns));
      reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN);
      host_stop = 0;
      fork
        host_loop();
      join_none

      // Clock back, then frames on every port
      while ($realtime < apply_fs + real'(return_cycles) * CORE_PERIOD) @(posedge core_clk);
      return_fs = $realtime;
      pcs_halt(port, 0);
      begin
        real until_fs = $realtime + 2000.0e6;
        fork
          cut_port_frames(port, idle_words, until_fs);
          if (port != 0) line_rate(0, until_fs, 64, 300, 0);
          if (port != 1) line_rate(1, until_fs, 64, 300, 0);
          if (port != 2) line_rate(2, until_fs, 64, 300, 0);
          if (port != 3) line_rate(3, until_fs, 64, 300, 0);
        join
      end
      drain();

      // No record of the cut port, every other mPacket once
      frames_disabled = port_frames[port] - frames_at_reset[port];
      expected_disabled = isl_model_expected(port);
      check(frames_disabled == 0 && line_records[port] == lines_at_reset,
            $sformatf("offset %0d: port %0d disabled, %0d frame and %0d line records after the core reset",
                      offset, port, frames_disabled, line_records[port] - lines_at_reset));
      check(expected_disabled == 0,
            $sformatf("offset %0d: the model expects %0d records of disabled port %0d", offset,
                      expected_disabled, port));
      reg_read(`SW_ISL_BLD_CNT(port, `SW_ISL_BLD_CNT_RECORDS), built);
      for (int p = 0; p < PORTS; p++) begin
        longint seen = port_frames[p] - frames_at_reset[p];
        longint sent = bursts_sent[p] - sent_at_reset[p];
        if (p == port) continue;
        others = {others, $sformatf(" %0d/%0d", seen, sent)};
        check(seen == sent && sent > 0,
              $sformatf("offset %0d: port %0d has %0d frame records for %0d mPackets", offset, p,
                        seen, sent));
      end

      // Enabled by software, the port records again
      port_enable[port] = 1;
      configure_ports();
      repeat (200) @(posedge core_clk);
      frames_enabled = port_frames[port];
      sent_enabled = bursts_sent[port];
      for (int n = 0; n < enabled_frames; n++) begin
        while (pcs_backlog(port) > 6) @(posedge core_clk);
        send_aligned(port, 64);
      end
      drain();
      frames_enabled = port_frames[port] - frames_enabled;
      expected_enabled = isl_model_expected(port);
      check(frames_enabled == enabled_frames && bursts_sent[port] - sent_enabled == enabled_frames,
            $sformatf("offset %0d: port %0d enabled again, %0d frame records for %0d mPackets",
                      offset, port, frames_enabled, enabled_frames));
      check(expected_enabled == enabled_frames,
            $sformatf("offset %0d: the model expects %0d records of port %0d, sent %0d", offset,
                      expected_enabled, port, enabled_frames));
      check_no_drops();

      // The last round's model result is also taken by the final report
      model_errors = isl_model_finish($realtime);
      check(model_errors == 0, $sformatf("offset %0d: %0d model errors", offset, model_errors));
      $display("MEASURE cut_apply: offset %0d, stop %0d, reset %0d, return %0d cycles, %0d idle words: port %0d %0d records while disabled (builder %0d, model expects %0d), %0d of %0d when enabled, other ports%s, %0d errors",
               offset, stop_cycles, reset_cycles, return_cycles, idle_words, port,
               frames_disabled + line_records[port] - lines_at_reset, built, expected_disabled,
               frames_enabled, enabled_frames, others, errors - errors_before);
      $display("INFO offset %0d: clock stopped at %0.1f ns, core reset at %0.1f ns, apply done at %0.1f ns, clock back at %0.1f ns",
               offset, stop_fs / 1.0e6, assert_fs / 1.0e6, apply_fs / 1.0e6, return_fs / 1.0e6);
      if (errors != errors_before) begin
        failed_rounds++;
        failed = {failed, $sformatf(" %0d", offset)};
      end
    end

    $display("MEASURE cut_apply: %0d of %0d rounds failed, offsets%s", failed_rounds,
             last_offset - first_offset + 1, failed_rounds ? failed : " none");
    finish_test(500);
  endtask
