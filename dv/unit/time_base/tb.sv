// =============================================================================
// tb.sv : time base, port time and servo unit test
// =============================================================================

`timescale 1ns / 1fs

`include "isl_defs.vh"
`include "isl_time_base.vh"

module tb;

    localparam P = `ISL_PORTS;
    localparam TW = `ISL_TIME_W;
    localparam real CORE_PERIOD = 2.56;
    localparam longint SECOND = 64'd1000000000;
    localparam int MIN_CHECKS = 2000;

    // =========================================================================
    // Clocks and resets
    // =========================================================================
    logic         core_clk;
    logic         core_rst_n;
    logic [P-1:0] rx_clk;
    logic [P-1:0] rx_rst_n;
    real          rx_period[P];
    real          rx_next_edge[P];

    initial begin
        core_clk = 1'b0;
        forever #(CORE_PERIOD / 2.0) core_clk = !core_clk;
    end

    // Each receive clock keeps its own edge schedule in real time, so a
    // frequency offset of a few ppm is exact to the femtosecond. Every edge
    // then moves by up to RX_JITTER either way. A held clock stops low, as in
    // a cut, and its schedule runs on.
    localparam real RX_JITTER = 0.003;

    bit rx_hold[P];

    for (genvar gp = 0; gp < P; gp++) begin : g_rx_clk
        initial begin
            real jitter;
            rx_clk[gp] = 1'b0;
            rx_period[gp] = CORE_PERIOD;
            rx_next_edge[gp] = 0.37 + 0.61 * gp;
            forever begin
                jitter = RX_JITTER * (real'($urandom_range(0, 2000)) / 1000.0 - 1.0);
                #(rx_next_edge[gp] + jitter - $realtime);
                if (rx_clk[gp] || !rx_hold[gp]) rx_clk[gp] = !rx_clk[gp];
                rx_next_edge[gp] = rx_next_edge[gp] + rx_period[gp] / 2.0;
            end
        end
    end

    // =========================================================================
    // Device under test
    // =========================================================================
    logic                              core_rst_sync_n;
    logic [P-1:0]                      port_up;
    logic                              rb_valid;
    logic                              rb_write;
    logic [`ISL_REG_ADDR_W-1:0]        rb_addr;
    logic [`ISL_REG_DATA_W-1:0]        rb_wdata;
    logic                              rb_ack;
    logic [`ISL_REG_DATA_W-1:0]        rb_rdata;
    logic [TW-1:0]                     core_time;
    logic                              pps_in;
    logic                              pps_out;
    logic [P-1:0]                      srv_mark;
    logic [P*`ISL_SRV_STAMP_W-1:0]     srv_stamp;
    logic [P-1:0]                      srv_corr_toggle;
    logic [P*`ISL_SRV_CORR_W-1:0]      srv_corr_data;
    logic [P-1:0]                      port_locked;
    logic                              sched_valid;
    logic                              sched_now;
    logic [`ISL_SEC_W-1:0]             sched_sec;
    logic [`ISL_PTPNS_W-1:0]           sched_ns;
    logic                              act_valid;
    logic [TW-1:0]                     act_key;
    logic                              step_pending;
    logic [TW-1:0]                     step_time;
    logic [`ISL_EPOCH_W-1:0]           step_epoch;
    logic [TW-1:0]                     step_offset;
    logic                              step_ack;
    logic                              irq;

    logic [P-1:0]                      rx_rst_local_n;
    logic [P-1:0]                      core_rst_local_n;
    logic [P*`ISL_NS_W-1:0]            port_ns;
    logic [P*`ISL_FRAC_W-1:0]          port_frac;
    logic [P-1:0]                      port_time_locked;

    isl_reset_sync u_core_rst_sync (
        .clk      (core_clk),
        .rst_in_n (core_rst_n),
        .rst_out_n(core_rst_sync_n)
    );

    isl_time_base u_dut (
        .clk            (core_clk),
        .rst_n          (core_rst_sync_n),
        .rb_valid       (rb_valid),
        .rb_write       (rb_write),
        .rb_addr        (rb_addr),
        .rb_wdata       (rb_wdata),
        .rb_ack         (rb_ack),
        .rb_rdata       (rb_rdata),
        .core_time      (core_time),
        .pps_in         (pps_in),
        .pps_out        (pps_out),
        .port_up        (port_up),
        .srv_mark       (srv_mark),
        .srv_stamp      (srv_stamp),
        .srv_corr_toggle(srv_corr_toggle),
        .srv_corr_data  (srv_corr_data),
        .port_locked    (port_locked),
        .sched_valid    (sched_valid),
        .sched_now      (sched_now),
        .sched_sec      (sched_sec),
        .sched_ns       (sched_ns),
        .act_valid      (act_valid),
        .act_key        (act_key),
        .step_pending   (step_pending),
        .step_time      (step_time),
        .step_epoch     (step_epoch),
        .step_offset    (step_offset),
        .step_ack       (step_ack),
        .irq            (irq)
    );

    for (genvar gp = 0; gp < P; gp++) begin : g_port
        isl_reset_sync u_rx_rst_sync (
            .clk      (rx_clk[gp]),
            .rst_in_n (rx_rst_n[gp]),
            .rst_out_n(rx_rst_local_n[gp])
        );

        isl_reset_sync u_core_rst_to_rx (
            .clk      (rx_clk[gp]),
            .rst_in_n (core_rst_sync_n),
            .rst_out_n(core_rst_local_n[gp])
        );

        isl_sync2 #(
            .WIDTH(1)
        ) u_port_up_sync (
            .clk  (core_clk),
            .rst_n(core_rst_sync_n),
            .d    (rx_rst_local_n[gp]),
            .q    (port_up[gp])
        );

        isl_port_time u_port_time (
            .clk            (rx_clk[gp]),
            .rst_n          (rx_rst_local_n[gp]),
            .core_rst_n     (core_rst_local_n[gp]),
            .time_ns        (port_ns[gp*`ISL_NS_W +: `ISL_NS_W]),
            .time_frac      (port_frac[gp*`ISL_FRAC_W +: `ISL_FRAC_W]),
            .time_locked    (port_time_locked[gp]),
            .srv_mark       (srv_mark[gp]),
            .srv_stamp      (srv_stamp[gp*`ISL_SRV_STAMP_W +: `ISL_SRV_STAMP_W]),
            .srv_corr_toggle(srv_corr_toggle[gp]),
            .srv_corr_data  (srv_corr_data[gp*`ISL_SRV_CORR_W +: `ISL_SRV_CORR_W])
        );
    end

    // =========================================================================
    // Checks and watchdog
    // =========================================================================
    int checks;
    int errors;
    string phase_name = "start";
    longint cycle;

    task automatic check(input bit ok, input string what);
        checks++;
        if (!ok) begin
            errors++;
            $error("MISMATCH %s", what);
            if (errors > 20) $fatal(1, "too many mismatches");
        end
    endtask

    always @(posedge core_clk) begin
        cycle <= cycle + 1;
        if (cycle > 64'd2_000_000) $fatal(1, "watchdog: cycle limit in %s", phase_name);
    end

    // =========================================================================
    // Core time model
    // =========================================================================
    // The testbench samples core_time just after each rising edge. The edge
    // time and the value give the ideal core time at any real instant.
    real    core_edge_time;
    real    core_edge_value;
    real    core_prev_time;
    real    core_prev_value;
    real    core_inc_real;
    logic [TW-1:0] time_now;
    logic [TW-1:0] time_prev;

    initial begin
        core_edge_time = 0.0;
        core_edge_value = 0.0;
        core_prev_time = 0.0;
        core_prev_value = 0.0;
        core_inc_real = 2.56;
    end

    function automatic real to_real(input logic [TW-1:0] value);
        return real'(value[TW-1:16]) + real'(value[15:0]) / 65536.0;
    endfunction

    always @(posedge core_clk) begin
        automatic real edge_time = $realtime;
        #0.001;
        time_prev = time_now;
        time_now = core_time;
        core_prev_time = core_edge_time;
        core_prev_value = core_edge_value;
        core_edge_time = edge_time;
        core_edge_value = to_real(core_time);
    end

    function automatic real core_at(input real when);
        if (when >= core_edge_time) begin
            return core_edge_value + (when - core_edge_time) / CORE_PERIOD * core_inc_real;
        end
        return core_prev_value + (when - core_prev_time) / CORE_PERIOD * core_inc_real;
    endfunction

    // =========================================================================
    // Register bus
    // =========================================================================
    // Offset model: the capture path's view of every step
    longint model_offset;
    int     model_epoch;
    bit     pps_model_on;

    logic [TW-1:0] access_time;
    longint        access_offset;

    task automatic rb_access(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                             output logic [31:0] rdata);
        int wait_cycles;
        @(posedge core_clk);
        #0.1;
        rb_valid = 1'b1;
        rb_write = write;
        rb_addr = `ISL_TB_BASE | {8'd0, offset};
        rb_wdata = wdata;
        access_time = core_time;
        access_offset = model_offset;
        wait_cycles = 0;
        do begin
            @(posedge core_clk);
            #0.1;
            wait_cycles++;
            if (wait_cycles > 200) $fatal(1, "register access to %h not acknowledged", offset);
        end while (!rb_ack);
        rdata = rb_rdata;
        rb_valid = 1'b0;
    endtask

    task automatic reg_write(input logic [11:0] offset, input logic [31:0] wdata);
        logic [31:0] unused;
        rb_access(1'b1, offset, wdata, unused);
    endtask

    task automatic reg_read(input logic [11:0] offset, output logic [31:0] rdata);
        rb_access(1'b0, offset, 32'd0, rdata);
    endtask

    // Address and data on the bus with no time base request, as the bus
    // master shows them while it serves another window, whose valid is its
    // own, and holds them between requests.
    task automatic rb_present(input logic [`ISL_REG_ADDR_W-1:0] addr, input bit write,
                              input logic [31:0] wdata, input int count);
        @(posedge core_clk);
        #0.1;
        rb_valid = 1'b0;
        rb_write = write;
        rb_addr = addr;
        rb_wdata = wdata;
        repeat (count) @(posedge core_clk);
    endtask


    logic [TW-1:0] read_latched;

    task automatic read_time(output longint linear, output longint mono, output int epoch);
        logic [31:0] ns, sec_lo, sec_hi, mono_lo, mono_hi, ep;
        reg_read(`ISL_TB_TIME_NS, ns);
        read_latched = access_time;
        reg_read(`ISL_TB_TIME_SEC_LO, sec_lo);
        reg_read(`ISL_TB_TIME_SEC_HI, sec_hi);
        reg_read(`ISL_TB_TIME_MONO_LO, mono_lo);
        reg_read(`ISL_TB_TIME_MONO_HI, mono_hi);
        reg_read(`ISL_TB_TIME_EPOCH, ep);
        linear = longint'({sec_hi[15:0], sec_lo}) * SECOND + longint'(ns);
        mono = {mono_hi, mono_lo};
        epoch = ep;
    endtask

    // Capture path stand-in: acknowledge a step once core time passed it
    logic ack_enable;
    logic step_acked;

    always @(posedge core_clk) begin
        #0.2;
        step_ack = 1'b0;
        if (!step_pending) begin
            step_acked = 1'b0;
        end else if (ack_enable && !step_acked && core_time[TW-1:16] >= step_time[TW-1:16] + 64'd20) begin
            step_ack = 1'b1;
            step_acked = 1'b1;
        end
    end

    // Offset in force per core cycle, from the model
    longint pend_mono;
    longint pend_offset;
    bit     pend_valid;

    always @(posedge core_clk) begin
        #0.05;
        if (pend_valid && core_time[TW-1:16] >= pend_mono) begin
            model_offset = pend_offset;
            model_epoch = (model_epoch + 1) % 16;
            if (pps_model_on) pps_model_step(pend_mono, pend_offset);
            pend_valid = 1'b0;
        end
    end

    // =========================================================================
    // Functional tests
    // =========================================================================
`include "tb_functional.svh"

    // =========================================================================
    // STATUS clear rules
    // =========================================================================
`include "tb_status.svh"

    // =========================================================================
    // Servo accuracy
    // =========================================================================
`include "tb_servo.svh"

    // =========================================================================
    // Sequence
    // =========================================================================
    initial begin
        core_rst_n = 1'b0;
        rx_rst_n = '0;
        rb_valid = 1'b0;
        rb_write = 1'b0;
        rb_addr = '0;
        rb_wdata = '0;
        pps_in = 1'b0;
        sched_valid = 1'b0;
        sched_now = 1'b0;
        sched_sec = '0;
        sched_ns = '0;
        step_ack = 1'b0;
        ack_enable = 1'b1;
        step_acked = 1'b0;
        checks = 0;
        errors = 0;
        cycle = 0;
        model_offset = 0;
        model_epoch = 0;
        pend_valid = 1'b0;
        time_now = '0;
        time_prev = '0;
        repeat (10) @(posedge core_clk);

        run_functional();
        run_servo();

        $display("INFO checks %0d errors %0d", checks, errors);
        if (errors == 0 && checks >= MIN_CHECKS) begin
            $display("TEST PASSED");
        end else begin
            $fatal(1, "TEST FAILED: %0d errors, %0d checks (minimum %0d)", errors, checks, MIN_CHECKS);
        end
        $finish;
    end

endmodule
