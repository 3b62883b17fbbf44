// =============================================================================
// tb.sv : FRER counter pipeline against a serial model
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module tb;

  localparam int N = `ISL_FRER_CQ_SLOTS;
  localparam int QW = `ISL_FRER_CQ_W;
  localparam int NW = `ISL_NS_W;
  localparam int K = `ISL_FRER_CNT_N;
  localparam int CW = `ISL_FRER_CNT_W;
  localparam int STREAMS = `ISL_FRER_STREAMS;
  localparam int DEPTH = `ISL_FRER_CQ_DEPTH;
  localparam int WALK = STREAMS;

  localparam int OP_COUNT = 0;
  localparam int OP_READ = 1;
  localparam int OP_CLEAR = 2;
  localparam int OP_KEEP = 3;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                                       clk;
  logic                                       rst_n;
  logic [                              N-1:0] s_rq_valid;
  logic [                           N*QW-1:0] s_rq_data;
  logic [           `ISL_FRER_CQ_CLAIM_W-1:0] s_claim;
  logic [            `ISL_FRER_CQ_ROOM_W-1:0] m_room;
  logic                                       snap_valid;
  logic [                             NW-1:0] snap_key;
  logic                                       m_key_valid;
  logic [                             NW-1:0] m_key;
  logic                                       m_done;
  logic                                       m_read_valid;
  logic [                             NW-1:0] m_read_updated;
  logic [                           K*CW-1:0] m_read_counters;
  logic                                       m_init;
  logic [             `ISL_FRER_CQ_CNT_W-1:0] m_queue_used;
  logic [            `ISL_FRER_CWB_CNT_W-1:0] m_wb_used;

  isl_frer_counts dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rq_valid     (s_rq_valid),
      .s_rq_data      (s_rq_data),
      .s_claim        (s_claim),
      .m_room         (m_room),
      .snap_valid     (snap_valid),
      .snap_key       (snap_key),
      .m_key_valid    (m_key_valid),
      .m_key          (m_key),
      .m_done         (m_done),
      .m_read_valid   (m_read_valid),
      .m_read_updated (m_read_updated),
      .m_read_counters(m_read_counters),
      .m_init         (m_init),
      .m_queue_used   (m_queue_used),
      .m_wb_used      (m_wb_used)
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
  // Serial model
  // ===========================================================================
  // Counter indices: PASSED, DUPLICATE, LOST, OUT_OF_ORDER, ROGUE, RESETS,
  // FRAMES, OCTETS
  class stream_row;
    longint unsigned live[K];
    longint unsigned copy[K];
    longint unsigned updated;
  endclass

  typedef struct {
    int              op;
    int              handle;
    longint unsigned time_ns;
    int              length;
    bit              passed;
    bit              duplicate;
    bit              out_of_order;
    bit              rogue;
    bit              reset;
    int              lost;
    bit              snap;
  } request_t;

  typedef struct {
    int              handle;
    longint unsigned updated;
    longint unsigned view[K];
  } read_t;

  stream_row       rows[int];
  bit              key_valid;
  longint unsigned key;
  int              stat_copies;

  function automatic stream_row row_of(int handle);
    if (!rows.exists(handle)) rows[handle] = new();
    return rows[handle];
  endfunction

  function automatic void model_reset();
    rows.delete();
    key_valid = 1'b0;
    key = 0;
  endfunction

  // Applies one request in queue order and returns what a READ takes
  function automatic read_t model_apply(request_t rq);
    stream_row r = row_of(rq.handle);
    read_t     res;
    res.handle = rq.handle;
    case (rq.op)
      OP_COUNT: begin
        if (key_valid && r.updated < key && rq.time_ns >= key) begin
          for (int k = 0; k < K; k++) r.copy[k] = r.live[k];
          stat_copies++;
        end
        r.live[0] += rq.passed;
        r.live[1] += rq.duplicate;
        r.live[2] += rq.lost;
        r.live[3] += rq.out_of_order;
        r.live[4] += rq.rogue;
        r.live[5] += rq.reset;
        r.live[6] += 1;
        r.live[7] += rq.length;
        r.updated = rq.time_ns;
      end
      OP_CLEAR: begin
        rows.delete(rq.handle);
      end
      OP_READ: begin
        bit use_copy = rq.snap && key_valid && r.updated >= key;
        res.updated = r.updated;
        for (int k = 0; k < K; k++) res.view[k] = use_copy ? r.copy[k] : r.live[k];
      end
      default: ;
    endcase
    return res;
  endfunction

  // ===========================================================================
  // Stimulus of the stages ahead
  // ===========================================================================
  // V2 claims places for a batch, and the requests follow DELAY cycles later,
  // as they do through C1 and C2.
  typedef struct {
    longint unsigned due;
    logic [N-1:0]    valid;
    logic [N*QW-1:0] data;
  } delayed_t;

  delayed_t        delay_line[$];
  read_t           reads_due[$];
  int              delay;
  longint unsigned cycle;
  longint unsigned now_ns;
  bit              busy;
  bit              cmd_pending;
  request_t        cmd_next;
  int              profile;
  int              rate;
  int              hot[4];
  int              last_handle;
  int              stat_dropped;
  int              stat_back_to_back;
  int              stat_reads;
  int              stat_clears;
  int              stat_frames;
  int              stat_keys;
  int              stat_wb_high;
  int              stat_queue_high;
  int              stat_same_batch;

  function automatic logic [QW-1:0] pack(request_t rq);
    logic [QW-1:0] d = '0;
    d[`ISL_FRER_CQ_OP]     = rq.op[1:0];
    d[`ISL_FRER_CQ_HANDLE] = rq.handle[11:0];
    d[`ISL_FRER_CQ_TIME]   = rq.time_ns;
    d[`ISL_FRER_CQ_LEN]    = rq.length[13:0];
    d[`ISL_FRER_CQ_PASSED] = rq.passed;
    d[`ISL_FRER_CQ_DUP]    = rq.duplicate;
    d[`ISL_FRER_CQ_OOO]    = rq.out_of_order;
    d[`ISL_FRER_CQ_ROGUE]  = rq.rogue;
    d[`ISL_FRER_CQ_RESET]  = rq.reset;
    d[`ISL_FRER_CQ_LOST]   = rq.lost[7:0];
    d[`ISL_FRER_CQ_SNAP]   = rq.snap;
    return d;
  endfunction

  function automatic int pick_handle();
    int r = $urandom_range(0, 99);
    case (profile)
      0: return hot[$urandom_range(0, 1)];
      1: return hot[$urandom_range(0, 3)];
      2: return $urandom_range(0, STREAMS - 1);
      default: return (r < 70) ? hot[$urandom_range(0, 3)] + $urandom_range(0, 3) :
          $urandom_range(0, STREAMS - 1);
    endcase
  endfunction

  // A frame end with the outcome of one of the cases of the recovery
  function automatic request_t make_frame(int handle);
    request_t rq = '{default: 0};
    int       r = $urandom_range(0, 99);
    rq.op      = OP_COUNT;
    rq.handle  = handle;
    rq.time_ns = now_ns;
    rq.length  = ($urandom_range(0, 9) == 0) ? 9216 : $urandom_range(64, 1522);
    if (r < 15) begin
      // only counted, not analyzed
    end else if (r < 60) begin
      rq.passed = 1'b1;
      rq.lost   = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 255) : 0;
      rq.reset  = ($urandom_range(0, 15) == 0);
    end else if (r < 75) begin
      rq.passed       = 1'b1;
      rq.out_of_order = 1'b1;
    end else if (r < 92) begin
      rq.duplicate = 1'b1;
    end else begin
      rq.rogue = 1'b1;
    end
    return rq;
  endfunction

  function automatic request_t make_command(int handle);
    request_t rq = '{default: 0};
    int       r = $urandom_range(0, 99);
    rq.handle = handle;
    rq.op     = (r < 65) ? OP_READ : (r < 85) ? OP_CLEAR : OP_KEEP;
    rq.snap   = (rq.op == OP_READ) && $urandom_range(0, 1);
    return rq;
  endfunction

  // Drives one cycle's batch: frame ends in slot order, then the command
  task automatic offer(request_t frames[$], bit with_cmd, request_t cmd);
    int       claim = frames.size() + (with_cmd ? 1 : 0);
    delayed_t entry;
    int       slots[$];
    int       slot;

    s_claim = '0;
    if (claim == 0) return;
    if (claim > int'(m_room)) begin
      // Overload: the frame ends pass uncounted, and the command waits
      stat_dropped += frames.size();
      return;
    end

    s_claim     = claim[`ISL_FRER_CQ_CLAIM_W-1:0];
    entry.due   = cycle + delay;
    entry.valid = '0;
    entry.data  = '0;

    // Slots need not be contiguous, but keep the order of the frame ends
    for (int j = 0; j < N - 1; j++) slots.push_back(j);
    slots.shuffle();
    while (slots.size() > frames.size()) void'(slots.pop_back());
    slots.sort();

    for (int i = 0; i < frames.size(); i++) begin
      slot = slots[i];
      entry.valid[slot] = 1'b1;
      entry.data[slot*QW+:QW] = pack(frames[i]);
      if (frames[i].handle == last_handle) stat_back_to_back++;
      last_handle = frames[i].handle;
      void'(model_apply(frames[i]));
      stat_frames++;
    end
    for (int i = 1; i < frames.size(); i++) begin
      if (frames[i].handle == frames[i-1].handle) stat_same_batch++;
    end
    if (with_cmd) begin
      read_t res = model_apply(cmd);
      entry.valid[N-1] = 1'b1;
      entry.data[(N-1)*QW+:QW] = pack(cmd);
      if (cmd.op == OP_READ) reads_due.push_back(res);
      if (cmd.op == OP_CLEAR) stat_clears++;
      last_handle = cmd.handle;
      busy = 1'b1;
      cmd_pending = 1'b0;
    end
    delay_line.push_back(entry);
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  // Everything is sampled and driven at the falling edge.
  task automatic step();
    @(negedge clk);
    cycle++;

    // Results of the last rising edge
    if (m_read_valid) begin
      if (reads_due.size() == 0) begin
        errors++;
        $error("READ result with no READ outstanding");
      end else begin
        read_t exp = reads_due.pop_front();
        expect_eq(m_read_updated, exp.updated, $sformatf("stream %0d UPDATED", exp.handle));
        for (int k = 0; k < K; k++) begin
          expect_eq(m_read_counters[k*CW+:CW], exp.view[k],
                    $sformatf("stream %0d counter %0d", exp.handle, k));
        end
        stat_reads++;
      end
    end
    if (m_done) begin
      if (!busy) begin
        errors++;
        $error("DONE with no command outstanding");
      end
      busy = 1'b0;
    end
    if (m_wb_used >= `ISL_FRER_CWB_DEPTH - 3) stat_wb_high++;
    if (m_queue_used >= DEPTH - 6) stat_queue_high++;

    // Requests that leave C2 in this cycle
    s_rq_valid = '0;
    s_rq_data  = '0;
    if (delay_line.size() > 0 && delay_line[0].due == cycle) begin
      s_rq_valid = delay_line[0].valid;
      s_rq_data  = delay_line[0].data;
      void'(delay_line.pop_front());
    end
    s_claim    = '0;
    snap_valid = 1'b0;
  endtask

  // One cycle of random traffic
  task automatic traffic_cycle();
    request_t frames[$];
    int       count;

    step();
    count = ($urandom_range(0, 99) < rate) ? $urandom_range(1, 5) : 0;
    if (count > 0) now_ns += $urandom_range(0, 30);
    for (int i = 0; i < count; i++) begin
      frames.push_back(make_frame(pick_handle()));
      // Replicas of one frame end often arrive in one batch
      if (i > 0 && $urandom_range(0, 2) == 0) frames[i].handle = frames[i-1].handle;
    end
    if (!cmd_pending && !busy && $urandom_range(0, 29) == 0) begin
      cmd_next = make_command(pick_handle());
      cmd_pending = 1'b1;
    end
    offer(frames, cmd_pending && !busy, cmd_next);

    // A key ahead of every frame end so far replaces a key not yet reached
    if ($urandom_range(0, 149) == 0 && (!key_valid || key > now_ns)) begin
      key        = now_ns + $urandom_range(1, 600);
      key_valid  = 1'b1;
      snap_valid = 1'b1;
      snap_key   = key;
      stat_keys++;
    end
  endtask

  // Waits until every claimed request has passed the pipeline
  task automatic settle();
    int quiet = 0;
    while (quiet < 6) begin
      step();
      quiet = (m_room == DEPTH && !busy && delay_line.size() == 0) ? quiet + 1 : 0;
    end
  endtask

  // A key armed while nothing is in flight, behind, at or ahead of the time
  task automatic quiet_key();
    int r = $urandom_range(0, 2);
    settle();
    step();
    key = (r == 0) ? now_ns - $urandom_range(0, 200) : (r == 1) ? now_ns : now_ns + 50;
    key_valid  = 1'b1;
    snap_valid = 1'b1;
    snap_key   = key;
    stat_keys++;
  endtask

  task automatic command(request_t cmd);
    request_t none[$];
    do step(); while (busy || m_room == 0);
    offer(none, 1'b1, cmd);
  endtask

  task automatic run(int cycles);
    for (int c = 0; c < cycles; c++) begin
      traffic_cycle();
      if ($urandom_range(0, 599) == 0) quiet_key();
    end
  endtask

  // Batches of five beyond the rate the pipeline sustains, of one stream or of
  // spread streams. Issues are counted from the room, which each issue
  // raises by one.
  task automatic saturate(int cycles, bit one_stream, real expected);
    request_t        frames[$];
    int              claims = 0;
    int              room_start;
    real             rate_seen;
    string           what;

    settle();
    for (int c = 0; c < cycles + 100; c++) begin
      if (c == 100) begin
        room_start = m_room;
        claims = 0;
      end
      step();
      frames.delete();
      now_ns += 3;
      for (int i = 0; i < 5; i++) begin
        frames.push_back(make_frame(one_stream ? hot[2] : $urandom_range(0, STREAMS - 1)));
      end
      if (5 <= int'(m_room)) claims += 5;
      offer(frames, 1'b0, cmd_next);
    end
    step();
    rate_seen = real'(int'(m_room) - room_start + claims) / real'(cycles);
    what = one_stream ? "one stream" : "spread streams";
    $display("MEASURE: %s, %0.3f requests issued a cycle", what, rate_seen);
    checks++;
    if (rate_seen < expected) begin
      errors++;
      $error("%0.3f requests a cycle, below %0.3f", rate_seen, expected);
    end
    settle();
  endtask

  // Four ports of 64-octet frames: four frame ends of different streams in
  // one cycle every 10.5 cycles, and a READ every 37 cycles. No batch may be
  // refused for lack of room.
  task automatic line_rate(int cycles);
    request_t frames[$];
    int       dropped = stat_dropped;
    int       queue_peak = 0;
    int       wb_peak = 0;
    longint unsigned next_batch = cycle + 1;
    longint unsigned next_read = cycle + 1;

    settle();
    for (int c = 0; c < cycles; c++) begin
      step();
      if (int'(m_queue_used) > queue_peak) queue_peak = m_queue_used;
      if (int'(m_wb_used) > wb_peak) wb_peak = m_wb_used;
      frames.delete();
      if (cycle >= next_batch) begin
        now_ns += 27;
        for (int i = 0; i < 4; i++) begin
          frames.push_back(make_frame($urandom_range(0, STREAMS - 1)));
          frames[i].length = 64;
        end
        next_batch += (c % 2 == 0) ? 10 : 11;
      end
      if (cycle >= next_read && !cmd_pending) begin
        cmd_next = '{op: OP_READ, handle: $urandom_range(0, STREAMS - 1), default: 0};
        cmd_pending = 1'b1;
        next_read += 37;
      end
      offer(frames, cmd_pending && !busy, cmd_next);
    end
    settle();
    expect_eq(stat_dropped - dropped, 0, "frame ends refused at line rate");
    $display("MEASURE: line rate, peak request queue %0d, peak write-back buffer %0d", queue_peak,
             wb_peak);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  // Updates of one stream spaced 1 to 6 cycles apart, and commands behind
  // frame ends of the same stream in one batch
  task automatic directed();
    request_t frames[$];
    request_t none[$];
    request_t cmd;
    int       handle = 77;

    for (int spacing = 1; spacing <= 6; spacing++) begin
      for (int n = 0; n < 4; n++) begin
        step();
        now_ns += 5;
        frames = '{make_frame(handle)};
        offer(frames, 1'b0, cmd);
        repeat (spacing - 1) step();
      end
      settle();
      command('{op: OP_READ, handle: handle, default: 0});
      settle();
    end

    // CLEAR behind frame ends of its stream in one batch, then a frame end
    step();
    now_ns += 5;
    frames = '{make_frame(handle), make_frame(handle), make_frame(handle)};
    cmd = '{op: OP_CLEAR, handle: handle, default: 0};
    offer(frames, 1'b1, cmd);
    step();
    frames = '{make_frame(handle)};
    offer(frames, 1'b0, cmd);
    settle();
    command('{op: OP_READ, handle: handle, default: 0});
    settle();

    // READ behind five frame ends of its stream in one batch
    step();
    now_ns += 5;
    frames = '{make_frame(handle), make_frame(handle), make_frame(handle), make_frame(handle),
               make_frame(handle)};
    cmd = '{op: OP_READ, handle: handle, default: 0};
    offer(frames, 1'b1, cmd);
    settle();

    // A key crossed by back-to-back updates, then read through the snapshot
    step();
    key = now_ns + 10;
    key_valid  = 1'b1;
    snap_valid = 1'b1;
    snap_key   = key;
    stat_keys++;
    for (int n = 0; n < 6; n++) begin
      step();
      now_ns += 4;
      frames = '{make_frame(handle), make_frame(handle + 1)};
      offer(frames, 1'b0, cmd);
    end
    settle();
    command('{op: OP_READ, handle: handle, snap: 1'b1, default: 0});
    command('{op: OP_READ, handle: handle + 1, snap: 1'b1, default: 0});
    command('{op: OP_READ, handle: handle, snap: 1'b0, default: 0});
    settle();
  endtask

  // A key pulse one cycle before a frame end's stage C applies to it, and a
  // pulse in the cycle of its stage C does not. The cycles from a claim to
  // DONE of a lone command give the stage C cycle of a lone request.
  task automatic key_boundary();
    request_t        none[$];
    request_t        frames[$];
    request_t        cmd;
    read_t           exp;
    int              handle = hot[3];
    int              latency;
    longint unsigned start;
    longint unsigned frame_ns;

    for (int late = 0; late < 2; late++) begin
      settle();
      command('{op: OP_CLEAR, handle: handle, default: 0});
      settle();

      // One passed frame, then a key far ahead
      step();
      now_ns += 100;
      frames = '{make_frame(handle)};
      frames[0] = '{op: OP_COUNT, handle: handle, time_ns: now_ns, length: 64, passed: 1'b1,
                    default: 0};
      offer(frames, 1'b0, cmd);
      settle();
      step();
      key        = now_ns + 1_000_000;
      key_valid  = 1'b1;
      snap_valid = 1'b1;
      snap_key   = key;
      settle();

      // Stage C of a lone request
      step();
      start = cycle;
      offer(none, 1'b1, '{op: OP_KEEP, handle: handle, default: 0});
      do step(); while (busy);
      latency = int'(cycle - start);
      settle();

      // A frame end whose time reaches the new key
      step();
      start = cycle;
      now_ns += 10;
      frame_ns = now_ns;
      frames[0] = '{op: OP_COUNT, handle: handle, time_ns: frame_ns, length: 64, passed: 1'b1,
                    default: 0};
      offer(frames, 1'b0, cmd);
      while (cycle < start + latency - 2 + late) step();
      key        = frame_ns;
      snap_valid = 1'b1;
      snap_key   = key;
      settle();

      // The snapshot view holds the first frame's counts only when copied
      exp.handle  = handle;
      exp.updated = frame_ns;
      for (int k = 0; k < K; k++) exp.view[k] = 0;
      if (late == 0) begin
        exp.view[0] = 1;
        exp.view[6] = 1;
        exp.view[7] = 64;
      end
      do step(); while (busy || m_room == 0);
      offer(none, 1'b1, '{op: OP_READ, handle: handle, snap: 1'b1, default: 0});
      reads_due[reads_due.size()-1] = exp;
      settle();

      // The model took the frame end with the old key, so the stream starts
      // again from a CLEAR.
      command('{op: OP_CLEAR, handle: handle, default: 0});
      settle();
    end
  endtask

  // Reads every stream, live and through the snapshot
  task automatic read_all();
    for (int h = 0; h < STREAMS; h++) begin
      command('{op: OP_READ, handle: h, default: 0});
      if (rows.exists(h)) command('{op: OP_READ, handle: h, snap: 1'b1, default: 0});
    end
    settle();
  endtask

  // Reset and the clearing walk
  task automatic reset_and_walk();
    int walk_cycles = 1;
    @(negedge clk);
    rst_n = 1'b0;
    s_rq_valid = '0;
    s_claim = '0;
    snap_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    delay_line.delete();
    reads_due.delete();
    busy = 1'b0;
    cmd_pending = 1'b0;
    last_handle = -1;
    expect_eq(m_room, DEPTH, "room in reset");
    expect_eq(m_init, 1, "walk flag in reset");
    expect_eq(m_key_valid, 0, "key in reset");
    expect_eq(m_done, 0, "DONE in reset");
    expect_eq(m_read_valid, 0, "READ result in reset");
    expect_eq(m_queue_used, 0, "queue occupancy in reset");
    expect_eq(m_wb_used, 0, "write-back buffer occupancy in reset");
    while (1) begin
      @(negedge clk);
      if (!m_init) break;
      walk_cycles++;
      if (m_room != DEPTH || m_queue_used != 0) begin
        errors++;
        $error("requests during the walk");
      end
    end
    expect_eq(walk_cycles, WALK, "walk cycles");

    // Requests in the first cycle after the walk
    offer('{make_frame(hot[0]), make_frame(hot[0]), make_frame(hot[1])}, 1'b1,
          '{op: OP_READ, handle: hot[0], default: 0});
  endtask

  // A request that never completes would hold settle() forever
  initial begin
    #(2.56ns * 400000);
    $fatal(1, "time-out after 400,000 cycles");
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rst_n = 1'b0;
    s_rq_valid = '0;
    s_rq_data = '0;
    s_claim = '0;
    snap_valid = 1'b0;
    snap_key = '0;
    cycle = 0;
    now_ns = 64'd5_000_000;
    delay = $urandom_range(1, 6);
    for (int i = 0; i < 4; i++) hot[i] = $urandom_range(0, STREAMS - 8);
    $display("INFO: %0d cycles from the claim to the requests", delay);
    repeat (4) @(negedge clk);
    reset_and_walk();

    directed();
    line_rate(20000);
    saturate(2000, 1'b0, 0.49);
    saturate(2000, 1'b1, 0.99);

    // Hot streams, several streams, every stream, then a mix, each light and
    // then past the rate the pipeline sustains
    for (profile = 0; profile < 4; profile++) begin
      rate = 40;
      run(3000);
      rate = 95;
      run(3000);
    end

    // Reset in mid-traffic, with requests claimed, queued and in the stages
    profile = 3;
    rate = 95;
    run(500);
    reset_and_walk();
    run(2000);
    profile = 2;
    run(2000);

    settle();
    key_boundary();
    read_all();
    settle();
    expect_eq(m_queue_used, 0, "queue empty at the end");
    repeat (`ISL_FRER_CWB_DEPTH) step();
    expect_eq(m_wb_used, 0, "write-back buffer drained at the end");

    $display("INFO: frame ends %0d, dropped for lack of room %0d, back to back %0d, same batch %0d",
             stat_frames, stat_dropped, stat_back_to_back, stat_same_batch);
    $display("INFO: READ results %0d, CLEARs %0d, keys %0d, snapshot copies %0d", stat_reads,
             stat_clears, stat_keys, stat_copies);
    $display("INFO: cycles with the write-back buffer holding issues back %0d, queue nearly full %0d",
             stat_wb_high, stat_queue_high);
    $display("RESULT: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 50000 && stat_dropped > 0 && stat_back_to_back > 1000 &&
        stat_copies > 50 && stat_clears > 10 && stat_wb_high > 0 && stat_queue_high > 0 &&
        stat_same_batch > 100)
      $display("TEST PASSED");
    $finish;
  end

endmodule
