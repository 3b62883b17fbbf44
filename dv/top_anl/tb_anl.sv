// =============================================================================
// tb_anl.sv : top-level testbench of FRER, statistics, correlator, streams
// =============================================================================

`timescale 1fs / 1fs

`include "isl_defs.vh"
`include "isl_tsn_regs.svh"

module tb_anl;

  import "DPI-C" function void isl_anl_reset(int verbose);
  import "DPI-C" function int isl_anl_errors();
  import "DPI-C" function int unsigned isl_anl_crc32(int unsigned crc, longint octets, int count);
  import "DPI-C" function int isl_sid_rows(int port, int method, int unsigned k0, int unsigned k1,
                                           int unsigned k2);
  import "DPI-C" function int isl_sid_insert(int port, int method, int unsigned k0,
                                             int unsigned k1, int unsigned k2, int handle);
  import "DPI-C" function int isl_sid_last_slot();
  import "DPI-C" function int isl_sid_plan_move(int port, int method, int unsigned k0,
                                                int unsigned k1, int unsigned k2);
  import "DPI-C" function int isl_sid_move_from();
  import "DPI-C" function int isl_sid_move_to();
  import "DPI-C" function int unsigned isl_sid_slot_word(int slot, int word);
  import "DPI-C" function void isl_sid_write_slot(int slot, int valid, int port, int method,
                                                  int unsigned k0, int unsigned k1,
                                                  int unsigned k2, int handle);
  import "DPI-C" function int isl_sid_lookup(int port, int method, int unsigned k0,
                                             int unsigned k1, int unsigned k2);
  import "DPI-C" function int isl_sid_live();
  import "DPI-C" function void isl_frame_begin(int port, real first_ns, real last_ns, int kind,
                                               int check);
  import "DPI-C" function void isl_frame_octets(longint octets, int count);
  import "DPI-C" function int isl_frame_end();
  import "DPI-C" function void isl_frame_port_reset(int port);
  import "DPI-C" function void isl_frame_truncate(int index, real last_ns);
  import "DPI-C" function int isl_frame_handle(int index);
  import "DPI-C" function int isl_frame_class(int index);
  import "DPI-C" function real isl_frame_time(int index);
  import "DPI-C" function int isl_frame_count();
  import "DPI-C" function void isl_frer_global_tmo(int units);
  import "DPI-C" function void isl_frer_stream_tmo(int stream, int units);
  import "DPI-C" function void isl_frer_clear(int stream, real low_ns, real high_ns);
  import "DPI-C" function void isl_frer_snap_key(longint key_ns);
  import "DPI-C" function int isl_frer_run();
  import "DPI-C" function int isl_frer_candidates(int stream);
  import "DPI-C" function longint isl_frer_expect(int stream, int snap, int candidate,
                                                 int field);
  import "DPI-C" function int isl_frer_verdict(int index);
  import "DPI-C" function int isl_frer_next_verdict(real after_ns, int mask);
  import "DPI-C" function int isl_frer_verdict_near(real t_ns, real tol_ns, int mask);
  import "DPI-C" function int isl_frer_verdict_count(real from_ns, real to_ns, int mask);
  import "DPI-C" function int isl_frame_port(int index);
  import "DPI-C" function int isl_frer_selftest();
  import "DPI-C" function void isl_corr_reset();
  import "DPI-C" function void isl_corr_port(int port, int role, int pair);
  import "DPI-C" function void isl_corr_pair(int pair, int enable, int method, int timeout,
                                             longint base, int shift);
  import "DPI-C" function void isl_corr_apply(longint key_ns);
  import "DPI-C" function int isl_corr_run(real end_ns);
  import "DPI-C" function longint isl_corr_expect(int pair, int field);
  import "DPI-C" function int isl_corr_bin(int pair, int bin);
  import "DPI-C" function real isl_corr_margin_ns();
  import "DPI-C" function real isl_corr_margin_latency_ns();
  import "DPI-C" function int isl_corr_peak_live();
  import "DPI-C" function int isl_corr_ambiguous();
  import "DPI-C" function int isl_corr_selftest();
  import "DPI-C" function void isl_stats_key(longint key_ns);
  import "DPI-C" function int isl_stats_run();
  import "DPI-C" function longint isl_stats_expect(int row, int snap);
  import "DPI-C" function real isl_stats_margin_ns();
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

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int  PORTS        = `ISL_PORTS;
  localparam int  SEQS         = 4;
  localparam real CORE_PERIOD  = 2560000.0;
  localparam real PERIOD_NS    = 2.56;
  localparam int  IFG_SLOTS    = 11;
  localparam int  DESCRIPTORS  = 256;
  localparam int  CMPL_ENTRIES = 256;
  localparam longint unsigned CMPL_BASE   = 64'h0000_0001_0000_0000;
  localparam longint unsigned BUFFER_BASE = 64'h0000_0002_0000_0000;

  localparam int MP_EXPRESS = 0;
  localparam int MP_START   = 1;
  localparam int MP_CONT    = 2;
  localparam int CHECK_BAD  = 0;
  localparam int CHECK_FCS  = 1;
  localparam int CHECK_MCRC = 2;

  // Spacing of a timed frame grid at line rate for the slowest port clock (84 octets)
  localparam real GRID_NS = 26.9;

  // Allowance for the servo error between a time at the pins and the core's stamp
  localparam real TOL_NS = 2.0;

  // Model field numbers
  localparam int FX_SEQ      = 8;
  localparam int FX_TAKE_ANY = 9;
  localparam int FX_FILL     = 10;
  localparam int FX_HIST     = 11;
  localparam int FX_LAST     = 15;
  localparam int FX_UPDATED  = 16;
  localparam int FX_TIMEOUT  = 17;
  localparam int FX_FIELDS   = 18;

  localparam int CX_COUNT = 16;

  // Trigger sequencer registers
  localparam int unsigned TRG_ARM      = 32'h06100;
  localparam int unsigned TRG_STATUS   = 32'h06108;
  localparam int unsigned TRG_FIRES    = 32'h0610C;
  localparam int unsigned TRG_LATE     = 32'h06110;
  localparam int unsigned TRG_LAT_MAX  = 32'h06114;
  localparam int unsigned TRG_SEQ0     = 32'h06200;

  // ---------------------------------------------------------------------------
  // Clocks, resets and DUT signals
  // ---------------------------------------------------------------------------
  `include "tb_harness.svh"

  `include "tb_checks.svh"

`include "tb_anl_env.svh"

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------
  real         port_ppm[PORTS]   = '{100.0, -100.0, 80.0, -80.0};
  real         port_phase[PORTS] = '{0.0, 700000.0, 1300000.0, 2100000.0};
  int unsigned port_role[PORTS];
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
  endtask

  // Ports enabled with preemption, roles as set, ring running, port times locked
  task automatic bring_up();
    int unsigned value;
    int unsigned want = 0;
    isl_anl_reset(verbose);
    isl_corr_reset();
    isl_rec_gate_reset();
    for (int p = 0; p < PORTS; p++) begin
      pcs_configure(p, port_ppm[p], port_phase[p]);
      pcs_start(p);
    end
    rx_rst_n = '0;
    core_rst_n = 1'b0;
    repeat (8) @(posedge core_clk);
    rx_rst_n = '1;
    core_reset_pulse(4);

    reg_read(`SW_ISL_ID, value);
    check(value == `SW_ISL_ID_VALUE, $sformatf("ID reads %h", value));
    for (int p = 0; p < PORTS; p++) begin
      reg_write(`SW_ISL_PORT_MAX_LEN(p), 9216);
      reg_write(`SW_ISL_PORT_SNAP_LEN(p), 128);
      reg_write(`SW_ISL_PORT_CTRL(p), `SW_ISL_PORT_CTRL_ENABLE | `SW_ISL_PORT_CTRL_PREEMPT |
                                      port_role[p]);
      isl_corr_port(p, int'(port_role[p][5:4]), int'(port_role[p][6]));
    end
    extra_settings();
    apply_now();

    reg_write(`SW_ISL_CLOSE_TIMEOUT, 2000);
    dma_setup();
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN);
    reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN);
    fork
      host_loop();
    join_none

    for (int p = 0; p < PORTS; p++) want |= 1 << (`SW_ISL_STATUS_PORT_LOCKED_SHIFT + p);
    do begin
      repeat (100) @(posedge core_clk);
      reg_read(`SW_ISL_STATUS, value);
    end while ((value & want) != want && now_ns() < 80000.0);
    check((value & want) == want, $sformatf("ports not locked, STATUS %h", value));

    // Stream table walk and FRER memory walk over
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_SID_STATUS, value);
    end while (value & `SW_ISL_SID_STATUS_BUSY);
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_FRER_STATUS, value);
    end while (value & `SW_ISL_FRER_STATUS_INIT);
    repeat (400) @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Stream table commands (section 15.4)
  // ---------------------------------------------------------------------------
  int unsigned sid_shadow[6] = '{0, 0, 0, 0, 0, 0};
  int          sid_moves;
  int          sid_full;

  task automatic sid_param(int index, int unsigned value);
    int unsigned address[6] = '{`SW_ISL_SID_KEY0, `SW_ISL_SID_KEY1, `SW_ISL_SID_KEY2,
                                `SW_ISL_SID_KEY_CTRL, `SW_ISL_SID_HANDLE, `SW_ISL_SID_SLOT};
    if (sid_shadow[index] == value) return;
    reg_write(address[index], value);
    sid_shadow[index] = value;
  endtask

  task automatic sid_command(int opcode, output int unsigned status);
    reg_write(`SW_ISL_SID_CMD, opcode);
    do reg_read(`SW_ISL_SID_STATUS, status); while (status & `SW_ISL_SID_STATUS_BUSY);
  endtask

  task automatic sid_write_slot(int slot, int valid, int port, int method, int unsigned k0,
                                int unsigned k1, int unsigned k2, int handle);
    int unsigned status;
    sid_param(0, k0);
    sid_param(1, k1);
    sid_param(2, k2);
    sid_param(3, method | (port << 4) | (valid << 8));
    sid_param(4, handle);
    sid_param(5, slot);
    sid_command(`SW_ISL_SID_CMD_WRITE_SLOT, status);
    check(status == (`SW_ISL_SID_STATUS_DONE | `SW_ISL_SID_STATUS_FOUND),
          $sformatf("WRITE_SLOT %h: STATUS %h", slot, status));
    isl_sid_write_slot(slot, valid, port, method, k0, k1, k2, handle);
  endtask

  // INSERT against the model; a refused key makes room by one move and retries
  task automatic sid_insert(int port, int method, int unsigned k0, int unsigned k1,
                            int unsigned k2, int handle, bit allow_move = 1,
                            output int unsigned status);
    int expect_status;
    int unsigned value;
    for (int attempt = 0; attempt < 2; attempt++) begin
      sid_param(0, k0);
      sid_param(1, k1);
      sid_param(2, k2);
      sid_param(3, method | (port << 4));
      sid_param(4, handle);
      sid_command(`SW_ISL_SID_CMD_INSERT, status);
      expect_status = isl_sid_insert(port, method, k0, k1, k2, handle);
      check(status == expect_status,
            $sformatf("INSERT port %0d key %h_%h_%h handle %0d: STATUS %h, expected %h (section 15.4.1)",
                      port, k2, k1, k0, handle, status, expect_status));
      if (status & `SW_ISL_SID_STATUS_FOUND) begin
        reg_read(`SW_ISL_SID_RES_SLOT, value);
        check(value == isl_sid_last_slot(),
              $sformatf("INSERT port %0d key %h: RES_SLOT %h, expected %h (section 15.2.3)",
                        port, k0, value, isl_sid_last_slot()));
      end
      if (!(status & `SW_ISL_SID_STATUS_FULL) || !allow_move) return;
      sid_full++;
      if (!isl_sid_plan_move(port, method, k0, k1, k2)) begin
        error($sformatf("INSERT port %0d key %h refused and no single move frees a way", port, k0));
        return;
      end
      begin
        int from = isl_sid_move_from();
        int to = isl_sid_move_to();
        int unsigned w[5];
        for (int i = 0; i < 5; i++) w[i] = isl_sid_slot_word(from, i);
        sid_write_slot(to, 1, int'(w[3][5:4]), int'(w[3][1:0]), w[0], w[1], w[2], int'(w[4]));
        sid_write_slot(from, 0, int'(w[3][5:4]), int'(w[3][1:0]), w[0], w[1], w[2], int'(w[4]));
        sid_moves++;
      end
    end
  endtask

  // Every stream s on the given ports, handle given by the map
  task automatic sid_streams(int first, int count, bit [PORTS-1:0] ports, int handle_xor = 0);
    int unsigned status;
    for (int s = first; s < first + count; s++)
      for (int p = 0; p < PORTS; p++)
        if (ports[p]) sid_insert(p, 0, s, 0, 0, s ^ handle_xor, 1, status);
  endtask

  // ---------------------------------------------------------------------------
  // FRER commands and stream reads (section 20.3.5)
  // ---------------------------------------------------------------------------
  task automatic frer_command(int op, int stream, bit snap = 0);
    int unsigned status;
    int tries = 0;
    do begin
      reg_read(`SW_ISL_FRER_STATUS, status);
      tries++;
    end while ((status & `SW_ISL_FRER_STATUS_BUSY) && tries < 100);
    reg_write(`SW_ISL_FRER_CMD, op | (snap << 4) | (stream << 16));
    do reg_read(`SW_ISL_FRER_STATUS, status); while (status & `SW_ISL_FRER_STATUS_BUSY);
    check((status & `SW_ISL_FRER_STATUS_REFUSED) == 0,
          $sformatf("FRER command %0d on stream %0d refused, STATUS %h", op, stream, status));
    check((status & `SW_ISL_FRER_STATUS_DONE) != 0,
          $sformatf("FRER command %0d on stream %0d: STATUS %h without DONE", op, stream, status));
  endtask

  string frer_names[FX_FIELDS] = '{"PASSED", "DUPLICATE", "LOST", "OUT_OF_ORDER", "ROGUE",
                                   "RESETS", "FRAMES", "OCTETS", "SEQ", "TAKE_ANY", "FILL",
                                   "HISTORY[31:0]", "HISTORY[63:32]", "HISTORY[95:64]",
                                   "HISTORY[127:96]", "LAST", "UPDATED", "TIMEOUT"};
  int    frer_streams_checked;

  task automatic frer_read(int stream, bit snap, output longint unsigned value[FX_FIELDS]);
    int unsigned word;
    frer_command(`SW_ISL_FRER_CMD_READ, stream, snap);
    reg_read(`SW_ISL_FRER_RES_STREAM, word);
    check(word == (stream | (snap << 16)), $sformatf("RES_STREAM %h after READ of stream %0d",
                                                    word, stream));
    for (int k = 0; k < 8; k++) reg_read64(`SW_ISL_FRER_RES_CNT_LO(k), value[k]);
    reg_read(`SW_ISL_FRER_RES_SEQ, word);
    value[FX_SEQ] = word[15:0];
    value[FX_TAKE_ANY] = word[16];
    value[FX_FILL] = word[31:24];
    for (int i = 0; i < 4; i++) begin
      reg_read(`SW_ISL_FRER_RES_HIST(i), word);
      value[FX_HIST+i] = word;
    end
    reg_read64(`SW_ISL_FRER_RES_LAST_LO, value[FX_LAST]);
    reg_read64(`SW_ISL_FRER_RES_UPD_LO, value[FX_UPDATED]);
    reg_read(`SW_ISL_FRER_RES_TMO, word);
    value[FX_TIMEOUT] = word;
  endtask

  function automatic bit frer_field_ok(int field, longint unsigned seen, longint unsigned want);
    if (field == FX_LAST || field == FX_UPDATED)
      return (seen + 64'd3 >= want) && (seen <= want + 64'd3);
    return seen == want;
  endfunction

  // A stream's row against the model, any of its candidate clear positions. While
  // frames still arrive only the snapshot counters hold still.
  task automatic frer_compare(int stream, bit snap, string what, bit counters_only = 0);
    longint unsigned value[FX_FIELDS];
    int candidates = isl_frer_candidates(stream);
    int best = 0;
    int best_bad = FX_FIELDS + 1;
    frer_read(stream, snap, value);
    if (candidates == 0) candidates = 1;
    for (int c = 0; c < candidates; c++) begin
      int bad = 0;
      for (int f = 0; f < (counters_only ? 8 : FX_FIELDS); f++)
        if (!frer_field_ok(f, value[f], longint'(isl_frer_expect(stream, snap, c, f)))) bad++;
      if (bad < best_bad) begin
        best_bad = bad;
        best = c;
      end
    end
    frer_streams_checked++;
    checks++;
    if (best_bad != 0) begin
      string text = "";
      for (int f = 0; f < (counters_only ? 8 : FX_FIELDS); f++) begin
        longint unsigned want = isl_frer_expect(stream, snap, best, f);
        if (!frer_field_ok(f, value[f], want))
          text = {text, $sformatf(" %s %0d (model %0d)", frer_names[f], value[f], want)};
      end
      error($sformatf("%s: stream %0d%s, %0d of %0d candidates, nearest differs in:%s (section 20.3)",
                      what, stream, snap ? " snapshot" : "", best_bad, candidates, text));
    end else if (verbose) begin
      $display("INFO stream %0d%s: passed %0d duplicate %0d lost %0d out of order %0d rogue %0d resets %0d frames %0d",
               stream, snap ? " snapshot" : "", value[0], value[1], value[2], value[3], value[4],
               value[5], value[6]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Statistics and correlator reads
  // ---------------------------------------------------------------------------
  task automatic stats_read(int row, bit snap, output longint unsigned value);
    reg_read64(snap ? `SW_ISL_STATS_SNAP_LO(row) : `SW_ISL_STATS_LIVE_LO(row), value);
  endtask

  string corr_names[11] = '{"INSERTS", "REFUSED_FULL", "REFUSED_LIMIT", "HITS", "MISSES",
                            "TIMEOUTS", "NEGATIVE", "SKIPPED", "OUTSTANDING", "HIST_DROPS",
                            "QUEUE_DROPS"};

  // ---------------------------------------------------------------------------
  // Gate bits of the frame records
  // ---------------------------------------------------------------------------
  `include "tb_gate_regs.svh"

  `include "tb_gate_bits.svh"

  // Every FRAME record from from_ns on, at the class the record gives, in a
  // test without steps. Records with a replaced time are not compared.
  function automatic void check_gate_bits(real from_ns);
    foreach (ring[i]) begin
      record_t r = ring[i];
      real first = real'(r.word[1]) + real'(r.word[0][63:48]) / 65536.0;
      if (r.word[0][19:16] != `ISL_REC_FRAME || r.word[2][28] || r.word[0][27]) continue;
      if (first < from_ns) continue;
      check_gate_record(r, int'(r.word[3][31:29]), first);
    end
    report_gate_bits();
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task automatic finish_test(int min_checks);
    int model_errors = isl_anl_errors();
    $display("MEASURE %s: %0d mPackets sent, %0d records in the ring, %0d checks", test_name,
             mpackets_sent[0] + mpackets_sent[1] + mpackets_sent[2] + mpackets_sent[3],
             ring.size(), checks);
    check(u_mem.protocol_errors == 0, "AXI protocol errors");
    if (errors == 0 && model_errors == 0 && checks >= min_checks)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d testbench errors, %0d model errors, %0d checks (minimum %0d)",
               errors, model_errors, checks, min_checks);
    $finish;
  endtask

`include "tb_anl_tests.svh"

`include "tb_anl_reset.svh"

`include "tb_anl_step.svh"

`include "tb_anl_roles.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "selftest";
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    core_rst_n = 1'b0;
    rx_rst_n   = '0;
    pps_in     = 1'b0;
    trig_in    = '0;
    case (test_name)
      "selftest":   test_selftest();
      "frer":       test_frer();
      "frer_trig":  test_frer_trig();
      "stats":      test_stats();
      "corr":       test_corr();
      "sid":        test_sid();
      "sid_full":   test_sid_full();
      "reset_core": test_reset_core();
      "reset_port": test_reset_port();
      "step_all":   test_step_all();
      "roles":      test_roles();
      default:      $fatal(1, "unknown test %s", test_name);
    endcase
  end

endmodule
