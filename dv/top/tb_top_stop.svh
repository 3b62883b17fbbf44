// =============================================================================
// tb_top_stop.svh : DMA stop, STATUS.IDLE and CLEAR at the ports
// =============================================================================

  // ---------------------------------------------------------------------------
  // AXI write activity
  // ---------------------------------------------------------------------------
  bit  stop_watch;
  real stop_write_fs[$];
  real stop_data_fs[$];
  real stop_cmpl_fs[$];

  always @(posedge core_clk)
    if (stop_watch) begin
      if (m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1) stop_write_fs.push_back($realtime);
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        if (m_axi_awid == 1) stop_cmpl_fs.push_back($realtime);
        else stop_data_fs.push_back($realtime);
      end
    end

  // ---------------------------------------------------------------------------
  // Stop sequence
  // ---------------------------------------------------------------------------
  localparam int STOP_NEVER = -1000;

  real   stop_c_fs;
  bit    stop_seen;
  real   stop_ar_fs;
  real   stop_r_fs;
  int    stop_value;
  int    stop_judged;
  real   stop_clear_w_fs[$];
  real   stop_clear_done_fs[$];
  string stop_trace;
  int    stop_reads;

  function automatic int stop_cycle(real t_fs);
    return $rtoi((t_fs - stop_c_fs) / CORE_PERIOD + 0.5);
  endfunction

  function automatic bit stop_says_stopped(int unsigned value);
    return ((value & `SW_ISL_DMA_STATUS_IDLE) != 0 && (value & `SW_ISL_DMA_STATUS_RUNNING) == 0) ||
           (value & `SW_ISL_DMA_STATUS_HALTED) != 0;
  endfunction

  // The channels are driven here cycle by cycle, with the lock of the
  // register driver held so that no other access can slip in. Cycle c is the
  // address handshake of the CTRL write that clears RUN.
  task automatic stop_sequence(int first_read, bit clear_at_9, int limit);
    int unsigned write_data[$];
    int          write_release[$];
    real         write_aw_fs[$];
    real         write_w_fs[$];
    int          next_aw = 0;
    int          next_w = 0;
    int          next_b = 0;
    bit          aw_on = 0;
    bit          w_on = 0;
    bit          reading = 0;
    real         ar_fs = 0.0;
    bit          c_known = 0;
    int          cycle = STOP_NEVER;

    stop_seen = 0;
    stop_judged = -1;
    stop_clear_w_fs.delete();
    stop_clear_done_fs.delete();
    stop_trace = "";
    stop_reads = 0;

    write_data.push_back(0);
    write_release.push_back(STOP_NEVER);
    if (clear_at_9) begin
      write_data.push_back(`SW_ISL_DMA_CTRL_CLEAR);
      write_release.push_back(9);
    end

    axil_lock.get(1);
    s_axil_bready <= 1'b1;
    s_axil_rready <= 1'b1;
    forever begin
      bit aw_hs;
      bit w_hs;
      bit b_hs;
      bit ar_hs;
      bit r_hs;
      @(posedge core_clk);
      aw_hs = s_axil_awvalid && s_axil_awready;
      w_hs  = s_axil_wvalid && s_axil_wready;
      b_hs  = s_axil_bvalid && s_axil_bready;
      ar_hs = s_axil_arvalid && s_axil_arready;
      r_hs  = s_axil_rvalid && s_axil_rready;

      if (aw_hs && !c_known) begin
        c_known = 1;
        stop_c_fs = $realtime;
      end
      if (c_known) cycle = stop_cycle($realtime);

      // Handshakes
      if (aw_hs) begin
        write_aw_fs.push_back($realtime);
        next_aw++;
        aw_on = 0;
        s_axil_awvalid <= 1'b0;
      end
      if (w_hs) begin
        write_w_fs.push_back($realtime);
        next_w++;
        w_on = 0;
        s_axil_wvalid <= 1'b0;
      end
      if (b_hs) begin
        check(s_axil_bresp == 2'b00, $sformatf("CTRL write %0d answered %0d", next_b, s_axil_bresp));
        next_b++;
      end
      if (ar_hs) begin
        ar_fs = $realtime;
        s_axil_arvalid <= 1'b0;
      end
      if (r_hs) begin
        int unsigned value = s_axil_rdata;
        bit after_run = next_aw > 0 && next_w > 0 && ar_fs >= write_aw_fs[0] &&
                        ar_fs >= write_w_fs[0];
        reading = 0;
        stop_reads++;
        check(s_axil_rresp == 2'b00, $sformatf("STATUS read answered %0d", s_axil_rresp));
        if (stop_reads <= 12)
          stop_trace = {stop_trace, $sformatf(" c+%0d:%02h", stop_cycle(ar_fs), value)};
        if (after_run && stop_says_stopped(value)) begin
          if (!stop_seen) begin
            stop_seen  = 1;
            stop_ar_fs = ar_fs;
            stop_r_fs  = $realtime;
            stop_value = value;
          end

          // CLEAR at once, unless a queued one is still to complete
          if (next_aw == write_data.size() && next_w == write_data.size()) begin
            write_data.push_back(`SW_ISL_DMA_CTRL_CLEAR);
            write_release.push_back(STOP_NEVER);
          end
        end
      end

      // Completed CLEAR writes, and the first one that follows a stopped read
      while (stop_clear_done_fs.size() + 1 < next_aw &&
             stop_clear_done_fs.size() + 1 < next_w) begin
        int j = stop_clear_done_fs.size() + 1;
        real done_fs = (write_aw_fs[j] > write_w_fs[j]) ? write_aw_fs[j] : write_w_fs[j];
        stop_clear_done_fs.push_back(done_fs);
        stop_clear_w_fs.push_back(write_w_fs[j]);
        if (stop_judged < 0 && stop_seen && done_fs > stop_ar_fs) stop_judged = j - 1;
      end

      if (stop_judged >= 0 && next_b > stop_judged + 1 && !reading) break;
      if (c_known && cycle > limit) begin
        error($sformatf("stop sequence: %0d cycles after RUN was cleared, %0d writes, %0d answered, %0d STATUS reads, stopped %0d",
                        limit, write_data.size(), next_b, stop_reads, stop_seen));
        break;
      end

      // Requests for the next cycle
      if (!aw_on && next_aw < write_data.size()) begin
        s_axil_awaddr  <= `SW_ISL_DMA_CTRL;
        s_axil_awvalid <= 1'b1;
        aw_on = 1;
      end
      if (!w_on && next_w < write_data.size() &&
          (write_release[next_w] == STOP_NEVER ||
           (c_known && cycle >= write_release[next_w] - 1))) begin
        s_axil_wdata  <= write_data[next_w];
        s_axil_wstrb  <= 4'hF;
        s_axil_wvalid <= 1'b1;
        w_on = 1;
      end
      if (!reading && stop_judged < 0 && c_known && cycle >= first_read - 1) begin
        s_axil_araddr  <= `SW_ISL_DMA_STATUS;
        s_axil_arvalid <= 1'b1;
        reading = 1;
      end
    end

    @(posedge core_clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_rready  <= 1'b0;
    axil_lock.put(1);
  endtask

  // ---------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------
  typedef struct {
    int frames;
    int first_read;
    bit clear_at_9;
    bit slow_host;
  } stop_round_t;

  task automatic stop_host_hold();
    host_stop = 1;
    wait (!host_running);
  endtask

  task automatic stop_host_settings(bit slow);
    if (slow) begin
      u_mem.accept_percent    = 80;
      u_mem.aw_accept_percent = 80;
      foreach (u_mem.min_resp_delay_fs[i]) u_mem.min_resp_delay_fs[i] = 0.0;
      u_mem.max_resp_delay_fs = 2.0e9;
    end else begin
      u_mem.accept_percent    = 100;
      u_mem.aw_accept_percent = 100;
      foreach (u_mem.min_resp_delay_fs[i]) u_mem.min_resp_delay_fs[i] = CORE_PERIOD;
      u_mem.max_resp_delay_fs = 0.0;
    end
  endtask

  task automatic stop_wait_status(int unsigned want, int round);
    int unsigned value;
    int polls = 0;
    do begin
      repeat (20) @(posedge core_clk);
      reg_read(`SW_ISL_DMA_STATUS, value);
      polls++;
    end while (value != want && polls < 250);
    check(value == want, $sformatf("round %0d: DMA STATUS %02h before the stop, expected %02h",
                                   round, value, want));
  endtask

  task automatic stop_round(int round, stop_round_t plan);
    int unsigned value;
    int unsigned records_before;
    int unsigned index[4];
    real deadline_fs;
    longint buffers_before = buffers_seen;
    longint frames_before = frame_records;
    int limit = plan.slow_host ? 6000 : 2000;
    int settle = plan.slow_host ? 3000 : 600;
    int last_write;
    int late_writes = 0;
    int cmpl_rel = STOP_NEVER;
    int data_rel = STOP_NEVER;
    string indices;
    string clears = "";

    // Set-up and capture
    stop_host_settings(plan.slow_host);
    if (round > 0) begin
      dma_setup(1, 256, DESCRIPTORS);
      reg_read(`SW_ISL_DMA_DESC_CONS, index[0]);
      reg_read(`SW_ISL_DMA_CMPL_PROD, index[1]);
      reg_read(`SW_ISL_DMA_CMPL_CONS, index[2]);
      check(index[0] == 0 && index[1] == 0 && index[2] == 0,
            $sformatf("round %0d: set-up CLEAR left DESC_CONS %0d CMPL_PROD %0d CMPL_CONS %0d",
                      round, index[0], index[1], index[2]));
      reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN);
    end
    reg_read(`SW_ISL_PK_RECORDS, records_before);
    deadline_fs = $realtime + 40000.0e6;
    for (int n = 0; n < plan.frames; n++) void'(send_express(0, 64));
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_PK_RECORDS, value);
    end while (value - records_before < plan.frames && $realtime < deadline_fs);
    check(value - records_before == plan.frames,
          $sformatf("round %0d: %0d records placed for %0d frames", round, value - records_before,
                    plan.frames));

    // One record leaves the line uncommitted, two or more commit one
    stop_wait_status(plan.frames >= 2 ? `SW_ISL_DMA_STATUS_RUNNING :
                     `SW_ISL_DMA_STATUS_RUNNING | `SW_ISL_DMA_STATUS_IDLE, round);

    // Stop
    stop_write_fs.delete();
    stop_data_fs.delete();
    stop_cmpl_fs.delete();
    stop_watch = 1;
    stop_sequence(plan.first_read, plan.clear_at_9, limit);
    repeat (settle) @(posedge core_clk);
    reg_read(`SW_ISL_DMA_DESC_PROD, index[0]);
    reg_read(`SW_ISL_DMA_DESC_CONS, index[1]);
    reg_read(`SW_ISL_DMA_CMPL_PROD, index[2]);
    reg_read(`SW_ISL_DMA_CMPL_CONS, index[3]);
    indices = $sformatf("DESC_PROD %0d DESC_CONS %0d CMPL_PROD %0d CMPL_CONS %0d", index[0],
                        index[1], index[2], index[3]);

    // Host side
    host_stop = 0;
    fork
      host_loop();
    join_none
    for (int k = 0; k < settle && buffers_seen == buffers_before; k++) @(posedge core_clk);
    stop_host_hold();
    value = u_mem.read_word(CMPL_BASE + 24);
    check(buffers_seen == buffers_before + 1,
          $sformatf("round %0d: %0d buffers completed, expected 1", round,
                    buffers_seen - buffers_before));
    check(frame_records == frames_before + plan.frames,
          $sformatf("round %0d: %0d frame records in host memory, expected %0d", round,
                    frame_records - frames_before, plan.frames));
    check(value[31] && value[10] && u_mem.read_word(CMPL_BASE) >> 32 == plan.frames,
          $sformatf("round %0d: completion entry %h %h, expected a stop close of %0d records",
                    round, u_mem.read_word(CMPL_BASE), u_mem.read_word(CMPL_BASE + 24),
                    plan.frames));
    stop_watch = 0;

    // Rule of the stop
    last_write = (stop_write_fs.size() != 0) ? stop_cycle(stop_write_fs[$]) : STOP_NEVER;
    foreach (stop_write_fs[i]) if (stop_write_fs[i] > stop_r_fs) late_writes++;
    if (stop_data_fs.size() != 0) data_rel = stop_cycle(stop_data_fs[0]);
    if (stop_cmpl_fs.size() != 0) cmpl_rel = stop_cycle(stop_cmpl_fs[$]);
    if (!stop_seen) begin
      error($sformatf("round %0d: no STATUS read said stopped within %0d cycles of clearing RUN",
                      round, limit));
    end else begin
      check(late_writes == 0,
            $sformatf("round %0d: STATUS %02h read at c+%0d said stopped, then AXI write requests were presented in %0d cycles, the last at c+%0d",
                      round, stop_value, stop_cycle(stop_ar_fs), late_writes, last_write));
      check(stop_cmpl_fs.size() != 0 && stop_cmpl_fs[$] < stop_r_fs,
            $sformatf("round %0d: completion address at c+%0d, after the stopped read's data at c+%0d",
                      round, cmpl_rel, stop_cycle(stop_r_fs)));
      check(stop_judged >= 0 && index[0] == 0 && index[1] == 0 && index[2] == 0 && index[3] == 0,
            $sformatf("round %0d: CLEAR after the stopped read not obeyed, %s", round, indices));
    end

    foreach (stop_clear_w_fs[i])
      clears = {clears, $sformatf(" c+%0d%s", stop_cycle(stop_clear_w_fs[i]),
                                  i == stop_judged ? " (after the stop)" : "")};
    if (clears == "") clears = " none";
    $display("INFO stop_idle round %0d: STATUS reads%s", round, stop_trace);
    $display("MEASURE stop_idle round %0d: %0d frames, first read c+%0d, first stopped read %s, CLEAR W%s, data address c+%0d, completion address c+%0d, last AXI write c+%0d, %0d write cycles after the stop, %s",
             round, plan.frames, plan.first_read,
             stop_seen ? $sformatf("c+%0d (data c+%0d, %02h)", stop_cycle(stop_ar_fs),
                                   stop_cycle(stop_r_fs), stop_value) : "none",
             clears, data_rel, cmpl_rel, last_write, late_writes, indices);
  endtask

  // Each round captures one buffer of 32-octet records, stops the DMA, reads
  // STATUS until it says stopped and writes CLEAR
  task automatic test_stop_idle();
    stop_round_t plan[$];

    //                frames  first read  CLEAR at c+9  slow host
    plan.push_back('{1,       2,          1,            0});
    plan.push_back('{1,       3,          1,            0});
    plan.push_back('{1,       4,          1,            0});
    for (int first = 1; first <= 10; first++) plan.push_back('{1, first, 0, 0});
    plan.push_back('{1,       15,         0,            0});
    plan.push_back('{1,       20,         0,            0});
    plan.push_back('{1,       30,         0,            0});
    plan.push_back('{1,       2,          0,            1});
    plan.push_back('{3,       2,          0,            0});
    plan.push_back('{5,       3,          1,            0});
    plan.push_back('{8,       2,          0,            0});

    default_clocks();
    port_snap = '{0, 128, 128, 128};
    stop_host_settings(0);
    bring_up(1, 100000);
    stop_host_hold();
    wait_locked(60000.0);
    foreach (plan[r]) begin
      stop_round(r, plan[r]);
    end
    finish_test(200);
  endtask
