// =============================================================================
// tb_servo.svh : port time accuracy against the ideal core time
// =============================================================================

    localparam real SETTLE_NS = 100_000.0;
    localparam real MEASURE_NS = 60_000.0;
    localparam real TARGET_NS = 0.34;
    localparam real OBSERVABLE_NS = 0.66;

    bit  measuring[P];
    real worst_error[P];
    real sum_error[P];
    int  samples[P];
    real last_port[P];
    bit  last_valid[P];
    int  backwards[P];

    for (genvar gp = 0; gp < P; gp++) begin : g_measure
        always @(posedge rx_clk[gp]) begin
            automatic real edge_time = $realtime;
            automatic real port_value;
            automatic real error_ns;
            #0.001;
            if (measuring[gp]) begin
                port_value = real'(port_ns[gp*`ISL_NS_W +: `ISL_NS_W])
                           + real'(port_frac[gp*`ISL_FRAC_W +: `ISL_FRAC_W]) / 65536.0;
                error_ns = port_value - core_at(edge_time);
                if (error_ns > worst_error[gp]) worst_error[gp] = error_ns;
                if (-error_ns > worst_error[gp]) worst_error[gp] = -error_ns;
                sum_error[gp] = sum_error[gp] + error_ns;
                samples[gp]++;
                if (last_valid[gp] && port_value <= last_port[gp]) backwards[gp]++;
                last_port[gp] = port_value;
                last_valid[gp] = 1'b1;
            end else begin
                last_valid[gp] = 1'b0;
            end
        end
    end

    // Receive-domain lock behind the servo's lock flag
    localparam int LOCK_LAG_MAX = 64;

    int lock_lag[P];
    int lock_lag_worst[P];
    int lock_rises[P];

    for (genvar gp = 0; gp < P; gp++) begin : g_lock_lag
        always @(posedge rx_clk[gp]) begin
            if (port_locked[gp] === 1'b1 && port_time_locked[gp] !== 1'b1) begin
                lock_lag[gp]++;
                if (lock_lag[gp] > lock_lag_worst[gp]) lock_lag_worst[gp] = lock_lag[gp];
            end else begin
                if (lock_lag[gp] != 0 && port_time_locked[gp] === 1'b1) lock_rises[gp]++;
                lock_lag[gp] = 0;
            end
        end
    end

    task automatic check_lock_lag();
        for (int p = 0; p < P; p++) begin
            $display("MEASURE servo port %0d: receive-domain lock at most %0d receive cycles behind the servo, %0d locks",
                     p, lock_lag_worst[p], lock_rises[p]);
            check(lock_rises[p] > 0, $sformatf("port %0d never took the servo's lock", p));
            check(lock_lag_worst[p] <= LOCK_LAG_MAX,
                  $sformatf("port %0d took the servo's lock %0d receive cycles late, limit %0d",
                            p, lock_lag_worst[p], LOCK_LAG_MAX));
        end
    endtask

    task automatic set_ppm(input int port, input real ppm);
        rx_period[port] = CORE_PERIOD / (1.0 + ppm * 1.0e-6);
    endtask

    task automatic port_reset(input int port);
        rx_rst_n[port] = 1'b0;
        #(CORE_PERIOD * (5.0 + real'($urandom_range(0, 20))));
        rx_rst_n[port] = 1'b1;
    endtask

    task automatic measure_start(input int port);
        worst_error[port] = 0.0;
        sum_error[port] = 0.0;
        samples[port] = 0;
        backwards[port] = 0;
        measuring[port] = 1'b1;
    endtask

    // The target is checked where two beat flips fit in the settling time.
    task automatic measure_end(input int port, input real ppm, input string label);
        bit enforced;
        measuring[port] = 1'b0;
        enforced = (ppm >= 50.0) || (ppm <= -50.0);
        $display("MEASURE servo %s port %0d offset %7.2f ppm: worst |error| %.4f ns, mean %.4f ns, %0d edges, locked %0d%s",
                 label, port, ppm, worst_error[port], sum_error[port] / real'(samples[port]),
                 samples[port], port_locked[port],
                 enforced ? "" : " (0.34 ns not enforced below 50 ppm)");
        check(samples[port] > 1000, $sformatf("servo port %0d measured too few edges", port));
        check(backwards[port] == 0, $sformatf("servo port %0d time ran backwards %0d times",
                                              port, backwards[port]));
        // Below 50 ppm the phase cannot be observed between flips, and the
        // servo bounds the error by a quarter period.
        check(worst_error[port] <= OBSERVABLE_NS,
              $sformatf("servo port %0d at %.1f ppm: worst error %.4f ns above %.2f ns",
                        port, ppm, worst_error[port], OBSERVABLE_NS));
        if (enforced) begin
            check(worst_error[port] <= TARGET_NS,
                  $sformatf("servo port %0d at %.1f ppm: worst error %.4f ns above %.2f ns",
                            port, ppm, worst_error[port], TARGET_NS));
            check(port_locked[port] && port_time_locked[port],
                  $sformatf("servo port %0d at %.1f ppm not locked", port, ppm));
        end
    endtask

    task automatic servo_group(input real ppm[P], input string label);
        phase_name = label;
        for (int p = 0; p < P; p++) begin
            set_ppm(p, ppm[p]);
            rx_next_edge[p] = rx_next_edge[p] + real'($urandom_range(0, 2559)) / 1000.0;
            rx_rst_n[p] = 1'b0;
        end
        #(CORE_PERIOD * 10.0);
        rx_rst_n = '1;
        #(SETTLE_NS);
        for (int p = 0; p < P; p++) measure_start(p);
        #(MEASURE_NS);
        for (int p = 0; p < P; p++) measure_end(p, ppm[p], label);
    endtask

    // Servo status registers of locked ports
    task automatic check_servo_status(input real ppm[P]);
        logic [31:0] status;
        logic [31:0] rate;
        logic [31:0] phase;
        real expected;
        for (int p = 0; p < P; p++) begin
            reg_read(`ISL_TB_SRV_BASE + 12'(p * 16), status);
            reg_read(`ISL_TB_SRV_BASE + 12'(p * 16 + 4), phase);
            reg_read(`ISL_TB_SRV_BASE + 12'(p * 16 + 8), rate);
            expected = 2.56 * (1.0 / (1.0 + ppm[p] * 1.0e-6) - 1.0) * 4294967296.0;
            $display("MEASURE servo status port %0d offset %7.2f ppm: status %h, last flip phase %.4f ns, rate trim %0d (ideal %.0f)",
                     p, ppm[p], status, real'($signed(phase)) / 65536.0, $signed(rate), expected);
            check(status[2:0] == 3'b111, $sformatf("port %0d servo status %h", p, status));
            check(status[15:8] >= 8'd2, $sformatf("port %0d saw %0d flips", p, status[15:8]));
            check(real'($signed(rate)) > expected - 0.01 * (expected > 0 ? expected : -expected) &&
                  real'($signed(rate)) < expected + 0.01 * (expected > 0 ? expected : -expected),
                  $sformatf("port %0d rate trim %0d, ideal %.0f", p, $signed(rate), expected));
            check($signed(phase) < 6554 && $signed(phase) > -6554,
                  $sformatf("port %0d flip phase %0d", p, $signed(phase)));
        end
        reg_read(`ISL_TB_STATUS, status);
        check(status[`ISL_TB_ST_LOCKED] == port_locked, "STATUS.LOCKED");
    endtask

    // -------------------------------------------------------------------------
    // Core reset during a receive clock cut
    // -------------------------------------------------------------------------
    // After a first core reset the servo acquires every port again. The port's
    // clock is stopped with that acquisition pending at the port (variant 0),
    // in the first flop of its toggle synchronizer (1) or in the second (2),
    // and a second core reset follows. Variant 3 takes the acquisition that
    // follows a cut instead, timed so that the toggle falls and the servo's
    // reset does not change it. The acquisition was sent before the core
    // reset, so it must not be applied. The servo answers no sample before the
    // clock returns, and applies its first answer no sooner than the second
    // sample instant after it, so for the first 32 edges the port time advances
    // by its increment alone and keeps its lock flag.
    localparam int CUT_EDGES = 32;
    localparam real STEP_TOLERANCE = 0.005;

    logic [P-1:0] intake_pending;
    logic [P-1:0] intake_first;
    logic [P-1:0] intake_second;
    logic [P-1:0] intake_seen;

    for (genvar gp = 0; gp < P; gp++) begin : g_intake
        assign intake_pending[gp] = g_port[gp].u_port_time.corr_pending_reg;
        assign intake_first[gp]   = g_port[gp].u_port_time.u_corr_sync.meta_reg[0];
        assign intake_second[gp]  = g_port[gp].u_port_time.u_corr_sync.sync_reg[0];
        assign intake_seen[gp]    = g_port[gp].u_port_time.toggle_seen_reg;
    end

    function automatic real port_value(input int port);
        return real'(port_ns[port*`ISL_NS_W +: `ISL_NS_W])
             + real'(port_frac[port*`ISL_FRAC_W +: `ISL_FRAC_W]) / 65536.0;
    endfunction

    task automatic cut_core_reset(input int port, input int variant, input real ppm);
        logic  toggle_sent;
        bit    locked_before;
        bit    placed;
        real   time_last;
        real   time_now_port;
        real   step;
        real   worst_step;
        int    jumps;
        int    lock_changes;
        string name;

        name = (variant == 0) ? "pending" : (variant == 1) ? "first flop" :
               (variant == 2) ? "second flop" : "pending, toggle low";
        phase_name = $sformatf("cut core reset, %s", name);
        locked_before = port_time_locked[port];
        check(locked_before === 1'b1, $sformatf("port %0d locked before the %s case", port, name));

        // First core reset, or a cut begun once the port holds a high toggle,
        // and the acquisition that answers it
        if (variant < 3) begin
            core_rst_n = 1'b0;
            #(CORE_PERIOD * 6.0);
            core_rst_n = 1'b1;
            model_offset = 0;
            model_epoch = 0;
            wait (core_rst_sync_n === 1'b1);
        end else begin
            wait (srv_corr_toggle[port] === 1'b1 && intake_seen[port] === 1'b1);
            @(negedge rx_clk[port]);
            rx_hold[port] = 1'b1;
            #(CORE_PERIOD * real'($urandom_range(1000, 3000)));
            rx_hold[port] = 1'b0;
        end
        @(posedge core_clk);
        toggle_sent = !srv_corr_toggle[port];
        wait (srv_corr_toggle[port] === toggle_sent);

        // Stop the clock with the acquisition at the chosen point
        case (variant)
            0, 3: wait (intake_pending[port] === 1'b1);
            1: wait (intake_first[port] === toggle_sent);
            default: wait (intake_second[port] === toggle_sent);
        endcase
        @(negedge rx_clk[port]);
        rx_hold[port] = 1'b1;
        case (variant)
            0, 3: placed = intake_pending[port];
            1: placed = intake_first[port] == toggle_sent && intake_second[port] != toggle_sent;
            default: placed = intake_second[port] == toggle_sent && intake_seen[port] != toggle_sent;
        endcase
        check(placed, $sformatf("port %0d acquisition %s when its clock stopped", port, name));
        time_last = port_value(port);

        // Second core reset during the cut
        #(CORE_PERIOD * real'($urandom_range(300, 800)));
        core_rst_n = 1'b0;
        #(CORE_PERIOD * real'($urandom_range(3, 23)));
        core_rst_n = 1'b1;
        model_offset = 0;
        model_epoch = 0;
        #(CORE_PERIOD * real'($urandom_range(1000, 3000)));

        // The clock returns
        jumps = 0;
        lock_changes = 0;
        worst_step = 0.0;
        rx_hold[port] = 1'b0;
        repeat (CUT_EDGES) begin
            @(posedge rx_clk[port]);
            #0.001;
            time_now_port = port_value(port);
            step = time_now_port - time_last;
            if (step - CORE_PERIOD > STEP_TOLERANCE || CORE_PERIOD - step > STEP_TOLERANCE) begin
                jumps++;
                worst_step = step;
            end
            if (port_time_locked[port] !== locked_before) lock_changes++;
            time_last = time_now_port;
        end
        check(jumps == 0, $sformatf("port %0d %s: %0d edges stepped after the cut, the last by %.3f ns",
                                    port, name, jumps, worst_step));
        check(lock_changes == 0, $sformatf("port %0d %s: lock flag changed within %0d edges of the cut",
                                           port, name, CUT_EDGES));

        // The servo acquires the port again
        #(SETTLE_NS);
        measure_start(port);
        #(MEASURE_NS / 6.0);
        measure_end(port, ppm, $sformatf("cut-core-reset-%0d", variant));
    endtask

    task automatic run_servo();
        real group[P];

        // Full offset, then a reset of one port alone while the others run
        group = '{100.0, -100.0, 50.0, -50.0};
        servo_group(group, "group1");
        for (int p = 0; p < P; p++) if (p != 2) measure_start(p);
        port_reset(2);
        #(SETTLE_NS);
        measure_start(2);
        #(MEASURE_NS);
        for (int p = 0; p < P; p++) measure_end(p, group[p], (p == 2) ? "relock" : "during-reset");
        check_servo_status(group);

        // Slews of the core clock, followed by feed-forward
        phase_name = "slew";
        for (int p = 0; p < P; p++) measure_start(p);
        reg_write(`ISL_TB_SLEW_DELTA, 32'h00100000);
        reg_write(`ISL_TB_SLEW_CYCLES, 32'd10000);
        reg_write(`ISL_TB_COMMAND, 32'h4);
        #(CORE_PERIOD * 15000.0);
        reg_write(`ISL_TB_SLEW_DELTA, 32'hFFF00000);
        reg_write(`ISL_TB_SLEW_CYCLES, 32'd8000);
        reg_write(`ISL_TB_COMMAND, 32'h4);
        #(MEASURE_NS - CORE_PERIOD * 15000.0);
        for (int p = 0; p < P; p++) measure_end(p, group[p], "slew");

        // Core reset alone, with the ports running
        phase_name = "core reset";
        core_rst_n = 1'b0;
        #(CORE_PERIOD * 8.0);
        core_rst_n = 1'b1;
        model_offset = 0;
        model_epoch = 0;
        #(SETTLE_NS);
        for (int p = 0; p < P; p++) measure_start(p);
        #(MEASURE_NS);
        for (int p = 0; p < P; p++) measure_end(p, group[p], "core-reset");

        // Core reset while a receive clock is stopped
        for (int v = 0; v < 4; v++) cut_core_reset(v, v, group[v]);

        group = '{25.0, -25.0, 10.0, -10.0};
        servo_group(group, "group2");
        group = '{5.0, -5.0, 1.0, 0.0};
        servo_group(group, "group3");
        check_lock_lag();
    endtask
