// =============================================================================
// tb.sv : trigger sequencer unit testbench
// =============================================================================

`timescale 1ns / 1ps
`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module tb;

    // =========================================================================
    // Constants
    // =========================================================================
    localparam Q = 4;
    localparam NS = 8;
    localparam N = 5;
    localparam TW = 80;
    localparam EW = `ISL_EV_W;
    // The time base's increment 0x2_8F5C_28F6 in 2^-32 ns, so core_time
    // advances by 0x2_8F5C or 0x2_8F5D units of 2^-16 ns
    localparam bit [TW-1:0] STEP = 80'h2_8F5C;
    localparam longint unsigned STEP_FRAC = 64'h28F6;
    localparam int DECIDE = 5;
    localparam int VERDICT = 2;
    localparam int MIN_CHECKS = 20000;
    localparam bit [19:0] WIN = 20'h06000;
    localparam int C_CMP = 0, C_PRE = 1, C_GATE = 2, C_FRER = 3, C_ERR = 4, C_TIN = 5;
    localparam int M_NONE = 0, M_WIN = 1, M_TMR = 2;

    // =========================================================================
    // Clock, reset and DUT
    // =========================================================================
    reg               clk = 1'b0;
    reg               rst_n = 1'b0;
    reg  [    TW-1:0] core_time = {64'd5000, 16'd0};
    wire [    TW-1:0] core_time_next;
    reg               cfg_apply = 1'b0;
    reg  [      63:0] cfg_key = '0;
    reg               rb_valid = 1'b0;
    reg               rb_write = 1'b0;
    reg  [      19:0] rb_addr = '0;
    reg  [      31:0] rb_wdata = '0;
    wire              rb_ack;
    wire [      31:0] rb_rdata;
    reg  [     N-1:0] ev_valid = '0;
    reg  [  N*EW-1:0] ev_data = '0;
    reg               wm_valid = 1'b0;
    reg  [    TW-1:0] wm_time = '0;
    reg  [     N-1:0] vd_valid = '0;
    reg  [   N*4-1:0] vd_kinds = '0;
    wire [     Q-1:0] trig_out;
    wire              fire_valid;
    wire [       1:0] fire_seq;
    wire [    TW-1:0] fire_event_time;
    wire [    TW-1:0] fire_time;
    wire              fire_late;
    wire              fire_stop;
    wire [      31:0] post_count;

    always #1.28 clk = !clk;

    isl_trigger_seq dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .core_time        (core_time),
        .core_time_next   (core_time_next),
        .cfg_apply        (cfg_apply),
        .cfg_key          (cfg_key),
        .rb_valid         (rb_valid),
        .rb_write         (rb_write),
        .rb_addr          (rb_addr),
        .rb_wdata         (rb_wdata),
        .rb_ack           (rb_ack),
        .rb_rdata         (rb_rdata),
        .s_ev_valid       (ev_valid),
        .s_ev_data        (ev_data),
        .s_wm_valid       (wm_valid),
        .s_wm_time        (wm_time),
        .s_vd_valid       (vd_valid),
        .s_vd_kinds       (vd_kinds),
        .trig_out         (trig_out),
        .m_fire_valid     (fire_valid),
        .m_fire_seq       (fire_seq),
        .m_fire_event_time(fire_event_time),
        .m_fire_time      (fire_time),
        .m_fire_late      (fire_late),
        .m_fire_stop      (fire_stop),
        .cfg_post_count   (post_count)
    );

    // =========================================================================
    // Bookkeeping
    // =========================================================================
    longint unsigned cycle = 0;
    longint unsigned checks = 0;
    int              errors = 0;

    task automatic fail(input string what);
        errors++;
        $display("ERROR %0t cycle %0d: %s", $time, cycle, what);
        if (errors > 20) $fatal(1, "too many mismatches");
    endtask

    task automatic check(input bit ok, input string what);
        checks++;
        if (!ok) fail(what);
    endtask

    // core_time during a given cycle, from 5,000 ns in cycle 0
    localparam bit [TW-1:0] CORE_START = {64'd5000, 16'd0};

    function automatic longint unsigned carries(input longint unsigned c);
        return (c * STEP_FRAC) >> 16;
    endfunction

    function automatic bit [TW-1:0] core_at(input longint unsigned c);
        return CORE_START + STEP * c + TW'(carries(c));
    endfunction

    // Units that core_time advances by into a cycle
    function automatic bit [TW-1:0] step_into(input longint unsigned c);
        return core_at(c) - core_at(c - 1);
    endfunction

    assign core_time_next = core_at(cycle + 1);

    always @(posedge clk) begin
        cycle <= cycle + 1;
        core_time <= core_time_next;
        if (cycle > 3000000) $fatal(1, "watchdog: test ran too long");
    end

    // =========================================================================
    // Reference model
    // =========================================================================
    typedef struct packed {
        bit [2:0]  cls;
        bit [3:0]  pmask;
        bit [15:0] mask;
        bit [15:0] thr;
        bit [31:0] tval;
        bit [1:0]  mode;
        bit [2:0]  jump;
    } stage_t;

    typedef struct {
        stage_t    st[NS];
        bit [2:0]  last;
        bit        stop;
        bit [31:0] delay;
        bit [15:0] width;
    } seq_cfg_t;

    typedef struct {
        bit [TW-1:0] t;
        bit [1:0]    port;
        bit          wm;
        bit [15:0]   cmp;
        bit [7:0]    err;
        bit [3:0]    gate;
        bit [7:0]    pre;
        bit [3:0]    frer;
        bit [3:0]    tin;
    } ev_t;

    typedef struct {
        bit [TW-1:0]     ev_time;
        bit [TW-1:0]     fire;
        bit              late;
        bit              stop;
        longint unsigned rise;
        int unsigned     width;
    } fire_t;

    seq_cfg_t shadow[Q], applied[Q], active[Q];
    bit [63:0] m_key;
    bit        m_pending;

    bit              m_armed[Q];
    int unsigned     m_stage[Q];
    bit              m_ref_valid[Q];
    bit [TW-1:0]     m_ref[Q];
    bit [31:0]       m_lim[Q];
    bit [1:0]        m_lmode[Q];
    int unsigned     m_count[Q];
    int unsigned     m_thr[Q];
    fire_t           m_notice_q[Q][$];
    fire_t           m_out_q[Q][$];
    longint unsigned m_busy_until[Q];
    int unsigned     m_fires;
    int unsigned     m_lates;
    longint unsigned m_lat_max;

    function automatic seq_cfg_t cfg_reset();
        seq_cfg_t c;
        foreach (c.st[s]) begin
            c.st[s] = '{cls: 0, pmask: 0, mask: 0, thr: 1, tval: 0, mode: 0, jump: 0};
        end
        c.last  = 0;
        c.stop  = 0;
        c.delay = 100;
        c.width = 16;
        return c;
    endfunction

    function automatic void model_reset();
        for (int q = 0; q < Q; q++) begin
            shadow[q]  = cfg_reset();
            applied[q] = cfg_reset();
            active[q]  = cfg_reset();
            m_armed[q] = 0;
            m_stage[q] = 0;
            m_ref_valid[q] = 0;
            m_count[q] = 0;
            m_thr[q] = 1;
            m_notice_q[q].delete();
            m_out_q[q].delete();
            m_busy_until[q] = 0;
        end
        m_key = 0;
        m_pending = 1;
        m_fires = 0;
        m_lates = 0;
        m_lat_max = 0;
    endfunction

    function automatic int unsigned eff(input bit [15:0] thr);
        return thr == 0 ? 1 : thr;
    endfunction

    function automatic bit ev_match(input stage_t s, input ev_t e);
        bit [15:0] f;
        if (e.wm) return 0;
        case (s.cls)
            C_CMP:   f = e.cmp;
            C_PRE:   f = {8'd0, e.pre};
            C_GATE:  f = {12'd0, e.gate};
            C_FRER:  f = {12'd0, e.frer};
            C_ERR:   f = {8'd0, e.err};
            C_TIN:   f = {12'd0, e.tin};
            default: f = 0;
        endcase
        if (s.cls != C_TIN && !s.pmask[e.port]) return 0;
        return (f & s.mask) != 0;
    endfunction

    bit debug = 0;
    initial debug = $test$plusargs("debug");

    function automatic void enter(input int q, input int unsigned s, input bit timed, input bit [TW-1:0] t);
        if (debug) $display("MODEL cycle %0d seq %0d enters stage %0d timed %0d at %h", cycle, q, s, timed, t);
        m_stage[q] = s;
        m_count[q] = 0;
        m_thr[q] = eff(active[q].st[s].thr);
        m_ref_valid[q] = timed;
        m_ref[q] = t;
        m_lim[q] = active[q].st[s].tval;
        m_lmode[q] = active[q].st[s].mode;
    endfunction

    function automatic void model_arm(input int q);
        if (cycle < m_busy_until[q]) return;
        m_armed[q] = 1;
        enter(q, 0, 0, '0);
    endfunction

    function automatic void model_fire(input int q, input bit [TW-1:0] t, input longint unsigned c);
        fire_t f;
        longint unsigned d;
        longint unsigned first;
        f.ev_time = t;
        f.fire = t + {32'd0, active[q].delay, 16'd0};
        f.stop = active[q].stop;
        f.width = active[q].width == 0 ? 1 : active[q].width;
        d = c + DECIDE;
        f.late = core_at(d) >= f.fire;
        if (f.late) begin
            f.rise = d + 1;
        end else begin
            first = d + 1;
            while (core_at(first) < f.fire) first++;
            f.rise = first;
        end
        m_fires++;
        if (f.late) m_lates++;
        m_notice_q[q].push_back(f);
        m_out_q[q].push_back(f);
        m_busy_until[q] = f.rise + f.width + 8;
        m_armed[q] = 0;
    endfunction

    // One event or watermark item, in lane order
    function automatic void model_event(input ev_t e, input longint unsigned c);
        bit [TW-1:0] limit;
        bit          hit;
        if (m_pending && !e.wm && e.t[79:16] >= m_key) begin
            active = applied;
            m_pending = 0;
        end
        if (debug) $display("MODEL cycle %0d event t %h port %0d wm %0d cmp %h pre %h armed %p pending %0d key %0d st1 %p thr %0d cnt %0d stage %0d",
                            cycle, e.t, e.port, e.wm, e.cmp, e.pre, m_armed, m_pending, m_key, active[0].st[m_stage[0]], m_thr[0], m_count[0], m_stage[0]);
        for (int q = 0; q < Q; q++) begin
            if (!m_armed[q]) continue;
            limit = m_ref[q] + {32'd0, m_lim[q], 16'd0};
            if (m_ref_valid[q] && m_lmode[q] == M_WIN && e.t > limit) begin
                enter(q, active[q].st[m_stage[q]].jump, 0, '0);
                hit = ev_match(active[q].st[m_stage[q]], e);
            end else if (m_ref_valid[q] && m_lmode[q] == M_TMR && e.t < limit) begin
                hit = 0;
            end else begin
                hit = ev_match(active[q].st[m_stage[q]], e);
            end
            if (hit) begin
                m_count[q]++;
                if (m_count[q] >= m_thr[q]) begin
                    if (m_stage[q] == active[q].last) model_fire(q, e.t, c);
                    else enter(q, m_stage[q] + 1, 1, e.t);
                end
            end
        end
    endfunction

    // A token at or above the key makes the apply active after its own
    // expiries, which are judged under the values in force for the batch
    function automatic void model_watermark(input bit [TW-1:0] t);
        for (int q = 0; q < Q; q++) begin
            if (m_armed[q] && m_ref_valid[q] && m_lmode[q] == M_WIN
                && t > m_ref[q] + {32'd0, m_lim[q], 16'd0})
                enter(q, active[q].st[m_stage[q]].jump, 0, '0);
        end
        if (m_pending && t[79:16] >= m_key) begin
            active = applied;
            m_pending = 0;
        end
    endfunction

    function automatic void model_apply(input bit [63:0] key);
        applied = shadow;
        m_key = key;
        m_pending = 1;
    endfunction

    // =========================================================================
    // Output checks
    // =========================================================================
    bit [Q-1:0] out_prev = '0;
    int unsigned high_left[Q];
    int unsigned notices_seen = 0;
    bit [TW-1:0] last_notice_event[Q];
    int unsigned rises_seen = 0;
    longint unsigned last_rise[Q];

    always @(posedge clk) begin
        if (rst_n) begin
            for (int q = 0; q < Q; q++) begin
                if (trig_out[q] && !out_prev[q]) begin
                    rises_seen++;
                    if (m_out_q[q].size() == 0) begin
                        fail($sformatf("trig_out[%0d] rose with no firing expected", q));
                    end else begin
                        fire_t f;
                        f = m_out_q[q].pop_front();
                        check(cycle == f.rise, $sformatf(
                              "trig_out[%0d] rose in cycle %0d (core %0d), expected %0d (fire time %0d.%0h)",
                              q, cycle, core_time[79:16], f.rise, f.fire[79:16], f.fire[15:0]));
                        check(f.late || (core_time >= f.fire && core_at(cycle - 1) < f.fire),
                              $sformatf("trig_out[%0d] rose at core %0h, fire time %0h", q, core_time, f.fire));
                        high_left[q] = f.width;
                        last_rise[q] = cycle;
                    end
                end
                if (trig_out[q]) begin
                    if (high_left[q] == 0) fail($sformatf("trig_out[%0d] high past its width", q));
                    else high_left[q]--;
                end else if (out_prev[q]) begin
                    check(high_left[q] == 0, $sformatf("trig_out[%0d] fell %0d cycles early", q, high_left[q]));
                end
                if (!trig_out[q] && m_out_q[q].size() != 0 && cycle > m_out_q[q][0].rise)
                    fail($sformatf("trig_out[%0d] did not rise in cycle %0d", q, m_out_q[q][0].rise));
            end
            out_prev <= trig_out;

            if (fire_valid) begin
                notices_seen++;
                last_notice_event[fire_seq] = fire_event_time;
                if (m_notice_q[fire_seq].size() == 0) begin
                    fail($sformatf("fire notice for sequencer %0d not expected", fire_seq));
                end else begin
                    fire_t f;
                    f = m_notice_q[fire_seq].pop_front();
                    check(fire_event_time == f.ev_time && fire_time == f.fire && fire_late == f.late
                          && fire_stop == f.stop,
                          $sformatf("notice %0d: event %h fire %h late %0d stop %0d, expected %h %h %0d %0d",
                                    fire_seq, fire_event_time, fire_time, fire_late, fire_stop,
                                    f.ev_time, f.fire, f.late, f.stop));
                end
            end
        end else begin
            out_prev <= '0;
        end
    end

    // The model's state after each batch against the chain's, four cycles on
    int unsigned hist_stage[$];
    bit [Q-1:0]  hist_armed[$];
    longint unsigned hist_cycle[$];
    always @(posedge clk) begin
        if (rst_n) begin
            while (hist_cycle.size() != 0 && hist_cycle[0] + 4 == cycle) begin
                int unsigned st;
                bit [Q-1:0] ar;
                bit [Q-1:0] dut_armed;
                bit [11:0]  dut_stage;
                void'(hist_cycle.pop_front());
                st = hist_stage.pop_front();
                ar = hist_armed.pop_front();
                dut_armed = {dut.g_seq[3].u_chain.armed_reg, dut.g_seq[2].u_chain.armed_reg,
                             dut.g_seq[1].u_chain.armed_reg, dut.g_seq[0].u_chain.armed_reg};
                dut_stage = {dut.g_seq[3].u_chain.stage_reg, dut.g_seq[2].u_chain.stage_reg,
                             dut.g_seq[1].u_chain.stage_reg, dut.g_seq[0].u_chain.stage_reg};
                for (int q = 0; q < Q; q++) begin
                    if (ar[q] || dut_armed[q])
                        check(ar[q] == dut_armed[q] && dut_stage[q*3+:3] == st[q*3+:3],
                              $sformatf("sequencer %0d after batch: armed %0d stage %0d, model %0d %0d", q,
                                        dut_armed[q], dut_stage[q*3+:3], ar[q], st[q*3+:3]));
                end
            end
        end else begin
            hist_cycle.delete();
            hist_stage.delete();
            hist_armed.delete();
        end
    end

    // =========================================================================
    // Event driver
    // =========================================================================
    typedef struct {
        int          n;
        ev_t         ev[N];
        bit          wm;
        bit [TW-1:0] wm_t;
        bit          apply;
        bit [63:0]   key;
    } batch_t;

    batch_t stim_q[$];
    bit [TW-1:0] lane_t;
    longint unsigned last_apply_cycle = 0;

    function automatic bit [EW-1:0] pack(input ev_t e);
        bit [EW-1:0] d;
        d = '0;
        d[79:0] = e.t;
        d[81:80] = e.port;
        d[84] = e.wm;
        d[100:85] = e.cmp;
        d[108:101] = e.err;
        d[112:109] = e.gate;
        d[120:113] = e.pre;
        // the lane's own FRER field carries no verdict and must be ignored
        d[124:121] = 4'($urandom);
        d[128:125] = e.tin;
        d[479:129] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                      $urandom, $urandom, $urandom};
        return d;
    endfunction

    // Verdicts of the batches still on their way, newest first
    bit [N-1:0]   vd_valid_q[VERDICT];
    bit [N*4-1:0] vd_kinds_q[VERDICT];

    always @(posedge clk) begin
        #0.1;
        ev_valid  = '0;
        wm_valid  = 1'b0;
        cfg_apply = 1'b0;
        vd_valid  = vd_valid_q[VERDICT-1];
        vd_kinds  = vd_kinds_q[VERDICT-1];
        for (int k = VERDICT - 1; k > 0; k--) begin
            vd_valid_q[k] = vd_valid_q[k-1];
            vd_kinds_q[k] = vd_kinds_q[k-1];
        end
        // a slot with no verdict, or with no event, has its kinds ignored
        vd_valid_q[0] = '0;
        for (int k = 0; k < N; k++) vd_kinds_q[0][k*4+:4] = 4'($urandom);
        if (!rst_n) begin
            vd_valid = '0;
            for (int k = 0; k < VERDICT; k++) vd_valid_q[k] = '0;
        end
        if (rst_n && stim_q.size() != 0) begin
            batch_t b;
            b = stim_q.pop_front();
            if (b.apply) begin
                cfg_apply = 1'b1;
                cfg_key   = b.key;
                model_apply(b.key);
                last_apply_cycle = cycle;
            end
            for (int k = 0; k < b.n; k++) begin
                ev_valid[k] = 1'b1;
                ev_data[k*EW+:EW] = pack(b.ev[k]);
                if (b.ev[k].frer != 0 || $urandom_range(0, 1)) begin
                    vd_valid_q[0][k] = 1'b1;
                    vd_kinds_q[0][k*4+:4] = b.ev[k].frer;
                end
                model_event(b.ev[k], cycle);
                if (!b.ev[k].wm && core_at(cycle + DECIDE) - b.ev[k].t > {m_lat_max, 16'd0})
                    m_lat_max = (core_at(cycle + DECIDE) - b.ev[k].t) >> 16;
            end
            if (b.wm) begin
                wm_valid = 1'b1;
                wm_time  = b.wm_t;
                model_watermark(b.wm_t);
            end
            begin
                int unsigned st;
                bit [Q-1:0] ar;
                st = 0;
                for (int q = 0; q < Q; q++) begin
                    st[q*3+:3] = 3'(m_stage[q]);
                    ar[q] = m_armed[q];
                end
                hist_cycle.push_back(cycle);
                hist_stage.push_back(st);
                hist_armed.push_back(ar);
            end
        end
    end

    // =========================================================================
    // Stimulus helpers
    // =========================================================================
    function automatic ev_t blank_event(input bit [TW-1:0] t, input int port);
        ev_t e;
        e = '{t: t, port: 2'(port), wm: 0, cmp: 0, err: 0, gate: 0, pre: 0, frer: 0, tin: 0};
        return e;
    endfunction

    function automatic batch_t empty_batch();
        batch_t b;
        b.n = 0;
        b.wm = 0;
        b.wm_t = '0;
        b.apply = 0;
        b.key = 0;
        return b;
    endfunction

    // Lane time for an event about age_ns old when its batch is driven, with
    // up to spread ns of extra age, never below the lane's last time
    function automatic bit [TW-1:0] lane_time(input int age_ns, input int spread);
        bit [TW-1:0] now;
        bit [TW-1:0] t;
        now = core_at(cycle + stim_q.size() + 1);
        t = now - {32'd0, 32'(age_ns + $urandom_range(0, spread)), 16'($urandom)};
        if (t < lane_t) t = lane_t;
        lane_t = t;
        return t;
    endfunction

    task automatic send(input batch_t b);
        stim_q.push_back(b);
    endtask

    task automatic idle(input int n, input bit with_wm = 1, input int age_ns = 60);
        for (int k = 0; k < n; k++) begin
            batch_t b;
            b = empty_batch();
            if (with_wm) begin
                b.wm = 1;
                b.wm_t = lane_time(age_ns, 0);
            end
            send(b);
        end
    endtask

    task automatic drain(input int extra = 8);
        while (stim_q.size() != 0) @(posedge clk);
        repeat (extra) @(posedge clk);
    endtask

    // =========================================================================
    // Register access
    // =========================================================================
    task automatic rb_access(input bit write, input bit [11:0] offset, input bit [31:0] wdata,
                             output bit [31:0] rdata);
        @(posedge clk);
        #0.2;
        rb_valid = 1'b1;
        rb_write = write;
        rb_addr  = WIN | offset;
        rb_wdata = wdata;
        do @(posedge clk); while (!rb_ack);
        rdata = rb_rdata;
        #0.2;
        rb_valid = 1'b0;
    endtask

    task automatic reg_write(input bit [11:0] offset, input bit [31:0] wdata);
        bit [31:0] unused;
        rb_access(1, offset, wdata, unused);
    endtask

    task automatic reg_read(input bit [11:0] offset, output bit [31:0] rdata);
        rb_access(0, offset, 0, rdata);
    endtask

    function automatic bit [11:0] seq_base(input int q);
        return 12'h200 + 12'(q) * 12'h100;
    endfunction

    task automatic write_stage(input int q, input int s, input stage_t v);
        bit [11:0] a;
        a = seq_base(q) + 12'h40 + 12'(s) * 12'h10;
        reg_write(a, {v.mask, 8'd0, v.pmask, 1'b0, v.cls});
        reg_write(a + 4, {16'd0, v.thr});
        reg_write(a + 8, v.tval);
        reg_write(a + 12, {25'd0, v.jump, 2'd0, v.mode});
        shadow[q].st[s] = v;
    endtask

    task automatic write_seq(input int q, input bit [2:0] last, input bit stop, input bit [31:0] delay,
                             input bit [15:0] width);
        reg_write(seq_base(q), {23'd0, stop, 5'd0, last});
        reg_write(seq_base(q) + 4, delay);
        reg_write(seq_base(q) + 8, {16'd0, width});
        shadow[q].last  = last;
        shadow[q].stop  = stop;
        shadow[q].delay = delay;
        shadow[q].width = width;
    endtask

    // Apply now, then arm the listed sequencers while the lane is quiet
    task automatic apply_now();
        batch_t b;
        b = empty_batch();
        b.apply = 1;
        b.key = lane_t[79:16];
        send(b);
        // an event with no class bits makes the new values active before the arm
        send_one(blank_event(lane_time(100, 0), 0));
        drain(2);
    endtask

    task automatic arm(input bit [3:0] which);
        drain(6);
        reg_write(12'h100, {28'd0, which});
        for (int q = 0; q < Q; q++) if (which[q]) model_arm(q);
        repeat (2) @(posedge clk);
    endtask

    task automatic disarm(input bit [3:0] which);
        drain(6);
        reg_write(12'h104, {28'd0, which});
        for (int q = 0; q < Q; q++) if (which[q]) m_armed[q] = 0;
        repeat (2) @(posedge clk);
    endtask

    task automatic wait_outputs();
        bit busy;
        do begin
            @(posedge clk);
            busy = 0;
            for (int q = 0; q < Q; q++)
                if (m_out_q[q].size() != 0 || m_notice_q[q].size() != 0 || trig_out[q]) busy = 1;
        end while (busy || stim_q.size() != 0);
        repeat (4) @(posedge clk);
    endtask

    task automatic check_state(input string what);
        bit [31:0] v;
        for (int q = 0; q < Q; q++) begin
            reg_read(seq_base(q) + 12'h0C, v);
            check(v[4] == m_armed[q] && (!m_armed[q] || v[2:0] == m_stage[q]),
                  $sformatf("%s: sequencer %0d state %h, expected armed %0d stage %0d", what, q, v,
                            m_armed[q], m_stage[q]));
        end
    endtask

    function automatic stage_t stg(input int cls, input bit [3:0] pm, input bit [15:0] mask,
                                   input int thr = 1, input int mode = 0, input int tval = 0,
                                   input int jump = 0);
        stage_t s;
        s = '{cls: 3'(cls), pmask: pm, mask: mask, thr: 16'(thr), tval: 32'(tval), mode: 2'(mode),
              jump: 3'(jump)};
        return s;
    endfunction

    // One event of a class on a port, with the class field set to bits
    function automatic ev_t make_event(input int cls, input int port, input bit [15:0] bits,
                                       input bit [TW-1:0] t);
        ev_t e;
        e = blank_event(t, port);
        case (cls)
            C_CMP:  e.cmp = bits;
            C_PRE:  e.pre = bits[7:0];
            C_GATE: e.gate = bits[3:0];
            C_FRER: e.frer = bits[3:0];
            C_ERR:  e.err = bits[7:0];
            default: e.tin = bits[3:0];
        endcase
        return e;
    endfunction

    task automatic send_one(input ev_t e);
        batch_t b;
        b = empty_batch();
        b.n = 1;
        b.ev[0] = e;
        b.wm = 1;
        b.wm_t = e.t;
        send(b);
    endtask

    // =========================================================================
    // Stored slot numbers
    // =========================================================================
    // The chains select batch slots by stored slot number, which must stay
    // below the five slots of a batch.
    longint unsigned slot_checks = 0;

    for (genvar q = 0; q < Q; q++) begin : g_slot_range
        always @(posedge clk) begin
            if (rst_n) begin
                slot_checks++;
                if (dut.g_seq[q].u_chain.prev_slot_reg >= N)
                    fail($sformatf("sequencer %0d: stored slot %0d", q, dut.g_seq[q].u_chain.prev_slot_reg));
                if (dut.g_seq[q].u_chain.ref_slot >= N || dut.g_seq[q].u_chain.fire_slot >= N)
                    fail($sformatf("sequencer %0d: reference slot %0d, fire slot %0d", q,
                                   dut.g_seq[q].u_chain.ref_slot, dut.g_seq[q].u_chain.fire_slot));
            end
        end
    end

    // =========================================================================
    // Entries that the count stage carries into the next cycle
    // =========================================================================
    // The chain registers an entry and reads the entered stage's values a
    // cycle later. Counted here: an entry followed by hits of the next batch
    // in the same stage, hits after the entry in the entry batch, and a slot
    // entry in the cycle in which the adoption (entry before the key) or the
    // delayed apply (entry at or after the key) changes the view it read, to
    // different values of that stage.
    localparam int SCW = `ISL_TRG_SC_W;
    localparam int CW = `ISL_TRG_CFG_W;
    int unsigned entry_then_hits = 0;
    int unsigned entry_with_hits = 0;
    int unsigned entry_at_adopt = 0;
    int unsigned entry_at_apply = 0;
    int unsigned token_adoptions = 0;

    // Adoptions that no event of the batch made
    always @(posedge clk) if (rst_n && dut.adopt && dut.c_view_reg == '0) token_adoptions++;

    function automatic bit stage_differs(input bit [CW-1:0] a, input bit [CW-1:0] b, input int s);
        bit [SCW-1:0] x;
        bit [SCW-1:0] y;
        x = a[s*SCW+:SCW];
        y = b[s*SCW+:SCW];
        return eff(x[`ISL_TRG_SC_THR]) != eff(y[`ISL_TRG_SC_THR]) || x[`ISL_TRG_SC_TIME] != y[`ISL_TRG_SC_TIME]
               || x[`ISL_TRG_SC_MODE] != y[`ISL_TRG_SC_MODE];
    endfunction

    for (genvar q = 0; q < Q; q++) begin : g_entry_cases
        wire       slot_entry = dut.g_seq[q].u_chain.entered && !dut.g_seq[q].u_chain.from_start
                                && dut.g_seq[q].u_chain.live;
        wire       entry_view = dut.g_seq[q].u_chain.entry_view;
        wire [2:0] entry_stage = dut.g_seq[q].u_chain.st;
        always @(posedge clk) begin
            if (rst_n) begin
                if (dut.g_seq[q].u_chain.entered_reg && !dut.g_seq[q].u_chain.arm_now
                    && dut.g_seq[q].u_chain.start_hit != 0)
                    entry_then_hits++;
                if (dut.g_seq[q].u_chain.entered_reg && dut.g_seq[q].u_chain.count_reg != 0)
                    entry_with_hits++;
                if (slot_entry && !entry_view && dut.adopt
                    && stage_differs(dut.active_reg[q*CW+:CW], dut.applied_reg[q*CW+:CW], entry_stage))
                    entry_at_adopt++;
                if (slot_entry && entry_view && dut.apply_d2_reg
                    && stage_differs(dut.applied_reg[q*CW+:CW], dut.shadow[q*CW+:CW], entry_stage))
                    entry_at_apply++;
            end
        end
    end

    `include "tb_phases.svh"

endmodule
