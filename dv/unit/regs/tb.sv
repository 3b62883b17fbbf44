// =============================================================================
// tb.sv : register block unit testbench
// =============================================================================

`timescale 1ns / 1ps

`include "isl_defs.vh"

module tb;

    import "DPI-C" function int header_count();
    import "DPI-C" function int header_offset_of(int index);
    import "DPI-C" function int unsigned header_reset_of(int index);
    import "DPI-C" function int header_named(int index);

    localparam int P = `ISL_PORTS;
    localparam int MIN_CHECKS = 20000;
    localparam longint WATCHDOG_CYCLES = 2000000;
    localparam int RANDOM_ROUNDS = 6;

    // Register offsets, written out from the register map
    localparam int ID = 'h000, VERSION = 'h004, STATUS = 'h008, FIFO_OVF = 'h00C;
    localparam int CAPTURE_CTRL = 'h010, CLOSE_TMO = 'h014, IRQ_STATUS = 'h020, IRQ_ENABLE = 'h024;
    localparam int APPLY_CMD = 'h040, APPLY_STATUS = 'h044, APPLY_NS = 'h048;
    localparam int APPLY_SEC_LO = 'h04C, APPLY_SEC_HI = 'h050, APPLY_KEY_LO = 'h058, APPLY_KEY_HI = 'h05C;
    localparam int PORT_SHADOW = 'h100, PORT_APPLIED = 'h900, PORT_STRIDE = 'h40;
    localparam int BLD_BASE = 'h400, BLD_STRIDE = 'h20, MERGE_LATE = 'h480, PK_BASE = 'h4C0;
    localparam longint SETTLE_NS = 262144;
    localparam int OKAY = 0, SLVERR = 2;

    // Port group: offsets, field masks and reset values
    localparam int NPREG = 10;
    int preg_offset[NPREG] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h20, 'h24, 'h28, 'h2C, 'h14};
    bit [31:0] preg_mask[NPREG] = '{
        32'h77,
        32'h3FFF,
        32'hFFFF_FFFF,
        32'h3FFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF
    };
    bit [31:0] preg_reset[NPREG] = '{
        32'h0,
        32'h2400,
        32'h0,
        32'h80,
        32'h0,
        32'h7F4CE6D5,
        32'h9E5261B3,
        32'hE619072A,
        32'h00B37F4C,
        32'h0
    };

    // Analysis unit windows and their unit index on the register bus
    localparam int ROLE_STATUS = 'h018;
    int unit_windows[11] = '{'h03, 'h04, 'h05, 'h06, 'h07, 'h08, 'h09, 'h10, 'h11, 'h12, 'h13};
    function automatic int unit_of_window(int window);
        case (window)
            'h03: return 0;
            'h04: return 1;
            'h05: return 2;
            'h06: return 3;
            'h07: return 4;
            'h08: return 5;
            'h09: return 6;
            'h10, 'h11, 'h12, 'h13: return window - 'h10 + 7;
            default: return -1;
        endcase
    endfunction

    // =========================================================================
    // Clock, reset and counters
    // =========================================================================
    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1.28 clk = ~clk;

    int checks = 0;
    int errors = 0;
    longint cycle = 0;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
    end

    function automatic void check(bit ok, string what);
        checks++;
        if (!ok) begin
            errors++;
            $error("cycle %0d: %s", cycle, what);
            if (errors > 20) $fatal(1, "too many mismatches");
        end
    endfunction

    // =========================================================================
    // Device under test
    // =========================================================================
    logic [                   19:0] awaddr = '0;
    logic                           awvalid = 1'b0;
    wire                            awready;
    logic [                   31:0] wdata = '0;
    logic [                    3:0] wstrb = '0;
    logic                           wvalid = 1'b0;
    wire                            wready;
    wire  [                    1:0] bresp;
    wire                            bvalid;
    logic                           bready = 1'b0;
    logic [                   19:0] araddr = '0;
    logic                           arvalid = 1'b0;
    wire                            arready;
    wire  [                   31:0] rdata;
    wire  [                    1:0] rresp;
    wire                            rvalid;
    logic                           rready = 1'b0;

    wire                            rb_write;
    wire  [                   19:0] rb_addr;
    wire  [                   31:0] rb_wdata;
    wire                            tb_rb_valid;
    logic                           tb_rb_ack = 1'b0;
    logic [                   31:0] tb_rb_rdata = '0;
    wire                            dma_rb_valid;
    logic                           dma_rb_ack = 1'b0;
    logic [                   31:0] dma_rb_rdata = '0;
    wire  [         `ISL_UNITS-1:0] unit_rb_valid;
    logic                           unit_rb_ack = 1'b0;
    logic [                   31:0] unit_rb_rdata = '0;

    logic [                   79:0] core_time = '0;
    wire                            sched_valid;
    wire                            sched_now;
    wire  [                   47:0] sched_sec;
    wire  [                   31:0] sched_ns;
    logic                           act_valid = 1'b0;
    logic [                   79:0] act_key = '0;

    wire                            pcfg_apply;
    wire  [      P*`ISL_PCFG_W-1:0] pcfg_data;
    wire                            cfg_apply;
    wire  [                   63:0] cfg_key;
    wire  [                    1:0] cfg_tag;
    wire  [       P*`ISL_LEN_W-1:0] cfg_snap_len;
    wire  [                  P-1:0] cfg_filter_en;
    wire  [      P*`ISL_FILT_W-1:0] cfg_filter_mask;
    wire  [   P*`ISL_LATCOMP_W-1:0] cfg_latcomp;
    wire                            cfg_capture_en;
    wire  [                    1:0] cfg_mode;
    wire  [                   31:0] cfg_close_timeout;
    wire  [                  P-1:0] cfg_preempt;
    wire  [        P*`ISL_CMPS-1:0] cfg_filter_cmp;
    wire  [                P*2-1:0] cfg_role;
    wire  [                  P-1:0] cfg_pair;
    wire  [                    1:0] cfg_pair_valid;

    logic [                  P-1:0] port_up = '0;
    logic [                  P-1:0] port_locked = '0;
    logic [                  P-1:0] fifo_overflow = '0;
    logic [P*`ISL_BLD_CNT_N*32-1:0] bld_counters = '0;
    logic [                   31:0] merge_late_count = '0;
    logic [   `ISL_PK_CNT_N*32-1:0] pk_counters = '0;
    logic                           tb_irq = 1'b0;
    logic                           dma_irq = 1'b0;
    wire                            irq;

    isl_regs u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axil_awaddr    (awaddr),
        .s_axil_awprot    (3'b000),
        .s_axil_awvalid   (awvalid),
        .s_axil_awready   (awready),
        .s_axil_wdata     (wdata),
        .s_axil_wstrb     (wstrb),
        .s_axil_wvalid    (wvalid),
        .s_axil_wready    (wready),
        .s_axil_bresp     (bresp),
        .s_axil_bvalid    (bvalid),
        .s_axil_bready    (bready),
        .s_axil_araddr    (araddr),
        .s_axil_arprot    (3'b000),
        .s_axil_arvalid   (arvalid),
        .s_axil_arready   (arready),
        .s_axil_rdata     (rdata),
        .s_axil_rresp     (rresp),
        .s_axil_rvalid    (rvalid),
        .s_axil_rready    (rready),
        .rb_write         (rb_write),
        .rb_addr          (rb_addr),
        .rb_wdata         (rb_wdata),
        .tb_rb_valid      (tb_rb_valid),
        .tb_rb_ack        (tb_rb_ack),
        .tb_rb_rdata      (tb_rb_rdata),
        .dma_rb_valid     (dma_rb_valid),
        .dma_rb_ack       (dma_rb_ack),
        .dma_rb_rdata     (dma_rb_rdata),
        .unit_rb_valid    (unit_rb_valid),
        .unit_rb_ack      (unit_rb_ack),
        .unit_rb_rdata    (unit_rb_rdata),
        .core_time        (core_time),
        .sched_valid      (sched_valid),
        .sched_now        (sched_now),
        .sched_sec        (sched_sec),
        .sched_ns         (sched_ns),
        .act_valid        (act_valid),
        .act_key          (act_key),
        .pcfg_apply       (pcfg_apply),
        .pcfg_data        (pcfg_data),
        .cfg_apply        (cfg_apply),
        .cfg_key          (cfg_key),
        .cfg_tag          (cfg_tag),
        .cfg_snap_len     (cfg_snap_len),
        .cfg_filter_en    (cfg_filter_en),
        .cfg_filter_mask  (cfg_filter_mask),
        .cfg_latcomp      (cfg_latcomp),
        .cfg_capture_en   (cfg_capture_en),
        .cfg_mode         (cfg_mode),
        .cfg_close_timeout(cfg_close_timeout),
        .cfg_preempt      (cfg_preempt),
        .cfg_filter_cmp   (cfg_filter_cmp),
        .cfg_role         (cfg_role),
        .cfg_pair         (cfg_pair),
        .cfg_pair_valid   (cfg_pair_valid),
        .port_up          (port_up),
        .port_locked      (port_locked),
        .fifo_overflow    (fifo_overflow),
        .bld_counters     (bld_counters),
        .merge_late_count (merge_late_count),
        .pk_counters      (pk_counters),
        .tb_irq           (tb_irq),
        .dma_irq          (dma_irq),
        .irq              (irq)
    );

    // =========================================================================
    // Register bus slaves
    // =========================================================================
    bit [31:0] tb_mem           [1024];
    bit [31:0] dma_mem          [1024];
    bit [31:0] unit_mem         [`ISL_UNITS][1024];
    int        tb_wait = -1;
    int        dma_wait = -1;
    int        unit_wait = -1;
    int        rb_max_delay = 8;
    int        rb_min_delay = 0;
    int        rb_accesses = 0;

    function automatic bit [31:0] remote_reset_value(int window, int index);
        return 32'h7000_0000 | (window << 24) | (index * 32'h0001_0003);
    endfunction

    always @(posedge clk) begin
        tb_rb_ack  <= 1'b0;
        dma_rb_ack <= 1'b0;
        unit_rb_ack <= 1'b0;
        unit_rb_rdata <= '0;
        if (!rst_n) begin
            for (int i = 0; i < 1024; i++) begin
                tb_mem[i]  = remote_reset_value(1, i);
                dma_mem[i] = remote_reset_value(2, i);
                for (int u = 0; u < `ISL_UNITS; u++) unit_mem[u][i] = remote_reset_value(16 + u, i);
            end
            tb_wait  = -1;
            dma_wait = -1;
            unit_wait = -1;
        end else begin
            if ((|unit_rb_valid) && !unit_rb_ack) begin
                int u;
                u = $clog2(unit_rb_valid);
                check($onehot(unit_rb_valid), "one unit valid at a time");
                check(u == unit_of_window(int'(rb_addr[19:12])), $sformatf(
                      "unit valid %b for address %h", unit_rb_valid, rb_addr));
                if (unit_wait < 0) unit_wait = $urandom_range(rb_min_delay, rb_max_delay);
                if (unit_wait == 0) begin
                    unit_rb_ack   <= 1'b1;
                    unit_rb_rdata <= rb_write ? 32'h0 : unit_mem[u][rb_addr[11:2]];
                    if (rb_write) unit_mem[u][rb_addr[11:2]] = rb_wdata;
                    rb_accesses++;
                end
                unit_wait--;
            end
            if (tb_rb_valid && !tb_rb_ack) begin
                if (tb_wait < 0) tb_wait = $urandom_range(rb_min_delay, rb_max_delay);
                if (tb_wait == 0) begin
                    tb_rb_ack   <= 1'b1;
                    tb_rb_rdata <= rb_write ? $urandom : tb_mem[rb_addr[11:2]];
                    if (rb_write) tb_mem[rb_addr[11:2]] = rb_wdata;
                    rb_accesses++;
                end
                tb_wait--;
            end
            if (dma_rb_valid && !dma_rb_ack) begin
                if (dma_wait < 0) dma_wait = $urandom_range(rb_min_delay, rb_max_delay);
                if (dma_wait == 0) begin
                    dma_rb_ack   <= 1'b1;
                    dma_rb_rdata <= rb_write ? $urandom : dma_mem[rb_addr[11:2]];
                    if (rb_write) dma_mem[rb_addr[11:2]] = rb_wdata;
                    rb_accesses++;
                end
                dma_wait--;
            end
            // Noise on the acknowledge data between accesses
            if (!tb_rb_valid) tb_rb_rdata <= $urandom;
            if (!dma_rb_valid) dma_rb_rdata <= $urandom;
        end
    end

    // =========================================================================
    // Time base model
    // =========================================================================
    localparam logic [79:0] TIME_STEP = {64'd2, 16'd36700};

    longint        time_jump = 0;
    bit            act_hold = 1'b0;
    bit            act_manual = 1'b0;
    int            act_delay_max = 20;
    bit            sched_seen = 1'b0;
    bit            sched_seen_now;
    bit     [47:0] sched_seen_sec;
    bit     [31:0] sched_seen_ns;
    longint        at_time_key = 0;
    int            stray_act = 0;

    always @(posedge clk) begin
        if (time_jump != 0) begin
            core_time[79:16] <= core_time[79:16] + 64'(time_jump);
            time_jump = 0;
        end else begin
            core_time <= core_time + TIME_STEP;
        end
    end

    initial begin
        forever begin
            @(posedge clk);
            if (rst_n && sched_valid) begin
                sched_seen     = 1'b1;
                sched_seen_now = sched_now;
                sched_seen_sec = sched_sec;
                sched_seen_ns  = sched_ns;
                fork
                    answer_sched(sched_now);
                join_none
            end
            if (stray_act > 0) begin
                stray_act--;
                act_valid <= 1'b1;
                act_key   <= {$urandom, $urandom, 16'h1234};
                @(posedge clk);
                act_valid <= 1'b0;
            end
        end
    end

    task automatic answer_sched(bit now);
        int delay = $urandom_range(1, act_delay_max);
        repeat (delay) @(posedge clk);
        while (act_hold) @(posedge clk);
        if (!rst_n || act_manual) return;
        act_valid <= 1'b1;
        act_key   <= now ? core_time : {64'(at_time_key), 16'h0000};
        @(posedge clk);
        act_valid <= 1'b0;
    endtask

    // =========================================================================
    // Reference model
    // =========================================================================
    bit     [ 31:0] m_shadow                [   P] [NPREG];
    bit     [ 31:0] m_applied               [   P] [NPREG];
    bit     [ 31:0] m_tb                    [1024];
    bit     [ 31:0] m_dma                   [1024];
    bit     [ 31:0] m_unit                  [`ISL_UNITS][1024];
    bit     [P-1:0] m_overflow;
    bit             m_capture_en;
    bit     [  1:0] m_mode;
    bit     [ 31:0] m_close_timeout;
    bit     [  3:0] m_irq_enable;
    bit             m_apply_done;
    bit     [ 31:0] m_apply_ns;
    bit     [ 47:0] m_apply_sec;
    bit     [ 63:0] m_key;
    bit             m_pending;
    bit             m_settling;
    bit     [ 63:0] m_deadline;
    bit     [  1:0] m_tag;
    bit     [ 31:0] m_lag_hold              [   P];
    longint         m_deadline_cycle;
    bit             m_refused;
    bit             m_expect_sched;
    bit             m_expect_now;
    bit     [ 47:0] m_expect_sec;
    bit     [ 31:0] m_expect_ns;

    // The last shadow write, for the activation rule below
    longint         last_shadow_cycle = -10;
    int             last_shadow_port;
    int             last_shadow_reg;
    bit     [ 31:0] last_shadow_old;

    function automatic void model_reset();
        for (int p = 0; p < P; p++)
        for (int r = 0; r < NPREG; r++) begin
            m_shadow[p][r]  = preg_reset[r];
            m_applied[p][r] = preg_reset[r];
        end
        for (int i = 0; i < 1024; i++) begin
            m_tb[i]  = remote_reset_value(1, i);
            m_dma[i] = remote_reset_value(2, i);
            for (int u = 0; u < `ISL_UNITS; u++) m_unit[u][i] = remote_reset_value(16 + u, i);
        end
        m_overflow       = '0;
        m_capture_en     = 1'b0;
        m_mode           = 2'd0;
        m_close_timeout  = 32'd390625;
        m_irq_enable     = '0;
        m_apply_done     = 1'b0;
        m_apply_ns       = '0;
        m_apply_sec      = '0;
        m_key            = '0;
        m_pending        = 1'b0;
        m_settling       = 1'b0;
        m_deadline       = '0;
        m_deadline_cycle = -1;
        m_tag            = 2'd0;
        m_refused        = 1'b0;
        m_expect_sched   = 1'b0;
    endfunction

    function automatic bit [31:0] strobe_mask(bit [3:0] strb);
        return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    function automatic int preg_index(int offset);
        for (int r = 0; r < NPREG; r++) if (preg_offset[r] == offset) return r;
        return -1;
    endfunction

    function automatic longint core_ns();
        return longint'(core_time[79:16]);
    endfunction

    // BUSY is left unchecked while core time is within a few cycles of the
    // deadline, where the register block may clear it on either side.
    function automatic bit busy_uncertain();
        longint now = core_ns();
        return m_settling && !m_pending && now >= longint'(m_deadline) - 8
               && now < longint'(m_deadline) + 16;
    endfunction

    // The lane lag takes the larger of the old and new LATCOMP from the
    // activation until settling ends. Either value is accepted from 8 ns before
    // the deadline until four cycles after core time first reached it.
    function automatic bit lag_ok(int p, bit [31:0] got);
        bit [31:0] settled = m_applied[p][2];
        if (!m_settling) return got == settled;
        if (core_ns() < longint'(m_deadline) - 8) return got == m_lag_hold[p];
        if (m_deadline_cycle < 0 || cycle <= m_deadline_cycle + 4)
            return got == settled || got == m_lag_hold[p];
        return got == settled;
    endfunction

    // Tap pairs from the applied port roles: {conflict[1:0], valid[1:0]}
    function automatic bit [3:0] model_role_status();
        bit [3:0] status = '0;
        for (int pair = 0; pair < 2; pair++) begin
            int ingress = 0, egress = 0;
            for (int p = 0; p < P; p++) begin
                if (m_applied[p][0][6] == pair[0] && m_applied[p][0][5:4] == 2'd1) ingress++;
                if (m_applied[p][0][6] == pair[0] && m_applied[p][0][5:4] == 2'd2) egress++;
            end
            status[pair] = (ingress == 1) && (egress == 1);
            status[2+pair] = (ingress > 1) || (egress > 1);
        end
        return status;
    endfunction

    function automatic bit model_busy();
        return m_pending || (m_settling && core_ns() < longint'(m_deadline));
    endfunction

    function automatic bit [3:0] model_irq_status();
        return {m_apply_done, |m_overflow, dma_irq, tb_irq};
    endfunction

    // Read: returns {resp, data}, and a mask of the bits that are checked
    function automatic bit [33:0] model_read(bit [19:0] addr, output bit [31:0] care);
        int window = addr[19:12];
        int offset = {addr[11:2], 2'b00};
        bit [31:0] data = '0;
        care = '1;
        if (window == 1) return {2'(OKAY), m_tb[addr[11:2]]};
        if (window == 2) return {2'(OKAY), m_dma[addr[11:2]]};
        if (unit_of_window(window) >= 0) return {2'(OKAY), m_unit[unit_of_window(window)][addr[11:2]]};
        if (window != 0) return {2'(SLVERR), 32'h0};
        case (offset)
            ID:           data = 32'h49534C54;
            VERSION:      data = 32'h00010000;
            STATUS:       data = {24'h0, port_locked, port_up};
            FIFO_OVF:     data = 32'(m_overflow);
            CAPTURE_CTRL: data = {26'h0, m_mode, 3'b000, m_capture_en};
            CLOSE_TMO:    data = m_close_timeout;
            IRQ_STATUS:   data = 32'(model_irq_status());
            IRQ_ENABLE:   data = 32'(m_irq_enable);
            APPLY_CMD:    data = 32'h0;
            APPLY_STATUS: begin
                data = {29'h0, m_refused, m_pending, model_busy()};
                if (busy_uncertain()) care[0] = 1'b0;
            end
            APPLY_NS:     data = m_apply_ns;
            APPLY_SEC_LO: data = m_apply_sec[31:0];
            APPLY_SEC_HI: data = {16'h0, m_apply_sec[47:32]};
            APPLY_KEY_LO: data = m_key[31:0];
            APPLY_KEY_HI: data = m_key[63:32];
            MERGE_LATE:   data = merge_late_count;
            ROLE_STATUS:  data = 32'(model_role_status());
            default: begin
                int r = preg_index(offset & 'h3F);
                int p = (offset >> 6) & 3;
                if ((offset & 'hF00) == PORT_SHADOW && r >= 0) data = m_shadow[p][r];
                else if ((offset & 'hF00) == PORT_APPLIED && r >= 0) data = m_applied[p][r];
                else if (offset >= BLD_BASE && offset < BLD_BASE + P * BLD_STRIDE
                         && ((offset & 'h1F) >> 2) < `ISL_BLD_CNT_N) begin
                    int q = (offset - BLD_BASE) / BLD_STRIDE;
                    int k = (offset & 'h1F) >> 2;
                    data = bld_counters[(q*`ISL_BLD_CNT_N+k)*32+:32];
                end else if (offset >= PK_BASE && offset < PK_BASE + 4 * `ISL_PK_CNT_N)
                    data = pk_counters[((offset-PK_BASE)>>2)*32+:32];
                else return {2'(SLVERR), 32'h0};
            end
        endcase
        return {2'(OKAY), data};
    endfunction

    function automatic bit [1:0] model_write(bit [19:0] addr, bit [31:0] data, bit [3:0] strb);
        int window = addr[19:12];
        int offset = {addr[11:2], 2'b00};
        bit [31:0] mask = strobe_mask(strb);
        bit [31:0] care;
        bit [33:0] probe;
        if (window == 1 || window == 2 || unit_of_window(window) >= 0) begin
            if (strb != 4'hF) return 2'(SLVERR);
            if (window == 1) m_tb[addr[11:2]] = data;
            else if (window == 2) m_dma[addr[11:2]] = data;
            else m_unit[unit_of_window(window)][addr[11:2]] = data;
            return 2'(OKAY);
        end
        if (window != 0) return 2'(SLVERR);
        case (offset)
            FIFO_OVF: m_overflow &= ~(data[P-1:0] & mask[P-1:0]);
            CAPTURE_CTRL: if (strb[0]) {m_mode, m_capture_en} = {data[5:4], data[0]};
            CLOSE_TMO: m_close_timeout = (m_close_timeout & ~mask) | (data & mask);
            IRQ_STATUS: if (strb[0] && data[3]) m_apply_done = 1'b0;
            IRQ_ENABLE: if (strb[0]) m_irq_enable = data[3:0];
            APPLY_CMD: begin
                if (strb[0] && data[0]) begin
                    if (model_busy()) m_refused = 1'b1;
                    else begin
                        m_pending      = 1'b1;
                        m_expect_sched = 1'b1;
                        m_expect_now   = !data[1];
                        m_expect_sec   = m_apply_sec;
                        m_expect_ns    = m_apply_ns;
                    end
                end
            end
            APPLY_STATUS: if (strb[0] && data[2]) m_refused = 1'b0;
            APPLY_NS: m_apply_ns = (m_apply_ns & ~mask) | (data & mask);
            APPLY_SEC_LO: m_apply_sec[31:0] = (m_apply_sec[31:0] & ~mask) | (data & mask);
            APPLY_SEC_HI:
            m_apply_sec[47:32] = (m_apply_sec[47:32] & ~mask[15:0]) | (data[15:0] & mask[15:0]);
            default: begin
                int r = preg_index(offset & 'h3F);
                int p = (offset >> 6) & 3;
                if ((offset & 'hF00) == PORT_SHADOW && r >= 0) begin
                    last_shadow_cycle = cycle;
                    last_shadow_port = p;
                    last_shadow_reg = r;
                    last_shadow_old = m_shadow[p][r];
                    m_shadow[p][r] = ((m_shadow[p][r] & ~mask) | (data & mask)) & preg_mask[r];
                end else begin
                    // Everything else is RO or unmapped, as a read tells
                    probe = model_read(addr, care);
                    return probe[33:32];
                end
            end
        endcase
        return 2'(OKAY);
    endfunction

    // =========================================================================
    // Monitor
    // =========================================================================
    bit aw_seen, w_seen;
    bit [19:0] mon_awaddr;
    bit [31:0] mon_wdata;
    bit [ 3:0] mon_wstrb;
    bit        exp_b_valid;
    bit [ 1:0] exp_bresp;
    bit        exp_r_valid;
    bit [33:0] exp_r;
    bit [31:0] exp_r_care;
    bit        expect_apply_next;
    int        apply_pulses = 0;
    int        initial_pulses = 0;
    int        since_release = 0;
    int        writes_done = 0;
    int        reads_done = 0;
    int        same_cycle_pairs = 0;

    initial model_reset();

    always @(posedge clk) begin
        bit write_complete;
        bit read_complete;
        if (!rst_n) begin
            model_reset();
            aw_seen           = 1'b0;
            w_seen            = 1'b0;
            exp_b_valid       = 1'b0;
            exp_r_valid       = 1'b0;
            expect_apply_next = 1'b0;
            since_release     = 0;
            initial_pulses    = 0;
        end else begin
            since_release++;

            // Apply pulse, expected one cycle after an activation
            if (cfg_apply) begin
                m_tag++;
                check(cfg_tag == m_tag, $sformatf("cfg_tag %0d, expected %0d", cfg_tag, m_tag));
                if (since_release <= 2) begin
                    initial_pulses++;
                    check(cfg_key == 64'h0, "initial apply key not 0");
                end else begin
                    check(expect_apply_next, "cfg_apply without activation");
                    check(cfg_key == m_key, $sformatf("cfg_key %h, expected %h", cfg_key, m_key));
                end
                check_config();
                apply_pulses++;
            end else if (expect_apply_next) begin
                check(1'b0, "no cfg_apply after activation");
            end
            expect_apply_next = 1'b0;
            if (since_release == 3) check(initial_pulses == 1, "initial apply missing after reset");

            // Schedule request
            if (sched_valid) begin
                check(m_expect_sched, "unexpected sched_valid");
                check(sched_now == m_expect_now, "sched_now mismatch");
                if (!m_expect_now) begin
                    check(sched_sec == m_expect_sec, "sched_sec mismatch");
                    check(sched_ns == m_expect_ns, "sched_ns mismatch");
                end
                m_expect_sched = 1'b0;
            end

            // Overflow events are taken before the writes of this edge. The
            // block executes a write one cycle after it completes, so both
            // sides leave the bit set when an event meets its clear.
            m_overflow |= fifo_overflow;

            // Activation
            // Lane lag, every cycle
            if (m_settling && m_deadline_cycle < 0 && core_ns() >= longint'(m_deadline))
                m_deadline_cycle = cycle;
            for (int p = 0; p < P; p++) begin
                check(lag_ok(p, cfg_latcomp[p*32+:32]), $sformatf(
                      "port %0d cfg_latcomp %h, applied %h, settling lag %h",
                      p,
                      cfg_latcomp[p*32+:32],
                      m_applied[p][2],
                      m_lag_hold[p]
                      ));
            end

            if (act_valid && m_pending) begin
                bit [31:0] lag_before[P];
                for (int p = 0; p < P; p++) lag_before[p] = m_applied[p][2];
                for (int p = 0; p < P; p++)
                for (int r = 0; r < NPREG; r++) m_applied[p][r] = m_shadow[p][r];
                // A write that completed in the previous cycle executes in the
                // activation cycle and is not taken. The sequences keep the
                // slave idle whenever an activation can occur.
                if (last_shadow_cycle == cycle - 1)
                    m_applied[last_shadow_port][last_shadow_reg] = last_shadow_old;
                for (int p = 0; p < P; p++) begin
                    m_lag_hold[p] = (lag_before[p] > m_applied[p][2]) ? lag_before[p] : m_applied[p][2];
                end
                // Settling runs from the key, or from the activation if the
                // key is already past
                m_key             = act_key[79:16];
                m_deadline        = ((act_key[79:16] > core_time[79:16]) ? act_key[79:16] :
                                     core_time[79:16]) + SETTLE_NS;
                m_deadline_cycle  = -1;
                m_pending         = 1'b0;
                m_settling        = 1'b1;
                m_apply_done      = 1'b1;
                expect_apply_next = 1'b1;
            end

            // Handshakes
            write_complete = 1'b0;
            read_complete  = 1'b0;
            if (awvalid && awready) begin
                check(!aw_seen, "second write address accepted");
                aw_seen    = 1'b1;
                mon_awaddr = awaddr;
                write_complete = w_seen;
            end
            if (wvalid && wready) begin
                check(!w_seen, "second write data accepted");
                w_seen    = 1'b1;
                mon_wdata = wdata;
                mon_wstrb = wstrb;
                write_complete = aw_seen;
            end
            if (arvalid && arready) begin
                check(!exp_r_valid, "second read accepted");
                read_complete = 1'b1;
            end
            if (write_complete && read_complete) same_cycle_pairs++;

            // Writes execute first
            if (write_complete) begin
                exp_bresp   = model_write(mon_awaddr, mon_wdata, mon_wstrb);
                exp_b_valid = 1'b1;
            end
            if (read_complete) begin
                exp_r       = model_read(araddr, exp_r_care);
                exp_r_valid = 1'b1;
            end

            // Responses
            if (bvalid && bready) begin
                check(exp_b_valid, "write response without write");
                check(bresp == exp_bresp, $sformatf(
                      "bresp %0d, expected %0d at %h", bresp, exp_bresp, mon_awaddr));
                exp_b_valid = 1'b0;
                aw_seen     = 1'b0;
                w_seen      = 1'b0;
                writes_done++;
            end
            if (rvalid && rready) begin
                check(exp_r_valid, "read response without read");
                check(rresp == exp_r[33:32], $sformatf(
                      "rresp %0d, expected %0d", rresp, exp_r[33:32]));
                check((rdata & exp_r_care) == (exp_r[31:0] & exp_r_care), $sformatf(
                      "rdata %h, expected %h", rdata, exp_r[31:0]));
                exp_r_valid = 1'b0;
                reads_done++;
            end
        end
    end

    // Outputs against the model, at quiet times and on every apply pulse
    function automatic void check_config();
        for (int p = 0; p < P; p++) begin
            bit [`ISL_PCFG_W-1:0] word = pcfg_data[p*`ISL_PCFG_W+:`ISL_PCFG_W];
            check(word[`ISL_PCFG_ENABLE] == m_applied[p][0][0], $sformatf("port %0d enable", p));
            check(word[`ISL_PCFG_PREEMPT] == m_applied[p][0][1], $sformatf("port %0d preempt", p));
            check(word[`ISL_PCFG_MAX_LEN] == m_applied[p][1][13:0], $sformatf("port %0d max_len", p
                  ));
            check(word[`ISL_PCFG_LATCOMP] == m_applied[p][2], $sformatf("port %0d pcfg latcomp", p
                  ));
            check(
                word[`ISL_PCFG_CODES] == {m_applied[p][8], m_applied[p][7], m_applied[p][6], m_applied[p][5]},
                $sformatf("port %0d codes", p));
            check(word[`ISL_PCFG_KEY] == m_key, $sformatf("port %0d pcfg key", p));
            check(word[`ISL_PCFG_TAG] == m_tag, $sformatf("port %0d pcfg tag", p));
            check(lag_ok(p, cfg_latcomp[p*32+:32]), $sformatf("port %0d cfg_latcomp", p));
            check(cfg_snap_len[p*`ISL_LEN_W+:`ISL_LEN_W] == m_applied[p][3][13:0], $sformatf(
                  "port %0d snap", p));
            check(cfg_filter_en[p] == m_applied[p][0][2], $sformatf("port %0d filter_en", p));
            check(cfg_filter_mask[p*8+:8] == m_applied[p][4][7:0], $sformatf(
                  "port %0d filter mask", p));
            check(cfg_preempt[p] == m_applied[p][0][1], $sformatf("port %0d cfg_preempt", p));
            check(cfg_filter_cmp[p*16+:16] == m_applied[p][9][15:0], $sformatf(
                  "port %0d filter comparators", p));
            check(cfg_role[p*2+:2] == m_applied[p][0][5:4], $sformatf("port %0d role", p));
            check(cfg_pair[p] == m_applied[p][0][6], $sformatf("port %0d pair", p));
        end
        check(cfg_key == m_key, "cfg_key");
    endfunction

    function automatic void check_outputs();
        check_config();
        check(cfg_capture_en == m_capture_en, "cfg_capture_en");
        check(cfg_mode == m_mode, "cfg_mode");
        check(cfg_close_timeout == m_close_timeout, "cfg_close_timeout");
        check(irq == |(model_irq_status() & m_irq_enable), $sformatf(
              "irq %0b, status %b enable %b", irq, model_irq_status(), m_irq_enable));
    endfunction

    // =========================================================================
    // AXI4-Lite driver
    // =========================================================================
    int ready_bias = 2;

    task automatic idle_cycles(int n);
        repeat (n) @(posedge clk);
    endtask

    task automatic axi_write(bit [19:0] addr, bit [31:0] data, bit [3:0] strb);
        int order = $urandom_range(0, 2);
        int gap = $urandom_range(0, 3);
        fork
            begin
                if (order == 1) idle_cycles(gap + 1);
                awaddr  <= addr;
                awvalid <= 1'b1;
                do @(posedge clk); while (!awready);
                awvalid <= 1'b0;
                awaddr  <= $urandom;
            end
            begin
                if (order == 0) idle_cycles(gap + 1);
                wdata  <= data;
                wstrb  <= strb;
                wvalid <= 1'b1;
                do @(posedge clk); while (!wready);
                wvalid <= 1'b0;
                wdata  <= $urandom;
            end
        join
        forever begin
            bready <= ($urandom_range(0, 3) < ready_bias) ? 1'b1 : 1'b0;
            @(posedge clk);
            if (bvalid && bready) break;
        end
        bready <= 1'b0;
    endtask

    task automatic axi_read(bit [19:0] addr);
        if ($urandom_range(0, 1)) idle_cycles($urandom_range(1, 3));
        araddr  <= addr;
        arvalid <= 1'b1;
        do @(posedge clk); while (!arready);
        arvalid <= 1'b0;
        araddr  <= $urandom;
        forever begin
            rready <= ($urandom_range(0, 3) < ready_bias) ? 1'b1 : 1'b0;
            @(posedge clk);
            if (rvalid && rready) break;
        end
        rready <= 1'b0;
    endtask

    // Sequential access helpers for directed steps
    bit [31:0] last_rdata;
    bit [ 1:0] last_rresp;

    task automatic reg_write(bit [19:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
        axi_write(addr, data, strb);
    endtask

    task automatic reg_read(bit [19:0] addr);
        axi_read(addr);
        last_rdata = rdata;
        last_rresp = rresp;
    endtask

    // =========================================================================
    // Random address and data
    // =========================================================================
    function automatic bit [19:0] random_address(bit allow_apply);
        int pick = $urandom_range(0, 99);
        int p = $urandom_range(0, P - 1);
        int globals[] = '{
            ID,
            VERSION,
            STATUS,
            FIFO_OVF,
            CAPTURE_CTRL,
            CLOSE_TMO,
            IRQ_STATUS,
            IRQ_ENABLE,
            APPLY_STATUS,
            APPLY_NS,
            APPLY_SEC_LO,
            APPLY_SEC_HI,
            APPLY_KEY_LO,
            APPLY_KEY_HI,
            MERGE_LATE,
            ROLE_STATUS
        };
        bit [19:0] addr;
        if (pick < 25) addr = 20'(globals[$urandom_range(0, globals.size()-1)]);
        else if (pick < 45)
            addr = 20'(PORT_SHADOW + p * PORT_STRIDE + preg_offset[$urandom_range(0, NPREG-1)]);
        else if (pick < 52)
            addr = 20'(PORT_APPLIED + p * PORT_STRIDE + preg_offset[$urandom_range(0, NPREG-1)]);
        else if (pick < 58) addr = 20'(BLD_BASE + p * BLD_STRIDE + 4 * $urandom_range(0, 7));
        else if (pick < 60) addr = 20'(PK_BASE + 4 * $urandom_range(0, 3));
        else if (pick < 66) addr = 20'($urandom_range(0, 'hFFF));
        else if (pick < 78) addr = 20'('h1000 + $urandom_range(0, 'hFFF));
        else if (pick < 86) addr = 20'('h2000 + $urandom_range(0, 'hFFF));
        else if (pick < 90) addr = 20'({8'(unit_windows[$urandom_range(0, 10)]), 12'($urandom)});
        else addr = 20'($urandom_range('h3000, 'hFFFFF));
        if (!allow_apply && {addr[19:2], 2'b00} == 20'(APPLY_CMD)) addr = 20'(APPLY_NS);
        if ($urandom_range(0, 7) == 0) addr[1:0] = 2'($urandom);
        return addr;
    endfunction

    function automatic bit [3:0] random_strobe();
        return ($urandom_range(0, 1) == 0) ? 4'hF : 4'($urandom);
    endfunction

    // =========================================================================
    // Random traffic with reset
    // =========================================================================

    task automatic write_loop(int n);
        for (int i = 0; i < n; i++) begin
            if ($urandom_range(0, 3) == 0) idle_cycles($urandom_range(1, 4));
            axi_write(random_address(1'b0), $urandom, random_strobe());
        end
    endtask

    task automatic read_loop(int n);
        for (int i = 0; i < n; i++) begin
            if ($urandom_range(0, 3) == 0) idle_cycles($urandom_range(1, 4));
            axi_read(random_address(1'b0));
        end
    endtask

    task automatic drop_master();
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        arvalid <= 1'b0;
        bready  <= 1'b0;
        rready  <= 1'b0;
    endtask

    int resets = 0;
    int resets_mid_access = 0;
    int resets_on_bus = 0;

    // Core reset from a point inside a cycle, as the reset synchronizer gives
    task automatic assert_reset();
        #0.4;
        resets++;
        if (awvalid || wvalid || arvalid || bvalid || rvalid || aw_seen || w_seen || exp_r_valid)
            resets_mid_access++;
        if (tb_rb_valid || dma_rb_valid) resets_on_bus++;
        rst_n   = 1'b0;
        awvalid = 1'b0;
        wvalid  = 1'b0;
        arvalid = 1'b0;
        bready  = 1'b0;
        rready  = 1'b0;
        idle_cycles($urandom_range(2, 6));
        randomize_status();
    endtask

    // Release with an access presented in the first cycle after reset
    task automatic release_with_access(bit [19:0] read_addr, bit [19:0] write_addr,
                                       bit [31:0] data);
        rst_n   <= 1'b1;
        araddr  <= read_addr;
        arvalid <= 1'b1;
        awaddr  <= write_addr;
        awvalid <= 1'b1;
        wdata   <= data;
        wstrb   <= 4'hF;
        wvalid  <= 1'b1;
        @(posedge clk);
        check(arready && awready && wready, "access in the first cycle after reset not accepted");
        arvalid <= 1'b0;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        fork
            begin
                forever begin
                    bready <= $urandom_range(0, 1);
                    @(posedge clk);
                    if (bvalid && bready) break;
                end
                bready <= 1'b0;
            end
            begin
                forever begin
                    rready <= $urandom_range(0, 1);
                    @(posedge clk);
                    if (rvalid && rready) break;
                end
                rready <= 1'b0;
            end
        join
    endtask

    task automatic random_phase(int n, bit with_reset);
        bit reset_due = 1'b0;
        fork
            begin
                fork
                    write_loop(n);
                    read_loop(n);
                join
            end
            begin
                if (with_reset) begin
                    idle_cycles($urandom_range(30, 600));
                    reset_due = 1'b1;
                end else begin
                    wait (1'b0);
                end
            end
        join_any
        disable fork;
        if (reset_due) begin
            assert_reset();
            release_with_access(20'(CLOSE_TMO), 20'('h1000 + 4 * $urandom_range(0, 1023)),
                                $urandom);
        end
        drop_master();
        idle_cycles(4);
        quiet_check();
    endtask

    // =========================================================================
    // Status inputs, changed only while the bus is quiet
    // =========================================================================
    task automatic randomize_status();
        port_up          <= $urandom;
        port_locked      <= $urandom;
        merge_late_count <= $urandom;
        for (int i = 0; i < P * `ISL_BLD_CNT_N; i++) bld_counters[i*32+:32] <= $urandom;
        for (int i = 0; i < `ISL_PK_CNT_N; i++) pk_counters[i*32+:32] <= $urandom;
        tb_irq  <= $urandom;
        dma_irq <= $urandom;
        @(posedge clk);
    endtask

    task automatic quiet_check();
        idle_cycles(3);
        check_outputs();
    endtask

    // =========================================================================
    // Directed steps
    // =========================================================================
    task automatic expect_read(bit [19:0] addr, bit [31:0] value, bit [1:0] resp = 2'(OKAY));
        reg_read(addr);
        check(last_rdata == value && last_rresp == resp, $sformatf(
              "read %h: %h/%0d, expected %h/%0d", addr, last_rdata, last_rresp, value, resp));
    endtask

    task automatic test_reset_values();
        expect_read(ID, 32'h49534C54);
        expect_read(VERSION, 32'h00010000);
        expect_read(FIFO_OVF, 0);
        expect_read(CAPTURE_CTRL, 0);
        expect_read(CLOSE_TMO, 390625);
        expect_read(IRQ_ENABLE, 0);
        expect_read(APPLY_CMD, 0);
        expect_read(APPLY_STATUS, 0);
        expect_read(APPLY_NS, 0);
        expect_read(APPLY_SEC_LO, 0);
        expect_read(APPLY_SEC_HI, 0);
        expect_read(APPLY_KEY_LO, 0);
        expect_read(APPLY_KEY_HI, 0);
        for (int p = 0; p < P; p++)
            for (int r = 0; r < NPREG; r++) begin
                expect_read(20'(PORT_SHADOW + p * PORT_STRIDE + preg_offset[r]), preg_reset[r]);
                expect_read(20'(PORT_APPLIED + p * PORT_STRIDE + preg_offset[r]), preg_reset[r]);
            end
        check_outputs();
    endtask

    // The software header against the register map
    task automatic test_header();
        int named[6] = '{
            BLD_BASE + 2 * BLD_STRIDE + 16,
            MERGE_LATE,
            PK_BASE + 12,
            APPLY_KEY_HI,
            STATUS,
            IRQ_STATUS
        };
        for (int i = 0; i < header_count(); i++)
            expect_read(20'(header_offset_of(i)), header_reset_of(i));
        foreach (named[i]) check(header_named(i) == named[i], $sformatf("header address %0d", i));
    endtask

    task automatic test_unmapped();
        int holes[] = '{
            'h01C,
            'h028,
            'h054,
            'h060,
            'h0FC,
            'h118,
            'h130,
            'h3FC,
            'h414,
            'h478,
            'h484,
            'h4D0,
            'h800,
            'h8FC,
            'h930,
            'hA00,
            'hFFC
        };
        foreach (holes[i]) begin
            expect_read(20'(holes[i]), 0, 2'(SLVERR));
            reg_write(20'(holes[i]), $urandom);
        end
        expect_read(20'h0A000, 0, 2'(SLVERR));
        expect_read(20'h0FFFC, 0, 2'(SLVERR));
        expect_read(20'h0A000, 0, 2'(SLVERR));
        expect_read(20'hFFFFC, 0, 2'(SLVERR));
        reg_write(20'h80000, $urandom);
        // Partial writes are not forwarded to the units
        reg_write(20'h01010, 32'hDEAD_BEEF, 4'b0111);
        reg_write(20'h02010, 32'hDEAD_BEEF, 4'b0000);
        expect_read(20'h01010, remote_reset_value(1, 4));
        expect_read(20'h02010, remote_reset_value(2, 4));
    endtask

    // All ones into every port register, which reads back its fields only
    task automatic test_all_ones();
        for (int p = 0; p < P; p++) begin
            for (int r = 0; r < NPREG; r++)
                reg_write(20'(PORT_SHADOW + p * PORT_STRIDE + preg_offset[r]), 32'hFFFF_FFFF);
            expect_read(20'(PORT_SHADOW + p * PORT_STRIDE), 32'h0000_0077);
            for (int r = 0; r < NPREG; r++)
                expect_read(20'(PORT_SHADOW + p * PORT_STRIDE + preg_offset[r]), preg_mask[r]);
        end
    endtask

    task automatic write_random_shadows();
        for (int p = 0; p < P; p++)
            for (int r = 0; r < NPREG; r++)
                if ($urandom_range(0, 2) != 0)
                    reg_write(20'(PORT_SHADOW + p * PORT_STRIDE + preg_offset[r]), $urandom,
                              random_strobe());
    endtask

    task automatic wait_not_pending();
        int guard = 0;
        while (m_pending && guard < 1000) begin
            @(posedge clk);
            guard++;
        end
        check(!m_pending, "activation did not arrive");
        idle_cycles(2);
    endtask

    task automatic settle();
        longint target = longint'(m_deadline) + 1000;
        if (target > core_ns()) time_jump = target - core_ns();
        idle_cycles(8);
    endtask

    task automatic test_apply_now();
        write_random_shadows();
        quiet_check();
        reg_write(APPLY_CMD, 32'h1);
        wait_not_pending();
        quiet_check();
        for (int p = 0; p < P; p++)
            for (int r = 0; r < NPREG; r++)
                expect_read(20'(PORT_APPLIED + p * PORT_STRIDE + preg_offset[r]), m_applied[p][r]);
        expect_read(APPLY_KEY_LO, m_key[31:0]);
        expect_read(APPLY_KEY_HI, m_key[63:32]);
        expect_read(APPLY_STATUS, 32'h1);
    endtask

    task automatic test_apply_at_time();
        reg_write(APPLY_NS, $urandom_range(0, 999_999_999));
        reg_write(APPLY_SEC_LO, $urandom);
        reg_write(APPLY_SEC_HI, $urandom);
        at_time_key = longint'(core_time[79:16]) + $urandom_range(100, 100000);
        write_random_shadows();
        act_hold = 1'b1;
        reg_write(APPLY_CMD, 32'h3);
        idle_cycles(4);
        check(sched_seen && !sched_seen_now, "at-time request not sent");
        expect_read(APPLY_STATUS, 32'h3);

        // A second command while pending is refused
        reg_write(APPLY_CMD, 32'h1);
        expect_read(APPLY_STATUS, 32'h7);
        reg_write(APPLY_STATUS, 32'h4);
        expect_read(APPLY_STATUS, 32'h3);
        act_hold = 1'b0;
        wait_not_pending();
        quiet_check();

        // Refused while settling, accepted after
        reg_write(APPLY_CMD, 32'h1);
        expect_read(APPLY_STATUS, 32'h5);
        settle();
        expect_read(APPLY_STATUS, 32'h4);
        reg_write(APPLY_STATUS, 32'hFFFF_FFFF, 4'b1110);
        expect_read(APPLY_STATUS, 32'h4);
        reg_write(APPLY_STATUS, 32'h4, 4'b0001);
        expect_read(APPLY_STATUS, 32'h0);
    endtask

    // A key already past, as a scheduled apply whose time has gone by gives,
    // settles from the activation, so the next apply waits as long as ever
    task automatic test_apply_past_key();
        longint act_ns;
        reg_write(APPLY_NS, $urandom_range(0, 999_999_999));
        at_time_key = longint'(core_time[79:16]) - 50_000;
        write_random_shadows();
        reg_write(APPLY_CMD, 32'h3);
        wait_not_pending();
        act_ns = core_ns();
        check(longint'(m_deadline) >= act_ns + SETTLE_NS - 16, "past key: deadline not from the activation");
        time_jump = act_ns + SETTLE_NS - 1000 - core_ns();
        idle_cycles(4);
        expect_read(APPLY_STATUS, 32'h1);
        reg_write(APPLY_CMD, 32'h1);
        expect_read(APPLY_STATUS, 32'h5);
        settle();
        reg_write(APPLY_STATUS, 32'h4, 4'b0001);
        expect_read(APPLY_STATUS, 32'h0);
    endtask

    // Core time runs into the deadline while software polls BUSY
    task automatic test_settle_edge();
        longint start;
        int polls = 0;
        reg_write(APPLY_CMD, 32'h1);
        wait_not_pending();
        time_jump = longint'(m_deadline) - core_ns() - 200;
        idle_cycles(2);
        start = core_ns();
        check(start < longint'(m_deadline), "settle test started too late");
        do begin
            reg_read(APPLY_STATUS);
            polls++;
        end while (last_rdata[0] && polls < 200);
        check(!last_rdata[0], "BUSY did not clear after the deadline");
        check(polls > 3, "BUSY cleared before the deadline");
        $display("INFO settle edge: BUSY polled %0d times across the deadline", polls);
    endtask

    // LATCOMP lowered on port 0 and raised on port 1 by an apply 1 ms ahead.
    // The lane lag must hold the larger value until the key plus the settling
    // margin has passed.
    task automatic test_latcomp_lag();
        localparam bit [31:0] HIGH = 32'd200 << 16;
        localparam bit [31:0] RAISED = 32'd300 << 16;
        longint key;
        reg_write(20'(PORT_SHADOW + 0 * PORT_STRIDE + 'h08), HIGH);
        reg_write(20'(PORT_SHADOW + 1 * PORT_STRIDE + 'h08), 32'd0);
        reg_write(APPLY_CMD, 32'h1);
        wait_not_pending();
        settle();
        check(cfg_latcomp[0+:32] == HIGH && cfg_latcomp[32+:32] == 0, "latcomp before the test");

        reg_write(20'(PORT_SHADOW + 0 * PORT_STRIDE + 'h08), 32'd0);
        reg_write(20'(PORT_SHADOW + 1 * PORT_STRIDE + 'h08), RAISED);
        key = core_ns() + 1_000_000;
        at_time_key = key;
        reg_write(APPLY_CMD, 32'h3);
        wait_not_pending();
        check(cfg_latcomp[0+:32] == HIGH, "lowered latcomp taken before the key");
        check(cfg_latcomp[32+:32] == RAISED, "raised latcomp not taken at activation");

        time_jump = key - 100 - core_ns();
        idle_cycles(4);
        check(cfg_latcomp[0+:32] == HIGH, "lowered latcomp taken just before the key");
        time_jump = key + SETTLE_NS - 300 - core_ns();
        idle_cycles(4);
        check(cfg_latcomp[0+:32] == HIGH, "lowered latcomp taken before the settling deadline");
        expect_read(20'(PORT_APPLIED + 0 * PORT_STRIDE + 'h08), 32'd0);

        while (core_ns() < key + SETTLE_NS + 20) @(posedge clk);
        check(cfg_latcomp[0+:32] == 0, "lowered latcomp not taken after the settling deadline");
        check(cfg_latcomp[32+:32] == RAISED, "raised latcomp lost after settling");
        quiet_check();
    endtask

    task automatic test_stray_activation();
        int pulses_before = apply_pulses;
        stray_act = 1;
        idle_cycles(6);
        check(apply_pulses == pulses_before, "activation without request applied");
        quiet_check();
    endtask

    task automatic test_irq();
        for (int round = 0; round < 40; round++) begin
            randomize_status();
            reg_write(IRQ_ENABLE, $urandom);
            if ($urandom_range(0, 1)) begin
                fifo_overflow <= 4'($urandom);
                @(posedge clk);
                fifo_overflow <= '0;
            end
            quiet_check();
            reg_read(IRQ_STATUS);
            check(last_rdata == 32'(model_irq_status()), "IRQ_STATUS read");
            if ($urandom_range(0, 1)) reg_write(FIFO_OVF, $urandom);
            if ($urandom_range(0, 1)) reg_write(IRQ_STATUS, $urandom);
            if ($urandom_range(0, 3) == 0) begin
                reg_write(APPLY_CMD, 32'h1);
                wait_not_pending();
                settle();
            end
            quiet_check();
        end
    endtask

    // An overflow event lands in the cycle in which its W1C clear executes,
    // which is the cycle after the write completes while the bus is idle.
    task automatic test_set_beats_clear();
        for (int round = 0; round < 8; round++) begin
            bit [3:0] bits = 4'($urandom) | 4'b0001;
            fifo_overflow <= bits;
            @(posedge clk);
            fifo_overflow <= '0;
            fork
                reg_write(FIFO_OVF, 32'hF);
                begin
                    bit address_done = 1'b0;
                    bit data_done = 1'b0;
                    while (!(address_done && data_done)) begin
                        @(posedge clk);
                        if (awvalid && awready) address_done = 1'b1;
                        if (wvalid && wready) data_done = 1'b1;
                    end
                    fifo_overflow <= bits;
                    @(posedge clk);
                    fifo_overflow <= '0;
                end
            join
            quiet_check();
            expect_read(FIFO_OVF, 32'(bits));
        end
    endtask

    // A shadow write that executes in the activation cycle is not taken
    task automatic test_write_at_activation();
        for (int round = 0; round < 4; round++) begin
            int p = $urandom_range(0, P - 1);
            int r = $urandom_range(0, NPREG - 1);
            bit [31:0] old_value = m_shadow[p][r];
            bit [31:0] new_value = ~old_value & preg_mask[r];
            act_manual = 1'b1;
            sched_seen = 1'b0;
            reg_write(APPLY_CMD, 32'h1);
            idle_cycles(3);
            check(sched_seen, "request not sent");
            fork
                reg_write(20'(PORT_SHADOW + p * PORT_STRIDE + preg_offset[r]), new_value);
                begin
                    bit address_done = 1'b0;
                    bit data_done = 1'b0;
                    while (!(address_done && data_done)) begin
                        @(posedge clk);
                        if (awvalid && awready) address_done = 1'b1;
                        if (wvalid && wready) data_done = 1'b1;
                    end
                    act_valid <= 1'b1;
                    act_key   <= core_time;
                    @(posedge clk);
                    act_valid <= 1'b0;
                end
            join
            act_manual = 1'b0;
            quiet_check();
            expect_read(20'(PORT_APPLIED + p * PORT_STRIDE + preg_offset[r]), old_value);
            expect_read(20'(PORT_SHADOW + p * PORT_STRIDE + preg_offset[r]), new_value);
            settle();
        end
    endtask

    // Core reset with a register bus access, a write response and read data
    // outstanding
    task automatic test_reset_cases();
        for (int which = 0; which < 6; which++) begin
            fork
                begin
                    case (which % 3)
                        0: begin
                            rb_min_delay = 20;
                            rb_max_delay = 40;
                            if (which < 3) axi_read(20'('h1000 + 4 * $urandom_range(0, 1023)));
                            else
                                axi_write(20'('h2000 + 4 * $urandom_range(0, 1023)), $urandom,
                                          4'hF);
                        end
                        1: begin
                            ready_bias = 0;
                            axi_write(20'(CLOSE_TMO), $urandom, 4'hF);
                        end
                        default: begin
                            ready_bias = 0;
                            axi_read(20'(ID));
                        end
                    endcase
                    wait (1'b0);
                end
                begin
                    // Let the previous access's response leave first
                    idle_cycles(1);
                    case (which % 3)
                        0: wait (tb_rb_valid || dma_rb_valid);
                        1: wait (bvalid);
                        default: wait (rvalid);
                    endcase
                    idle_cycles(2);
                end
            join_any
            disable fork;
            check(tb_rb_valid || dma_rb_valid || bvalid || rvalid, $sformatf(
                  "reset case %0d not reached", which));
            assert_reset();
            rb_min_delay = 0;
            rb_max_delay = 8;
            ready_bias   = 2;
            release_with_access(20'(CLOSE_TMO), 20'('h1000 + 4 * $urandom_range(0, 1023)),
                                $urandom);
            drop_master();
            quiet_check();
            test_reset_values();
        end
    endtask

    // Cycles from the completing handshake to the response, with the slave idle
    task automatic test_latency();
        longint start;
        int read_cycles;
        int write_cycles;
        araddr  <= 20'(ID);
        arvalid <= 1'b1;
        rready  <= 1'b1;
        do @(posedge clk); while (!arready);
        start = cycle;
        arvalid <= 1'b0;
        do @(posedge clk); while (!rvalid);
        read_cycles = int'(cycle - start);
        rready <= 1'b0;
        idle_cycles(2);
        awaddr  <= 20'(CLOSE_TMO);
        awvalid <= 1'b1;
        wdata   <= m_close_timeout;
        wstrb   <= 4'hF;
        wvalid  <= 1'b1;
        bready  <= 1'b1;
        do @(posedge clk); while (!(awready && wready));
        start = cycle;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        do @(posedge clk); while (!bvalid);
        write_cycles = int'(cycle - start);
        bready <= 1'b0;
        idle_cycles(2);
        check(read_cycles == 2, $sformatf("local read latency %0d cycles", read_cycles));
        check(write_cycles == 2, $sformatf("local write latency %0d cycles", write_cycles));
        $display("MEASURE local read, address handshake to data handshake: %0d cycles",
                 read_cycles);
        $display("MEASURE local write, last handshake to response handshake: %0d cycles",
                 write_cycles);
    endtask

    // Read and write to one address made complete in the same cycle
    task automatic test_same_cycle();
        for (int round = 0; round < 40; round++) begin
            bit [19:0] addr;
            case ($urandom_range(
                0, 2
            ))
                0: addr = 20'(CLOSE_TMO);
                1: addr = 20'('h1000 + 4 * $urandom_range(0, 1023));
                default: addr = 20'('h2000 + 4 * $urandom_range(0, 1023));
            endcase
            awaddr  <= addr;
            awvalid <= 1'b1;
            wdata   <= $urandom;
            wstrb   <= 4'hF;
            wvalid  <= 1'b1;
            araddr  <= addr;
            arvalid <= 1'b1;
            @(posedge clk);
            check(awready && wready && arready, "simultaneous accesses not accepted together");
            awvalid <= 1'b0;
            wvalid  <= 1'b0;
            arvalid <= 1'b0;
            fork
                begin
                    bready <= 1'b1;
                    do @(posedge clk); while (!bvalid);
                    bready <= 1'b0;
                end
                begin
                    rready <= 1'b1;
                    do @(posedge clk); while (!rvalid);
                    rready <= 1'b0;
                end
            join
            idle_cycles(1);
        end
    endtask

    // =========================================================================
    // Sequence
    // =========================================================================
    initial begin
        randomize_status();
        idle_cycles(4);
        release_with_access(20'(CLOSE_TMO), 20'('h2000 + 4 * $urandom_range(0, 1023)), $urandom);
        idle_cycles(4);

        test_reset_values();
        test_header();
        test_latency();
        test_unmapped();
        test_same_cycle();
        test_all_ones();
        test_apply_now();
        test_stray_activation();
        settle();
        test_write_at_activation();
        test_apply_at_time();
        test_latcomp_lag();
        test_settle_edge();
        settle();
        test_apply_past_key();
        test_irq();
        test_set_beats_clear();
        test_reset_cases();

        // Random traffic, backpressure and core resets
        for (int round = 0; round < RANDOM_ROUNDS; round++) begin
            ready_bias   = $urandom_range(1, 4);
            rb_max_delay = $urandom_range(0, 12);
            random_phase(400, 1'b0);
            randomize_status();
            quiet_check();
            random_phase(400, 1'b1);
            test_reset_values();
            test_apply_now();
            settle();
        end

        idle_cycles(20);
        $display("RESULT checks %0d, writes %0d, reads %0d, register bus accesses %0d", checks,
                 writes_done, reads_done, rb_accesses);
        $display("RESULT same-cycle read and write pairs %0d, apply pulses %0d", same_cycle_pairs,
                 apply_pulses);
        $display("RESULT core resets %0d, in mid-access %0d, with a register bus access open %0d",
                 resets, resets_mid_access, resets_on_bus);
        if (errors == 0 && checks >= MIN_CHECKS) $display("TEST PASSED");
        else
            $fatal(
                1, "TEST FAILED: %0d errors, %0d checks (minimum %0d)", errors, checks, MIN_CHECKS
            );
        $finish;
    end

endmodule
