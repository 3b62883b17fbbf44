// =============================================================================
// tb.sv : bus crossing unit test
// =============================================================================

`timescale 1ns / 1ps

module tb;

    localparam WIDTH = 48;
    localparam int MIN_CHECKS = 300;

    // =========================================================================
    // Clocks
    // =========================================================================
    logic src_clk;
    logic dst_clk;
    logic src_rst_n;
    logic dst_rst_n;

    initial begin
        src_clk = 1'b0;
        forever #1.28 src_clk = !src_clk;
    end

    // The destination clock can stop low, as a receive clock does in a cut
    bit dst_hold = 1'b0;

    initial begin
        dst_clk = 1'b0;
        #0.77;
        forever begin
            #1.361;
            if (dst_clk || !dst_hold) dst_clk = !dst_clk;
        end
    end

    // =========================================================================
    // Device under test
    // =========================================================================
    logic             src_valid;
    logic [WIDTH-1:0] src_data;
    logic             dst_valid;
    logic [WIDTH-1:0] dst_data;

    isl_bus_sync #(
        .WIDTH(WIDTH)
    ) u_dut (
        .src_clk  (src_clk),
        .src_rst_n(src_rst_n),
        .src_valid(src_valid),
        .src_data (src_data),
        .dst_clk  (dst_clk),
        .dst_rst_n(dst_rst_n),
        .dst_valid(dst_valid),
        .dst_data (dst_data)
    );

    // =========================================================================
    // Model
    // =========================================================================
    // Every value carries its sequence number in the top 16 bits.
    int  checks;
    int  errors;
    int  sent;
    int  newest;
    bit  have;
    int  last_seen;
    int  pulses;
    int  first_after_reset;
    bit  await_first;
    int  prior_pulses;
    int  oldest_allowed;
    longint cycle;

    task automatic check(input bit ok, input string what);
        checks++;
        if (!ok) begin
            errors++;
            $error("MISMATCH %s", what);
            if (errors > 20) $fatal(1, "too many mismatches");
        end
    endtask

    always @(posedge dst_clk) begin
        cycle <= cycle + 1;
        if (cycle > 2_000_000) $fatal(1, "watchdog: cycle limit");
    end

    always @(posedge dst_clk) begin
        #0.1;
        if (dst_rst_n && dst_valid) begin
            automatic int seq = dst_data[WIDTH-1:WIDTH-16];
            pulses++;
            check(have, "delivery before any value was sent");
            check(seq <= newest, $sformatf("delivered %0d, newest is %0d", seq, newest));
            check(seq >= last_seen, $sformatf("delivered %0d after %0d", seq, last_seen));
            check(seq >= oldest_allowed, $sformatf("delivered %0d from before a source reset", seq));
            check(dst_data[31:0] == value_low(seq), $sformatf("data of %0d corrupted", seq));
            if (await_first) first_after_reset = seq;
            await_first = 1'b0;
            last_seen = seq;
        end
    end

    function automatic logic [31:0] value_low(input int seq);
        return 32'h9E3779B9 * (seq + 1);
    endfunction

    task automatic send();
        @(posedge src_clk);
        #0.1;
        src_valid = 1'b1;
        sent++;
        newest = sent;
        have = 1'b1;
        src_data = {16'(sent), value_low(sent)};
        @(posedge src_clk);
        #0.1;
        src_valid = 1'b0;
        src_data = {$urandom(), $urandom()};
    endtask

    task automatic burst(input int count, input int max_gap);
        repeat (count) begin
            send();
            repeat ($urandom_range(0, max_gap)) @(posedge src_clk);
        end
    endtask

    // After a quiet spell the newest value has arrived and nothing more comes
    task automatic settle(input string name);
        int prior;
        repeat (60) @(posedge dst_clk);
        check(last_seen == newest, $sformatf("%s: last delivered %0d, newest %0d", name, last_seen, newest));
        prior = pulses;
        repeat (60) @(posedge dst_clk);
        check(pulses == prior, $sformatf("%s: %0d deliveries while quiet", name, pulses - prior));
    endtask

    // The last value taken comes again in the second cycle after the reset,
    // then the newest value through the handshake.
    task automatic dst_reset(input int cycles);
        int prior;
        int kept;
        @(posedge dst_clk);
        #0.2;
        kept = last_seen;
        dst_rst_n = 1'b0;
        repeat (cycles) @(posedge dst_clk);
        #0.2;
        dst_rst_n = 1'b1;
        last_seen = 0;
        prior = pulses;
        await_first = 1'b1;
        repeat (2) @(posedge dst_clk);
        #0.2;
        check(!have || pulses == prior + 1, "kept value not given in the second cycle after reset");
        check(!have || first_after_reset == kept,
              $sformatf("kept value %0d given again as %0d", kept, first_after_reset));
        repeat (58) @(posedge dst_clk);
        check(pulses == prior + (have ? 2 : 0),
              $sformatf("%0d deliveries after a destination reset", pulses - prior));
        check(!have || last_seen == newest, "destination reset resent the newest value");
    endtask

    // =========================================================================
    // Sequence
    // =========================================================================
    initial begin
        src_rst_n = 1'b0;
        dst_rst_n = 1'b0;
        src_valid = 1'b0;
        src_data = '0;
        checks = 0;
        errors = 0;
        sent = 0;
        newest = 0;
        have = 1'b0;
        last_seen = 0;
        pulses = 0;
        await_first = 1'b0;
        first_after_reset = 0;
        oldest_allowed = 0;
        cycle = 0;
        repeat (5) @(posedge src_clk);
        dst_rst_n = 1'b1;
        repeat (3) @(posedge src_clk);

        // A value in the first cycle after the source reset ends
        @(posedge src_clk);
        #0.1;
        src_rst_n = 1'b1;
        src_valid = 1'b1;
        sent = 1;
        newest = 1;
        have = 1'b1;
        src_data = {16'd1, value_low(1)};
        @(posedge src_clk);
        #0.1;
        src_valid = 1'b0;
        settle("first value");

        // Single values, spaced and back to back
        for (int i = 0; i < 20; i++) begin
            burst(1, 0);
            settle("single");
        end
        for (int i = 0; i < 20; i++) begin
            burst($urandom_range(2, 12), $urandom_range(0, 6));
            settle("burst");
        end

        // Destination resets, alone and during traffic
        for (int i = 0; i < 10; i++) begin
            dst_reset($urandom_range(3, 10));
            settle("after destination reset");
        end
        for (int i = 0; i < 10; i++) begin
            fork
                burst($urandom_range(4, 20), 3);
                begin
                    repeat ($urandom_range(2, 30)) @(posedge dst_clk);
                    #0.2;
                    dst_rst_n = 1'b0;
                    repeat ($urandom_range(3, 8)) @(posedge dst_clk);
                    #0.2;
                    dst_rst_n = 1'b1;
                end
            join
            last_seen = 0;
            repeat (80) @(posedge dst_clk);
            check(last_seen == newest, "newest value after a reset under traffic");
            settle("reset under traffic");
        end

        // Values sent while the destination is in reset arrive once after it
        for (int i = 0; i < 6; i++) begin
            @(posedge dst_clk);
            #0.2;
            dst_rst_n = 1'b0;
            burst($urandom_range(1, 4), 2);
            repeat ($urandom_range(3, 6)) @(posedge dst_clk);
            #0.2;
            last_seen = 0;
            prior_pulses = pulses;
            dst_rst_n = 1'b1;
            repeat (60) @(posedge dst_clk);
            check(pulses == prior_pulses + 2,
                  $sformatf("%0d deliveries for values sent during a destination reset", pulses - prior_pulses));
            check(last_seen == newest, "newest value after values sent during a reset");
        end

        // Source reset: nothing is sent until a new value arrives
        @(posedge src_clk);
        #0.1;
        src_rst_n = 1'b0;
        repeat (4) @(posedge src_clk);
        #0.1;
        src_rst_n = 1'b1;
        have = 1'b0;
        prior_pulses = pulses;
        dst_reset(4);
        check(pulses == prior_pulses, "delivery after a source reset with no new value");
        have = 1'b1;
        burst(3, 2);
        settle("after source reset");

        // Source reset while the destination clock is stopped with a request
        // in its synchronizer. The new value must wait until the destination
        // has seen the reset, so the held word stays stable under the old
        // request (the checker's a_take_held).
        for (int i = 0; i < 4; i++) begin
            send();
            if (i % 2 == 0) wait (u_dut.u_dst_sync.meta_reg);
            else wait (u_dut.req_sync);
            @(negedge dst_clk);
            dst_hold = 1'b1;
            @(posedge src_clk);
            #0.1;
            src_rst_n = 1'b0;
            repeat (4) @(posedge src_clk);
            #0.1;
            src_rst_n = 1'b1;
            repeat ($urandom_range(0, 3)) @(posedge src_clk);
            send();
            repeat ($urandom_range(20, 60)) @(posedge src_clk);
            dst_hold = 1'b0;
            repeat (80) @(posedge dst_clk);
            check(last_seen == newest, "newest value after a source reset in a destination clock stop");
            settle("source reset in a destination clock stop");
        end

        // Source reset while the destination clock is stopped with a request
        // in the first synchronizer flop only, or in the second and not yet
        // taken. After the clock returns the destination delivers the value
        // sent after the reset, or nothing if none was sent, and never the
        // value from before it.
        for (int i = 0; i < 16; i++) begin
            bit resend;
            bit second;
            resend = (i % 2 == 0);
            second = (i >= 8);
            send();
            if (second) begin
                wait (u_dut.req_sync);
                @(negedge dst_clk);
                dst_hold = 1'b1;
                check(u_dut.req_sync && u_dut.armed_reg && !u_dut.ack_reg,
                      "stop with the request in the second flop, not yet taken");
            end else begin
                wait (u_dut.u_dst_sync.meta_reg);
                @(negedge dst_clk);
                dst_hold = 1'b1;
                check(u_dut.u_dst_sync.meta_reg && !u_dut.req_sync, "stop with the request in the first flop");
            end
            repeat ($urandom_range(1, 40)) @(posedge src_clk);
            #0.1;
            src_rst_n = 1'b0;
            repeat ($urandom_range(3, 23)) @(posedge src_clk);
            #0.1;
            src_rst_n = 1'b1;
            have = 1'b0;
            oldest_allowed = newest + 1;
            if (resend) begin
                repeat ($urandom_range(0, 3)) @(posedge src_clk);
                send();
            end
            repeat ($urandom_range(20, 400)) @(posedge src_clk);
            prior_pulses = pulses;
            last_seen = 0;
            dst_hold = 1'b0;
            repeat (80) @(posedge dst_clk);
            check(pulses == prior_pulses + (resend ? 1 : 0),
                  $sformatf("%0d deliveries after a source reset in a clock stop, %s value sent after it",
                            pulses - prior_pulses, resend ? "one" : "no"));
            if (resend) check(last_seen == newest, "newest value after a source reset in a clock stop");
            if (!resend) send();
            settle(second ? "source reset in a clock stop, second flop" : "source reset in a clock stop, first flop");
            oldest_allowed = 0;
        end

        $display("INFO checks %0d errors %0d deliveries %0d values %0d", checks, errors, pulses, sent);
        if (errors == 0 && checks >= MIN_CHECKS) begin
            $display("TEST PASSED");
        end else begin
            $fatal(1, "TEST FAILED: %0d errors, %0d checks (minimum %0d)", errors, checks, MIN_CHECKS);
        end
        $finish;
    end

endmodule
