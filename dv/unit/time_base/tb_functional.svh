// =============================================================================
// tb_functional.svh : registers, steps, slew, scheduling and 1PPS tests
// =============================================================================

    // =========================================================================
    // 1PPS output model
    // =========================================================================
    bit     pps_expect;
    longint pps_target;
    longint pps_fall;
    longint pps_phase;
    longint pps_width;
    int     pps_rises;

    function automatic longint next_second(input longint linear, input longint phase);
        longint since;
        since = (linear + SECOND - phase) % SECOND;
        return (since == 0) ? linear : linear + SECOND - since;
    endfunction

    always @(posedge core_clk) begin
        automatic longint mono;
        automatic longint linear;
        #0.1;
        if (pps_model_on) begin
            mono = core_time[TW-1:16];
            linear = mono + model_offset;
            if (!pps_expect && linear >= pps_target) begin
                pps_expect = 1'b1;
                pps_fall = pps_target - model_offset + pps_width;
                pps_target = pps_target + SECOND;
                pps_rises++;
            end else if (pps_expect && mono >= pps_fall) begin
                pps_expect = 1'b0;
            end
            check(pps_out == pps_expect, $sformatf("pps_out %0d, expected %0d at linear %0d",
                                                   pps_out, pps_expect, linear));
        end
    end

    // A step restarts the search from the new time
    task automatic pps_model_step(input longint step_mono, input longint new_offset);
        pps_target = next_second(step_mono + new_offset, pps_phase);
    endtask

    // =========================================================================
    // Helpers
    // =========================================================================
    function automatic logic [31:0] lo(input longint value);
        return value[31:0];
    endfunction

    function automatic logic [31:0] hi(input longint value);
        return value[63:32];
    endfunction

    task automatic wait_cycles(input int count);
        repeat (count) @(posedge core_clk);
    endtask

    task automatic expect_reg(input logic [11:0] offset, input logic [31:0] value, input string name);
        logic [31:0] rdata;
        reg_read(offset, rdata);
        check(rdata == value, $sformatf("%s read %h, expected %h", name, rdata, value));
    endtask

    task automatic schedule_step(input longint when, input longint delta, output longint mono,
                                 output longint new_offset);
        reg_write(`ISL_TB_STEP_NS, lo(when % SECOND));
        reg_write(`ISL_TB_STEP_SEC_LO, lo(when / SECOND));
        reg_write(`ISL_TB_STEP_SEC_HI, hi(when / SECOND));
        reg_write(`ISL_TB_STEP_OFFSET_LO, lo(delta));
        reg_write(`ISL_TB_STEP_OFFSET_HI, hi(delta));
        reg_write(`ISL_TB_COMMAND, 32'h2);
        mono = when - model_offset;
        new_offset = model_offset + delta;
        wait (step_pending);
        #0.1;
        check(step_time == {mono[63:0], 16'd0}, $sformatf("step time %h, expected %h", step_time[TW-1:16], mono));
        check(step_offset == {new_offset[63:0], 16'd0},
              $sformatf("step offset %h, expected %h", step_offset[TW-1:16], new_offset));
        check(step_epoch == 4'((model_epoch + 1) % 16), "step epoch");
        pend_mono = mono;
        pend_offset = new_offset;
        pend_valid = 1'b1;
    endtask

    // Read OFFSET cycle by cycle across a step instant
    task automatic watch_step(input longint mono);
        logic [31:0] low;
        logic [31:0] rdata;
        while (core_time[TW-1:16] + 64'd200 < mono) @(posedge core_clk);
        repeat (40) begin
            reg_read(`ISL_TB_OFFSET_LO, low);
            check(low == lo(access_offset), $sformatf("offset %h at mono %0d, expected %h (step at %0d)",
                                                      low, access_time[TW-1:16], lo(access_offset), mono));
        end
        wait (!step_pending);
        reg_read(`ISL_TB_STATUS, rdata);
        check(rdata[`ISL_TB_ST_STEP_BUSY] == 1'b0, "step busy after acknowledge");
        check(rdata[`ISL_TB_ST_EPOCH] == 4'(model_epoch), "status epoch");
    endtask

    task automatic sched(input bit now, input longint when, output logic [TW-1:0] key,
                         output logic [TW-1:0] at_request);
        int count;
        @(posedge core_clk);
        #0.1;
        sched_valid = 1'b1;
        sched_now = now;
        sched_sec = when / SECOND;
        sched_ns = when % SECOND;
        at_request = core_time;
        @(posedge core_clk);
        #0.1;
        sched_valid = 1'b0;
        count = 0;
        while (!act_valid) begin
            @(posedge core_clk);
            #0.1;
            count++;
            if (count > 40) $fatal(1, "no activation key");
        end
        key = act_key;
        check(count <= 24, $sformatf("activation after %0d cycles", count));
        @(posedge core_clk);
        #0.1;
        check(!act_valid, "act_valid longer than one cycle");
    endtask

    task automatic expect_key(input longint when, input longint expected, input string name);
        logic [TW-1:0] key;
        logic [TW-1:0] at_request;
        sched(1'b0, when, key, at_request);
        check(key == {expected[63:0], 16'd0}, $sformatf("%s key %0d, expected %0d", name,
                                                        key[TW-1:16], expected));
    endtask

    // Per-cycle advance of core_time in 2^-16 ns
    task automatic record_advance(input int count, output longint steps[$]);
        steps = {};
        repeat (count) begin
            @(posedge core_clk);
            #0.2;
            steps.push_back(longint'(time_now - time_prev));
        end
    endtask

    function automatic bit near(input longint value, input longint expected);
        return (value >= expected - 1) && (value <= expected + 1);
    endfunction

    // =========================================================================
    // Tests
    // =========================================================================
    task automatic test_reset_values();
        expect_reg(`ISL_TB_CTRL, 32'h0, "CTRL");
        expect_reg(`ISL_TB_STATUS, 32'h0, "STATUS");
        expect_reg(`ISL_TB_INC_FRAC, 32'h8F5C28F6, "INC_FRAC");
        expect_reg(`ISL_TB_INC_NS, 32'h2, "INC_NS");
        expect_reg(`ISL_TB_PPS_WIDTH, 32'd100000000, "PPS_WIDTH");
        expect_reg(`ISL_TB_PPS_OFFSET, 32'h0, "PPS_OFFSET");
        expect_reg(`ISL_TB_SLEW_REMAIN, 32'h0, "SLEW_REMAIN");
        expect_reg(`ISL_TB_OFFSET_LO, 32'h0, "OFFSET_LO");
        expect_reg(`ISL_TB_OFFSET_HI, 32'h0, "OFFSET_HI");
        expect_reg(`ISL_TB_PPS_IN_COUNT, 32'h0, "PPS_IN_COUNT");
        expect_reg(12'h0FC, 32'h0, "unmapped");
        expect_reg(12'h800, 32'h0, "unmapped high");
        check(step_pending == 1'b0 && irq == 1'b0 && pps_out == 1'b0, "outputs at reset");

        // Every word of the window reads without unknown bits
        for (int offset = 0; offset < 12'h140; offset += 4) begin
            logic [31:0] rdata;
            reg_read(12'(offset), rdata);
            check(!$isunknown(rdata), $sformatf("read of %h unknown", offset));
        end
    endtask

    typedef struct {
        logic [11:0] offset;
        logic [31:0] mask;
    } rw_t;

    task automatic test_register_rw();
        rw_t regs[$] = '{
            '{`ISL_TB_SET_NS, 32'h3FFFFFFF}, '{`ISL_TB_SET_SEC_LO, 32'hFFFFFFFF},
            '{`ISL_TB_SET_SEC_HI, 32'h0000FFFF}, '{`ISL_TB_STEP_NS, 32'h3FFFFFFF},
            '{`ISL_TB_STEP_SEC_LO, 32'hFFFFFFFF}, '{`ISL_TB_STEP_SEC_HI, 32'h0000FFFF},
            '{`ISL_TB_STEP_OFFSET_LO, 32'hFFFFFFFF}, '{`ISL_TB_STEP_OFFSET_HI, 32'hFFFFFFFF},
            '{`ISL_TB_SLEW_DELTA, 32'hFFFFFFFF}, '{`ISL_TB_SLEW_CYCLES, 32'hFFFFFFFF},
            '{`ISL_TB_PPS_WIDTH, 32'h3FFFFFFF}, '{`ISL_TB_INC_FRAC, 32'hFFFFFFFF}
        };
        logic [31:0] values[$];
        for (int round = 0; round < 3; round++) begin
            values = {};
            foreach (regs[i]) begin
                values.push_back($urandom());
                reg_write(regs[i].offset, values[i]);
            end
            foreach (regs[i]) begin
                expect_reg(regs[i].offset, values[i] & regs[i].mask, $sformatf("RW %h", regs[i].offset));
            end
        end
        reg_write(`ISL_TB_INC_FRAC, 32'h8F5C28F6);
        reg_write(`ISL_TB_PPS_WIDTH, 32'd100000000);
        reg_write(`ISL_TB_SLEW_CYCLES, 32'd0);
        reg_write(`ISL_TB_SLEW_DELTA, 32'd0);
        reg_write(`ISL_TB_OFFSET_LO, 32'hFFFFFFFF);
        expect_reg(`ISL_TB_OFFSET_LO, 32'h0, "RO OFFSET_LO after write");
    endtask

    task automatic test_time_read(input int count);
        longint linear;
        longint mono;
        int     epoch;
        repeat (count) begin
            read_time(linear, mono, epoch);
            check(mono == longint'(read_latched[TW-1:16]), $sformatf("latched mono %0d", mono));
            check(linear == mono + model_offset, $sformatf("time read %0d, expected %0d", linear,
                                                          mono + model_offset));
            check(epoch == model_epoch, "latched epoch");
            wait_cycles($urandom_range(1, 30));
        end
    endtask

    // Fix the read latch rule before the set: TIME_NS latches the request cycle
    task automatic test_read_latch();
        longint linear;
        longint mono;
        int     epoch;
        logic [31:0] ns;
        logic [TW-1:0] latched;
        reg_read(`ISL_TB_TIME_NS, ns);
        latched = access_time;
        mono = latched[TW-1:16];
        linear = mono + model_offset;
        check(ns == lo(linear % SECOND), $sformatf("TIME_NS %0d, expected %0d", ns, linear % SECOND));
        expect_reg(`ISL_TB_TIME_MONO_LO, lo(mono), "TIME_MONO_LO");
        expect_reg(`ISL_TB_TIME_FRAC, {16'd0, latched[15:0]}, "TIME_FRAC");
    endtask

    task automatic test_set(input longint value);
        logic [TW-1:0] at_command;
        longint mono;
        longint new_offset;
        logic [31:0] rdata;
        reg_write(`ISL_TB_SET_NS, lo(value % SECOND));
        reg_write(`ISL_TB_SET_SEC_LO, lo(value / SECOND));
        reg_write(`ISL_TB_SET_SEC_HI, hi(value / SECOND));
        reg_write(`ISL_TB_COMMAND, 32'h1);
        at_command = access_time;
        wait (step_pending);
        #0.1;
        mono = step_time[TW-1:16];
        new_offset = step_offset[TW-1:16];
        check(step_time[15:0] == 16'd0 && step_offset[15:0] == 16'd0, "set fractions");
        check(mono + new_offset == value, $sformatf("set instant %0d + offset %0d != %0d", mono,
                                                    new_offset, value));
        check(mono >= longint'(at_command[TW-1:16]) + `ISL_TB_SET_LEAD &&
              mono <= longint'(at_command[TW-1:16]) + `ISL_TB_SET_LEAD + 24 * 3,
              $sformatf("set instant %0d after command at %0d", mono, at_command[TW-1:16]));
        check(step_epoch == 4'((model_epoch + 1) % 16), "set epoch");
        reg_read(`ISL_TB_STATUS, rdata);
        check(rdata[`ISL_TB_ST_STEP_BUSY], "busy during set");
        pend_mono = mono;
        pend_offset = new_offset;
        pend_valid = 1'b1;
        watch_step(mono);
    endtask

    task automatic test_refusal();
        longint mono;
        longint new_offset;
        longint linear;
        longint latched_mono;
        int epoch;
        logic [31:0] rdata;
        logic [TW-1:0] held_time;
        read_time(linear, latched_mono, epoch);
        ack_enable = 1'b0;
        schedule_step(linear + 30000, 64'sd1000, mono, new_offset);
        held_time = step_time;

        // A second step and a set while one is pending
        reg_write(`ISL_TB_STEP_OFFSET_LO, 32'd555);
        reg_write(`ISL_TB_COMMAND, 32'h2);
        reg_read(`ISL_TB_STATUS, rdata);
        check(rdata[`ISL_TB_ST_REFUSED] && rdata[`ISL_TB_ST_STEP_BUSY], "step refused while pending");
        check(step_time == held_time && step_offset[TW-1:16] == new_offset, "refused step changed nothing");
        reg_write(`ISL_TB_STATUS, 32'h2);
        expect_reg(`ISL_TB_STATUS, {12'd0, port_locked, 4'd0, 4'(model_epoch), 3'd0, 1'b0, 1'b0, 1'b0,
                                    1'b0, 1'b1}, "REFUSED cleared");
        reg_write(`ISL_TB_COMMAND, 32'h1);
        reg_read(`ISL_TB_STATUS, rdata);
        check(rdata[`ISL_TB_ST_REFUSED], "set refused while pending");
        reg_write(`ISL_TB_STATUS, 32'h2);

        // The step stays pending past its instant until acknowledged
        watch_step_no_ack(mono);
        ack_enable = 1'b1;
        wait (!step_pending);
        reg_read(`ISL_TB_STATUS, rdata);
        check(!rdata[`ISL_TB_ST_STEP_BUSY], "busy cleared by the acknowledge");
    endtask

    task automatic watch_step_no_ack(input longint mono);
        while (core_time[TW-1:16] < mono + 500) @(posedge core_clk);
        check(step_pending, "step pending until acknowledged");
        expect_reg(`ISL_TB_OFFSET_LO, lo(model_offset), "offset after unacknowledged step");
    endtask

    task automatic test_steps();
        longint linear;
        longint mono_read;
        longint mono;
        longint new_offset;
        longint step_linear;
        longint delta;
        logic [TW-1:0] key;
        logic [TW-1:0] at_request;
        int epoch;

        // Forward step with keys around it
        read_time(linear, mono_read, epoch);
        step_linear = linear + 40000;
        delta = 64'sd123456789;
        schedule_step(step_linear, delta, mono, new_offset);
        sched(1'b1, 0, key, at_request);
        check(key == at_request, "key of an action at once");
        expect_key(step_linear - 10000, step_linear - 10000 - model_offset, "before the step");
        expect_key(step_linear, mono, "at the step");
        expect_key(step_linear + 1000, mono, "jumped over by the step");
        expect_key(step_linear + delta - 1, mono, "last jumped");
        expect_key(step_linear + delta, step_linear + delta - new_offset, "first after the jump");
        expect_key(step_linear + delta + 50000, step_linear + delta + 50000 - new_offset, "after the step");
        watch_step(mono);
        phase_name = "test_time_read";
        test_time_read(2);

        // Backward step
        read_time(linear, mono_read, epoch);
        step_linear = linear + 30000;
        delta = -64'sd5000000;
        schedule_step(step_linear, delta, mono, new_offset);
        expect_key(step_linear - 1, step_linear - 1 - model_offset, "just before a backward step");
        expect_key(step_linear - 20000, step_linear - 20000 - model_offset, "in the repeated span");
        expect_key(step_linear + 100, step_linear + 100 - new_offset, "after a backward step");
        watch_step(mono);
        phase_name = "test_time_read";
        test_time_read(2);

        // A step of offset 0 keeps the offset and still starts a new epoch
        phase_name = "test_steps";
        read_time(linear, mono_read, epoch);
        step_linear = linear + 3000;
        schedule_step(step_linear, 64'sd0, mono, new_offset);
        check(new_offset == model_offset, "offset 0 step changes the offset in the model");
        watch_step(mono);
        read_time(linear, mono_read, epoch);
        check(epoch == model_epoch && mono_read > mono,
              $sformatf("after a step of offset 0: epoch %0d at %0d ns, expected %0d after %0d ns", epoch,
                        mono_read, model_epoch, mono));
        phase_name = "test_time_read";
        test_time_read(1);

        // No step pending; a step time already passed, or closer than the
        // lead, is refused
        read_time(linear, mono_read, epoch);
        expect_key(linear + 777, linear + 777 - model_offset, "no step pending");
        refused_step(linear - 1000, 64'sd2000);
        read_time(linear, mono_read, epoch);
        refused_step(linear + 600, 64'sd2000);
        phase_name = "test_time_read";
        test_time_read(1);
    endtask

    // A STEP that must be refused, and nothing handed over for it
    task automatic request_refused_step(input longint when, input longint delta);
        bit rose;
        reg_write(`ISL_TB_STEP_NS, lo(when % SECOND));
        reg_write(`ISL_TB_STEP_SEC_LO, lo(when / SECOND));
        reg_write(`ISL_TB_STEP_SEC_HI, hi(when / SECOND));
        reg_write(`ISL_TB_STEP_OFFSET_LO, lo(delta));
        reg_write(`ISL_TB_STEP_OFFSET_HI, hi(delta));
        reg_write(`ISL_TB_COMMAND, 32'h2);
        rose = 1'b0;
        repeat (60) begin
            @(posedge core_clk);
            rose |= step_pending;
        end
        check(!rose, "step closer than the lead handed over");
    endtask

    task automatic refused_step(input longint when, input longint delta);
        logic [31:0] rdata;
        request_refused_step(when, delta);
        reg_read(`ISL_TB_STATUS, rdata);
        check(rdata[`ISL_TB_ST_REFUSED] && !rdata[`ISL_TB_ST_STEP_BUSY],
              $sformatf("step closer than the lead not refused, status %h", rdata));
        check(rdata[`ISL_TB_ST_EPOCH] == 4'(model_epoch), "refused step changed the epoch");
        reg_write(`ISL_TB_STATUS, 32'h2);
    endtask

    task automatic test_increment();
        longint steps[$];
        int changed_at;
        logic [TW-1:0] at_write;
        reg_write(`ISL_TB_INC_FRAC, 32'h40000000);
        fork
            reg_write(`ISL_TB_INC_NS, 32'd3);
            record_advance(20, steps);
        join
        changed_at = -1;
        foreach (steps[i]) if (changed_at < 0 && steps[i] == 64'd212992) changed_at = i;
        $display("INFO increment change seen %0d cycles into the record", changed_at);
        check(changed_at == 8, $sformatf("increment change seen %0d cycles after the write", changed_at));
        for (int i = 8; i < 20; i++) check(steps[i] == 64'd212992, "increment held");
        reg_write(`ISL_TB_INC_FRAC, 32'h8F5C28F6);
        reg_write(`ISL_TB_INC_NS, 32'd2);
        wait_cycles(8);
        record_advance(10, steps);
        foreach (steps[i]) check(near(steps[i], 64'd167772), "nominal increment restored");
    endtask

    task automatic test_slew(input logic [31:0] delta, input int cycles, input longint expected_step);
        longint steps[$];
        int slewed;
        int first;
        logic [31:0] rdata;
        reg_write(`ISL_TB_SLEW_DELTA, delta);
        reg_write(`ISL_TB_SLEW_CYCLES, cycles);
        fork
            reg_write(`ISL_TB_COMMAND, 32'h4);
            record_advance(cycles + 40, steps);
        join
        slewed = 0;
        first = -1;
        foreach (steps[i]) begin
            if (near(steps[i], expected_step) && !near(steps[i], 64'd167772)) begin
                slewed++;
                if (first < 0) first = i;
            end else begin
                check(near(steps[i], 64'd167772), $sformatf("advance %0d outside the slew", steps[i]));
            end
            check(steps[i] >= 0, "time ran backwards");
        end
        check(slewed == cycles, $sformatf("slewed %0d cycles, expected %0d", slewed, cycles));
        check(first == 7, $sformatf("slew started %0d cycles into the record", first));
        reg_read(`ISL_TB_STATUS, rdata);
        check(!rdata[`ISL_TB_ST_SLEW_ACTIVE], "slew active after its end");

        // A stop in the middle
        reg_write(`ISL_TB_SLEW_CYCLES, 32'd100000);
        reg_write(`ISL_TB_COMMAND, 32'h4);
        reg_read(`ISL_TB_SLEW_REMAIN, rdata);
        check(rdata > 32'd99000 && rdata < 32'd100000, $sformatf("SLEW_REMAIN %0d", rdata));
        reg_read(`ISL_TB_STATUS, rdata);
        check(rdata[`ISL_TB_ST_SLEW_ACTIVE], "slew active");
        reg_write(`ISL_TB_COMMAND, 32'h8);
        expect_reg(`ISL_TB_SLEW_REMAIN, 32'h0, "SLEW_REMAIN after stop");
        wait_cycles(8);
        record_advance(10, steps);
        foreach (steps[i]) check(near(steps[i], 64'd167772), "advance after slew stop");
    endtask

    task automatic test_slew_clamp();
        longint steps[$];
        reg_write(`ISL_TB_INC_FRAC, 32'h10000000);
        reg_write(`ISL_TB_INC_NS, 32'd0);
        reg_write(`ISL_TB_SLEW_DELTA, 32'h80000000);
        reg_write(`ISL_TB_SLEW_CYCLES, 32'd50);
        reg_write(`ISL_TB_COMMAND, 32'h4);
        wait_cycles(8);
        record_advance(30, steps);
        foreach (steps[i]) check(steps[i] == 0, $sformatf("clamped slew advanced %0d", steps[i]));
        reg_write(`ISL_TB_INC_FRAC, 32'h8F5C28F6);
        reg_write(`ISL_TB_INC_NS, 32'd2);
        wait_cycles(30);
        record_advance(10, steps);
        foreach (steps[i]) check(near(steps[i], 64'd167772), "advance after the clamped slew");
    endtask

    task automatic test_pps_out();
        longint linear;
        longint mono_read;
        longint mono;
        longint new_offset;
        int epoch;
        int rises;

        // Put a second 20 us ahead, then enable
        read_time(linear, mono_read, epoch);
        phase_name = "test_set";
        test_set((linear / SECOND + 5) * SECOND - 20000);
        pps_phase = 3000;
        pps_width = 1500;
        reg_write(`ISL_TB_PPS_OFFSET, lo(pps_phase));
        reg_write(`ISL_TB_PPS_WIDTH, lo(pps_width));
        reg_write(`ISL_TB_CTRL, 32'h1);
        #0.2;
        pps_expect = 1'b0;
        pps_target = next_second(longint'(core_time[TW-1:16]) + model_offset, pps_phase);
        pps_rises = 0;
        pps_model_on = 1'b1;
        wait (pps_rises == 1);
        wait_cycles(1000);

        // Back over the same second, which pulses again
        phase_name = "pps back";
        read_time(linear, mono_read, epoch);
        schedule_step(linear + 2000, -64'sd30000, mono, new_offset);
        watch_step(mono);
        phase_name = "pps second rise";
        wait (pps_rises == 2);
        wait_cycles(1000);

        // Forward over the next one, which is skipped
        phase_name = "pps forward";
        read_time(linear, mono_read, epoch);
        test_set(next_second(linear, pps_phase) + 7 * SECOND - 8000);
        read_time(linear, mono_read, epoch);
        schedule_step(next_second(linear, pps_phase) - 3000, 64'sd10000, mono, new_offset);
        rises = pps_rises;
        watch_step(mono);
        wait_cycles(4000);
        check(pps_rises == rises, "a skipped second pulsed");

        // A set onto a second pulses at the end of the search
        phase_name = "pps set onto a second";
        pps_model_on = 1'b0;
        read_time(linear, mono_read, epoch);
        test_set((linear / SECOND + 3) * SECOND + pps_phase);
        begin
            int waited;
            waited = 0;
            while (!pps_out && waited < 200) begin
                @(posedge core_clk);
                #0.1;
                waited++;
            end
            check(pps_out && waited <= 80, $sformatf("set onto a second pulsed after %0d cycles", waited));
        end
        reg_write(`ISL_TB_CTRL, 32'h0);
        wait_cycles(2);
        check(!pps_out, "pps_out low when disabled");
    endtask

    task automatic test_pps_in();
        real edge_time;
        real expected;
        longint captured;
        logic [31:0] ns, sec_lo, sec_hi, count;
        reg_write(`ISL_TB_CTRL, 32'h6);
        for (int i = 0; i < 6; i++) begin
            wait_cycles($urandom_range(5, 40));
            #(real'($urandom_range(0, 2559)) / 1000.0);
            edge_time = $realtime;
            expected = core_at(edge_time);
            pps_in = 1'b1;
            wait_cycles(6);
            check(irq, "irq after a capture");
            pps_in = 1'b0;
            reg_read(`ISL_TB_PPS_IN_NS, ns);
            reg_read(`ISL_TB_PPS_IN_SEC_LO, sec_lo);
            reg_read(`ISL_TB_PPS_IN_SEC_HI, sec_hi);
            captured = longint'({sec_hi[15:0], sec_lo}) * SECOND + longint'(ns);
            // Monotonic terms keep the reals exact
            check(real'(captured - model_offset) >= expected - 2.3 &&
                  real'(captured - model_offset) <= expected + 1.3,
                  $sformatf("1PPS capture %0d, edge at monotonic %.3f", captured - model_offset, expected));
            reg_read(`ISL_TB_PPS_IN_COUNT, count);
            check(count == i + 1, "capture count");
            reg_write(`ISL_TB_STATUS, 32'h4);
            wait_cycles(2);
            check(!irq, "irq cleared");
        end

        // Disabled input captures nothing
        reg_write(`ISL_TB_CTRL, 32'h0);
        pps_in = 1'b1;
        wait_cycles(6);
        pps_in = 1'b0;
        wait_cycles(6);
        expect_reg(`ISL_TB_PPS_IN_COUNT, 32'd6, "count with the input disabled");
        check(!irq, "no irq with the input disabled");
    endtask

    // Core reset with a step pending and a conversion read in flight
    task automatic test_core_reset();
        longint linear;
        longint mono_read;
        longint mono;
        longint new_offset;
        int epoch;
        logic [31:0] rdata;
        read_time(linear, mono_read, epoch);
        ack_enable = 1'b0;
        schedule_step(linear + 100000, 64'sd77, mono, new_offset);
        @(posedge core_clk);
        #0.1;
        rb_valid = 1'b1;
        rb_write = 1'b0;
        rb_addr = `ISL_TB_BASE | `ISL_TB_TIME_NS;
        wait_cycles(20);
        core_rst_n = 1'b0;
        rb_valid = 1'b0;
        wait_cycles(5);
        check(!step_pending && !rb_ack && !irq && !act_valid && !pps_out, "outputs quiet in reset");
        model_offset = 0;
        model_epoch = 0;
        pend_valid = 1'b0;
        ack_enable = 1'b1;
        core_rst_n = 1'b1;
        first_access();
        phase_name = "test_reset_values";
        test_reset_values();
        phase_name = "test_time_read";
        test_time_read(2);
    endtask

    // A read presented in the first cycle after reset ends
    task automatic first_access();
        int count;
        while (core_rst_sync_n !== 1'b1) begin
            @(posedge core_clk);
            #0.1;
        end
        rb_valid = 1'b1;
        rb_write = 1'b0;
        rb_addr = `ISL_TB_BASE | `ISL_TB_INC_FRAC;
        count = 0;
        @(posedge core_clk);
        #0.1;
        check(rb_ack && rb_rdata == 32'h8F5C28F6, "access in the first cycle after reset");
        rb_valid = 1'b0;
        check(core_time[TW-1:16] < 64'd40, "core time restarted");
    endtask

    task automatic run_functional();
        core_rst_n = 1'b1;
        rx_rst_n = '1;
        first_access();
        phase_name = "test_reset_values";
        test_reset_values();
        phase_name = "test_register_rw";
        test_register_rw();
        phase_name = "test_read_latch";
        test_read_latch();
        phase_name = "test_time_read";
        test_time_read(4);
        phase_name = "test_set";
        test_set(64'd1_700_000_000_123_456_789);
        phase_name = "test_time_read";
        test_time_read(3);
        phase_name = "test_refusal";
        test_refusal();
        phase_name = "test_steps";
        test_steps();
        phase_name = "test_increment";
        test_increment();
        phase_name = "test_slew";
        test_slew(32'h10000000, 100, 64'd167772 + 64'd4096);
        phase_name = "test_slew";
        test_slew(32'hF0000000, 37, 64'd167772 - 64'd4096);
        phase_name = "test_slew_clamp";
        test_slew_clamp();
        phase_name = "test_pps_out";
        test_pps_out();
        phase_name = "test_pps_in";
        test_pps_in();
        phase_name = "test_status_clear";
        test_status_clear();
        phase_name = "test_core_reset";
        test_core_reset();
        $display("INFO functional tests done, %0d checks, %0d errors", checks, errors);
    endtask
