// =============================================================================
// tb.sv : record lane and packer, trigger notices against port bounds
// =============================================================================

`timescale 1ns / 1ps
`include "isl_defs.vh"

module tb;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int P = `ISL_PORTS;
  localparam int TW = `ISL_TIME_W;
  localparam int AW = `ISL_RB_WORD_AW;
  localparam int LW = `ISL_REC_LEN_W;
  localparam int CW = `ISL_LATCOMP_W;
  localparam int RB_WORDS = 4096;
  localparam int REC_WORDS = 13;
  localparam logic [TW-1:0] CYCLE_TIME = {64'd2, 16'h8F5C};
  localparam real CYCLE_NS = 2.56;
  localparam real OCTET_NS = 0.32;

  // Wait bound of the record lane with LATCOMP 0, and the close timer
  localparam real D_REC_NS = 192.0;
  localparam real T_MAX_NS = 2949.12;
  localparam real L_MAX_NS = 80.0;
  localparam int WAIT_SLACK_CYCLES = 12;
  localparam int CLOSE_TIMEOUT = 1000;
  localparam int CLOSE_SLACK_CYCLES = 16;
  localparam real NOTICE_BOUND_NS = D_REC_NS + T_MAX_NS + L_MAX_NS + WAIT_SLACK_CYCLES * CYCLE_NS;
  localparam real CLOSE_BOUND_NS = (CLOSE_TIMEOUT + CLOSE_SLACK_CYCLES) * CYCLE_NS;

  // The notice reaches the packer this long after its event, within D_rec
  localparam real NOTICE_LATENCY_NS = 100.0;
  localparam real IDLE_NS = 15000.0;
  localparam int WATCHDOG_CYCLES = 400000;

  // Builder timing
  localparam real BUSY_AFTER_NS = 30.0;
  localparam real DESC_AFTER_NS = 46.08;

  localparam logic [3:0] T_FRAME = 4'd0;
  localparam logic [3:0] T_STEP = 4'd3;
  localparam logic [3:0] T_TRIGGER = 4'd4;
  localparam logic [3:0] T_PAD = 4'd15;

  // ===========================================================================
  // Clock and time
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TW-1:0] core_time = {64'd100000, 16'd0};
  longint unsigned cycle = 0;

  always #1.28 clk = !clk;

  always @(posedge clk) begin
    core_time <= core_time + CYCLE_TIME;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic logic [TW-1:0] at_ns(input real ns);
    return TW'(longint'(ns * 65536.0));
  endfunction

  function automatic real to_ns(input logic [TW-1:0] t);
    return real'(t) / 65536.0;
  endfunction

  // ===========================================================================
  // Record lane and packer
  // ===========================================================================
  logic [               P-1:0] desc_valid = '0;
  logic [               P-1:0] desc_ready;
  logic [            P*TW-1:0] desc_time = '0;
  logic [            P*AW-1:0] desc_addr = '0;
  logic [            P*LW-1:0] desc_len = '0;
  logic [               P-1:0] wm_busy = '0;
  logic [            P*TW-1:0] wm_time = '0;
  logic [            P*CW-1:0] cfg_latcomp = '0;

  logic                        step_pending = 1'b0;
  logic [              TW-1:0] step_time = '0;
  logic [                 3:0] step_epoch = '0;
  logic [              TW-1:0] step_offset = '0;
  logic                        step_ack;

  logic                        item_valid;
  logic                        item_ready;
  logic [     `ISL_ITEM_W-1:0] item_kind;
  logic [     `ISL_PORT_W-1:0] item_port;
  logic [              TW-1:0] item_time;
  logic [              AW-1:0] item_addr;
  logic [              LW-1:0] item_len;
  logic                        item_late;
  logic [      `ISL_CNT_W-1:0] late_count;
  logic [              TW-1:0] release_point;

  logic                        notice_valid;
  logic [              TW-1:0] notice_time;
  logic                        notice_passed;

  logic [               P-1:0] rd_valid;
  logic [               P-1:0] rd_ready = '1;
  logic [P*`ISL_RB_LINE_AW-1:0] rd_addr;
  logic [               P-1:0] rdata_valid = '0;
  logic [ P*`ISL_RB_LINE_W-1:0] rdata = '0;
  logic [               P-1:0] rel_valid;
  logic [  P*`ISL_REC_LEN_W-1:0] rel_len;

  logic                        trig_valid = 1'b0;
  logic [                 1:0] trig_seq = '0;
  logic [              TW-1:0] trig_event_time = '0;
  logic [              TW-1:0] trig_fire_time = '0;

  logic                        stg_rd_valid = 1'b0;
  logic                        stg_rd_ready;
  logic [                11:0] stg_rd_line = '0;
  logic                        stg_rdata_valid;
  logic [               511:0] stg_rdata;
  logic [                12:0] stg_commit_ptr;
  logic [                12:0] stg_free_ptr = '0;

  logic                        buf_valid;
  logic [                12:0] buf_lines;
  logic [                20:0] buf_bytes;
  logic [                31:0] buf_records;
  logic [                63:0] buf_first;
  logic [                63:0] buf_last;
  logic [                 3:0] buf_flags;
  logic                        dma_buf_done = 1'b0;
  logic [ `ISL_PK_CNT_N*32-1:0] counters;

  isl_event_merger u_merger (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_time    (core_time),
      .cfg_latcomp  (cfg_latcomp),
      .s_desc_valid (desc_valid),
      .s_desc_ready (desc_ready),
      .s_desc_time  (desc_time),
      .s_desc_addr  (desc_addr),
      .s_desc_len   (desc_len),
      .wm_busy      (wm_busy),
      .wm_time      (wm_time),
      .step_pending (step_pending),
      .step_time    (step_time),
      .notice_valid (notice_valid),
      .notice_time  (notice_time),
      .notice_passed(notice_passed),
      .m_item_valid (item_valid),
      .m_item_ready (item_ready),
      .m_item_kind  (item_kind),
      .m_item_port  (item_port),
      .m_item_time  (item_time),
      .m_item_addr  (item_addr),
      .m_item_len   (item_len),
      .m_item_late  (item_late),
      .late_count   (late_count),
      .release_point(release_point)
  );

  isl_capture_packer u_packer (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_time        (core_time),
      .cfg_capture_en   (1'b1),
      .cfg_mode         (2'd0),
      .cfg_close_timeout(32'(CLOSE_TIMEOUT)),
      .cfg_buf_size     (9'd1),
      .s_item_valid     (item_valid),
      .s_item_ready     (item_ready),
      .s_item_kind      (item_kind),
      .s_item_port      (item_port),
      .s_item_time      (item_time),
      .s_item_addr      (item_addr),
      .s_item_len       (item_len),
      .s_item_late      (item_late),
      .m_rd_valid       (rd_valid),
      .m_rd_ready       (rd_ready),
      .m_rd_addr        (rd_addr),
      .s_rd_valid       (rdata_valid),
      .s_rd_data        (rdata),
      .m_rel_valid      (rel_valid),
      .m_rel_len        (rel_len),
      .step_epoch       (step_epoch),
      .step_offset      (step_offset),
      .step_ack         (step_ack),
      .s_trig_valid     (trig_valid),
      .s_trig_seq       (trig_seq),
      .s_trig_event_time(trig_event_time),
      .s_trig_fire_time (trig_fire_time),
      .s_trig_late      (1'b0),
      .s_trig_stop      (1'b0),
      .cfg_post_count   (32'd0),
      .notice_valid     (notice_valid),
      .notice_time      (notice_time),
      .notice_passed    (notice_passed),
      .s_stg_rd_valid   (stg_rd_valid),
      .s_stg_rd_ready   (stg_rd_ready),
      .s_stg_rd_line    (stg_rd_line),
      .m_stg_rd_valid   (stg_rdata_valid),
      .m_stg_rd_data    (stg_rdata),
      .stg_commit_ptr   (stg_commit_ptr),
      .stg_free_ptr     (stg_free_ptr),
      .m_buf_valid      (buf_valid),
      .m_buf_ready      (1'b1),
      .m_buf_lines      (buf_lines),
      .m_buf_bytes      (buf_bytes),
      .m_buf_records    (buf_records),
      .m_buf_first      (buf_first),
      .m_buf_last       (buf_last),
      .m_buf_flags      (buf_flags),
      .dma_running      (1'b1),
      .dma_buf_done     (dma_buf_done),
      .dma_error        (1'b0),
      .buf_open         (),
      .counters         (counters)
  );

  // ===========================================================================
  // Check bookkeeping
  // ===========================================================================
  int checks = 0;
  int errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // ===========================================================================
  // Ports as their record builders drive them
  // ===========================================================================
  // A frame raises the port's watermark with its first-octet time shortly
  // after its start and hands its descriptor over after its last octet. A
  // descriptor that breaks the port's bound comes with no watermark.
  typedef struct {
    logic [TW-1:0] start;
    logic [TW-1:0] busy_at;
    logic [TW-1:0] desc_at;
    bit            breaks_bound;
    int unsigned   id;
  } frame_t;

  frame_t frame_q[P][$];
  logic [63:0] rb_mem[P][RB_WORDS];
  int unsigned rb_wr[P] = '{default: 0};
  int unsigned next_id = 1;

  function automatic int unsigned frame(input int port, input logic [TW-1:0] start, input int octets);
    frame_t f;
    f.start = start;
    f.busy_at = start + at_ns(BUSY_AFTER_NS);
    f.desc_at = start + at_ns(octets * OCTET_NS + DESC_AFTER_NS);
    f.breaks_bound = 0;
    f.id = next_id++;
    frame_q[port].push_back(f);
    return f.id;
  endfunction

  function automatic int unsigned late_record(input int port, input logic [TW-1:0] start);
    frame_t f;
    f.start = start;
    f.busy_at = '0;
    f.desc_at = '0;
    f.breaks_bound = 1;
    f.id = next_id++;
    frame_q[port].push_back(f);
    return f.id;
  endfunction

  for (genvar gp = 0; gp < P; gp++) begin : g_port
    always @(posedge clk) begin
      if (!rst_n) begin
        desc_valid[gp] <= 1'b0;
        wm_busy[gp] <= 1'b0;
      end else if (desc_valid[gp]) begin
        if (desc_ready[gp]) begin
          desc_valid[gp] <= 1'b0;
          wm_busy[gp] <= 1'b0;
          void'(frame_q[gp].pop_front());
        end
      end else if (frame_q[gp].size() != 0) begin
        frame_t f;
        f = frame_q[gp][0];
        if (!f.breaks_bound && !wm_busy[gp] && core_time >= f.busy_at) begin
          wm_busy[gp] <= 1'b1;
          wm_time[gp*TW+:TW] <= f.start;
        end
        if (core_time >= f.desc_at) begin
          logic [63:0] w0;
          w0 = '0;
          w0[15:0] = 16'(REC_WORDS * 8);
          w0[19:16] = T_FRAME;
          w0[21:20] = 2'(gp);
          w0[63:48] = f.start[15:0];
          for (int k = 0; k < REC_WORDS; k++) begin
            rb_mem[gp][(rb_wr[gp]+k)%RB_WORDS] =
                (k == 0) ? w0 : (k == 1) ? f.start[79:16] : {32'(f.id), 32'(k)};
          end
          desc_valid[gp] <= 1'b1;
          desc_time[gp*TW+:TW] <= f.start;
          desc_addr[gp*AW+:AW] <= AW'(rb_wr[gp]);
          desc_len[gp*LW+:LW] <= LW'(REC_WORDS);
          rb_wr[gp] = (rb_wr[gp] + REC_WORDS) % RB_WORDS;
        end
      end
    end

    // record buffer reads return two cycles later, in order
    logic [`ISL_RB_LINE_AW-1:0] line_d1;
    logic [`ISL_RB_LINE_AW-1:0] line_d2;
    logic valid_d1 = 1'b0;
    always @(posedge clk) begin
      valid_d1 <= rd_valid[gp] && rd_ready[gp];
      line_d1 <= rd_addr[gp*`ISL_RB_LINE_AW+:`ISL_RB_LINE_AW];
      rdata_valid[gp] <= valid_d1;
      for (int w = 0; w < 8; w++) rdata[gp*512+w*64+:64] <= rb_mem[gp][line_d1*8+w];
    end
  end

  // ===========================================================================
  // DMA: reads committed lines, splits closed buffers into records
  // ===========================================================================
  typedef struct {
    logic [3:0]  kind;
    logic [1:0]  port;
    logic [3:0]  epoch;
    bit          late;
    logic [TW-1:0] t;
    logic [63:0] word2;
    logic [63:0] word3;
    int unsigned id;
    real         closed_ns;
  } ring_rec_t;

  typedef struct {
    int unsigned lines;
    real         at_ns;
  } close_t;

  ring_rec_t ring[$];
  close_t close_q[$];
  logic [63:0] line_q[$][8];
  longint unsigned commit_abs = 0;
  longint unsigned free_abs = 0;
  longint unsigned next_rd = 0;
  logic [12:0] commit_prev = '0;
  int unsigned done_due = 0;

  function automatic void split_buffer(input int unsigned lines, input real closed_ns);
    logic [63:0] words[$];
    int w;
    for (int l = 0; l < lines; l++) begin
      for (int k = 0; k < 8; k++) words.push_back(line_q[0][k]);
      line_q.pop_front();
    end
    w = 0;
    while (w < words.size()) begin
      ring_rec_t r;
      int len;
      len = words[w][15:0] / 8;
      if (len == 0) begin
        check(0, $sformatf("record of length 0 at word %0d of a buffer", w));
        break;
      end
      if (words[w][19:16] != T_PAD) begin
        r.kind = words[w][19:16];
        r.port = words[w][21:20];
        r.epoch = words[w][25:22];
        r.late = words[w][26];
        r.t = {words[w+1], words[w][63:48]};
        r.word2 = words[w+2];
        r.word3 = words[w+3];
        r.id = (r.kind == T_FRAME) ? words[w+2][63:32] : 0;
        r.closed_ns = closed_ns;
        ring.push_back(r);
      end
      w += len;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      commit_abs = commit_abs + 13'(stg_commit_ptr - commit_prev);
      commit_prev = stg_commit_ptr;
      if (stg_rd_valid && stg_rd_ready) next_rd++;
      if (stg_rdata_valid) begin
        logic [63:0] l[8];
        for (int k = 0; k < 8; k++) l[k] = stg_rdata[k*64+:64];
        line_q.push_back(l);
      end
      if (buf_valid) close_q.push_back('{buf_lines, to_ns(core_time)});
      dma_buf_done <= 1'b0;
      if (close_q.size() != 0 && line_q.size() >= close_q[0].lines) begin
        split_buffer(close_q[0].lines, close_q[0].at_ns);
        free_abs += close_q[0].lines;
        void'(close_q.pop_front());
        dma_buf_done <= 1'b1;
      end
      stg_free_ptr <= 13'(free_abs);
      if (!(stg_rd_valid && !stg_rd_ready)) begin
        stg_rd_valid <= (next_rd < commit_abs);
        stg_rd_line  <= 12'(next_rd);
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  task automatic wait_ns(input real ns);
    logic [TW-1:0] limit;
    limit = core_time + at_ns(ns);
    while (core_time < limit) @(posedge clk);
  endtask

  task automatic wait_until(input logic [TW-1:0] t);
    while (core_time < t) @(posedge clk);
  endtask

  // One notice, presented once its event is NOTICE_LATENCY_NS old
  task automatic notice(input int seq, input logic [TW-1:0] t, input int delay_ns);
    wait_until(t + at_ns(NOTICE_LATENCY_NS));
    #0.1;
    trig_valid = 1'b1;
    trig_seq = 2'(seq);
    trig_event_time = t;
    trig_fire_time = t + {32'd0, 32'(delay_ns), 16'd0};
    @(posedge clk);
    #0.1;
    trig_valid = 1'b0;
  endtask

  // The pending step at an instant, with the offset kept, so linear time
  // stays monotonic time
  task automatic step_at(input logic [TW-1:0] instant);
    step_time = instant;
    step_epoch = step_epoch + 1'b1;
    step_pending = 1'b1;
    @(posedge clk);
    while (!step_ack) @(posedge clk);
    #0.1;
    step_pending = 1'b0;
  endtask

  function automatic int find_trigger(input logic [TW-1:0] t);
    foreach (ring[k]) if (ring[k].kind == T_TRIGGER && ring[k].t == t) return k;
    return -1;
  endfunction

  function automatic int find_frame(input int unsigned id);
    foreach (ring[k]) if (ring[k].kind == T_FRAME && ring[k].id == id) return k;
    return -1;
  endfunction

  // The TRIGGER record of a notice: its words, and its close within the
  // lane's wait and the close timer after its event
  function automatic int check_trigger(input string what, input int seq, input logic [TW-1:0] t,
                                       input int delay_ns, input logic [3:0] epoch);
    int k;
    k = find_trigger(t);
    check(k >= 0, $sformatf("%s: no TRIGGER record of the event at %.2f ns in the ring", what, to_ns(t)));
    if (k < 0) return k;
    check(ring[k].port == 2'(seq) && !ring[k].late && ring[k].epoch == epoch,
          $sformatf("%s: TRIGGER PORT %0d LATE %0d EPOCH %0d", what, ring[k].port, ring[k].late, ring[k].epoch));
    check(ring[k].word2 == t[79:16] + 64'(delay_ns) && ring[k].word3[31:16] == t[15:0]
          && ring[k].word3[63:32] == 32'(delay_ns) && ring[k].word3[7:4] == epoch && ring[k].word3[1:0] == 2'b00,
          $sformatf("%s: TRIGGER words 2 and 3 %h %h", what, ring[k].word2, ring[k].word3));
    check(ring[k].closed_ns <= to_ns(t) + NOTICE_BOUND_NS + CLOSE_BOUND_NS,
          $sformatf("%s: TRIGGER record closed %.2f ns after its event, bound %.2f ns", what,
                    ring[k].closed_ns - to_ns(t), NOTICE_BOUND_NS + CLOSE_BOUND_NS));
    $display("INFO %s: TRIGGER record closed %.2f ns after its event", what, ring[k].closed_ns - to_ns(t));
    return k;
  endfunction

  function automatic void check_order(input string what);
    for (int k = 1; k < ring.size(); k++) begin
      check(ring[k].t >= ring[k-1].t, $sformatf("%s: ring time %.4f ns after %.4f ns at record %0d", what,
                                                 to_ns(ring[k].t), to_ns(ring[k-1].t), k));
    end
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    logic [TW-1:0] t;
    logic [TW-1:0] start;
    int unsigned ids[$];
    int unsigned long_id;
    int unsigned after_id;
    int unsigned late_id;
    int k;
    int j;

    $display("INFO record lane and packer with trigger notices");
    repeat (10) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    wait_ns(2000.0);

    // Every port idle after a few frames
    start = core_time;
    for (int p = 0; p < P; p++) begin
      for (int n = 0; n < 3; n++) ids.push_back(frame(p, start + at_ns(40.0 * p + 300.0 * n), 200));
    end
    wait_ns(3000.0);
    t = core_time - at_ns(20.0);
    notice(0, t, 100);
    wait_ns(IDLE_NS);
    k = check_trigger("idle ports", 0, t, 100, 4'd0);
    foreach (ids[n]) check(find_frame(ids[n]) >= 0 && (k < 0 || find_frame(ids[n]) < k),
                           $sformatf("idle ports: frame %0d missing or after the TRIGGER record", ids[n]));
    after_id = frame(2, core_time, 64);
    wait_ns(4000.0);
    j = find_frame(after_id);
    check(j >= 0 && j > k, "idle ports: the later frame is missing or ahead of the TRIGGER record");

    // A long mPacket that started before the event holds the notice until its
    // record, and one that starts after the event follows the notice
    start = core_time + at_ns(20.0);
    long_id = frame(1, start, 9000);
    t = start + at_ns(500.0);
    after_id = frame(3, t + at_ns(50.0), 64);
    notice(1, t, 250);
    wait_ns(IDLE_NS);
    k = check_trigger("long mPacket before the event", 1, t, 250, 4'd0);
    check(find_frame(long_id) >= 0 && find_frame(long_id) < k,
          "long mPacket before the event: its record is missing or after the TRIGGER record");
    check(find_frame(after_id) > k, "long mPacket before the event: a later record ahead of the TRIGGER record");

    // A long mPacket that started after the event does not hold the notice
    t = core_time;
    long_id = frame(2, t + at_ns(30.0), 9000);
    notice(2, t, 120);
    wait_ns(IDLE_NS);
    k = check_trigger("long mPacket after the event", 2, t, 120, 4'd0);
    check(find_frame(long_id) > k, "long mPacket after the event: its record is ahead of the TRIGGER record");

    // A descriptor that breaks its port's bound after the notice has passed
    // is late and raised to the notice's time
    t = core_time - at_ns(10.0);
    notice(3, t, 100);
    wait_ns(1000.0);
    late_id = late_record(3, t - at_ns(40.0));
    wait_ns(IDLE_NS);
    k = check_trigger("record below the passed notice", 3, t, 100, 4'd0);
    j = find_frame(late_id);
    check(j > k && ring[j].late && ring[j].t == t,
          "record below the passed notice: not after the TRIGGER record, late and at its time");
    check(late_count == 1, $sformatf("record below the passed notice: late count %0d", late_count));

    // A step at the event time goes ahead of the TRIGGER record
    t = core_time + at_ns(300.0);
    fork
      step_at(t);
      notice(0, t, 100);
    join
    wait_ns(IDLE_NS);
    k = check_trigger("step at the event time", 0, t, 100, 4'd1);
    j = -1;
    foreach (ring[n]) if (ring[n].kind == T_STEP && ring[n].t == t) j = n;
    check(j >= 0 && j < k, "step at the event time: its marker is missing or after the TRIGGER record");

    check_order("whole ring");
    $display("RESULT checks %0d, mismatches %0d, records in the ring %0d", checks, errors, ring.size());
    if (errors != 0) $fatal(1, "TEST FAILED with %0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
