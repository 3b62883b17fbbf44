// =============================================================================
// tb.sv : record lane unit testbench
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_merger.vh"

module tb;

  localparam int P = `ISL_PORTS;
  localparam int TW = `ISL_TIME_W;
  localparam int AW = `ISL_RB_WORD_AW;
  localparam int LW = `ISL_REC_LEN_W;
  localparam int CW = `ISL_LATCOMP_W;

  // =========================================================================
  // Constants of the release rule
  // =========================================================================
  localparam logic [TW-1:0] NS = 80'd65536;
  localparam logic [TW-1:0] CYCLE_TIME = 80'd167772;
  localparam logic [TW-1:0] D_REC = 80'd192 * NS;
  localparam logic [TW-1:0] LAG_CONST = 80'd80 * NS;
  localparam logic [TW-1:0] MAX_MPACKET = 80'd193273528;  // 2,949.12 ns
  localparam int DCT_CYCLES = `ISL_EM_DCT_CYCLES;
  localparam int QUEUE_DEPTH = `ISL_EM_DESC_DEPTH;
  localparam int WAIT_SLACK_CYCLES = 8;

  localparam int MIN_CHECKS = 12000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int HIST = 16;

  // =========================================================================
  // Phases
  // =========================================================================
  localparam int PH_START = 0;
  localparam int PH_RANDOM = 1;
  localparam int PH_TIE = 2;
  localparam int PH_SILENT = 3;
  localparam int PH_LONG = 4;
  localparam int PH_FILL = 5;
  localparam int PH_FILL_DRAIN = 6;
  localparam int PH_STEPS = 7;
  localparam int PH_DRAIN = 8;
  localparam int PH_DONE = 9;

  localparam int RANDOM_CYCLES = 60000;
  localparam int TIE_CYCLES = 10000;
  localparam int SILENT_CYCLES = 12000;
  localparam int LONG_CYCLES = 20000;
  localparam int STEPS_CYCLES = 12000;
  localparam int SETTLE_CYCLES = 3000;

  // =========================================================================
  // Design under test
  // =========================================================================
  logic                   clk;
  logic                   rst_n;
  logic [         TW-1:0] core_time;
  logic [       P*CW-1:0] cfg_latcomp;
  logic [          P-1:0] s_desc_valid;
  logic [          P-1:0] s_desc_ready;
  logic [       P*TW-1:0] s_desc_time;
  logic [       P*AW-1:0] s_desc_addr;
  logic [       P*LW-1:0] s_desc_len;
  logic [          P-1:0] wm_busy;
  logic [       P*TW-1:0] wm_time;
  logic                   step_pending;
  logic [         TW-1:0] step_time;
  logic                   m_item_valid;
  logic                   m_item_ready;
  logic [`ISL_ITEM_W-1:0] m_item_kind;
  logic [`ISL_PORT_W-1:0] m_item_port;
  logic [         TW-1:0] m_item_time;
  logic [         AW-1:0] m_item_addr;
  logic [         LW-1:0] m_item_len;
  logic                   m_item_late;
  logic [ `ISL_CNT_W-1:0] late_count;

  isl_event_merger u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_time    (core_time),
      .cfg_latcomp  (cfg_latcomp),
      .s_desc_valid (s_desc_valid),
      .s_desc_ready (s_desc_ready),
      .s_desc_time  (s_desc_time),
      .s_desc_addr  (s_desc_addr),
      .s_desc_len   (s_desc_len),
      .wm_busy      (wm_busy),
      .wm_time      (wm_time),
      .step_pending (step_pending),
      .step_time    (step_time),
      .notice_valid (1'b0),
      .notice_time  ('0),
      .notice_passed(),
      .m_item_valid (m_item_valid),
      .m_item_ready (m_item_ready),
      .m_item_kind  (m_item_kind),
      .m_item_port  (m_item_port),
      .m_item_time  (m_item_time),
      .m_item_addr  (m_item_addr),
      .m_item_len   (m_item_len),
      .m_item_late  (m_item_late),
      .late_count   (late_count)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  // =========================================================================
  // Reference model state
  // =========================================================================
  typedef struct packed {
    logic [TW-1:0] t;
    logic [AW-1:0] addr;
    logic [LW-1:0] len;
    logic          legal;
  } desc_t;

  desc_t                model_queue      [   P] [$];
  logic        [TW-1:0] last_time;
  int                   last_rank;
  int unsigned          model_late;

  logic        [TW-1:0] time_hist        [HIST];
  int                   cycle;
  int                   phase;
  int                   phase_cycle;
  int                   errors;
  int                   checks;

  // output tracking
  bit                   vis_pending;
  int                   vis_cycle;

  // coverage of the scenarios
  int                   cov_ties;
  int                   cov_late_records;
  int                   cov_late_steps;
  int                   cov_steps;
  int                   cov_refused;
  int                   cov_resets;
  int                   cov_first_cycle;
  int                   cov_long;
  logic        [TW-1:0] worst_wait;
  logic        [TW-1:0] worst_wait_ready;
  int                   fill_transfers;
  int                   fill_cycles;
  bit                   prev_out_seen;
  logic        [TW-1:0] prev_out_time;
  int                   prev_out_rank;

  // =========================================================================
  // Stimulus state
  // =========================================================================
  localparam int M_IDLE = 0;
  localparam int M_BUSY = 1;
  localparam int M_OFFER = 2;

  int            port_mode        [P];
  int            port_timer       [P];
  bit            port_on          [P];
  logic [TW-1:0] port_time        [P];
  logic [TW-1:0] port_prev        [P];
  logic [AW-1:0] port_addr        [P];
  logic [LW-1:0] port_len         [P];
  bit            port_legal       [P];
  logic [TW-1:0] latcomp          [P];

  int            ready_percent;
  int            stall_left;
  bit            tie_mode;
  int            illegal_permille;
  int            step_permille;
  int            long_port;

  bit            step_active;
  bit            step_released;
  bit            step_behind;
  int            step_cool;
  int            behind_done;

  int            reset_left;
  int            reset_at;
  int            first_port;
  bit            first_check;
  int            refused_cycles;
  int            fill_start;
  int            start_mode;
  bit            force_late;
  bit            in_reset;

  // =========================================================================
  // Helpers
  // =========================================================================
  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit key_below(logic [TW-1:0] ta, int ra, logic [TW-1:0] tb_, int rb);
    return (ta < tb_) || ((ta == tb_) && (ra < rb));
  endfunction

  function automatic logic [TW-1:0] sat_sub(logic [TW-1:0] a, logic [TW-1:0] b);
    return (a > b) ? a - b : '0;
  endfunction

  function automatic int pick_len(int ph);
    int unsigned r;
    r = $urandom % 100;
    if (ph == PH_FILL) return 40;
    if (ph == PH_SILENT) return 64;
    if (r < 60) return pick(64, 128);
    if (r < 85) return pick(129, 1518);
    if (r < 97) return pick(8, 63);
    return pick(1519, 9216);
  endfunction

  function automatic int pick_gap(int ph);
    int unsigned r;
    r = $urandom % 100;
    if (ph == PH_FILL) return 0;
    if (ph == PH_SILENT || ph == PH_LONG) return (r < 80) ? pick(1, 3) : pick(4, 40);
    if (ph == PH_TIE) return pick(1, 20);
    if (r < 55) return pick(1, 4);
    if (r < 85) return pick(5, 100);
    if (r < 97) return pick(200, 3000);
    return pick(3000, 8000);
  endfunction

  task automatic error(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d phase %0d: %s", cycle, phase, what);
    end
  endtask

  // Legal times never fall below any bound the port has shown: the idle bound
  // is at most core time minus latcomp minus 80 ns, and this stays within 60 ns.
  task automatic start_mpacket(int p, int len_octets, bit legal, logic [TW-1:0] fixed_time,
                               bit use_fixed);
    logic [TW-1:0] t;
    if (use_fixed) begin
      t = fixed_time;
    end else if (legal) begin
      t = sat_sub(core_time, latcomp[p] + NS * pick(0, 59) + pick(0, 65535));
    end else if (force_late) begin
      t = sat_sub(core_time, latcomp[p] + LAG_CONST + NS * pick(4000, 6000));
      force_late = 1'b0;
    end else begin
      t = sat_sub(core_time, latcomp[p] + LAG_CONST + NS * pick(500, 4000));
    end
    if (t < port_prev[p]) t = port_prev[p];
    port_time[p]  = t;
    port_legal[p] = legal;
    port_len[p]   = LW'(pick(5, 40));
    port_addr[p]  = port_addr[p] + 1'b1;
    port_timer[p] = (phase == PH_FILL) ? 0 : (len_octets / 8 + pick(1, 6));
    port_mode[p]  = M_BUSY;
    if (len_octets >= 9216) cov_long++;
  endtask

  task automatic model_clear();
    for (int p = 0; p < P; p++) model_queue[p].delete();
    last_time     = '0;
    last_rank     = 0;
    model_late    = 0;
    vis_pending   = 1'b0;
    prev_out_seen = 1'b0;
  endtask

  // =========================================================================
  // Checks at the output
  // =========================================================================
  task automatic check_visible();
    logic [TW-1:0] past;
    logic [TW-1:0] wait_time;
    logic [TW-1:0] wait_bound;
    logic [TW-1:0] max_latcomp;
    if (m_item_late) return;
    past = time_hist[(cycle-DCT_CYCLES)%HIST];
    checks++;
    if (past < m_item_time + D_REC) begin
      error($sformatf(
            "item time %0d presented before delayed core time %0d passed it plus D_rec",
            m_item_time,
            past
            ));
    end
    wait_time = core_time - m_item_time;
    if (wait_time > worst_wait) worst_wait = wait_time;
    if ((phase == PH_SILENT || phase == PH_LONG) && phase_cycle > SETTLE_CYCLES) begin
      if (wait_time > worst_wait_ready) worst_wait_ready = wait_time;
      max_latcomp = '0;
      for (int p = 0; p < P; p++) if (latcomp[p] > max_latcomp) max_latcomp = latcomp[p];
      wait_bound = D_REC + MAX_MPACKET + LAG_CONST + max_latcomp + CYCLE_TIME * WAIT_SLACK_CYCLES;
      checks++;
      if (wait_time > wait_bound) begin
        error($sformatf("wait %0d above the bound %0d", wait_time, wait_bound));
      end
    end
  endtask

  task automatic check_transfer();
    desc_t          exp;
    logic  [TW-1:0] raw;
    int             rank;
    bit             exp_late;
    int             p;
    checks++;
    if (m_item_kind == `ISL_ITEM_STEP) begin
      cov_steps++;
      if (!step_active || step_released) begin
        error("STEP item without a pending step");
        return;
      end
      raw = step_time;
      rank = 0;
      exp_late = key_below(raw, rank, last_time, last_rank);
      if (step_behind && !exp_late) error("step behind the lane not judged late by the model");
      if (!step_behind && exp_late) error("step in time came out behind the lane");
      if (!exp_late) begin
        for (int q = 0; q < P; q++) begin
          for (int k = 0; k < model_queue[q].size(); k++) begin
            if (model_queue[q][k].legal) begin
              if (model_queue[q][k].t < raw) error("STEP released ahead of an earlier record");
              break;
            end
          end
        end
      end
      if (exp_late) cov_late_steps++;
      step_released = 1'b1;
    end else begin
      p = int'(m_item_port);
      if (model_queue[p].size() == 0) begin
        error($sformatf("record from port %0d that was never accepted", p));
        return;
      end
      exp = model_queue[p].pop_front();
      if (m_item_addr != exp.addr || m_item_len != exp.len) begin
        error($sformatf(
              "port %0d record addr %0d len %0d, expected addr %0d len %0d",
              p,
              m_item_addr,
              m_item_len,
              exp.addr,
              exp.len
              ));
      end
      raw = exp.t;
      rank = p + 1;
      exp_late = key_below(raw, rank, last_time, last_rank);
      if (exp.legal && exp_late) error($sformatf("legal record on port %0d released late", p));
      if (!exp_late && exp.legal) begin
        for (int q = 0; q < P; q++) begin
          for (int k = 0; k < model_queue[q].size(); k++) begin
            if (model_queue[q][k].legal) begin
              if (key_below(model_queue[q][k].t, q + 1, raw, rank)) begin
                error($sformatf(
                      "port %0d record at %0d released ahead of port %0d at %0d",
                      p,
                      raw,
                      q,
                      model_queue[q][k].t
                      ));
              end
              break;
            end
          end
        end
        if (step_active && !step_released && !step_behind && step_time <= raw) begin
          error("record released past a pending step");
        end
      end
      if (exp_late) cov_late_records++;
      if (prev_out_seen && !exp_late && prev_out_time == raw && prev_out_rank != rank &&
                prev_out_rank != 0) begin
        cov_ties++;
      end
    end

    if (m_item_late != exp_late) begin
      error($sformatf(
            "late flag %0d, model %0d (time %0d, last %0d)", m_item_late, exp_late, raw, last_time
            ));
    end
    if (exp_late) begin
      if (m_item_time != last_time) error("late item time not raised to the last time");
      model_late++;
    end else begin
      if (m_item_time != raw) error($sformatf("item time %0d, expected %0d", m_item_time, raw));
      last_time = raw;
      last_rank = rank;
    end
    prev_out_seen = 1'b1;
    prev_out_time = raw;
    prev_out_rank = rank;
  endtask

  // =========================================================================
  // Phase control
  // =========================================================================
  task automatic enter_phase(int ph);
    phase       = ph;
    phase_cycle = 0;
    tie_mode    = 1'b0;
    for (int p = 0; p < P; p++) port_on[p] = 1'b1;
    illegal_permille = 0;
    step_permille    = 0;
    ready_percent    = 100;
    long_port        = -1;
    case (ph)
      PH_RANDOM: begin
        ready_percent    = 75;
        illegal_permille = 100;
        step_permille    = 1;
      end
      PH_TIE: begin
        tie_mode      = 1'b1;
        ready_percent = 50;
      end
      PH_SILENT: begin
        port_on[2] = 1'b0;
      end
      PH_LONG: begin
        long_port = 1;
      end
      PH_FILL: begin
        ready_percent = 0;
        fill_start    = cycle;
      end
      PH_FILL_DRAIN: begin
        fill_transfers = 0;
        fill_cycles    = 0;
        for (int p = 0; p < P; p++) port_on[p] = 1'b0;
      end
      PH_STEPS: begin
        ready_percent = 90;
        step_permille = 4;
        port_on[3]    = 1'b0;
      end
      PH_DRAIN: begin
        for (int p = 0; p < P; p++) port_on[p] = 1'b0;
      end
      default: ;
    endcase
    $display("INFO cycle %0d: phase %0d", cycle, ph);
  endtask

  function automatic bit lane_empty();
    for (int p = 0; p < P; p++) begin
      if (model_queue[p].size() != 0 || port_mode[p] != M_IDLE) return 1'b0;
    end
    return !m_item_valid;
  endfunction

  // =========================================================================
  // Clocked testbench
  // =========================================================================
  initial begin
    rst_n      = 1'b0;
    // start at zero, or 50 us before the time halves carry, or anywhere
    start_mode = $urandom % 3;
    case (start_mode)
      0: core_time = '0;
      1: core_time = (TW'(pick(1, 1000)) << 40) - 80'd50000 * NS;
      default: core_time = {$urandom, $urandom} & 80'hFFFF_FFFF_FFFF;
    endcase
    $display("INFO start mode %0d, core time %0d", start_mode, core_time);
    s_desc_valid     = '0;
    wm_busy          = '0;
    step_pending     = 1'b0;
    step_time        = '0;
    m_item_ready     = 1'b0;
    s_desc_time      = '0;
    s_desc_addr      = '0;
    s_desc_len       = '0;
    wm_time          = '0;
    cycle            = 0;
    errors           = 0;
    checks           = 0;
    worst_wait       = '0;
    worst_wait_ready = '0;
    behind_done      = 0;
    stall_left       = 0;
    step_active      = 1'b0;
    step_cool        = 0;
    reset_left       = 2;
    reset_at         = pick(20000, 40000);
    first_check      = 1'b0;
    refused_cycles   = 0;
    for (int p = 0; p < P; p++) begin
      latcomp[p] = (p == 0) ? '0 : TW'(pick(0, 300 * 65536));
      port_mode[p] = M_IDLE;
      port_timer[p] = 0;
      port_prev[p] = '0;
      port_addr[p] = AW'(pick(0, 4095));
      cfg_latcomp[p*CW+:CW] = latcomp[p][CW-1:0];
    end
    model_clear();
    enter_phase(PH_START);
  end

  always @(posedge clk) begin
    logic [TW-1:0] tie_time;
    bit            tie_go;
    int            tie_len;
    bit            tie_apart;

    // ---------------------------------------------------------------------
    // Observe the cycle that ends here
    // ---------------------------------------------------------------------
    time_hist[cycle%HIST] = core_time;

    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired in phase %0d", phase);
      $fatal(1, "TEST FAILED");
    end

    if (rst_n) begin
      if (first_check) begin
        checks++;
        if (!s_desc_ready[first_port]) error("descriptor refused in the first cycle after reset");
        else cov_first_cycle++;
        first_check = 1'b0;
      end

      if (m_item_valid && !vis_pending) begin
        vis_pending = 1'b1;
        vis_cycle   = cycle;
        check_visible();
      end
      if (m_item_valid && m_item_ready) begin
        check_transfer();
        vis_pending = 1'b0;
        if (phase == PH_FILL_DRAIN) fill_transfers++;
      end
      if (phase == PH_FILL_DRAIN && fill_transfers > 0 && fill_transfers < 2000) fill_cycles++;

      for (int p = 0; p < P; p++) begin
        if (s_desc_valid[p] && s_desc_ready[p]) begin
          model_queue[p].push_back('{t: port_time[p], addr: port_addr[p], len: port_len[p],
                                   legal: port_legal[p]});
          port_prev[p]  = port_time[p];
          port_mode[p]  = M_IDLE;
          port_timer[p] = pick_gap(phase);
        end else if (s_desc_valid[p]) begin
          if (model_queue[p].size() < QUEUE_DEPTH) begin
            error($sformatf("port %0d refused with %0d queued", p, model_queue[p].size()));
          end
          if (cov_refused == 0) begin
            $display("INFO cycle %0d: port %0d full at %0d descriptors", cycle, p,
                     model_queue[p].size());
          end
          cov_refused++;
        end
      end
    end else begin
      if (m_item_valid && in_reset) error("item presented during reset");
      if (s_desc_ready != '0) error("descriptor ready during reset");
    end
    in_reset = !rst_n;

    // ---------------------------------------------------------------------
    // Phase sequence
    // ---------------------------------------------------------------------
    cycle++;
    phase_cycle++;
    case (phase)
      PH_START: if (rst_n) enter_phase(PH_RANDOM);
      PH_RANDOM: if (phase_cycle > RANDOM_CYCLES) enter_phase(PH_TIE);
      PH_TIE: if (phase_cycle > TIE_CYCLES) enter_phase(PH_SILENT);
      PH_SILENT: if (phase_cycle > SILENT_CYCLES) enter_phase(PH_LONG);
      PH_LONG: if (phase_cycle > LONG_CYCLES) enter_phase(PH_FILL);
      PH_FILL: begin
        if (cov_refused > 0) refused_cycles++;
        if (refused_cycles > 200) enter_phase(PH_FILL_DRAIN);
      end
      PH_FILL_DRAIN: if (lane_empty()) enter_phase(PH_STEPS);
      PH_STEPS: begin
        // port 3 wakes after 15 us with a time far behind the lane
        if (phase_cycle == 6000 && port_mode[3] == M_IDLE) begin
          port_on[3] = 1'b1;
          force_late = 1'b1;
          start_mpacket(3, 64, 1'b0, '0, 1'b0);
        end
        if (phase_cycle > STEPS_CYCLES) enter_phase(PH_DRAIN);
      end
      PH_DRAIN: begin
        if (lane_empty() && phase_cycle > 200 && !step_active) begin
          checks++;
          if (late_count != model_late) begin
            error($sformatf("late count %0d, model %0d", late_count, model_late));
          end
          enter_phase(PH_DONE);
        end
      end
      PH_DONE: begin
        $display("MEASURE worst wait with the packer ready: %0d.%03d ns", worst_wait_ready >> 16,
                 ((worst_wait_ready & 80'hFFFF) * 1000) >> 16);
        $display("MEASURE worst wait overall (with backpressure): %0d.%03d ns", worst_wait >> 16,
                 ((worst_wait & 80'hFFFF) * 1000) >> 16);
        $display("MEASURE drain rate: %0d items in %0d cycles", 1999, fill_cycles);
        $display("RESULT checks %0d errors %0d ties %0d late records %0d late steps %0d steps %0d",
                 checks, errors, cov_ties, cov_late_records, cov_late_steps, cov_steps);
        $display("RESULT refusals %0d resets %0d first-cycle accepts %0d long mPackets %0d",
                 cov_refused, cov_resets, cov_first_cycle, cov_long);
        if (checks < MIN_CHECKS) error($sformatf("only %0d checks ran", checks));
        if (cov_ties == 0) error("no tie was exercised");
        if (cov_late_records == 0) error("no late record was exercised");
        if (cov_late_steps < 2) error("the late steps were not exercised");
        if (cov_refused == 0) error("the queue never filled");
        if (cov_resets < 2) error("reset was not exercised in mid-traffic");
        if (cov_first_cycle < 2) error("no access in the first cycle after reset");
        if (cov_long == 0) error("no 9,216-octet mPacket was sent");
        if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
        $display("TEST PASSED");
        $finish;
      end
      default: ;
    endcase

    // ---------------------------------------------------------------------
    // Reset in mid-traffic
    // ---------------------------------------------------------------------
    if (phase == PH_RANDOM && phase_cycle == reset_at) begin
      reset_left = pick(2, 10);
      $display("INFO cycle %0d: reset for %0d cycles", cycle, reset_left);
    end
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      s_desc_valid <= '0;
      wm_busy <= '0;
      step_pending <= 1'b0;
      step_active = 1'b0;
      for (int p = 0; p < P; p++) begin
        port_mode[p]  = M_IDLE;
        port_timer[p] = pick(0, 20);
      end
      model_clear();
      if (reset_left == 0) begin
        // a descriptor waits in the first cycle after the reset
        cov_resets++;
        first_port = pick(0, P - 1);
        start_mpacket(first_port, 64, 1'b1, '0, 1'b0);
        port_mode[first_port] = M_OFFER;
        first_check = 1'b1;
        s_desc_valid[first_port] <= 1'b1;
        s_desc_time[first_port*TW+:TW] <= port_time[first_port];
        s_desc_addr[first_port*AW+:AW] <= port_addr[first_port];
        s_desc_len[first_port*LW+:LW] <= port_len[first_port];
        wm_busy[first_port] <= 1'b1;
        wm_time[first_port*TW+:TW] <= port_time[first_port];
        rst_n <= 1'b1;
      end
      core_time <= core_time + CYCLE_TIME;
      m_item_ready <= 1'b0;
    end else begin
      rst_n <= 1'b1;
      core_time <= core_time + CYCLE_TIME;

      // -----------------------------------------------------------------
      // Ports
      // -----------------------------------------------------------------
      tie_go = tie_mode;
      for (int p = 0; p < P; p++) begin
        if (port_mode[p] != M_IDLE || port_timer[p] > 0) tie_go = 1'b0;
      end
      if (tie_go) begin
        tie_time = sat_sub(core_time, NS * pick(0, 59));
        for (int p = 0; p < P; p++) if (port_prev[p] > tie_time) tie_time = port_prev[p];
        tie_len = pick_len(phase);
        for (int p = 0; p < P; p++) begin
          start_mpacket(p, tie_len, 1'b1, tie_time, 1'b1);
          // every other round the ports end apart, so a head meets an equal watermark
          port_timer[p] = tie_len / 8 + 2 + (tie_apart ? pick(0, 30) : 0);
        end
        tie_apart = !tie_apart;
      end

      for (int p = 0; p < P; p++) begin
        case (port_mode[p])
          M_IDLE: begin
            if (port_timer[p] > 0) begin
              port_timer[p]--;
            end else if (port_on[p] && !tie_mode) begin
              if (p == long_port) begin
                start_mpacket(p, 9216, 1'b1, '0, 1'b0);
              end else begin
                start_mpacket(p, pick_len(phase),
                              (($urandom % 1000) >= illegal_permille) ||
                                              (port_prev[p] + 80'd5000 * NS > core_time),
                              '0, 1'b0);
              end
            end
          end
          M_BUSY: begin
            if (port_timer[p] > 0) port_timer[p]--;
            else port_mode[p] = M_OFFER;
          end
          default: ;
        endcase
        s_desc_valid[p] <= (port_mode[p] == M_OFFER);
        s_desc_time[p*TW+:TW] <= port_time[p];
        s_desc_addr[p*AW+:AW] <= port_addr[p];
        s_desc_len[p*LW+:LW] <= port_len[p];
        wm_busy[p] <= (port_mode[p] != M_IDLE);
        wm_time[p*TW+:TW] <= (port_mode[p] != M_IDLE) ? port_time[p] : $urandom;
      end

      // -----------------------------------------------------------------
      // Steps
      // -----------------------------------------------------------------
      if (step_active && step_released) begin
        step_active = 1'b0;
        step_cool   = pick(1, 6);
      end else if (!step_active && step_cool > 0) begin
        step_cool--;
      end else if (!step_active) begin
        if (phase == PH_STEPS && behind_done < 2 && prev_out_seen && prev_out_rank != 0 &&
                    phase_cycle > 2000 * (behind_done + 1) && prev_out_time > 200 * NS) begin
          // once below the last record, once at exactly its time
          step_active   = 1'b1;
          step_released = 1'b0;
          step_behind   = 1'b1;
          step_time <= prev_out_time - ((behind_done == 0) ? NS * pick(1, 100) : '0);
          behind_done++;
        end else if (($urandom % 1000) < step_permille) begin
          step_active   = 1'b1;
          step_released = 1'b0;
          step_behind   = 1'b0;
          step_time <= core_time + NS * pick(0, 400);
        end
      end
      step_pending <= step_active;

      // -----------------------------------------------------------------
      // Packer backpressure
      // -----------------------------------------------------------------
      if (stall_left > 0) begin
        stall_left--;
        m_item_ready <= 1'b0;
      end else begin
        if (phase == PH_RANDOM && ($urandom % 5000) == 0) stall_left = pick(200, 2000);
        m_item_ready <= (($urandom % 100) < ready_percent);
      end
    end
  end

endmodule
