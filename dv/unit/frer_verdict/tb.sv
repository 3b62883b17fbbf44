// =============================================================================
// tb.sv : FRER verdict stages, batches against the sequential model
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module tb;

  localparam int SLOTS = 5;
  localparam int AW = `ISL_FRER_AW;
  localparam int SW = `ISL_FRER_SEQ_W;
  localparam int NW = `ISL_NS_W;
  localparam int TW = `ISL_FRER_TMO_W;
  localparam int STW = `ISL_FRER_ST_W;
  localparam int FK = `ISL_FK_W;
  localparam int BATCHES = 6000;
  localparam int HANDLES = 4;
  localparam int PIPE = 2;

  localparam int CODE_READ = 1;
  localparam int CODE_CLEAR = 2;
  localparam int CODE_TMO = 3;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  import "DPI-C" function void frer_model_reset();
  import "DPI-C" function void frer_model_global_timeout(input int unsigned value);
  import "DPI-C" function void frer_model_clear(input int handle);
  import "DPI-C" function void frer_model_set_timeout(input int handle, input int unsigned value);
  import "DPI-C" function int frer_model_frame(input int handle, input int seq, input int wirelen,
                                               input longint unsigned time_ns);
  import "DPI-C" function longint unsigned frer_model_count(input int handle, input int snapshot,
                                                            input int k);
  import "DPI-C" function void frer_model_state(
    input int handle,
    output int rec_seq,
    output int take_any,
    output int fill,
    output longint unsigned last_ns,
    output int unsigned timeout,
    output longint unsigned history_lo,
    output longint unsigned history_hi
  );

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                     clk;
  logic                     rst_n;
  logic [        SLOTS-1:0] s_valid;
  logic [     SLOTS*AW-1:0] s_handle;
  logic [     SLOTS*SW-1:0] s_seq;
  logic [     SLOTS*NW-1:0] s_time;
  logic [    SLOTS*STW-1:0] s_row;
  logic [     SLOTS*TW-1:0] s_tmo;
  logic                     s_cmd_valid;
  logic [              1:0] s_cmd_code;
  logic [           AW-1:0] s_cmd_handle;
  logic [           TW-1:0] s_cmd_arg;
  logic [          STW-1:0] s_cmd_row;
  logic [           TW-1:0] s_cmd_tmo;
  logic [           TW-1:0] global_tmo;
  logic [           TW-1:0] s_tmo_cmd_ahead;
  int unsigned              arg_ahead;
  logic [        SLOTS-1:0] m_vd_valid;
  logic [     SLOTS*FK-1:0] m_vd_kinds;
  logic [        SLOTS-1:0] m_passed;
  logic [        SLOTS-1:0] m_reset;
  logic [   SLOTS*`ISL_FRER_LOST_W-1:0] m_lost;
  logic [              5:0] m_wr_valid;
  logic [           6*AW-1:0] m_wr_handle;
  logic [          6*STW-1:0] m_wr_row;

  isl_frer_verdict dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_handle    (s_handle),
      .s_seq       (s_seq),
      .s_time      (s_time),
      .s_row       (s_row),
      .s_tmo       (s_tmo),
      .s_cmd_valid (s_cmd_valid),
      .s_cmd_code  (s_cmd_code),
      .s_cmd_handle(s_cmd_handle),
      .s_cmd_arg   (s_cmd_arg),
      .s_cmd_row   (s_cmd_row),
      .s_cmd_tmo   (s_cmd_tmo),
      .s_tmo_cmd_ahead(s_tmo_cmd_ahead),
      .global_tmo  (global_tmo),
      .m_vd_valid  (m_vd_valid),
      .m_vd_kinds  (m_vd_kinds),
      .m_passed    (m_passed),
      .m_reset     (m_reset),
      .m_lost      (m_lost),
      .m_wr_valid  (m_wr_valid),
      .m_wr_handle (m_wr_handle),
      .m_wr_row    (m_wr_row)
  );

  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  // ===========================================================================
  // Checks
  // ===========================================================================
  int errors = 0;
  int checks = 0;

  function automatic void expect_eq(longint unsigned seen, longint unsigned expected, string what);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors <= 20) $error("%s: seen 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endfunction

  // ===========================================================================
  // Batches
  // ===========================================================================
  typedef struct {
    int             count;
    int             handle[SLOTS];
    int             seq[SLOTS];
    longint unsigned time_ns[SLOTS];
    int             cmd;
    int             cmd_code;
    int             cmd_handle;
    int unsigned    cmd_arg;
    int unsigned    global;
    logic [STW-1:0] grow[SLOTS+1];
  } batch_t;

  typedef struct {
    int               valid;
    int               kinds[SLOTS];
    int               passed[SLOTS];
    int               reset[SLOTS];
    int               lost[SLOTS];
    int               count;
    int               rows;
    int               row_handle[6];
    logic [STW-1:0]   row[6];
  } expect_t;

  batch_t          batches[$];
  expect_t         expects[$];
  int              sender[HANDLES];
  longint unsigned now_ns;
  int              profile;
  int unsigned     base_tmo;
  int              stat_global_writes;
  int              stat_kinds[4];
  int              stat_multi;
  int              stat_lost_count;
  int              stat_resets;
  int              stat_ahead;
  int              stat_tmo_ahead;

  // Handle set: a few streams, so that replicas and neighbours meet
  function automatic int pick_handle();
    return (profile == 2) ? 100 + $urandom_range(0, 1) : 100 + $urandom_range(0, HANDLES - 1);
  endfunction

  function automatic int next_seq(int h);
    int r = $urandom_range(0, 99);
    int idx = h - 100;
    int v = sender[idx];
    if (r < 30) v = v;
    else if (r < 65) v = v + 1;
    else if (r < 75) v = v + $urandom_range(2, 12);
    else if (r < 85) v = v - $urandom_range(1, 30);
    else if (r < 90) v = v + $urandom_range(100, 140);
    else if (r < 94) v = v - $urandom_range(120, 135);
    else if (r < 97) v = v + $urandom_range(200, 40000);
    else v = v + $urandom_range(125, 131);
    v = v & 16'hFFFF;
    if (r >= 30 && r < 75) sender[idx] = v;
    return v;
  endfunction

  // Directed batches, played ahead of the random ones
  batch_t directed[$];

  function automatic void add_batch(int handle, int seqs[$], int cmd_code = 0,
                                    int unsigned cmd_arg = 0, int gap_ns = 2,
                                    int unsigned global = 0);
    batch_t b;
    now_ns += gap_ns;
    b.global = (global != 0) ? global : base_tmo;
    b.count = seqs.size();
    for (int j = 0; j < SLOTS; j++) begin
      b.handle[j] = (j < b.count) ? handle : 0;
      b.seq[j] = (j < b.count) ? (seqs[j] & 16'hFFFF) : 0;
      b.time_ns[j] = (j < b.count) ? now_ns + j : 0;
    end
    now_ns += SLOTS;
    b.cmd = (cmd_code != 0);
    b.cmd_code = cmd_code;
    b.cmd_handle = handle;
    b.cmd_arg = cmd_arg;
    directed.push_back(b);
  endfunction

  // A full window from first to last, leaving out one number
  function automatic void add_window(int handle, int first, int last, int hole);
    int seqs[$];
    for (int v = first; v <= last; v++) begin
      if (v == hole) continue;
      seqs.push_back(v);
      if (seqs.size() == SLOTS) begin
        add_batch(handle, seqs);
        seqs.delete();
      end
    end
    if (seqs.size() > 0) add_batch(handle, seqs);
  endfunction

  function automatic void add_cases();
    // A hole filled by the batch ahead, then a frame whose leaving range
    // holds it
    add_window(200, -27, 100, 90);
    add_batch(200, '{90});
    add_batch(200, '{218});
    // A base more than 128 beyond the row's number
    add_window(201, -27, 100, 1000);
    add_batch(201, '{200, 173, 174});
    add_batch(201, '{300, 302});
    // The same two batches back to back with one batch between
    add_window(204, -27, 100, 90);
    add_batch(204, '{90});
    add_batch(0, '{});
    add_batch(204, '{218});
    // Wrap of the sequence number
    add_batch(202, '{16'hFFFB, 16'hFFFC, 16'hFFFD, 16'hFFFE});
    add_batch(202, '{3});
    add_batch(202, '{16'hFFFF, 1, 2});
    // A SET_TIMEOUT in the batch ahead of a frame 5 us later
    add_batch(203, '{7, 8});
    add_batch(203, '{9}, CODE_TMO, 1);
    add_batch(203, '{10}, 0, 0, 5000);
    // CLEAR in the batch ahead and in the same batch
    add_batch(203, '{11, 12}, CODE_CLEAR);
    add_batch(203, '{500, 501});
    add_batch(203, '{502}, CODE_CLEAR);
    add_batch(203, '{502, 503});
    // CLEAR in the batch ahead, then commands alone
    add_batch(205, '{1, 2});
    add_batch(205, '{}, CODE_CLEAR);
    add_batch(205, '{}, CODE_TMO, 2);
    add_batch(205, '{}, CODE_READ);
    add_batch(205, '{40});
`ifdef FRER_TB_GLOBAL_WRITES
    // GLOBAL_TMO lowered between a frame 5 us after its stream's last one and
    // the next frame of the stream
    add_window(206, -27, 100, 1000);
    add_batch(206, '{101}, 0, 0, 5000, `ISL_FRER_TMO_RESET);
    add_batch(206, '{102}, 0, 0, 2, 3);
    add_batch(206, '{103});
`endif
  endfunction

  function automatic batch_t make_batch();
    batch_t b;
    int gap = $urandom_range(0, 99);
    if (directed.size() > 0) return directed.pop_front();
    b.count = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, SLOTS);
    if (gap < 3) now_ns += 64'd2000 + $urandom_range(0, 6000);
    else now_ns += $urandom_range(0, 3);
    for (int j = 0; j < SLOTS; j++) begin
      b.handle[j] = 0;
      b.seq[j] = 0;
      b.time_ns[j] = 0;
    end
    for (int j = 0; j < b.count; j++) begin
      b.handle[j] = pick_handle();
      b.seq[j] = next_seq(b.handle[j]);
      now_ns += $urandom_range(0, 2);
      b.time_ns[j] = now_ns;
    end
    b.cmd = ($urandom_range(0, 99) < 8);
    b.cmd_code = $urandom_range(CODE_READ, CODE_TMO);
    b.cmd_handle = pick_handle();
    b.cmd_arg = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 6);
    b.global = base_tmo;
`ifdef FRER_TB_GLOBAL_WRITES
    // GLOBAL_TMO written between batches now and then
    if ($urandom_range(0, 49) == 0) begin
      base_tmo = (base_tmo == 3) ? `ISL_FRER_TMO_RESET : 3;
      stat_global_writes++;
    end
    b.global = base_tmo;
`endif
    return b;
  endfunction

  // Row of the model for one stream
  function automatic logic [STW-1:0] model_row(int handle);
    int rec_seq, take_any, fill;
    longint unsigned last_ns, hist_lo, hist_hi;
    int unsigned timeout;
    logic [STW-1:0] row;
    frer_model_state(handle, rec_seq, take_any, fill, last_ns, timeout, hist_lo, hist_hi);
    row = '0;
    row[`ISL_FRER_ST_SEQ] = rec_seq[15:0];
    row[`ISL_FRER_ST_HIST] = {hist_hi, hist_lo};
    row[`ISL_FRER_ST_TAKE_ANY] = take_any[0];
    row[`ISL_FRER_ST_FILL] = fill[7:0];
    row[`ISL_FRER_ST_LAST] = last_ns;
    row[`ISL_FRER_ST_TMO] = timeout;
    return row;
  endfunction

  // Apply one batch to the model in lane order and note what it gives
  function automatic expect_t apply(batch_t b);
    expect_t e;
    e.valid = 1;
    e.count = b.count;
    e.rows = 0;
    for (int j = 0; j < SLOTS; j++) begin
      e.kinds[j] = 0;
      e.passed[j] = 0;
      e.reset[j] = 0;
      e.lost[j] = 0;
    end
    frer_model_global_timeout(b.global);
    for (int j = 0; j < b.count; j++) begin
      longint unsigned passed0 = frer_model_count(b.handle[j], 0, `ISL_FRER_CNT_PASSED);
      longint unsigned resets0 = frer_model_count(b.handle[j], 0, `ISL_FRER_CNT_RESETS);
      longint unsigned lost0 = frer_model_count(b.handle[j], 0, `ISL_FRER_CNT_LOST);
      e.kinds[j] = frer_model_frame(b.handle[j], b.seq[j], 64, b.time_ns[j]);
      e.passed[j] = int'(frer_model_count(b.handle[j], 0, `ISL_FRER_CNT_PASSED) - passed0);
      e.reset[j] = int'(frer_model_count(b.handle[j], 0, `ISL_FRER_CNT_RESETS) - resets0);
      e.lost[j] = int'(frer_model_count(b.handle[j], 0, `ISL_FRER_CNT_LOST) - lost0);
      for (int k = 0; k < FK; k++) if (e.kinds[j][k]) stat_kinds[k]++;
      stat_resets += e.reset[j];
    end
    if (b.cmd && b.cmd_code == CODE_CLEAR) frer_model_clear(b.cmd_handle);
    if (b.cmd && b.cmd_code == CODE_TMO) frer_model_set_timeout(b.cmd_handle, b.cmd_arg);

    // Rows after the batch, one per stream, at the last slot of each stream
    for (int j = 0; j < 6; j++) begin
      int h;
      int later = 0;
      if (j < SLOTS && j >= b.count) continue;
      if (j == SLOTS && !b.cmd) continue;
      h = (j == SLOTS) ? b.cmd_handle : b.handle[j];
      for (int l = j + 1; l < b.count; l++) if (b.handle[l] == h) later = 1;
      if (j < SLOTS && b.cmd && b.cmd_handle == h) later = 1;
      if (later) continue;
      e.row_handle[e.rows] = h;
      e.row[e.rows] = model_row(h);
      e.rows++;
    end
    return e;
  endfunction

  // ===========================================================================
  // Drive and check
  // ===========================================================================
  // Stage G's effective timeout of a row
  function automatic logic [TW-1:0] effective_tmo(logic [STW-1:0] row, logic [TW-1:0] global);
    return (row[`ISL_FRER_ST_TMO] != 0) ? row[`ISL_FRER_ST_TMO] : global;
  endfunction

  task automatic drive(ref batch_t b, input bit present);
    s_valid = '0;
    s_handle = '0;
    s_seq = '0;
    s_time = '0;
    s_row = '0;
    s_tmo = '0;
    s_cmd_valid = 1'b0;
    s_cmd_code = '0;
    s_cmd_handle = '0;
    s_cmd_arg = '0;
    s_cmd_row = '0;
    s_cmd_tmo = '0;
    s_tmo_cmd_ahead = '0;
    if (!present) begin
      arg_ahead = 0;
      return;
    end
    global_tmo = b.global;
    s_tmo_cmd_ahead = (arg_ahead != 0) ? arg_ahead : global_tmo;
    arg_ahead = b.cmd ? b.cmd_arg : 0;
    for (int j = 0; j < b.count; j++) begin
      s_valid[j] = 1'b1;
      s_handle[j*AW+:AW] = b.handle[j][AW-1:0];
      s_seq[j*SW+:SW] = b.seq[j][SW-1:0];
      s_time[j*NW+:NW] = b.time_ns[j];
      s_row[j*STW+:STW] = model_row(b.handle[j]);
      s_tmo[j*TW+:TW] = effective_tmo(s_row[j*STW+:STW], global_tmo);
      b.grow[j] = s_row[j*STW+:STW];
    end
    s_cmd_valid = b.cmd[0];
    s_cmd_code = b.cmd_code[1:0];
    s_cmd_handle = b.cmd_handle[AW-1:0];
    s_cmd_arg = b.cmd_arg;
    s_cmd_row = model_row(b.cmd_handle);
    s_cmd_tmo = effective_tmo(s_cmd_row, global_tmo);
    b.grow[SLOTS] = s_cmd_row;
  endtask

  function automatic void show(int index);
    batch_t b = batches[index];
    $display("DEBUG: batch %0d count %0d cmd %0d code %0d handle %0d arg %0d", index, b.count,
             b.cmd, b.cmd_code, b.cmd_handle, b.cmd_arg);
    for (int j = 0; j < b.count; j++) begin
      $display("DEBUG:   slot %0d handle %0d seq %0d time %0d row R %0d TA %0d FILL %0d LAST %0d TMO %0d HIST %032h",
               j, b.handle[j], b.seq[j], b.time_ns[j], b.grow[j][15:0], b.grow[j][144],
               b.grow[j][152:145], b.grow[j][216:153], b.grow[j][248:217], b.grow[j][143:16]);
    end
  endfunction

  expect_t lost_wait[$];

  task automatic check_lost(expect_t e, int index);
    for (int j = 0; j < e.count; j++) begin
      expect_eq(m_lost[j*`ISL_FRER_LOST_W+:`ISL_FRER_LOST_W], e.lost[j],
                $sformatf("batch %0d slot %0d lost count", index, j));
      if (e.lost[j] > 0) stat_lost_count += e.lost[j];
    end
  endtask

  task automatic check(expect_t e, int index);
    int rows_seen = 0;
    for (int j = 0; j < SLOTS; j++) begin
      expect_eq(m_vd_valid[j], (j < e.count), $sformatf("batch %0d slot %0d valid", index, j));
      if (j < e.count) begin
        if (m_vd_kinds[j*FK+:FK] !== e.kinds[j][FK-1:0] && errors < 3) begin
          show(index - 1);
          show(index);
        end
        expect_eq(m_vd_kinds[j*FK+:FK], e.kinds[j], $sformatf("batch %0d slot %0d verdict", index, j));
        expect_eq(m_passed[j], e.passed[j], $sformatf("batch %0d slot %0d passed", index, j));
        expect_eq(m_reset[j], e.reset[j], $sformatf("batch %0d slot %0d reset", index, j));
      end
    end
    for (int j = 0; j < 6; j++) begin
      if (!m_wr_valid[j]) continue;
      for (int r = 0; r < e.rows; r++) begin
        if (e.row_handle[r] == m_wr_handle[j*AW+:AW]) begin
          rows_seen++;
          expect_eq(m_wr_row[j*STW+:16], e.row[r][15:0], $sformatf("batch %0d stream %0d SEQ", index, e.row_handle[r]));
          expect_eq(m_wr_row[j*STW+16+:64], e.row[r][16+:64], $sformatf("batch %0d stream %0d HISTORY low", index, e.row_handle[r]));
          expect_eq(m_wr_row[j*STW+80+:64], e.row[r][80+:64], $sformatf("batch %0d stream %0d HISTORY high", index, e.row_handle[r]));
          expect_eq(m_wr_row[j*STW+144+:9], e.row[r][144+:9], $sformatf("batch %0d stream %0d TAKE_ANY and FILL", index, e.row_handle[r]));
          expect_eq(m_wr_row[j*STW+153+:64], e.row[r][153+:64], $sformatf("batch %0d stream %0d LAST", index, e.row_handle[r]));
          expect_eq(m_wr_row[j*STW+217+:32], e.row[r][217+:32], $sformatf("batch %0d stream %0d TIMEOUT", index, e.row_handle[r]));
        end
      end
    end
    expect_eq(rows_seen, e.rows, $sformatf("batch %0d rows written", index));
  endtask

  // One run of batches, each presented with the rows of two batches before
  task automatic run(int total);
    batch_t cur, none;
    expect_t pending[$];
    expect_t e;
    none.count = 0;
    none.cmd = 0;
    batches.delete();
    lost_wait.delete();
    for (int k = 0; k < total + PIPE + 2; k++) begin
      bit present = (k < total);
      if (present) cur = make_batch();
      else cur = none;

      // Model state is after batch k - 2 here
      @(negedge clk);
      drive(cur, present);
      if (k >= 1) pending.push_back(apply(batches[k-1]));
      batches.push_back(cur);

      // Outputs of batch k - 2, and lost counts of batch k - 4
      if (k >= PIPE) begin
        e = pending.pop_front();
        check(e, k - PIPE);
        lost_wait.push_back(e);
      end
      if (k >= PIPE + 2) check_lost(lost_wait.pop_front(), k - PIPE - 2);
      for (int j = 0; j < cur.count; j++) begin
        for (int l = 0; l < j; l++) if (cur.handle[l] == cur.handle[j]) stat_multi++;
        if (k >= 1) begin
          batch_t ahead = batches[k-1];
          for (int l = 0; l < ahead.count; l++) if (ahead.handle[l] == cur.handle[j]) stat_ahead++;
          if (ahead.cmd && ahead.cmd_code == CODE_TMO && ahead.cmd_handle == cur.handle[j]) begin
            stat_tmo_ahead++;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  batch_t idle;

  initial begin
    profile = $urandom_range(0, 2);
    $display("INFO: profile %0d", profile);
    rst_n = 1'b0;
    base_tmo = (profile == 1) ? 32'd3 : `ISL_FRER_TMO_RESET;
    global_tmo = base_tmo;
    idle.count = 0;
    idle.cmd = 0;
    drive(idle, 1'b0);
    frer_model_reset();
    frer_model_global_timeout(global_tmo);
    for (int h = 0; h < HANDLES; h++) sender[h] = (h == 1) ? 16'hFFE0 : $urandom_range(0, 65535);
    now_ns = 64'd1000000;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    add_cases();
    run(BATCHES / 2);

    // Reset with batches in both stages, then start again from cleared rows
    @(negedge clk);
    drive(idle, 1'b0);
    s_valid = 5'b11111;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expect_eq(m_vd_valid, 0, "no verdict in reset");
    expect_eq(m_wr_valid, 0, "no row write in reset");
    rst_n = 1'b1;
    drive(idle, 1'b0);
    frer_model_reset();
    frer_model_global_timeout(global_tmo);
    @(negedge clk);
    expect_eq(m_vd_valid, 0, "no verdict after reset");
    run(BATCHES / 2);

    $display("INFO: duplicates %0d, lost %0d, out of order %0d, rogue %0d, same-stream pairs %0d",
             stat_kinds[0], stat_kinds[1], stat_kinds[2], stat_kinds[3], stat_multi);
    $display("INFO: numbers counted lost %0d, resets %0d", stat_lost_count, stat_resets);
    $display("INFO: same-stream pairs with the batch ahead %0d, frames behind a SET_TIMEOUT %0d",
             stat_ahead, stat_tmo_ahead);
`ifdef FRER_TB_GLOBAL_WRITES
    $display("INFO: GLOBAL_TMO writes between random batches %0d", stat_global_writes);
`endif
    $display("RESULT: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 10000 && stat_kinds[1] > 0 && stat_multi > 0 && stat_resets > 0 &&
        stat_ahead > 0 && stat_tmo_ahead > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
