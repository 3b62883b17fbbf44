// =============================================================================
// tb_trig.sv : top-level testbench of the events and triggers
// =============================================================================

`timescale 1fs / 1fs

`include "isl_defs.vh"
`include "isl_tsn_regs.svh"

module tb_trig;

  import "DPI-C" function void isl_trig_init(int verbose);
  import "DPI-C" function void isl_trig_preempt(int port, int on);
  import "DPI-C" function void isl_trig_cmp(int port, int index, int ctrl, int mask, int value);
  import "DPI-C" function void isl_trig_gate_list(int port, real anchor_ns, real cycle_ns);
  import "DPI-C" function void isl_trig_gate_entry(int port, int gates, real interval_ns);
  import "DPI-C" function void isl_trig_stage(int seq, int stage, int match, int count,
                                              int time_ns, int sctrl);
  import "DPI-C" function void isl_trig_seq_ctrl(int seq, int ctrl, int delay_ns, int width);
  import "DPI-C" function void isl_trig_frame_begin(int port, real first_ns, int kind,
                                                    int frame_number, int frag, int check);
  import "DPI-C" function void isl_trig_frame_octets(longint octets, int count);
  import "DPI-C" function void isl_trig_frame_code_error(int octet);
  import "DPI-C" function void isl_trig_frame_end();
  import "DPI-C" function void isl_trig_tin(int inputs, real time_ns);
  import "DPI-C" function void isl_trig_arm(int seq, real earliest_ns, real latest_ns);
  import "DPI-C" function int isl_trig_run();
  import "DPI-C" function int isl_trig_fire_seq(int index);
  import "DPI-C" function int isl_trig_fire_source(int index);
  import "DPI-C" function real isl_trig_fire_event(int index);
  import "DPI-C" function real isl_trig_fire_time(int index);
  import "DPI-C" function int isl_trig_stage_at(int seq, real time_ns);
  import "DPI-C" function int isl_trig_events();
  import "DPI-C" function int isl_trig_errors();
  import "DPI-C" function int isl_trig_checks();
  import "DPI-C" function int unsigned isl_trig_crc32(int unsigned crc, longint octets, int count);
  import "DPI-C" function int isl_trig_selftest();
  import "DPI-C" function void isl_trig_latcomp(real largest_ns);
  import "DPI-C" function void isl_trig_step(real at_ns, real offset_ns);
  import "DPI-C" function void isl_rec_gate_reset();
  import "DPI-C" function void isl_rec_gate_entry(int port, int index, int gates, real interval_ns);
  import "DPI-C" function void isl_rec_gate_commit(int port, int entries, real cycle_ns,
                                                   real extension_ns, real base_ns,
                                                   real change_ns, real commit_ns,
                                                   real armed_ns);
  import "DPI-C" function void isl_rec_gate_step(real instant_ns, real offset_ns,
                                                 real request_ns);
  import "DPI-C" function int isl_rec_gate_record(int port, int tc, real first_ns, int octets,
                                                  real tolerance_ns);
  import "DPI-C" function void isl_trig_frame_frer(int index);
  import "DPI-C" function real isl_trig_fire_decide(int index);
  import "DPI-C" function int isl_trig_fire_on_time(int index);
  import "DPI-C" function int isl_trig_fire_verdict(int index);
  import "DPI-C" function void isl_anl_reset(int verbose);
  import "DPI-C" function int isl_anl_errors();
  import "DPI-C" function int isl_sid_insert(int port, int method, int unsigned k0,
                                             int unsigned k1, int unsigned k2, int handle);
  import "DPI-C" function void isl_frame_begin(int port, real first_ns, real last_ns, int kind,
                                               int check);
  import "DPI-C" function void isl_frame_octets(longint octets, int count);
  import "DPI-C" function int isl_frame_end();

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int  PORTS        = `ISL_PORTS;
  localparam int  SEQS         = 4;
  localparam int  STAGES       = 8;
  localparam real CORE_PERIOD  = 2560000.0;
  localparam real PERIOD_NS    = 2.56;
  localparam int  IFG_SLOTS    = 11;
  localparam int  DESCRIPTORS  = 256;
  localparam int  CMPL_ENTRIES = 256;
  localparam longint unsigned CMPL_BASE   = 64'h0000_0001_0000_0000;
  localparam longint unsigned BUFFER_BASE = 64'h0000_0002_0000_0000;

  // Event lane registers
  localparam int unsigned EVL_LATE     = 32'h06000;
  localparam int unsigned EVL_DROPS    = 32'h06004;
  localparam int unsigned EVL_PEAK0    = 32'h06010;
  localparam int unsigned EVB_PEAK     = 32'h06024;
  localparam int unsigned TIN_COUNT0   = 32'h06030;
  localparam int unsigned EVL_L_EVT    = 32'h06040;
  localparam int unsigned EVB_DROPS0   = 32'h06050;

  // Trigger sequencer registers
  localparam int unsigned TRG_ARM      = 32'h06100;
  localparam int unsigned TRG_DISARM   = 32'h06104;
  localparam int unsigned TRG_STATUS   = 32'h06108;
  localparam int unsigned TRG_FIRES    = 32'h0610C;
  localparam int unsigned TRG_LATE     = 32'h06110;
  localparam int unsigned TRG_LAT_MAX  = 32'h06114;
  localparam int unsigned TRG_POST     = 32'h06118;
  localparam int unsigned TRG_SEQ0     = 32'h06200;
  localparam int unsigned TRG_SEQ_STEP = 32'h00100;
  localparam int unsigned QR_CTRL      = 32'h00;
  localparam int unsigned QR_DELAY     = 32'h04;
  localparam int unsigned QR_WIDTH     = 32'h08;
  localparam int unsigned QR_STATE     = 32'h0C;
  localparam int unsigned QR_EVENT_LO  = 32'h10;
  localparam int unsigned QR_EVENT_HI  = 32'h14;
  localparam int unsigned QR_FIRE_LO   = 32'h18;
  localparam int unsigned QR_FIRE_HI   = 32'h1C;
  localparam int unsigned QR_FIRE_FRAC = 32'h20;
  localparam int unsigned QR_STAGE0    = 32'h40;
  localparam int unsigned CTRL_STOP    = 32'h100;
  localparam int unsigned FRAC_LATE    = 32'h10000;

  localparam int CLASS_CMP  = 0;
  localparam int CLASS_PRE  = 1;
  localparam int CLASS_GATE = 2;
  localparam int CLASS_FRER = 3;
  localparam int CLASS_ERR  = 4;
  localparam int CLASS_TIN  = 5;

  localparam int MODE_WINDOW = 1;
  localparam int MODE_TIMER  = 2;

  localparam int ERR_CHK_BAD   = 32'h01;
  localparam int ERR_CODE      = 32'h02;
  localparam int GK_CLOSED     = 32'h01;
  localparam int PK_START_OPEN = 32'h01;
  localparam int FV_DUPLICATE  = 32'h01;
  localparam int FV_LOST       = 32'h02;
  localparam int FV_OOO        = 32'h04;
  localparam int FV_ROGUE      = 32'h08;

  // Header parser registers, slice of port p
  localparam int unsigned PARSE_BASE = 32'h03000;
  localparam int unsigned CMP_ENABLE = 32'h8000_0000;

  // Comparators: 0 to 7 always match and decide at octet 8m + 3, 13 and 14
  // end at frame octets 15 and 400, 15 finds the marker value
  localparam int          BUNCH_CMPS    = 8;
  localparam int          CMP_15        = 13;
  localparam int          CMP_400       = 14;
  localparam int          MARKER_CMP    = 15;
  localparam int          MARKER_OFFSET = 20;
  localparam int unsigned MARKER_VALUE  = 32'h5EC1_A1ED;
  localparam int unsigned VALUE_15      = 32'hC0DE_0015;
  localparam int unsigned VALUE_400     = 32'hC0DE_0400;

  localparam int MP_EXPRESS = 0;
  localparam int MP_START   = 1;
  localparam int MP_CONT    = 2;
  localparam int CHECK_BAD  = 0;
  localparam int CHECK_FCS  = 1;
  localparam int CHECK_MCRC = 2;

  // What a firing must show at trig_out
  localparam int ON_TIME = 0;
  localparam int LATENCY = 1;
  localparam int LATE    = 2;

  // Allowance for the servo error and the lane rounding of the event time
  localparam real TOL_NS = 0.25;

  // Rounding allowance when a cycle start is compared with a record's time
  localparam real CYCLE_EPS_NS = 0.001;

  // Decision latency bound of every event class at a lane wait of six cycles
  localparam real SPEC_DECISION_NS = 68.0 + 2.56 * 15.0;
  localparam real REQUIRED_NS      = 100.0;

  function automatic int unsigned seq_reg(int q, int unsigned offset);
    return TRG_SEQ0 + TRG_SEQ_STEP * q + offset;
  endfunction

  function automatic int unsigned stage_reg(int q, int s, int unsigned offset);
    return TRG_SEQ0 + TRG_SEQ_STEP * q + QR_STAGE0 + 32'h10 * s + offset;
  endfunction

  function automatic int unsigned match_word(int cls, int ports, int mask);
    return (mask << 16) | ((ports & 4'hF) << 4) | (cls & 7);
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks, resets and DUT signals
  // ---------------------------------------------------------------------------
  `include "tb_harness.svh"

  `include "tb_checks.svh"

  real    latcomp_ns[PORTS];
  real    tin_time[$];

`include "tb_trig_env.svh"

  // ---------------------------------------------------------------------------
  // Sequencer settings, written before the apply of the bring-up
  // ---------------------------------------------------------------------------
  int unsigned stage_match[SEQS][STAGES];
  int unsigned stage_count[SEQS][STAGES];
  int unsigned stage_time[SEQS][STAGES];
  int unsigned stage_sctrl[SEQS][STAGES];
  int unsigned seq_ctrl[SEQS];
  int unsigned seq_delay[SEQS] = '{100, 100, 100, 100};
  int unsigned seq_width[SEQS] = '{16, 16, 16, 16};
  int          seq_policy[SEQS];
  string       seq_label[SEQS] = '{"", "", "", ""};
  bit          seq_tin[SEQS];
  bit          armed[SEQS];
  int          arms_written[SEQS];

  function automatic void seq_simple(int q, int cls, int ports, int mask, int delay, int width,
                                     int policy, string label, int count = 1);
    for (int s = 0; s < STAGES; s++) begin
      stage_match[q][s] = 0;
      stage_count[q][s] = 1;
      stage_time[q][s]  = 0;
      stage_sctrl[q][s] = 0;
    end
    stage_match[q][0] = match_word(cls, ports, mask);
    stage_count[q][0] = count;
    seq_ctrl[q]   = 0;
    seq_delay[q]  = delay;
    seq_width[q]  = width;
    seq_policy[q] = policy;
    seq_label[q]  = label;
    seq_tin[q]    = (cls == CLASS_TIN);
  endfunction

  // Comparators of every port
  bit bunch_cmps = 1;

  task automatic cmp_write(int port, int index, int unsigned ctrl, int unsigned mask,
                           int unsigned value);
    int unsigned base = PARSE_BASE + 32'h400 * port + 32'h100 + 16 * index;
    reg_write(base, ctrl);
    reg_write(base + 4, mask);
    reg_write(base + 8, value);
    isl_trig_cmp(port, index, ctrl, mask, value);
  endtask

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------
  real         port_ppm[PORTS]     = '{100.0, -100.0, 80.0, -80.0};
  real         port_phase[PORTS]   = '{0.0, 700000.0, 1300000.0, 2100000.0};
  int unsigned port_latcomp[PORTS] = '{0, 0, 0, 0};
  int          capture_mode;
  longint      apply_key_ns;

  task automatic core_reset_pulse(int cycles);
    core_rst_n <= 1'b0;
    repeat (cycles) @(posedge core_clk);
    core_rst_n <= 1'b1;
    core_release_fs = $realtime + 7.0 * CORE_PERIOD;
    repeat (3) @(posedge core_clk);
  endtask

  task automatic apply_now();
    int unsigned value;
    reg_write(`SW_ISL_APPLY_CMD, `SW_ISL_APPLY_CMD_GO);
    do reg_read(`SW_ISL_APPLY_STATUS, value); while (value & `SW_ISL_APPLY_STATUS_PENDING);
    check(!(value & `SW_ISL_APPLY_STATUS_REFUSED), $sformatf("apply refused, APPLY_STATUS %h",
                                                            value));
    reg_read(`SW_ISL_APPLY_KEY_LO, value);
    apply_key_ns = value;
    reg_read(`SW_ISL_APPLY_KEY_HI, value);
    apply_key_ns |= longint'(value) << 32;
  endtask

  task automatic bring_up(int close_cycles = 2000);
    int unsigned value;
    int unsigned want = 0;
    real largest = 0.0;
    isl_trig_init(verbose);
    isl_anl_reset(verbose);
    isl_rec_gate_reset();
    for (int p = 0; p < PORTS; p++) begin
      pcs_configure(p, port_ppm[p], port_phase[p]);
      pcs_start(p);
      latcomp_ns[p] = real'(port_latcomp[p]) / 65536.0;
      if (latcomp_ns[p] > largest) largest = latcomp_ns[p];
    end
    isl_trig_latcomp(largest);
    rx_rst_n = '0;
    core_rst_n = 1'b0;
    repeat (8) @(posedge core_clk);
    rx_rst_n = '1;
    core_reset_pulse(4);

    reg_read(`SW_ISL_ID, value);
    check(value == `SW_ISL_ID_VALUE, $sformatf("ID reads %h", value));
    reg_read(EVL_L_EVT, value);
    check(value == 32'h0044_0000, $sformatf("EVL_L_EVT reads %h", value));

    // Ports, comparators and sequencers, all taken by one apply
    for (int p = 0; p < PORTS; p++) begin
      reg_write(`SW_ISL_PORT_MAX_LEN(p), 9216);
      reg_write(`SW_ISL_PORT_SNAP_LEN(p), 128);
      reg_write(`SW_ISL_PORT_LATCOMP(p), port_latcomp[p]);
      reg_write(`SW_ISL_PORT_CTRL(p), `SW_ISL_PORT_CTRL_ENABLE | `SW_ISL_PORT_CTRL_PREEMPT);
      isl_trig_preempt(p, 1);
      if (bunch_cmps)
        for (int i = 0; i < BUNCH_CMPS; i++) cmp_write(p, i, CMP_ENABLE | (8 * i), 0, 0);
      cmp_write(p, CMP_15, CMP_ENABLE | 12, 32'hFFFF_FFFF, VALUE_15);
      cmp_write(p, CMP_400, CMP_ENABLE | 397, 32'hFFFF_FFFF, VALUE_400);
      cmp_write(p, MARKER_CMP, CMP_ENABLE | MARKER_OFFSET, 32'hFFFF_FFFF, MARKER_VALUE);
    end
    for (int q = 0; q < SEQS; q++) begin
      reg_write(seq_reg(q, QR_CTRL), seq_ctrl[q]);
      reg_write(seq_reg(q, QR_DELAY), seq_delay[q]);
      reg_write(seq_reg(q, QR_WIDTH), seq_width[q]);
      isl_trig_seq_ctrl(q, seq_ctrl[q], seq_delay[q], seq_width[q]);
      for (int s = 0; s < STAGES; s++) begin
        reg_write(stage_reg(q, s, 0), stage_match[q][s]);
        reg_write(stage_reg(q, s, 4), stage_count[q][s]);
        reg_write(stage_reg(q, s, 8), stage_time[q][s]);
        reg_write(stage_reg(q, s, 12), stage_sctrl[q][s]);
        isl_trig_stage(q, s, stage_match[q][s], stage_count[q][s], stage_time[q][s],
                       stage_sctrl[q][s]);
      end
    end
    apply_now();

    // Host ring
    reg_write(`SW_ISL_CLOSE_TIMEOUT, close_cycles);
    dma_setup(1);
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN);
    reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN | (capture_mode << 4));
    fork
      host_loop();
    join_none

    // Port times locked
    for (int p = 0; p < PORTS; p++) want |= 1 << (`SW_ISL_STATUS_PORT_LOCKED_SHIFT + p);
    do begin
      repeat (100) @(posedge core_clk);
      reg_read(`SW_ISL_STATUS, value);
    end while ((value & want) != want && now_ns() < 80000.0);
    check((value & want) == want, $sformatf("ports not locked, STATUS %h", value));
    repeat (400) @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Arming and firing
  // ---------------------------------------------------------------------------
  task automatic arm(bit [SEQS-1:0] which);
    real earliest = now_ns();
    int unsigned value;
    reg_write(TRG_ARM, which);
    for (int q = 0; q < SEQS; q++)
      if (which[q]) begin
        isl_trig_arm(q, earliest, now_ns());
        armed[q] = 1;
        arms_written[q]++;
      end
    reg_read(TRG_STATUS, value);
    check((value & which) == which, $sformatf("STATUS %h after arming %b", value, which));
  endtask

  // Wait for the next pulse of a sequencer to end
  task automatic wait_pulse(int q, int prior, real timeout_ns = 20000.0);
    real limit = now_ns() + timeout_ns;
    while ((pulses[q].size() == prior || trig_out[q] === 1'b1) && now_ns() < limit)
      @(posedge core_clk);
    if (pulses[q].size() == prior) error($sformatf("sequencer %0d never fired", q));
    repeat (8) @(posedge core_clk);
    armed[q] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks against the model
  // ---------------------------------------------------------------------------
  typedef struct {
    int  seq;
    int  source;
    real event_ns;
    real fire_ns;
    real edge_ns;
    bit  late;
    bit  on_time;
    int  verdict;
  } firing_t;

  firing_t firings[$];
  int      late_seen;
  int      exact_checked;
  real     event_raise_ns;
  real     lat_worst[string];
  real     lat_sum[string];
  int      lat_count[string];

  // Every trig_out pulse against the model's firing, in order per sequencer
  function automatic void compare_firings();
    int n = isl_trig_run();
    int model_index[SEQS][$];
    for (int k = 0; k < n; k++) model_index[isl_trig_fire_seq(k)].push_back(k);
    for (int q = 0; q < SEQS; q++) begin
      check(model_index[q].size() == pulses[q].size(),
            $sformatf("sequencer %0d: %0d pulses at trig_out, model fires %0d times (arms %0d)",
                      q, pulses[q].size(), model_index[q].size(), arms_written[q]));
      for (int i = 0; i < model_index[q].size() && i < pulses[q].size(); i++) begin
        firing_t f;
        real slack = seq_tin[q] ? PERIOD_NS : 0.0;
        real latency;
        f.seq = q;
        f.source = isl_trig_fire_source(model_index[q][i]);
        f.event_ns = isl_trig_fire_event(model_index[q][i]);
        f.fire_ns = isl_trig_fire_time(model_index[q][i]);
        f.edge_ns = pulses[q][i].edge_ns;
        f.late = f.edge_ns >= f.fire_ns + PERIOD_NS + slack + TOL_NS;
        f.on_time = isl_trig_fire_on_time(model_index[q][i]) != 0;
        f.verdict = isl_trig_fire_verdict(model_index[q][i]);
        firings.push_back(f);
        latency = f.edge_ns - PERIOD_NS - f.event_ns;
        if (f.late) late_seen++;
        check(f.edge_ns >= f.fire_ns - TOL_NS,
              $sformatf("sequencer %0d firing %0d: trig_out at %0.3f ns, before the fire time %0.3f ns (event %0.3f ns, source %0d)",
                        q, i, f.edge_ns, f.fire_ns, f.event_ns, f.source));
        if (seq_policy[q] == ON_TIME && !seq_tin[q])
          check(f.on_time, $sformatf("stimulus: sequencer %0d firing %0d expects trig_out on time, but a decision %0.2f ns after the event is allowed at a delay of %0d ns",
                                     q, i, isl_trig_fire_decide(model_index[q][i]) - f.event_ns,
                                     seq_delay[q]));
        if (f.on_time)
          check(!f.late, $sformatf("sequencer %0d firing %0d: trig_out at %0.3f ns, %0.3f ns after the fire time %0.3f ns (event %0.3f ns, source %0d, delay %0d, FRER verdict %0d)",
                                   q, i, f.edge_ns, f.edge_ns - f.fire_ns, f.fire_ns,
                                   f.event_ns, f.source, seq_delay[q], f.verdict));
        case (seq_policy[q])
          LATE:
            check(f.late, $sformatf("sequencer %0d firing %0d: delay %0d below the latency, yet trig_out at %0.3f ns for the fire time %0.3f ns",
                                    q, i, seq_delay[q], f.edge_ns, f.fire_ns));
          default: ;
        endcase
        if (seq_policy[q] != ON_TIME && f.late) begin
          string label = seq_label[q];
          if (!lat_worst.exists(label)) begin
            lat_worst[label] = 0.0;
            lat_sum[label] = 0.0;
            lat_count[label] = 0;
          end
          if (latency > lat_worst[label]) lat_worst[label] = latency;
          lat_sum[label] += latency;
          lat_count[label]++;
          check(latency <= SPEC_DECISION_NS + latcomp_ns[f.source % PORTS] + TOL_NS,
                $sformatf("sequencer %0d firing %0d: decision %0.3f ns after the event, above the %0.2f ns bound of the event lane chapter (5.2)",
                          q, i, latency, SPEC_DECISION_NS));
        end
        check(pulses[q][i].width == ((seq_width[q] == 0) ? 1 : seq_width[q]),
              $sformatf("sequencer %0d firing %0d: pulse of %0d cycles, WIDTH %0d", q, i,
                        pulses[q][i].width, seq_width[q]));
      end
    end
  endfunction

  // Offset of each epoch, for monotonic times of ring records
  longint epoch_offset[16];

  // Steps of the test: monotonic instant and the whole offset from it on
  real    step_instants[$];
  longint step_offsets[$];

  // The event epoch and delay of TRIGGER records (word 3) are checked only
  // where a test sets epoch_fields
  bit     epoch_fields;
  int     walks_checked;

  function automatic real record_mono(record_t r);
    return real'(longint'(r.word[1]) - epoch_offset[r.word[0][25:22]]) +
           real'(r.word[0][63:48]) / 65536.0;
  endfunction

  function automatic int record_type(record_t r);
    return int'(r.word[0][19:16]);
  endfunction

  function automatic bit lane_record(record_t r);
    int kind = record_type(r);
    return kind == `ISL_REC_FRAME || kind == `ISL_REC_LINE ||
           (kind == `ISL_REC_DROP && r.word[0][31:28] == `ISL_DROP_RECBUF);
  endfunction

  // TRIGGER records against the firings, and their place among the records
  function automatic void compare_trigger_records(bit expect_all);
    int seen[SEQS];
    firing_t per_seq[SEQS][$];
    int count = 0;
    foreach (firings[i]) per_seq[firings[i].seq].push_back(firings[i]);
    foreach (ring[i]) begin
      record_t r = ring[i];
      int q;
      real t;
      if (record_type(r) != `ISL_REC_TRIGGER) continue;
      count++;
      q = int'(r.word[0][21:20]);
      t = record_mono(r);
      check(r.word[0][15:0] == 32, $sformatf("TRIGGER record of %0d octets", r.word[0][15:0]));
      check(r.word[2] == r.word[1] + seq_delay[q],
            $sformatf("TRIGGER of sequencer %0d: fire time %0d ns, event time %0d ns, delay %0d",
                      q, r.word[2], r.word[1], seq_delay[q]));
      if (seen[q] < per_seq[q].size()) begin
        firing_t f = per_seq[q][seen[q]];
        real low = f.event_ns - TOL_NS;
        real high = f.event_ns + TOL_NS + (seq_tin[q] ? PERIOD_NS : 0.0) + event_raise_ns;
        check(t >= low && t <= high,
              $sformatf("TRIGGER of sequencer %0d, firing %0d: event time %0.3f ns, model %0.3f ns",
                        q, seen[q], t, f.event_ns));
        check(r.word[3][0] == f.late, $sformatf("TRIGGER of sequencer %0d, firing %0d: late bit %0d, trig_out %s",
                                                q, seen[q], r.word[3][0],
                                                f.late ? "late" : "on time"));
        if (epoch_fields) check_trigger_epoch(i, q);

        // An edge on time lies in the first cycle whose core time is at or
        // after the fire time that the record gives
        if (!r.word[3][0]) begin
          real fire = t + real'(seq_delay[q]);
          exact_checked++;
          check(f.edge_ns >= fire - CYCLE_EPS_NS && f.edge_ns < fire + PERIOD_NS - CYCLE_EPS_NS,
                $sformatf("TRIGGER of sequencer %0d, firing %0d: trig_out at %0.3f ns, not the first cycle at or after the fire time %0.4f ns (section 19.2.4)",
                          q, seen[q], f.edge_ns, fire));
        end
      end else begin
        error($sformatf("TRIGGER record of sequencer %0d beyond its %0d firings", q,
                        per_seq[q].size()));
      end
      seen[q]++;

      // Every record below the event time ahead of it, every one at or above after
      if (!r.word[0][26]) begin
        for (int j = i - 1; j >= 0; j--)
          if (lane_record(ring[j])) begin
            check(record_mono(ring[j]) < t,
                  $sformatf("record at %0.3f ns ahead of the TRIGGER at %0.3f ns", record_mono(ring[j]), t));
            break;
          end
        for (int j = i + 1; j < ring.size(); j++)
          if (lane_record(ring[j])) begin
            check(record_mono(ring[j]) >= t,
                  $sformatf("record at %0.3f ns after the TRIGGER at %0.3f ns", record_mono(ring[j]), t));
            break;
          end
      end else begin
        error($sformatf("TRIGGER record of sequencer %0d at %0.3f ns has LATE set", q, t));
      end
    end
    if (expect_all)
      for (int q = 0; q < SEQS; q++)
        check(seen[q] == per_seq[q].size(), $sformatf("sequencer %0d: %0d TRIGGER records, %0d firings",
                                                      q, seen[q], per_seq[q].size()));
    $display("MEASURE %s: %0d TRIGGER records checked in %0d records, %0d edges checked to their exact cycle",
             test_name, count, ring.size(), exact_checked);
  endfunction

  `include "tb_gate_bits.svh"

  // Every FRAME record, all of class 0. A replaced time is not the one the
  // gate mirror looked up, so such a record is not compared.
  function automatic void check_gate_bits();
    foreach (ring[i]) begin
      record_t r = ring[i];
      if (record_type(r) != `ISL_REC_FRAME || r.word[2][28]) continue;
      check(r.word[3][31:29] == 0, $sformatf("port %0d record at %0.3f ns: TC %0d, every frame is class 0",
                                             r.word[0][21:20], record_mono(r), r.word[3][31:29]));
      if (r.word[0][27]) continue;
      check_gate_record(r, 0, record_mono(r));
    end
    report_gate_bits();
  endfunction

  // Lane records in non-decreasing monotonic time
  function automatic void check_ring_order();
    real last = -1.0;
    int  out_of_order = 0;
    foreach (ring[i])
      if (lane_record(ring[i]) && !ring[i].word[0][26]) begin
        real t = record_mono(ring[i]);
        if (t < last) out_of_order++;
        last = t;
      end
    check(out_of_order == 0, $sformatf("%0d records out of time order in the ring", out_of_order));
  endfunction

  task automatic check_counters(bit allow_late_events = 0);
    int unsigned value;
    int unsigned fires = 0;
    foreach (pulses[q]) fires += pulses[q].size();
    reg_read(TRG_FIRES, value);
    check(value == fires, $sformatf("FIRES %0d, pulses %0d", value, fires));
    reg_read(TRG_LATE, value);
    check(value == late_seen, $sformatf("LATE %0d, late pulses %0d", value, late_seen));
    reg_read(EVL_LATE, value);
    if (!allow_late_events) check(value == 0, $sformatf("EVL_LATE %0d", value));
    $display("MEASURE %s: EVL_LATE %0d", test_name, value);
    reg_read(EVL_DROPS, value);
    check(value == 0, $sformatf("EVL_DROPS %0d", value));
    for (int p = 0; p < PORTS; p++) begin
      reg_read(EVB_DROPS0 + 4 * p, value);
      check(value == 0, $sformatf("EVB_DROPS%0d %0d", p, value));
    end
    reg_read(EVB_PEAK, value);
    $display("MEASURE %s: event builder queue peaks %0d %0d %0d %0d", test_name, value[2:0],
             value[10:8], value[18:16], value[26:24]);
    begin
      string text = "";
      for (int p = 0; p < PORTS; p++) begin
        reg_read(EVL_PEAK0 + 4 * p, value);
        text = {text, $sformatf(" %0d", value)};
      end
      reg_read(EVL_PEAK0 + 16, value);
      $display("MEASURE %s: event lane queue peaks by port%s, trigger inputs %0d", test_name,
               text, value);
    end
    reg_read(TRG_LAT_MAX, value);
    $display("MEASURE %s: LAT_MAX (the design's own worst decision latency) %0d ns", test_name,
             value);
  endtask

  function automatic void report_latency(string phase);
    foreach (lat_worst[label])
      $display("MEASURE %s: decision latency from the deciding octet at the pins, %s%s: worst %0.2f ns, mean %0.2f ns over %0d firings",
               test_name, label, phase, lat_worst[label], lat_sum[label] / lat_count[label],
               lat_count[label]);
  endfunction

  task automatic finish_test(int min_checks);
    int model_errors = isl_trig_errors() + isl_anl_errors();
    $display("MEASURE %s: %0d events modelled, %0d mPackets sent, %0d checks, %0d model checks",
             test_name, isl_trig_events(),
             mpackets_sent[0] + mpackets_sent[1] + mpackets_sent[2] + mpackets_sent[3], checks,
             isl_trig_checks());
    check(u_mem.protocol_errors == 0, "AXI protocol errors");
    check(unknown_read_count == 0, $sformatf("%0d register reads returned unknown bits, at %0d addresses",
                                             unknown_read_count, unknown_reads.num()));
    if (errors == 0 && model_errors == 0 && checks + isl_trig_checks() >= min_checks)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d testbench errors, %0d model errors, %0d checks (minimum %0d)",
               errors, model_errors, checks + isl_trig_checks(), min_checks);
    $finish;
  endtask

  // Quiet ports, then every edge, record and counter
  task automatic settle_and_check(bit expect_all_records, bit allow_late_events = 0);
    quiet_ports();
    wait_ns(4000.0);
    for (int p = 0; p < PORTS; p++) void'(send_mpacket(p, express(64)));
    wait_ns(3000.0);
    compare_firings();
    check_counters(allow_late_events);
    compare_trigger_records(expect_all_records);
    check_ring_order();
  endtask

`include "tb_trig_tests.svh"

`include "tb_trig_reset.svh"

`include "tb_trig_step.svh"

`include "tb_trig_edge.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ontime";
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    core_rst_n = 1'b0;
    rx_rst_n   = '0;
    pps_in     = 1'b0;
    trig_in    = '0;
    case (test_name)
      "selftest":  test_selftest();
      "ontime":    test_ontime();
      "latency":   test_latency();
      "midframe":  test_midframe();
      "window":    test_window();
      "tin":       test_tin();
      "late":      test_late();
      "step":      test_step();
      "step_gate": test_step_gate();
      "stop":      test_stop(0);
      "stop_axierr": test_stop(1);
      "latcomp":   test_latcomp();
      "reset_core": test_reset_core();
      "step_fire": test_step_fire();
      "edge_increment": test_edge_increment();
      "arm_idle":  test_arm_idle();
      default:     $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test(100);
  end

endmodule
