// =============================================================================
// tb.sv : line-rate short frames among long express frames
// =============================================================================

`timescale 1ns / 1fs

module tb;

  `include "isl_integ_regs.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int P = 4;
  localparam real CORE_PERIOD = 2.56;
  localparam int SNAP = 128;
  localparam int MAX_LEN = 9216;
  localparam int CMPL_SIZE = 1024;
  localparam longint CMPL_BASE = 64'h0000_0008_0000_0000;
  localparam longint BUF_BASE = 64'h0000_0010_0000_0000;
  localparam int PHASE_WORDS = 16000;
  localparam int RESPONSE_CYCLES = 781;
  localparam int MIN_FRAMES = 2000;
  localparam real WATCHDOG_NS = 1_500_000.0;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================
  logic core_clk = 1'b0;
  logic core_rst_n = 1'b0;
  logic [P-1:0] rx_clk = '0;
  logic [P-1:0] rx_rst_n = '0;
  real ppm[P];
  real clock_phase[P];
  bit clocks_set = 0;

  initial forever #(CORE_PERIOD / 2.0) core_clk = !core_clk;

  for (genvar gp = 0; gp < P; gp++) begin : g_clk
    initial begin
      real half;
      real start;
      longint edge_count;
      wait (clocks_set);
      half = CORE_PERIOD / (1.0 + ppm[gp] * 1.0e-6) / 2.0;
      start = $realtime + clock_phase[gp];
      edge_count = 0;
      #(clock_phase[gp]);
      forever begin
        rx_clk[gp] = !rx_clk[gp];
        edge_count++;
        #(start + edge_count * half - $realtime);
      end
    end
  end

  `include "isl_integ_bench.svh"

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  typedef struct {
    int port;
    int len;
    int phase;
    int seen;
  } frame_t;

  frame_t frames[$];
  int frame_records = 0;
  int bld_markers = 0;
  int pk_markers = 0;
  longint bld_marker_records = 0;
  real last_ring_time = -1.0e30;

  // ===========================================================================
  // Frame content
  // ===========================================================================
  function automatic bit [7:0] data_octet(int gidx, int i);
    case (i)
      0: return 8'h02;
      1: return 8'(frames[gidx].port);
      2: return gidx[7:0];
      3: return gidx[15:8];
      4: return gidx[23:16];
      5: return gidx[31:24];
      default: return payload_octet(gidx, i);
    endcase
  endfunction

  // ===========================================================================
  // 25GMII drivers
  // ===========================================================================
  // Queue entry: [7:0] octet, [8] control
  typedef bit [8:0] octet_t;
  octet_t octq[P][$];

  // An express frame with its 12-octet gap, padded so that the next /S/
  // lands on lane 0 or 4. Returns the octets it takes on the wire.
  function automatic int push_frame(input int port, input int len, input int phase);
    frame_t f;
    int g;
    int span;
    bit [31:0] crc;
    f = '{port: port, len: len, phase: phase, seen: 0};
    frames.push_back(f);
    g   = frames.size() - 1;
    crc = 32'hFFFF_FFFF;
    octq[port].push_back({1'b1, CH_START});
    for (int i = 0; i < 6; i++) octq[port].push_back({1'b0, 8'h55});
    octq[port].push_back({1'b0, 8'hD5});
    for (int i = 0; i < len - 4; i++) begin
      bit [7:0] d = data_octet(g, i);
      crc = crc32_next(crc, d);
      octq[port].push_back({1'b0, d});
    end
    crc = ~crc;
    for (int i = 0; i < 4; i++) octq[port].push_back({1'b0, crc[8*i+:8]});
    octq[port].push_back({1'b1, CH_TERM});
    span = 8 + len + 12;
    span += (4 - span % 4) % 4;
    for (int i = 8 + len + 1; i < span; i++) octq[port].push_back({1'b1, CH_IDLE});
    return span;
  endfunction

  for (genvar gp = 0; gp < P; gp++) begin : g_drv
    always @(posedge rx_clk[gp]) begin
      bit [63:0] d;
      bit [ 7:0] c;
      for (int l = 0; l < 8; l++) begin
        if (octq[gp].size() > 0) begin
          automatic octet_t o = octq[gp].pop_front();
          d[8*l+:8] = o[7:0];
          c[l] = o[8];
        end else begin
          d[8*l+:8] = CH_IDLE;
          c[l] = 1'b1;
        end
      end
      port_data[gp] <= d;
      port_ctrl[gp] <= c;
    end
  end

  function automatic int queued_octets();
    int n = 0;
    for (int p = 0; p < P; p++) n += octq[p].size();
    return n;
  endfunction

  // ===========================================================================
  // AXI4 write slave with host memory
  // ===========================================================================
  // Ideal: every beat taken at once, responses one cycle after the last beat.
  // Otherwise 80% of beats taken and every response 2 us after the last beat.
  bit ideal_slave = 1;
  longint core_cycle = 0;

  typedef struct {
    bit [1:0] id;
    longint   addr;
    int       beats;
  } aw_t;
  typedef struct {
    bit [1:0] id;
    longint   due;
  } b_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
  } w_t;

  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  int w_beat = 0;
  int axi_beats = 0;

  always @(posedge core_clk) begin
    core_cycle <= core_cycle + 1;
    if (m_axi_awvalid && m_axi_awready) begin
      aw_t a;
      a.id = m_axi_awid;
      a.addr = m_axi_awaddr;
      a.beats = int'(m_axi_awlen) + 1;
      aw_q.push_back(a);
    end
    if (m_axi_wvalid && m_axi_wready) begin
      w_t w;
      w.data = m_axi_wdata;
      w.strb = m_axi_wstrb;
      w_q.push_back(w);
      axi_beats++;
    end

    // Beats may come ahead of their address
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      automatic w_t w = w_q.pop_front();
      automatic longint line = (aw_q[0].addr >> 6) + w_beat;
      automatic bit [511:0] old = mem.exists(line) ? mem[line] : '0;
      for (int b = 0; b < 64; b++) if (w.strb[b]) old[8*b+:8] = w.data[8*b+:8];
      mem[line] = old;
      w_beat++;
      if (w_beat == aw_q[0].beats) begin
        b_t b;
        b.id  = aw_q[0].id;
        b.due = core_cycle + (ideal_slave ? 1 : RESPONSE_CYCLES);
        b_q.push_back(b);
        void'(aw_q.pop_front());
        w_beat = 0;
      end
    end

    if (m_axi_bvalid && m_axi_bready) begin
      void'(b_q.pop_front());
      m_axi_bvalid <= 1'b0;
    end else if (!m_axi_bvalid && b_q.size() > 0 && b_q[0].due <= core_cycle) begin
      m_axi_bvalid <= 1'b1;
      m_axi_bid    <= b_q[0].id;
      m_axi_bresp  <= 2'b00;
    end
    m_axi_awready <= core_rst_n && (ideal_slave || axi_range(0, 99) < 80);
    m_axi_wready  <= core_rst_n && (ideal_slave || axi_range(0, 99) < 80);
  end

  // ===========================================================================
  // Host software
  // ===========================================================================
  int cmpl_cons = 0;
  int buffers_done = 0;

  task automatic setup_capture();
    int unsigned v;
    reg_read(REG_ID, v);
    check(v == ID_VALUE, $sformatf("ID reads 0x%08h", v));
    for (int p = 0; p < P; p++) begin
      reg_write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_SNAP_LEN, SNAP);
      reg_write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_MAX_LEN, MAX_LEN);
      reg_write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_CTRL, PORT_ENABLE | PORT_PREEMPT);
    end
    reg_write(REG_APPLY_CMD, APPLY_GO);
    do reg_read(REG_APPLY_STATUS, v); while (v & APPLY_PENDING);

    for (int i = 0; i < CMPL_SIZE * 32 / 64; i++) mem[(CMPL_BASE>>6)+i] = '0;
    reg_write(REG_DMA_BUF_SIZE, 1);
    reg_write(REG_DMA_CMPL_LO, CMPL_BASE[31:0]);
    reg_write(REG_DMA_CMPL_HI, CMPL_BASE[63:32]);
    reg_write(REG_DMA_CMPL_SIZE, CMPL_SIZE);
    for (int i = 0; i < 256; i++) post_descriptor();
    reg_write(REG_DMA_DESC_PROD, 256);
    reg_write(REG_DMA_CTRL, DMA_RUN);
    reg_write(REG_CLOSE_TIMEOUT, 2000);
    reg_write(REG_CAPTURE_CTRL, 1);
  endtask

  task automatic parse_frame_record(input longint at, input bit [63:0] w0, input bit [63:0] w2);
    int port = int'(w0[21:20]);
    int caplen = int'(w0[45:32]);
    int wirelen = int'(w2[13:0]);
    int g;
    bit [7:0] tag[6];
    frame_records++;
    for (int i = 0; i < 6; i++) tag[i] = mem_read8(at + 32 + i);
    g = {tag[5], tag[4], tag[3], tag[2]};
    if (caplen < 6 || tag[0] != 8'h02 || tag[1] != port || g < 0 || g >= frames.size()) begin
      fail($sformatf("record at 0x%0h has no frame tag (caplen %0d)", at, caplen));
      return;
    end
    check(frames[g].port == port, $sformatf("frame %0d sent on port %0d, record says %0d", g,
                                            frames[g].port, port));
    check(frames[g].seen == 0, $sformatf("frame %0d recorded twice", g));
    check(wirelen == frames[g].len && int'(w2[15:14]) == 1 && !w2[28], $sformatf(
          "frame %0d wirelen %0d check %0d, sent %0d octets", g, wirelen, w2[15:14], frames[g].len));
    check(caplen == ((wirelen < SNAP) ? wirelen : SNAP), $sformatf(
          "frame %0d caplen %0d wirelen %0d", g, caplen, wirelen));
    frames[g].seen++;
  endtask

  task automatic parse_buffer(input longint base, input int octets, input int records);
    longint at = base;
    int n = 0;
    while (at < base + octets) begin
      bit [63:0] w0 = mem_read64(at);
      bit [63:0] w1 = mem_read64(at + 8);
      bit [63:0] w2 = mem_read64(at + 16);
      bit [63:0] w3 = mem_read64(at + 24);
      int len = int'(w0[15:0]);
      int kind = int'(w0[19:16]);
      if (len < 8 || len % 8 != 0 || at + len > base + octets) begin
        fail($sformatf("record at 0x%0h has length %0d", at, len));
        return;
      end
      if (kind != 15) begin
        real t = rec_ns(w1, w0[63:48]);
        n++;
        check(t >= last_ring_time, $sformatf(
              "record at 0x%0h time %.3f before previous %.3f", at, t, last_ring_time));
        last_ring_time = t;
      end
      case (kind)
        0: parse_frame_record(at, w0, w2);
        2: begin
          if (w0[31:28] == 0) begin
            bld_markers++;
            bld_marker_records += w2[31:0];
            fail($sformatf(
                 "builder drop marker, port %0d, %0d records from SEQ %0d, last at %.3f ns",
                 w0[21:20], w2[31:0], w3[31:0], rec_ns(w1, w0[63:48])));
          end else begin
            pk_markers++;
            fail($sformatf("packer drop marker, source %0d, %0d records", w0[31:28], w2[31:0]));
          end
        end
        15: ;
        default: fail($sformatf("unexpected record type %0d at 0x%0h", kind, at));
      endcase
      at += len;
    end
    check(n == records, $sformatf(
          "buffer 0x%0h holds %0d records, completion says %0d", base, n, records));
  endtask

  task automatic service_completions();
    int unsigned prod;
    int processed = 0;
    reg_read(REG_DMA_CMPL_PROD, prod);
    while (cmpl_cons != int'(prod % (2 * CMPL_SIZE))) begin
      longint e = CMPL_BASE + 32 * (cmpl_cons % CMPL_SIZE);
      bit [63:0] c0 = mem_read64(e);
      bit [63:0] c3 = mem_read64(e + 24);
      check(c3[31] == (cmpl_cons < CMPL_SIZE), $sformatf("completion %0d phase", cmpl_cons));
      check(!c3[8], $sformatf("completion %0d has ERROR", cmpl_cons));
      parse_buffer(desc_addr[int'(c3[7:0])], int'(c0[20:0]), int'(c0[63:32]));
      buffers_done++;
      cmpl_cons = (cmpl_cons + 1) % (2 * CMPL_SIZE);
      processed++;
    end
    if (processed > 0) begin
      reg_write(REG_DMA_CMPL_CONS, cmpl_cons);
      for (int i = 0; i < processed; i++) post_descriptor();
      reg_write(REG_DMA_DESC_PROD, desc_prod);
    end
  endtask

  task automatic drain(input real quiet_ns);
    real last_change;
    int  done_before;
    while (queued_octets() > 0) service_completions();
    last_change = $realtime;
    while ($realtime - last_change < quiet_ns) begin
      done_before = buffers_done;
      repeat (200) @(posedge core_clk);
      service_completions();
      if (buffers_done != done_before) last_change = $realtime;
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================
  // Every port at line rate for PHASE_WORDS receive words: 64- and 65-octet
  // frames, and one in twenty an express frame of 2,000 to 9,216 octets.
  task automatic mixed_phase(input int phase);
    int longs = 0;
    int shorts = 0;
    for (int p = 0; p < P; p++) begin
      int octets = 0;
      while (octets < PHASE_WORDS * 8) begin
        int len;
        if (traffic_range(0, 19) == 0) begin
          len = traffic_range(2000, MAX_LEN);
          longs++;
        end else begin
          len = traffic_range(64, 65);
          shorts++;
        end
        octets += push_frame(p, len, phase);
      end
    end
    $display("INFO %0t: phase %0d, %s slave, %0d short and %0d long frames", $realtime, phase,
             ideal_slave ? "ideal" : "80% acceptance, 2 us response", shorts, longs);
    drain(12_000.0);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    int unsigned v;
    int unsigned drops[P];
    int unsigned pk_drops;
    int sent;
    int missing;

    axi_state = $urandom() | 1;
    traffic_state = $urandom() | 1;
    for (int p = 0; p < P; p++) begin
      ppm[p] = real'(traffic_range(60, 100)) * ((p % 2 == 0) ? 1.0 : -1.0);
      clock_phase[p] = traffic_range(1, 1000) * CORE_PERIOD / 1000.0;
    end
    clocks_set = 1;

    release_resets();

    setup_capture();
    wait_servo_lock(v);
    $display("INFO %0t: servos locked, ports at %.0f, %.0f, %.0f and %.0f ppm", $realtime, ppm[0],
             ppm[1], ppm[2], ppm[3]);

    ideal_slave = 1;
    mixed_phase(1);
    ideal_slave = 0;
    mixed_phase(2);

    // Every frame exactly once, and no drop counted anywhere
    sent = 0;
    missing = 0;
    foreach (frames[g]) begin
      sent++;
      if (frames[g].seen != 1) begin
        missing++;
        if (missing <= 10)
          $display("INFO frame %0d (port %0d, phase %0d, %0d octets) has no record", g,
                   frames[g].port, frames[g].phase, frames[g].len);
      end
    end
    check(missing == 0, $sformatf("%0d of %0d frames have no record", missing, sent));
    for (int p = 0; p < P; p++) begin
      reg_read(REG_BLD_BASE + REG_BLD_STRIDE * p + REG_BLD_DROPS, drops[p]);
      check(drops[p] == 0, $sformatf("port %0d BLD_DROPS %0d", p, drops[p]));
    end
    reg_read(REG_PK_DROPS, pk_drops);
    check(pk_drops == 0, $sformatf("PK_DROPS %0d", pk_drops));
    reg_read(REG_FIFO_OVERFLOW, v);
    check(v == 0, $sformatf("receive FIFO overflow 0x%x", v));
    reg_read(REG_DMA_STATUS, v);
    check((v & DMA_STATUS_ERROR) == 0, $sformatf("DMA status 0x%08h", v));

    $display(
        "RESULT %0d frames sent, %0d frame records, BLD_DROPS %0d %0d %0d %0d, %0d builder markers (%0d records), %0d packer markers, PK_DROPS %0d",
        sent, frame_records, drops[0], drops[1], drops[2], drops[3], bld_markers,
        bld_marker_records, pk_markers, pk_drops);
    $display("RESULT %0d buffers, %0d AXI beats, %0d checks, %0d errors", buffers_done, axi_beats,
             checks, errors);
    if (errors == 0 && frame_records >= MIN_FRAMES) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors, %0d frame records", errors, frame_records);
    $finish;
  end

  initial begin
    #(WATCHDOG_NS);
    $fatal(1, "TEST FAILED: watchdog at %0t", $realtime);
  end

  // Idle the buses from time zero. This block stays after the main sequence
  // so that the simulator seeds that sequence as before.
  initial begin
    m_axi_awready  = 1'b0;
    m_axi_wready   = 1'b0;
    m_axi_bid      = '0;
    m_axi_bresp    = '0;
    m_axi_bvalid   = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
  end

endmodule
