// =============================================================================
// tb_trigger.svh : trigger markers and triggered stop
// =============================================================================

    // One notice, driven for one cycle before any record at or after its time
    task automatic send_trigger(input int seq, input bit [TW-1:0] t, input int delay_ns, input bit late,
                                input bit stop);
        notice_t nt;
        nt.seq  = 2'(seq);
        nt.t    = t;
        nt.fire = t + {32'd0, 32'(delay_ns), 16'd0};
        nt.late = late;
        nt.stop = stop;
        nt.behind = 0;
        // the sequencer decides shortly before the lane reaches the time
        while (lane_q.size() > 2) @(posedge clk);
        // A notice that finds eight waiting is lost and counts as a dropped
        // TRIGGER record. The model's queue matches the packer's only while
        // no lane item is in flight, which the phases that fill it ensure.
        if (m_notice_q.size() >= NOTICE_QUEUE) begin
            m_notices_lost++;
            m_cnt_drops++;
            m_cnt_drop_oct += 32;
        end else begin
            m_notice_q.push_back(nt);
        end
        @(posedge clk);
        #0.1;
        trig_valid      = 1'b1;
        trig_seq        = nt.seq;
        trig_event_time = nt.t;
        trig_fire_time  = nt.fire;
        trig_late       = nt.late;
        trig_stop       = nt.stop;
        @(posedge clk);
        #0.1;
        trig_valid = 1'b0;
    endtask
    // A notice that arrives after a lane item at or after its event time has
    // left the intake. The lane and the notice queue must be empty, so the
    // packer places it at once, as the model does.
    task automatic send_late_trigger(input int seq, input bit [TW-1:0] t, input int delay_ns);
        notice_t nt;
        wait_lane_empty();
        wait_cycles(8);
        checks++;
        if (m_notice_q.size() != 0) fail("late notice: model queue not empty");
        nt.seq    = 2'(seq);
        nt.t      = t;
        nt.fire   = t + {32'd0, 32'(delay_ns), 16'd0};
        nt.late   = 0;
        nt.stop   = 0;
        nt.behind = 1;
        model_trigger_marker(nt);
        @(posedge clk);
        #0.1;
        trig_valid      = 1'b1;
        trig_seq        = nt.seq;
        trig_event_time = nt.t;
        trig_fire_time  = nt.fire;
        trig_late       = nt.late;
        trig_stop       = nt.stop;
        @(posedge clk);
        #0.1;
        trig_valid = 1'b0;
        wait_cycles(8);
    endtask

    // A trigger time a little after the lane's last record time, and never
    // below an earlier notice's, as the sequencers deliver them
    bit [TW-1:0] last_trig_t = '0;
    function automatic bit [TW-1:0] trigger_time(input int max_ns);
        bit [TW-1:0] t;
        t = t_mono + {48'd0, 16'($urandom_range(0, max_ns)), 16'($urandom)};
        if (t < last_trig_t) t = last_trig_t;
        last_trig_t = t;
        return t;
    endfunction

    task automatic phase_trigger_markers();
        int placed0;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        cfg_mode = 2'd0;
        placed0 = m_triggers_placed;
        for (int k = 0; k < 40; k++) begin
            repeat ($urandom_range(0, 12)) send_record($urandom_range(0, 3), $urandom_range(4, 30));
            case (k % 4)
                // equal to the next record's time: the marker goes first
                0: begin
                    if (t_mono + {64'd5, 16'd0} < last_trig_t) t_mono = last_trig_t;
                    last_trig_t = t_mono + {64'd5, 16'd0};
                    send_trigger(k % 4, t_mono + {64'd5, 16'd0}, 100, 0, 1);
                    t_mono = t_mono + {64'd5, 16'd0} - {48'd0, 16'd0, 16'd1};
                    send_record($urandom_range(0, 3), 6);
                end
                // records below the trigger time still arrive after the notice
                1: begin
                    bit [TW-1:0] t;
                    t = trigger_time(60);
                    send_trigger(k % 4, t, 250, k[3], 0);
                end
                // two notices before the next record
                2: begin
                    bit [TW-1:0] t;
                    t = trigger_time(3);
                    send_trigger(1, t, 100, 0, 0);
                    send_trigger(3, t + 1, 100, 1, 0);
                    last_trig_t = t + 1;
                end
                default: begin
                    send_trigger(k % 4, trigger_time(20), 90, 0, 1);
                    send_step($urandom_range(0, 1) ? 64'sd300 : -64'sd4000);
                end
            endcase
        end
        repeat (20) send_record($urandom_range(0, 3), $urandom_range(4, 30));
        flush_and_check("trigger markers");
        checks++;
        if (m_triggers_placed - placed0 < 40) fail("trigger markers: too few markers placed");
        $display("INFO trigger markers placed: %0d", m_triggers_placed - placed0);
    endtask

    // Steps next to trigger times. A step at the event time goes ahead of
    // the TRIGGER marker. A notice placed behind a step that passed after its
    // event gives its times in the epoch before that step, and a step inside
    // the post-trigger count leaves the STOPPED marker's event time in the
    // epoch of the trigger.
    task automatic phase_trigger_steps();
        int unsigned behind_old;
        bit [TW-1:0] t;
        bit [TW-1:0] before_step;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        cfg_mode = 2'd0;
        behind_old = 0;
        wait_drained();
        for (int k = 0; k < 12; k++) begin
            bit signed [63:0] change;
            change = k[0] ? 64'sd700 : -64'sd2500;
            repeat ($urandom_range(1, 6)) send_record($urandom_range(0, 3), $urandom_range(4, 20));

            // step exactly at the event time
            t = trigger_time(30);
            send_trigger(k % 4, t, 100 + k, 0, 0);
            send_step(change, t);
            repeat ($urandom_range(1, 4)) send_record($urandom_range(0, 3), $urandom_range(4, 20));

            // behind a step that passed after the event
            before_step = t_mono + {64'd3, 16'd0};
            t_mono = before_step + {64'd2, 16'd0};
            send_step(-change);
            send_late_trigger(k % 4, before_step, 200);
            behind_old++;

            // behind a record of the current epoch
            send_record($urandom_range(0, 3), $urandom_range(4, 20));
            send_late_trigger((k + 1) % 4, t_mono - {64'd1, 16'd0}, 90);
            last_trig_t = t_mono;
        end

        // a step inside the post-trigger count
        cfg_mode = 2'd1;
        post_count = 5;
        wait_drained();
        send_trigger(2, trigger_time(10), 100, 0, 1);
        repeat (2) send_record($urandom_range(0, 3), $urandom_range(4, 9));
        send_step(64'sd1_000_000);
        repeat (8) send_record($urandom_range(0, 3), $urandom_range(4, 9));
        wait_drained();
        checks++;
        if (!m_trig_stopped) fail("trigger steps: model did not stop");
        checks++;
        if (m_stop_epoch == m_epoch) fail("trigger steps: no step inside the post-trigger count");
        cfg_capture_en = 1'b0;
        model_enable_cycle();
        wait_drained();
        cfg_capture_en = 1'b1;
        model_resume();
        cfg_mode = 2'd0;
        repeat (10) send_record($urandom_range(0, 3), $urandom_range(4, 20));
        flush_and_check("trigger steps");
        $display("INFO notices placed behind a step: %0d", behind_old);
    endtask

    // The post-trigger count ends at every offset around a buffer boundary
    task automatic phase_triggered_stop();
        int stops0;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        stops0 = m_stops_placed;
        for (int round = 0; round < 24; round++) begin
            int n;
            cfg_mode = 2'd1;
            n = (round < 4) ? round : $urandom_range(0, 40);
            post_count = n;
            wait_drained();
            // fill close to the end of the buffer
            while (m_used < 512 - 40 - 8 * (round % 6)) send_record($urandom_range(0, 3), $urandom_range(4, 12));
            send_trigger(round % 4, trigger_time(10), 100, 0, 1);
            repeat (n + 10) send_record($urandom_range(0, 3), $urandom_range(4, 9));
            wait_drained();
            checks++;
            if (!m_trig_stopped) fail($sformatf("triggered stop round %0d: model did not stop", round));
            // a second stop trigger while stopped only adds a dropped marker
            send_trigger((round + 1) % 4, trigger_time(5), 100, 0, 1);
            repeat (5) send_record($urandom_range(0, 3), $urandom_range(4, 9));
            wait_drained();
            cfg_capture_en = 1'b0;
            model_enable_cycle();
            wait_drained();
            cfg_capture_en = 1'b1;
            model_resume();
            repeat (8) send_record($urandom_range(0, 3), $urandom_range(4, 9));
        end
        cfg_mode = 2'd0;
        flush_and_check("triggered stop");
        $display("INFO post-trigger counts ending in a later buffer than their TRIGGER marker: %0d of 24",
                 m_stop_crossed);
        checks++;
        if (m_stop_crossed == 0) fail("triggered stop: no post-trigger count crossed a buffer boundary");
        checks++;
        if (m_stops_placed - stops0 != 24) fail($sformatf("triggered stop: %0d STOPPED markers placed",
                                                          m_stops_placed - stops0));
    endtask

    // An AXI error arrives while the post-trigger records are being written
    task automatic phase_triggered_stop_error();
        cfg_buf_size = 9'd1;
        m_cap = 512;
        cfg_mode = 2'd1;
        post_count = 60;
        wait_drained();
        repeat (100) send_record($urandom_range(0, 3), $urandom_range(4, 20));
        wait_lane_empty();
        hold_done = 1;
        send_trigger(2, trigger_time(10), 100, 0, 1);
        repeat (30) send_record($urandom_range(0, 3), $urandom_range(4, 20));
        wait_drained();
        wait_cycles(50);
        model_error(0);
        dma_error <= 1'b1;
        dma_running = 1'b0;
        dma_discard = 1;
        @(posedge clk);
        dma_error <= 1'b0;
        buf_end_q.delete();
        hold_done = 0;
        // the rest of the post-trigger records and the STOPPED marker drop
        repeat (40) send_record($urandom_range(0, 3), $urandom_range(4, 20));
        wait_lane_empty();
        wait_cycles(300);
        while (free_abs != commit_abs || buf_valid) @(posedge clk);
        wait_cycles(50);
        restart_dma();
        checks++;
        if (!m_trig_stopped) fail("stop with error: model did not stop");
        repeat (10) send_record($urandom_range(0, 3), $urandom_range(4, 20));
        wait_drained();
        cfg_capture_en = 1'b0;
        model_enable_cycle();
        wait_drained();
        cfg_capture_en = 1'b1;
        model_resume();
        cfg_mode = 2'd0;
        repeat (50) send_record($urandom_range(0, 3), $urandom_range(4, 20));
        flush_and_check("triggered stop with error");
    endtask

    // More notices than the queue holds, with no lane item at or after their
    // times, first while capture runs and then while every record is dropped
    task automatic phase_notice_queue_full();
        int unsigned lost0;
        int unsigned placed0;
        int unsigned together;
        bit [TW-1:0] base;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        cfg_mode = 2'd0;
        wait_drained();
        checks++;
        if (m_notice_q.size() != 0) fail("notice queue full: model queue not empty at the start");
        lost0 = m_notices_lost;
        placed0 = m_triggers_placed;
        base = t_mono + {64'd100000, 16'd0};
        last_trig_t = base;

        // eight wait, three are lost
        for (int k = 0; k < NOTICE_QUEUE + 3; k++) begin
            send_trigger(k % 4, base + {64'(k) * 64'd10, 16'(k)}, 100, 0, 0);
        end
        wait_cycles(4);
        check_counters("notice queue full");
        checks++;
        if (m_notices_lost - lost0 != 3) fail($sformatf("notice queue full: model lost %0d", m_notices_lost - lost0));

        // lost notices meet dropped records in the same cycles
        cfg_capture_en = 1'b0;
        model_stop();
        together = 0;
        fork
            begin
                repeat (120) begin
                    while (lane_q.size() > 1) @(posedge clk);
                    send_record($urandom_range(0, 3), $urandom_range(4, 8));
                end
            end
            begin
                for (int k = 0; k < 40; k++) begin
                    wait_cycles($urandom_range(0, 2));
                    send_trigger(k % 4, base + {64'd1000 + 64'(k) * 64'd10, 16'd0}, 100, 0, 0);
                end
            end
            begin
                repeat (600) begin
                    @(posedge clk);
                    if (dut.trig_lost && dut.drop_counted) together++;
                end
            end
        join
        wait_drained();
        check_counters("notice queue full, stopped");
        $display("INFO lost notices counted in the cycle of a record drop: %0d", together);
        checks++;
        if (together == 0) fail("notice queue full: no notice lost in the cycle of a record drop");

        // the eight waiting notices are placed once the lane passes them
        cfg_capture_en = 1'b1;
        model_resume();
        t_mono = base + {64'd2000, 16'd0};
        repeat (10) send_record($urandom_range(0, 3), $urandom_range(4, 20));
        flush_and_check("notice queue full");
        checks++;
        if (m_triggers_placed - placed0 != NOTICE_QUEUE)
            fail($sformatf("notice queue full: %0d TRIGGER markers placed", m_triggers_placed - placed0));
        $display("INFO notices lost at the full queue: %0d", m_notices_lost - lost0);
    endtask

    // The record lane's pass of the waiting notice, two cycles after the
    // head it answers, as the lane gives it
    bit [TW-1:0] lane_bound = '0;
    bit          lane_bound_on = 0;
    reg          lane_pass_d1 = 1'b0;

    always @(posedge clk) begin
        lane_pass_d1  <= rst_n && lane_bound_on && notice_valid && notice_time <= lane_bound;
        notice_passed <= lane_pass_d1;
    end

    task automatic pass_lane(input bit [TW-1:0] t);
        lane_bound = t;
        lane_bound_on = 1;
        while (m_notice_q.size() != 0 && m_notice_q[0].t <= t) model_trigger_marker(m_notice_q.pop_front());
    endtask

    // Notices that no later lane item reaches are placed once the lane
    // passes them, behind any record below them still in flight, and a pass
    // of one notice never places the next
    task automatic phase_notice_lane_pass();
        int unsigned placed0;
        int unsigned held;
        bit [TW-1:0] t;
        cfg_buf_size = 9'd1;
        m_cap = 512;
        cfg_mode = 2'd0;
        wait_drained();
        placed0 = m_triggers_placed;
        held = 0;
        for (int k = 0; k < 24; k++) begin
            repeat ($urandom_range(0, 6)) send_record($urandom_range(0, 3), $urandom_range(4, 20));
            t = t_mono + {64'd50, 16'($urandom)};
            last_trig_t = t;
            send_trigger(k % 4, t, 100 + k, 0, 0);
            case (k % 3)
                0: begin
                    wait_lane_empty();
                    wait_cycles(6);
                    checks++;
                    if (!notice_valid || notice_time != t) fail("lane pass: notice not presented to the lane");
                    pass_lane(t);
                end
                1: begin
                    send_record($urandom_range(0, 3), $urandom_range(4, 20));
                    while (!item_valid) @(posedge clk);
                    pass_lane(t);
                end
                default: begin
                    wait_lane_empty();
                    pass_lane(t);
                    wait_cycles(1);
                    t_mono = t + {64'd200, 16'd0};
                    last_trig_t = t_mono;
                    send_trigger((k + 1) % 4, t_mono, 90, 0, 0);
                    held++;
                end
            endcase
            // the lane releases nothing below a notice it has passed
            if (t_mono < t) t_mono = t;
            for (int c = 0; c < 2000 && notice_valid && notice_time == t; c++) @(posedge clk);
            checks++;
            if (notice_valid && notice_time == t) fail($sformatf("lane pass %0d: notice not placed", k));
            if (k % 3 == 2) begin
                wait_cycles(8);
                checks++;
                if (!notice_valid || notice_time != t_mono)
                    fail($sformatf("lane pass %0d: the next notice placed by a pass of the one before", k));
            end
            lane_bound_on = 0;
            wait_cycles(2);
            if (k % 3 == 2) begin
                t_mono = t_mono + {64'd1, 16'd0};
                send_record($urandom_range(0, 3), $urandom_range(4, 20));
            end
        end
        repeat (10) send_record($urandom_range(0, 3), $urandom_range(4, 20));
        flush_and_check("notice lane pass");
        checks++;
        if (m_triggers_placed - placed0 != 24 + held)
            fail($sformatf("notice lane pass: %0d TRIGGER markers placed", m_triggers_placed - placed0));
        $display("INFO notices placed by the lane's pass: %0d, held for a later record: %0d", 24, held);
    endtask
