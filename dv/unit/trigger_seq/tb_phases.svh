// =============================================================================
// tb_phases.svh : trigger sequencer test phases
// =============================================================================

    // Reset, with a register access in the first cycle after it
    task automatic do_reset(input int cycles);
        bit [31:0] v;
        @(posedge clk);
        #0.2;
        rst_n = 1'b0;
        stim_q.delete();
        repeat (cycles) @(posedge clk);
        model_reset();
        for (int q = 0; q < Q; q++) high_left[q] = 0;
        #0.2;
        rst_n    = 1'b1;
        rb_valid = 1'b1;
        rb_write = 1'b1;
        rb_addr  = WIN | 12'h118;
        rb_wdata = 32'h0000_1234;
        do @(posedge clk); while (!rb_ack);
        check(cycle_since_reset() <= 2, "write in the first cycle after reset not served at once");
        #0.2;
        rb_valid = 1'b0;
        reg_read(12'h118, v);
        check(v == 32'h1234, $sformatf("POST_COUNT after reset reads %h", v));
        check(post_count == 32'h1234, "post-trigger count output");
        reg_read(12'h108, v);
        check(v == 0, $sformatf("STATUS after reset reads %h", v));
        lane_t = core_time - {32'd0, 32'd400, 16'd0};
    endtask

    longint unsigned reset_end = 0;
    always @(posedge clk) if (!rst_n) reset_end <= cycle + 1;
    function automatic longint unsigned cycle_since_reset();
        return cycle - reset_end;
    endfunction

    task automatic phase_registers();
        bit [31:0] v;
        stage_t s;
        for (int q = 0; q < Q; q++) begin
            write_seq(q, 3'($urandom), 1'($urandom), $urandom_range(50, 5000), 16'($urandom_range(1, 40)));
            for (int k = 0; k < NS; k++) begin
                s = stg($urandom_range(0, 7), 4'($urandom), 16'($urandom), $urandom_range(0, 9),
                        $urandom_range(0, 3), $urandom, $urandom_range(0, 7));
                write_stage(q, k, s);
            end
        end
        for (int q = 0; q < Q; q++) begin
            reg_read(seq_base(q), v);
            check(v == {23'd0, shadow[q].stop, 5'd0, shadow[q].last}, $sformatf("CTRL %0d reads %h", q, v));
            reg_read(seq_base(q) + 4, v);
            check(v == shadow[q].delay, $sformatf("DELAY %0d reads %h", q, v));
            reg_read(seq_base(q) + 8, v);
            check(v == {16'd0, shadow[q].width}, $sformatf("WIDTH %0d reads %h", q, v));
            for (int k = 0; k < NS; k++) begin
                bit [11:0] a;
                s = shadow[q].st[k];
                a = seq_base(q) + 12'h40 + 12'(k) * 12'h10;
                reg_read(a, v);
                check(v == {s.mask, 8'd0, s.pmask, 1'b0, s.cls}, $sformatf("MATCH %0d.%0d reads %h", q, k, v));
                reg_read(a + 4, v);
                check(v == {16'd0, s.thr}, $sformatf("COUNT %0d.%0d reads %h", q, k, v));
                reg_read(a + 8, v);
                check(v == s.tval, $sformatf("TIME %0d.%0d reads %h", q, k, v));
                reg_read(a + 12, v);
                check(v == {25'd0, s.jump, 2'd0, s.mode}, $sformatf("SCTRL %0d.%0d reads %h", q, k, v));
            end
        end
        // unassigned offsets read 0 and ignore writes
        reg_write(12'h7F0, 32'hFFFF_FFFF);
        reg_read(12'h7F0, v);
        check(v == 0, "unassigned offset reads 0");
        reg_read(12'h2C0, v);
        check(v == 0, "unassigned sequencer offset reads 0");
        // the event lane's part of the window gets no answer here
        @(posedge clk);
        #0.2;
        rb_valid = 1'b1;
        rb_write = 1'b0;
        rb_addr  = WIN | 12'h040;
        repeat (6) begin
            @(posedge clk);
            check(!rb_ack, "access below 0x100 acknowledged");
        end
        #0.2;
        rb_valid = 1'b0;
        $display("INFO registers done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // An apply on an idle lane, which only watermark tokens can make active,
    // then an arm and trigger input edges about 1 us apart. The first round
    // has its key at the lane's time and the second 2,000 ns ahead of it.
    task automatic phase_idle_apply();
        for (int round = 0; round < 2; round++) begin
            int          count;
            int          delay;
            int          notices0;
            bit [TW-1:0] edges[$];
            bit [TW-1:0] fire;
            bit [  31:0] fires0;
            bit [  31:0] fires1;
            batch_t      b;
            count = (round == 0) ? 5 : 3;
            delay = (round == 0) ? 119 : 150;
            clear_cfg(0);
            write_seq(0, 0, 0, 32'(delay), 4);
            write_stage(0, 0, stg(C_TIN, 4'b0000, 16'h0001, count));
            b = empty_batch();
            b.apply = 1;
            b.key = lane_t[79:16] + 64'(round * 2000);
            send(b);
            idle(8000);
            drain(0);
            reg_read(12'h10C, fires0);
            arm(4'b0001);
            notices0 = notices_seen;
            for (int k = 0; k < count + 2; k++) begin
                idle(390);
                edges.push_back(lane_time(60, 0));
                send_one(make_event(C_TIN, 0, 16'h0001, edges[k]));
            end
            idle(4);
            wait_outputs();
            fire = ns_after(edges[count-1], delay);
            check(notices_seen == notices0 + 1,
                  $sformatf("idle apply %0d: %0d notices, expected 1", round, notices_seen - notices0));
            check(last_notice_event[0] == edges[count-1],
                  $sformatf("idle apply %0d: fired on the edge at %0d ns, expected edge %0d at %0d ns", round,
                            last_notice_event[0][79:16], count, edges[count-1][79:16]));
            check(core_at(last_rise[0]) >= fire && core_at(last_rise[0] - 1) < fire,
                  $sformatf("idle apply %0d: trig_out rose at %0d ns, fire time %0d ns", round,
                            core_at(last_rise[0]) >> 16, fire[79:16]));
            reg_read(12'h10C, fires1);
            check(fires1 == fires0 + 1, $sformatf("idle apply %0d: FIRES went from %0d to %0d", round, fires0, fires1));
        end
        $display("INFO idle apply done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // Resets every sequencer's shadow to a clean base before a directed case
    task automatic clear_cfg(input int q);
        write_seq(q, 0, 0, 100, 4);
        for (int k = 0; k < NS; k++) write_stage(q, k, stg(0, 0, 0));
    endtask

    function automatic bit [TW-1:0] ns_after(input bit [TW-1:0] t, input int ns);
        return t + {32'd0, 32'(ns), 16'd0};
    endfunction

    task automatic phase_threshold();
        bit [TW-1:0] t;
        batch_t b;
        clear_cfg(0);
        write_seq(0, 0, 0, 100, 5);
        write_stage(0, 0, stg(C_CMP, 4'b0001, 16'h0008, 3));
        apply_now();
        arm(4'b0001);
        t = lane_time(80, 0);
        send_one(make_event(C_CMP, 1, 16'h0008, ns_after(t, 1)));
        send_one(make_event(C_CMP, 0, 16'h0004, ns_after(t, 2)));
        send_one(make_event(C_CMP, 0, 16'h0008, ns_after(t, 3)));
        send_one(make_event(C_PRE, 0, 16'h0008, ns_after(t, 4)));
        lane_t = ns_after(t, 4);
        idle(3);
        drain();
        check_state("threshold one of three");
        // two more in one batch, the second reaches the count
        t = lane_time(80, 0);
        b = empty_batch();
        b.n = 3;
        b.ev[0] = make_event(C_CMP, 0, 16'h0108, ns_after(t, 1));
        b.ev[1] = make_event(C_CMP, 0, 16'h0008, ns_after(t, 1));
        b.ev[2] = make_event(C_CMP, 0, 16'h0008, ns_after(t, 2));
        lane_t = ns_after(t, 2);
        send(b);
        idle(10);
        wait_outputs();
        check(m_fires == 1, "threshold: one firing");
        $display("INFO threshold done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // A window that expires on watermark tokens alone
    task automatic phase_window_idle();
        bit [TW-1:0] t;
        clear_cfg(1);
        write_seq(1, 1, 0, 150, 3);
        write_stage(1, 0, stg(C_PRE, 4'b1111, 16'h00FF));
        write_stage(1, 1, stg(C_GATE, 4'b1111, 16'h000F, 1, M_WIN, 50, 0));
        apply_now();
        arm(4'b0010);
        t = lane_time(80, 0);
        // the lane's token may lie below the events of its own batch
        begin
            batch_t b;
            b = empty_batch();
            b.n = 1;
            b.ev[0] = make_event(C_PRE, 2, 16'h0001, t);
            b.wm = 1;
            b.wm_t = t - {32'd0, 32'd10, 16'd0};
            send(b);
        end
        idle(4);
        drain(0);
        check_state("window open");
        check(m_stage[1] == 1, "window: model at stage 1");
        idle(60);
        drain(0);
        check(m_stage[1] == 0, "window: model back at stage 0 after idle watermarks");
        check_state("window expired on watermarks");
        t = lane_time(80, 0);
        send_one(make_event(C_PRE, 3, 16'h0010, t));
        send_one(make_event(C_GATE, 1, 16'h0002, ns_after(t, 30)));
        lane_t = ns_after(t, 30);
        idle(4);
        wait_outputs();
        check(m_fires == 2, "window: fired inside the window");
        // the window's last instant, and one step past it, from the same
        // batch, the next batch and an older batch
        for (int path = 0; path < 3; path++) begin
            for (int past = 0; past < 2; past++) begin
                batch_t b;
                int fires0;
                arm(4'b0010);
                fires0 = m_fires;
                t = lane_time(200, 0);
                b = empty_batch();
                b.n = 1;
                b.ev[0] = make_event(C_PRE, 0, 16'h0001, t);
                if (path == 0) begin
                    b.n = 2;
                    b.ev[1] = make_event(C_GATE, 1, 16'h0001, ns_after(t, 50) + past);
                    send(b);
                end else begin
                    send(b);
                    if (path == 2) idle(3, 0);
                    send_one(make_event(C_GATE, 1, 16'h0001, ns_after(t, 50) + past));
                end
                lane_t = ns_after(t, 50) + past;
                idle(4);
                wait_outputs();
                check(m_fires == fires0 + (past ? 0 : 1),
                      $sformatf("window edge: path %0d past %0d fired %0d", path, past, m_fires - fires0));
                disarm(4'b0010);
            end
        end
        $display("INFO window done at cycle %0d, checks %0d", cycle, checks);
    endtask

    task automatic phase_timer();
        bit [TW-1:0] t;
        int fires0;
        clear_cfg(2);
        write_seq(2, 1, 0, 120, 2);
        write_stage(2, 0, stg(C_ERR, 4'b1111, 16'h0080));
        write_stage(2, 1, stg(C_FRER, 4'b1111, 16'h000F, 1, M_TMR, 80, 0));
        apply_now();
        arm(4'b0100);
        fires0 = m_fires;
        t = lane_time(300, 0);
        send_one(make_event(C_ERR, 0, 16'h0080, t));
        send_one(make_event(C_FRER, 1, 16'h0001, ns_after(t, 40)));
        send_one(make_event(C_FRER, 1, 16'h0001, ns_after(t, 79)));
        lane_t = ns_after(t, 79);
        idle(4);
        drain(0);
        check(m_armed[2] && m_stage[2] == 1, "timer: events before the timer are ignored");
        check_state("timer running");
        send_one(make_event(C_FRER, 2, 16'h0004, ns_after(t, 80)));
        lane_t = ns_after(t, 80);
        idle(4);
        wait_outputs();
        check(m_fires == fires0 + 1, "timer: fired at the timer");
        $display("INFO timer done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // Expired windows jump to a programmed stage, on a watermark and on an event
    task automatic phase_jump();
        bit [TW-1:0] t;
        int fires0;
        clear_cfg(3);
        write_seq(3, 2, 1, 200, 6);
        write_stage(3, 0, stg(C_TIN, 4'b0000, 16'h0001));
        write_stage(3, 1, stg(C_CMP, 4'b1111, 16'h8000));
        write_stage(3, 2, stg(C_PRE, 4'b1111, 16'h0001, 1, M_WIN, 40, 1));
        apply_now();
        arm(4'b1000);
        fires0 = m_fires;
        t = lane_time(300, 0);
        send_one(make_event(C_TIN, 0, 16'h0001, t));
        send_one(make_event(C_CMP, 3, 16'h8000, ns_after(t, 5)));
        lane_t = ns_after(t, 5);
        idle(40);
        drain(0);
        check(m_stage[3] == 1, "jump: watermark expiry jumps to stage 1");
        check_state("jump on watermark");
        // an event past the window jumps and then matches the target stage
        t = lane_time(200, 0);
        send_one(make_event(C_CMP, 2, 16'h8000, t));
        send_one(make_event(C_CMP, 1, 16'h8000, ns_after(t, 41)));
        lane_t = ns_after(t, 41);
        idle(2, 0);
        drain(0);
        check(m_stage[3] == 2, "jump: event past the window restarts stage 2");
        check_state("jump on event");
        send_one(make_event(C_PRE, 0, 16'h0001, ns_after(t, 81)));
        lane_t = ns_after(t, 81);
        idle(4);
        wait_outputs();
        check(m_fires == fires0 + 1, "jump: fired after the jump");
        $display("INFO jump done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // Each class under its masks: only its own field and port mask match
    task automatic phase_masks();
        bit [TW-1:0] t;
        int fires0;
        for (int cls = 0; cls <= C_TIN; cls++) begin
            int q;
            bit [15:0] bit_sel;
            q = cls % Q;
            bit_sel = (cls == C_CMP) ? 16'h0400 : ((cls == C_PRE || cls == C_ERR) ? 16'h0040 : 16'h0004);
            clear_cfg(q);
            write_seq(q, 0, 0, 100, 1);
            write_stage(q, 0, stg(cls, 4'b0100, bit_sel));
            apply_now();
            arm(4'(1 << q));
            fires0 = m_fires;
            t = lane_time(200, 0);
            for (int other = 0; other <= C_TIN; other++) begin
                if (other != cls) send_one(make_event(other, 2, 16'hFFFF, ns_after(t, other)));
            end
            send_one(make_event(cls, 2, ~bit_sel, ns_after(t, 8)));
            if (cls != C_TIN) send_one(make_event(cls, 1, bit_sel, ns_after(t, 9)));
            lane_t = ns_after(t, 9);
            idle(4);
            drain(0);
            check(m_fires == fires0, $sformatf("masks: class %0d matched a foreign event", cls));
            check_state($sformatf("masks class %0d", cls));
            t = lane_time(200, 0);
            send_one(make_event(cls, 2, bit_sel | 16'h0001, t));
            idle(4);
            wait_outputs();
            check(m_fires == fires0 + 1, $sformatf("masks: class %0d did not fire", cls));
        end
        $display("INFO masks done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // A delay below the decision latency fires at once and counts late
    task automatic phase_late();
        bit [TW-1:0] t;
        int lates0;
        lates0 = m_lates;
        clear_cfg(0);
        write_seq(0, 0, 0, 3, 2);
        write_stage(0, 0, stg(C_CMP, 4'b1111, 16'hFFFF));
        apply_now();
        arm(4'b0001);
        t = lane_time(2, 0);
        send_one(make_event(C_CMP, 1, 16'h0001, t));
        idle(4);
        wait_outputs();
        check(m_lates == lates0 + 1, "late: firing not counted late by the model");
        $display("INFO late done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // Fire times one unit below, at and one unit above the core_time of a
    // cycle entered by 0x2_8F5C and of one entered by 0x2_8F5D. The edge
    // comes in that cycle for the first two and in the next for the last.
    int edge_cases[2][3];

    task automatic phase_edge();
        clear_cfg(0);
        write_seq(0, 0, 0, 100, 1);
        write_stage(0, 0, stg(C_CMP, 4'b1111, 16'hFFFF));
        apply_now();
        for (int round = 0; round < 8; round++) begin
            for (int big = 0; big < 2; big++) begin
                for (int delta = -1; delta <= 1; delta++) begin
                    longint unsigned driven;
                    longint unsigned k;
                    bit [TW-1:0] fire;
                    bit [TW-1:0] t;
                    arm(4'b0001);
                    driven = cycle + stim_q.size() + 1;
                    k = driven + 20 + round;
                    while (step_into(k) != STEP + TW'(big)) k++;
                    fire = core_at(k) + TW'(delta);
                    t = fire - {32'd0, 32'd100, 16'd0};
                    if (t < lane_t) $fatal(1, "edge: event time behind the lane");
                    send_one(make_event(C_CMP, round % 4, 16'hFFFF, t));
                    lane_t = t;
                    idle(4);
                    wait_outputs();
                    check(last_rise[0] == ((delta <= 0) ? k : k + 1), $sformatf(
                          "edge: fire time %0d unit(s) off the core_time of cycle %0d, entered by %0h, rose in cycle %0d",
                          delta, k, step_into(k), last_rise[0]));
                    edge_cases[big][delta+1]++;
                end
            end
        end
        $display("INFO edge done at cycle %0d, checks %0d, cases by step and side %0d %0d %0d / %0d %0d %0d",
                 cycle, checks, edge_cases[0][0], edge_cases[0][1], edge_cases[0][2],
                 edge_cases[1][0], edge_cases[1][1], edge_cases[1][2]);
    endtask

    // A backward step of linear time between two stage events leaves the
    // monotonic times in order, so the window and fire time stay true.
    task automatic phase_step();
        bit [TW-1:0] t;
        longint signed offset_before;
        longint signed offset_after;
        clear_cfg(1);
        write_seq(1, 1, 0, 100, 3);
        write_stage(1, 0, stg(C_ERR, 4'b1111, 16'h0001));
        write_stage(1, 1, stg(C_ERR, 4'b1111, 16'h0002, 1, M_WIN, 60, 0));
        apply_now();
        arm(4'b0010);
        offset_before = 64'sd1_000_000;
        offset_after  = offset_before - 64'sd1_000;
        t = lane_time(150, 0);
        send_one(make_event(C_ERR, 0, 16'h0001, t));
        send_one(make_event(C_ERR, 3, 16'h0002, ns_after(t, 50)));
        lane_t = ns_after(t, 50);
        $display("INFO step: linear times %0d then %0d ns, monotonic gap 50 ns",
                 longint'(t[79:16]) + offset_before, longint'(t[79:16]) + 50 + offset_after);
        idle(4);
        wait_outputs();
        $display("INFO step done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // Many matches after a firing give no second pulse until the next arm
    task automatic phase_once();
        bit [TW-1:0] t;
        int fires0;
        clear_cfg(2);
        write_seq(2, 0, 0, 100, 2);
        write_stage(2, 0, stg(C_GATE, 4'b1111, 16'h000F));
        apply_now();
        arm(4'b0100);
        fires0 = m_fires;
        for (int k = 0; k < 40; k++) begin
            t = lane_time(150, 3);
            send_one(make_event(C_GATE, k % 4, 16'h0001, t));
        end
        idle(4);
        wait_outputs();
        check(m_fires == fires0 + 1, "once: more than one firing per arm");
        // an arm while the pulse is still pending is refused
        arm(4'b0100);
        for (int k = 0; k < 10; k++) begin
            t = lane_time(150, 3);
            send_one(make_event(C_GATE, k % 4, 16'h0001, t));
        end
        idle(4);
        wait_outputs();
        check(m_fires == fires0 + 2, "once: re-armed sequencer did not fire again");
        disarm(4'b0100);
        $display("INFO once done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // An apply with a key that falls inside a batch switches exactly there
    task automatic phase_apply();
        bit [TW-1:0] t;
        batch_t b;
        clear_cfg(0);
        clear_cfg(1);
        write_seq(0, 0, 0, 100, 2);
        write_stage(0, 0, stg(C_CMP, 4'b1111, 16'h0001, 2));
        write_seq(1, 0, 0, 100, 2);
        write_stage(1, 0, stg(C_CMP, 4'b1111, 16'h0001, 1));
        apply_now();
        arm(4'b0011);
        // new shadow values, not yet applied
        write_stage(0, 0, stg(C_CMP, 4'b1111, 16'h0002, 1));
        write_stage(1, 0, stg(C_CMP, 4'b1111, 16'h0002, 1));
        write_seq(1, 0, 0, 170, 2);
        t = lane_time(150, 0);
        b = empty_batch();
        b.apply = 1;
        b.key = t[79:16] + 3;
        b.n = 5;
        b.ev[0] = make_event(C_CMP, 0, 16'h0001, ns_after(t, 0));
        b.ev[1] = make_event(C_CMP, 1, 16'h0002, ns_after(t, 1));
        b.ev[2] = make_event(C_CMP, 2, 16'h0001, ns_after(t, 3));
        b.ev[3] = make_event(C_CMP, 3, 16'h0002, ns_after(t, 3));
        b.ev[4] = make_event(C_TIN, 0, 16'h0001, ns_after(t, 4));
        lane_t = ns_after(t, 4);
        send(b);
        idle(4);
        wait_outputs();
        check(m_fires != 0 && !m_armed[0] && !m_armed[1], "apply: both sequencers fired on the new values");
        $display("INFO apply done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // A shadow write that meets an apply, in its cycle or the next, is left
    // out of that apply and kept for the next one
    task automatic phase_apply_write();
        bit [TW-1:0] t;
        batch_t b;
        for (int late = 0; late < 2; late++) begin
            clear_cfg(0);
            write_seq(0, 0, 0, 100, 2);
            write_stage(0, 0, stg(C_CMP, 4'b1111, 16'h0004));
            apply_now();
            arm(4'b0001);
            write_stage(0, 0, stg(C_CMP, 4'b1111, 16'h0001));
            drain(2);
            b = empty_batch();
            b.apply = 1;
            b.key = lane_t[79:16];
            send(b);
            if (late) @(posedge clk);
            reg_write(seq_base(0) + 12'h40, {16'h0002, 8'd0, 4'b1111, 1'b0, 3'(C_CMP)});
            shadow[0].st[0].mask = 16'h0002;
            t = lane_time(90, 0);
            send_one(make_event(C_CMP, 1, 16'h0002, ns_after(t, 1)));
            send_one(make_event(C_CMP, 2, 16'h0001, ns_after(t, 2)));
            lane_t = ns_after(t, 2);
            idle(4);
            wait_outputs();
            check(m_fires != 0 && !m_armed[0], $sformatf("apply and write %0d: fired on the applied values", late));
            // the held write is in the next apply
            apply_now();
            arm(4'b0001);
            t = lane_time(90, 0);
            send_one(make_event(C_CMP, 1, 16'h0001, ns_after(t, 1)));
            send_one(make_event(C_CMP, 2, 16'h0002, ns_after(t, 2)));
            lane_t = ns_after(t, 2);
            idle(4);
            wait_outputs();
            check(!m_armed[0], $sformatf("apply and write %0d: fired on the written values", late));
        end
        $display("INFO apply and write done at cycle %0d, checks %0d", cycle, checks);
    endtask

    // Random configurations under five events a cycle
    task automatic random_cfg(input int q);
        int last;
        last = $urandom_range(0, 3);
        write_seq(q, 3'(last), 1'($urandom), $urandom_range(60, 400), 16'($urandom_range(1, 12)));
        for (int k = 0; k < NS; k++) begin
            stage_t s;
            int mode;
            mode = (k == 0) ? 0 : $urandom_range(0, 2);
            s = stg($urandom_range(0, 5), 4'($urandom_range(1, 15)), 16'($urandom) & 16'($urandom),
                    $urandom_range(0, 3), mode, $urandom_range(2, 60), $urandom_range(0, k));
            if (s.mask == 0) s.mask = 16'h0001;
            write_stage(q, k, s);
        end
    endtask

    function automatic ev_t random_event(input bit [TW-1:0] t, input int port);
        ev_t e;
        e = blank_event(t, port);
        e.cmp  = 16'($urandom) & 16'($urandom) & 16'($urandom);
        e.err  = 8'($urandom) & 8'($urandom) & 8'($urandom);
        e.gate = 4'($urandom) & 4'($urandom);
        e.pre  = 8'($urandom) & 8'($urandom) & 8'($urandom);
        e.frer = 4'($urandom) & 4'($urandom);
        e.tin  = 4'($urandom) & 4'($urandom) & 4'($urandom);
        e.wm   = ($urandom_range(0, 19) == 0);
        return e;
    endfunction

    function automatic batch_t random_batch(input int load_pct, input int spread);
        batch_t b;
        int ports[$];
        b = empty_batch();
        if ($urandom_range(0, 99) < load_pct) begin
            b.n = $urandom_range(1, 5);
            ports = '{0, 1, 2, 3};
            ports.shuffle();
            for (int k = 0; k < b.n; k++) begin
                bit [TW-1:0] t;
                t = lane_time(70, (k == 0) ? spread : spread / 4);
                b.ev[k] = random_event(t, (k < 4) ? ports[k] : 0);
            end
            // equal times go in port order
            for (int k = 1; k < b.n; k++) begin
                if (b.ev[k].t < b.ev[k-1].t) b.ev[k].t = b.ev[k-1].t;
                if (b.ev[k].t == b.ev[k-1].t && b.ev[k].port <= b.ev[k-1].port) b.ev[k].t = b.ev[k].t + 1;
                if (b.ev[k].t > lane_t) lane_t = b.ev[k].t;
            end
        end
        if ($urandom_range(0, 3) != 0) begin
            b.wm = 1;
            b.wm_t = lane_time(70, spread);
        end
        return b;
    endfunction

    task automatic random_traffic(input int cycles, input int load_pct, input int spread);
        for (int c = 0; c < cycles; c++) begin
            send(random_batch(load_pct, spread));
            if (stim_q.size() > 64) @(posedge clk);
        end
    endtask

    task automatic phase_random(input int rounds);
        for (int r = 0; r < rounds; r++) begin
            int fires0;
            for (int q = 0; q < Q; q++) random_cfg(q);
            apply_now();
            arm(4'b1111);
            fires0 = m_fires;
            random_traffic(3000, (r % 3 == 0) ? 100 : 60, (r % 2) ? 40 : 4);
            drain(0);
            idle(20);
            wait_outputs();
            check_state($sformatf("random round %0d", r));
            disarm(4'b1111);
            if (r % 8 == 0)
                $display("INFO random round %0d: %0d firings so far, cycle %0d, checks %0d", r, m_fires,
                         cycle, checks);
        end
    endtask

    // Applies in the middle of traffic. Each segment writes new stage values and applies them with a key a little
    // ahead of the lane. While that apply waits for its key, other values are
    // written, and a second apply follows in the batch right after the first
    // event or token at or after the key. The batch that adopts the first apply then has
    // the adoption and the delayed second apply at the end of its chain cycle.
    // The last stage seldom matches and the windows of the others jump back,
    // so that a sequencer keeps entering stages for the whole segment
    task automatic cycling_cfg(input int q);
        write_seq(q, 3'd7, 1'($urandom), $urandom_range(60, 400), 16'($urandom_range(1, 12)));
        for (int k = 0; k < NS; k++) begin
            stage_t s;
            s = stg($urandom_range(0, 5), 4'($urandom_range(1, 15)), 16'($urandom) | 16'($urandom),
                    $urandom_range(0, 4), (k == 0) ? 0 : $urandom_range(0, 2), $urandom_range(2, 30),
                    (k == 0) ? 0 : $urandom_range(0, k - 1));
            if (k == NS - 1) s.mask = 16'h0001;
            write_stage(q, k, s);
        end
    endtask

    // A new threshold for every stage, always another than the shadow's, and
    // new times and modes for two stages
    task automatic rewrite_values();
        for (int q = 0; q < Q; q++) begin
            for (int k = 0; k < NS; k++) begin
                shadow[q].st[k].thr = 16'(eff(shadow[q].st[k].thr) % 4 + 1);
                reg_write(seq_base(q) + 12'h44 + 12'(k) * 12'h10, {16'd0, shadow[q].st[k].thr});
            end
            for (int n = 0; n < 2; n++) begin
                int k;
                bit [11:0] a;
                k = $urandom_range(1, NS - 1);
                a = seq_base(q) + 12'h40 + 12'(k) * 12'h10;
                shadow[q].st[k].tval = 32'($urandom_range(2, 30));
                shadow[q].st[k].mode = 2'($urandom_range(0, 2));
                reg_write(a + 8, shadow[q].st[k].tval);
                reg_write(a + 12, {25'd0, shadow[q].st[k].jump, 2'd0, shadow[q].st[k].mode});
            end
        end
    endtask

    // No apply left in the stimulus or in the sequencers' two-cycle delay
    task automatic wait_applied();
        bit waiting;
        forever begin
            waiting = cycle < last_apply_cycle + 4;
            foreach (stim_q[i]) if (stim_q[i].apply) waiting = 1;
            if (!waiting) break;
            @(posedge clk);
        end
    endtask

    // The batch whose events or token first reach the key makes the apply active
    function automatic bit reaches_key(input batch_t b, input bit [63:0] key);
        for (int k = 0; k < b.n; k++) if (!b.ev[k].wm && b.ev[k].t[79:16] >= key) return 1;
        return b.wm && b.wm_t[79:16] >= key;
    endfunction

    // Events at or after the key that match no stage
    function automatic void blank_from_key(inout batch_t b, input bit [63:0] key);
        for (int k = 0; k < b.n; k++) begin
            if (b.ev[k].t[79:16] >= key) b.ev[k] = blank_event(b.ev[k].t, b.ev[k].port);
        end
    endfunction

    int unsigned second_applies = 0;

    task automatic apply_segment(input int batches, input int load_pct, input int spread);
        batch_t b;
        bit [63:0] key;
        bit written;
        bit crossed;
        wait_applied();
        rewrite_values();
        b = empty_batch();
        b.apply = 1;
        key = core_at(cycle + stim_q.size() + 1)[79:16] + 64'($urandom_range(180, 330));
        b.key = key;
        send(b);
        written = 0;
        crossed = 0;
        fork
            begin
                wait_applied();
                rewrite_values();
                written = 1;
            end
            begin
                for (int c = 0; c < batches; c++) begin
                    b = random_batch(load_pct, spread);
                    if (!crossed && reaches_key(b, key)) begin
                        crossed = 1;
                        // three times in four an entry in this batch can
                        // only come before the key
                        if ($urandom_range(0, 3) != 0) blank_from_key(b, key);
                        while (!written) @(posedge clk);
                        send(b);
                        b = random_batch(load_pct, spread);
                        b.apply = 1;
                        b.key = key + 64'($urandom_range(0, 200));
                        second_applies++;
                    end
                    send(b);
                    if (stim_q.size() > 64) @(posedge clk);
                end
            end
        join
        while (!written) @(posedge clk);
    endtask

    task automatic phase_random_apply(input int rounds, input int segments);
        for (int r = 0; r < rounds; r++) begin
            for (int q = 0; q < Q; q++) cycling_cfg(q);
            apply_now();
            arm(4'b1111);
            for (int seg = 0; seg < segments; seg++) begin
                bit [3:0] rearm;
                rearm = '0;
                for (int q = 0; q < Q; q++) rearm[q] = !m_armed[q];
                if (rearm != 0) begin
                    drain(0);
                    wait_outputs();
                    for (int q = 0; q < Q; q++) while (rearm[q] && cycle < m_busy_until[q]) @(posedge clk);
                    arm(rearm);
                end
                apply_segment(250, (seg % 2) ? 100 : 70, (r % 2) ? 40 : 4);
            end
            drain(0);
            idle(20);
            wait_outputs();
            check_state($sformatf("random apply round %0d", r));
            disarm(4'b1111);
        end
        $display("INFO random applies done at cycle %0d, checks %0d, second applies %0d", cycle, checks,
                 second_applies);
    endtask

    // Four sequencers deciding in one cycle on different slots of one batch
    task automatic phase_bunch(input int rounds);
        for (int r = 0; r < rounds; r++) begin
            bit [TW-1:0] t;
            batch_t b;
            for (int q = 0; q < Q; q++) begin
                clear_cfg(q);
                write_seq(q, 0, q[0], 100 + 7 * q, 3);
                write_stage(q, 0, stg(C_CMP, 4'b1111, 16'(1 << (q + 4 * (r % 2)))));
            end
            apply_now();
            arm(4'b1111);
            t = lane_time(75, 0);
            b = empty_batch();
            b.n = 5;
            for (int k = 0; k < 4; k++) begin
                b.ev[k] = make_event(C_CMP, k, 16'hFFFF, ns_after(t, (r % 3 == 0) ? 0 : k));
                b.ev[k].cmp = (r % 2) ? 16'hFFFF : 16'(1 << (3 - k));
            end
            b.ev[4] = make_event(C_TIN, 0, 16'h0001, ns_after(t, 4));
            lane_t = ns_after(t, 4);
            send(b);
            idle(6);
            wait_outputs();
        end
        $display("INFO bunch done at cycle %0d, checks %0d", cycle, checks);
    endtask

    task automatic check_counters();
        bit [31:0] v;
        reg_read(12'h10C, v);
        check(v == m_fires, $sformatf("FIRES reads %0d, expected %0d", v, m_fires));
        reg_read(12'h110, v);
        check(v == m_lates, $sformatf("LATE reads %0d, expected %0d", v, m_lates));
        reg_read(12'h114, v);
        check(v == m_lat_max, $sformatf("LAT_MAX reads %0d ns, expected %0d", v, m_lat_max));
        $display("MEASURE worst decision latency %0d ns, firings %0d, late %0d, rises seen %0d", v,
                 m_fires, m_lates, rises_seen);
    endtask

    initial begin
        $display("INFO trigger sequencer test, first random value %0d", $urandom_range(0, 1000000));
        model_reset();
        lane_t = '0;
        repeat (3) @(posedge clk);
        do_reset(4);
        phase_registers();
        phase_threshold();
        phase_window_idle();
        phase_timer();
        phase_jump();
        phase_masks();
        phase_late();
        phase_edge();
        phase_step();
        phase_once();
        phase_apply();
        phase_apply_write();
        phase_bunch(12);
        check_counters();
        phase_random(24);
        check_counters();
        phase_random_apply(10, 8);
        check_counters();
        reg_write(12'h114, 0);
        m_lat_max = 0;
        do_reset(3);
        phase_idle_apply();
        phase_bunch(4);
        check_counters();
        $display("RESULT checks %0d, mismatches %0d, notices %0d", checks, errors, notices_seen);
        $display("INFO stored slot numbers checked in %0d sequencer cycles", slot_checks);
        if (slot_checks == 0) $fatal(1, "TEST FAILED: stored slot numbers never checked");
        $display("INFO entries then hits %0d, entries with hits %0d, entries at an adoption %0d, at an apply %0d",
                 entry_then_hits, entry_with_hits, entry_at_adopt, entry_at_apply);
        if (entry_then_hits == 0 || entry_with_hits == 0 || entry_at_adopt == 0 || entry_at_apply == 0)
            $fatal(1, "TEST FAILED: an entry case of the count stage was never reached");
        $display("INFO applies made active by a token alone %0d", token_adoptions);
        if (token_adoptions == 0) $fatal(1, "TEST FAILED: no apply was made active by a token alone");
        if (errors != 0) $fatal(1, "TEST FAILED with %0d mismatches", errors);
        if (checks < MIN_CHECKS) $fatal(1, "TEST FAILED: only %0d checks ran, minimum %0d", checks, MIN_CHECKS);
        $display("TEST PASSED");
        $finish;
    end
