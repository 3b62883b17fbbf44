// =============================================================================
// tb.sv : whole-design bring-up test with port and core resets
// =============================================================================

`timescale 1ns / 1fs

module tb;

  `include "isl_integ_regs.svh"

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int P = 4;
  localparam real CORE_PERIOD = 2.56;
  localparam real OCTET_NS = 0.32;
  // A 65-octet frame with its header and the minimum gap
  localparam real FRAME_65_NS = 85 * OCTET_NS;
  localparam int SNAP = 128;
  localparam int MAX_LEN = 9216;
  localparam int CMPL_SIZE = 1024;
  localparam longint CMPL_BASE_A = 64'h0000_0008_0000_0000;
  localparam longint CMPL_BASE_B = 64'h0000_0008_0010_0000;
  localparam longint BUF_BASE = 64'h0000_0010_0000_0000;
  localparam int MIN_RECORDS = 15000;
  localparam real TIME_TOL_NS = 0.5;
  localparam real WATCHDOG_NS = 3_000_000.0;
  localparam int DENSE_FRAMES = 60;
  localparam int MAX_REPLACED = 16;
  localparam int SAMPLE_CYCLES = 32;

  // Port clock offsets in ppm
  real ppm[P] = '{100.0, -100.0, 40.0, -30.0};

  // Latency compensation of each port, ns
  real port_latcomp[P] = '{default: 0.0};

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================
  logic core_clk = 1'b0;
  logic core_rst_n;
  logic [P-1:0] rx_clk = '0;
  logic [P-1:0] rx_rst_n;
  real clock_phase[P];

  initial forever #(CORE_PERIOD / 2.0) core_clk = !core_clk;

  // Assert every reset before the first clock edge. Resets change away from
  // clock edges everywhere, so their timing does not depend on process order.
  initial begin
    core_rst_n = 1'b1;
    rx_rst_n   = '1;
    #0.02;
    core_rst_n = 1'b0;
    rx_rst_n   = '0;
  end

  for (genvar gp = 0; gp < P; gp++) begin : g_clk
    initial begin
      real start;
      real half;
      longint edge_count;
      half = CORE_PERIOD / (1.0 + ppm[gp] * 1.0e-6) / 2.0;
      edge_count = 0;
      #0.05;
      start = clock_phase[gp];
      #(start - 0.05);
      forever begin
        rx_clk[gp] = !rx_clk[gp];
        edge_count++;
        #(start + edge_count * half - $realtime);
      end
    end
  end

  `include "isl_integ_bench.svh"

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  typedef struct {
    int     port;
    int     len;
    bit     bad_fcs;
    int     phase;
    bit     started;
    bit     cut;
    bit     required;
    bit     must_trunc;
    int     lane;
    real    sop_edge;
    real    pin_edge;
    real    eop_edge;
    int     seen;
    int     seg;
    longint seq;
    real    rec_time;
    bit     rec_unlocked;
    bit     rec_late;
    longint rec_end_addr;
    real    latcomp;
  } frame_t;

  typedef struct {
    int     port;
    int     seg;
    longint seq;
    int     frame;
  } rec_ref_t;

  frame_t frames[$];
  rec_ref_t port_recs[P][$];

  int records_checked = 0;
  int frame_records = 0;
  int pad_records = 0;
  int bld_drop_records = 0;
  int pk_drop_records = 0;
  longint pk_dropped_count = 0;
  int seg_pk_markers = 0;
  longint seg_pk_dropped = 0;
  longint uncovered_gaps = 0;
  int unlocked_records = 0;
  int late_records = 0;
  int segment = 0;
  int first_cycle_core = 0;
  real t0_core = 0.0;
  real last_ring_time = -1.0e30;
  real max_time_err = 0.0;
  real max_unlocked_err = 0.0;
  int unlocked_far = 0;
  real sum_time_err = 0.0;
  int n_time_err = 0;

  int bld_drop_seq_first[$];
  int bld_drop_seq_count[$];
  int bld_drop_port[$];
  int bld_drop_seg[$];

  // First-octet lane offsets, 2^-16 ns
  int lane_offset[16] = '{
      0,
      20972,
      41943,
      62915,
      83886,
      104858,
      125829,
      146801,
      167772,
      188744,
      209715,
      230687,
      251658,
      272630,
      293601,
      314573
  };

  // ===========================================================================
  // Frame content
  // ===========================================================================
  function automatic bit [7:0] data_octet(int gidx, int i);
    int port = frames[gidx].port;
    case (i)
      0: return 8'h02;
      1: return 8'(port);
      2: return gidx[7:0];
      3: return gidx[15:8];
      4: return gidx[23:16];
      5: return gidx[31:24];
      default: return payload_octet(gidx, i);
    endcase
  endfunction

  // Octet i of the frame on the wire after the header, check octets included
  bit [31:0] frame_fcs[int];

  function automatic bit [7:0] wire_octet(int gidx, int i);
    int len = frames[gidx].len;
    if (i < len - 4) return data_octet(gidx, i);
    return frame_fcs[gidx][8*(i-(len-4))+:8];
  endfunction

  // ===========================================================================
  // 25GMII drivers
  // ===========================================================================
  // Queue entry: [7:0] octet, [8] control, [9] first data octet, [10] last
  // data octet, [11] /S/, [63:32] frame index
  typedef bit [63:0] octet_t;
  octet_t octq[P][$];
  // Hold a port idle until its release: 0 free, 1 port reset ends, 2 core reset ends
  int hold_mode[P];
  real release_edge[P];

  task automatic push_frame(input int port, input int len, input bit bad_fcs, input int ipg,
                            input int phase, input bit required);
    frame_t f;
    int g;
    bit [31:0] crc;
    f = '{
        port: port,
        len: len,
        bad_fcs: bad_fcs,
        phase: phase,
        started: 0,
        cut: 0,
        required: required,
        must_trunc: 0,
        lane: -1,
        sop_edge: 0.0,
        pin_edge: 0.0,
        eop_edge: 0.0,
        seen: 0,
        seg: -1,
        seq: -1,
        rec_time: 0.0,
        rec_unlocked: 0,
        rec_late: 0,
        rec_end_addr: 0,
        latcomp: port_latcomp[port]
    };
    frames.push_back(f);
    g   = frames.size() - 1;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < len - 4; i++) crc = crc32_next(crc, data_octet(g, i));
    crc = ~crc;
    if (bad_fcs) crc = crc ^ 32'h0000_0100;
    frame_fcs[g] = crc;

    octq[port].push_back({g[31:0], 20'h0, 4'b1001, CH_START});
    for (int i = 0; i < 6; i++) octq[port].push_back({g[31:0], 23'h0, 1'b0, 8'h55});
    octq[port].push_back({g[31:0], 23'h0, 1'b0, 8'hD5});
    for (int i = 0; i < len; i++) begin
      bit [2:0] fl;
      fl = {1'b0, (i == len - 1), (i == 0)};
      octq[port].push_back({g[31:0], 20'h0, fl, 1'b0, wire_octet(g, i)});
    end
    octq[port].push_back({g[31:0], 23'h0, 1'b1, CH_TERM});
    for (int i = 1; i < ipg; i++) octq[port].push_back({32'hFFFF_FFFF, 23'h0, 1'b1, CH_IDLE});
  endtask

  // Drop every frame not yet started, and let the one on the wire finish
  task automatic cut_after_frame(input int port);
    int k = 0;
    while (k < octq[port].size() && !octq[port][k][11]) k++;
    while (octq[port].size() > k) begin
      octet_t o = octq[port].pop_back();
      int g = int'(o[63:32]);
      if (g >= 0 && g < frames.size()) frames[g].required = 0;
    end
  endtask

  // Drop every octet not yet sent, and mark the frames they belonged to
  task automatic cut_port(input int port);
    while (octq[port].size() > 0) begin
      octet_t o = octq[port].pop_front();
      int g = int'(o[63:32]);
      if (g >= 0 && g < frames.size()) begin
        if (frames[g].started) frames[g].cut = 1;
        else frames[g].required = 0;
      end
    end
  endtask

  for (genvar gp = 0; gp < P; gp++) begin : g_drv
    always @(posedge rx_clk[gp]) begin
      bit [63:0] d;
      bit [ 7:0] c;
      // The synchronizer's middle stage is what its output takes at this edge
      if (hold_mode[gp] != 0 &&
          (hold_mode[gp] == 1 ? dut.g_port[gp].u_rx_rst_sync.chain_reg[1] : dut.core_rst_sync_n)) begin
        hold_mode[gp] = 0;
        release_edge[gp] = $realtime;
      end

      // A hold stops the port before its next /S/ only
      for (int l = 0; l < 8; l++) begin
        if (octq[gp].size() > 0 && (hold_mode[gp] == 0 || !octq[gp][0][11]) && rx_rst_n[gp]) begin
          automatic octet_t o = octq[gp].pop_front();
          automatic int g = int'(o[63:32]);
          d[8*l+:8] = o[7:0];
          c[l] = o[8];
          if (o[11]) begin
            frames[g].started = 1;
            frames[g].lane = l;
            // The word stands for the next edge, which samples it
            frames[g].pin_edge = $realtime;
            frames[g].sop_edge = $realtime + CORE_PERIOD / (1.0 + ppm[gp] * 1.0e-6);
          end
          if (o[10]) frames[g].eop_edge = $realtime;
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
  real line_time[longint];
  int accept_pct = 80;
  int b_delay_max = 200;
  longint core_cycle = 0;

  typedef struct {
    bit [1:0] id;
    longint   addr;
    int       beats;
  } aw_t;
  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
    real        t;
  } w_t;
  typedef struct {
    bit [1:0] id;
    longint   due;
  } b_t;

  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  int w_beat = 0;
  longint b_last_due = 0;
  int axi_bursts = 0;
  int axi_beats = 0;

  always @(posedge core_clk) begin
    core_cycle <= core_cycle + 1;
    if (!core_rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      w_beat = 0;
      b_last_due = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      // Address and data handshakes
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t a;
        a.id = m_axi_awid;
        a.addr = m_axi_awaddr;
        a.beats = int'(m_axi_awlen) + 1;
        check(m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01, "AXI burst size or type");
        check(m_axi_awaddr[5:0] == 0, "AXI address not line aligned");
        check((m_axi_awaddr & 64'hFFF) + a.beats * 64 <= 4096, "AXI burst crosses 4 KiB");
        aw_q.push_back(a);
        axi_bursts++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_t w;
        w.data = m_axi_wdata;
        w.strb = m_axi_wstrb;
        w.last = m_axi_wlast;
        w.t = $realtime;
        w_q.push_back(w);
        axi_beats++;
      end

      // Pair beats with addresses and write memory
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        automatic w_t w = w_q.pop_front();
        automatic longint line = (aw_q[0].addr >> 6) + w_beat;
        automatic bit [511:0] old = mem.exists(line) ? mem[line] : '0;
        for (int b = 0; b < 64; b++) if (w.strb[b]) old[8*b+:8] = w.data[8*b+:8];
        mem[line] = old;
        line_time[line] = w.t;
        w_beat++;
        check(w.last == (w_beat == aw_q[0].beats), "AXI wlast position");
        if (w_beat == aw_q[0].beats) begin
          b_t b;
          b.id  = aw_q[0].id;
          b.due = core_cycle + axi_range(0, b_delay_max);
          if (b.due < b_last_due) b.due = b_last_due;
          b_last_due = b.due;
          b_q.push_back(b);
          void'(aw_q.pop_front());
          w_beat = 0;
        end
      end

      // Write responses, in completion order
      if (m_axi_bvalid && m_axi_bready) begin
        void'(b_q.pop_front());
        m_axi_bvalid <= 1'b0;
      end else if (!m_axi_bvalid && b_q.size() > 0 && b_q[0].due <= core_cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= b_q[0].id;
        m_axi_bresp <= 2'b00;
      end

      m_axi_awready <= (axi_range(0, 99) < accept_pct);
      m_axi_wready  <= (axi_range(0, 99) < accept_pct);
    end
  end

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================
  initial begin
    s_axil_awvalid = 0;
    s_axil_wvalid = 0;
    s_axil_bready = 0;
    s_axil_arvalid = 0;
    s_axil_rready = 0;
    s_axil_awaddr = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_araddr = 0;
    m_axi_bid = 0;
    m_axi_bresp = 0;
  end

  // ===========================================================================
  // Host software: descriptors, completions and ring parsing
  // ===========================================================================
  int cmpl_cons = 0;
  longint cmpl_base = CMPL_BASE_A;
  int buffers_done = 0;
  int desc_owed = 0;
  bit starve = 0;

  task automatic setup_capture(input longint cmpl_at, input int close_timeout);
    int unsigned v;
    reg_read(REG_ID, v);
    check(v == ID_VALUE, $sformatf("ID reads 0x%08h", v));

    // Ports
    for (int p = 0; p < P; p++) begin
      reg_write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_SNAP_LEN, SNAP);
      reg_write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_MAX_LEN, MAX_LEN);
      reg_write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_CTRL, PORT_ENABLE);
    end
    reg_write(REG_APPLY_CMD, APPLY_GO);
    do reg_read(REG_APPLY_STATUS, v); while (v & APPLY_PENDING);

    // Completion ring, cleared first
    cmpl_base = cmpl_at;
    for (int i = 0; i < CMPL_SIZE * 32 / 64; i++) mem[(cmpl_base>>6)+i] = '0;
    reg_write(REG_DMA_BUF_SIZE, 1);
    reg_write(REG_DMA_CMPL_LO, cmpl_base[31:0]);
    reg_write(REG_DMA_CMPL_HI, cmpl_base[63:32]);
    reg_write(REG_DMA_CMPL_SIZE, CMPL_SIZE);
    cmpl_cons = 0;
    desc_prod = 0;
    desc_owed = 0;
    for (int i = 0; i < 256; i++) post_descriptor();
    reg_write(REG_DMA_DESC_PROD, 256);
    reg_write(REG_DMA_CTRL, DMA_RUN);
    reg_write(REG_CLOSE_TIMEOUT, close_timeout);
    reg_write(REG_CAPTURE_CTRL, 1);
  endtask

  task automatic parse_frame_record(input longint at, input bit [63:0] w0, input bit [63:0] w1,
                                    input bit [63:0] w2, input bit [63:0] w3);
    int port = int'(w0[21:20]);
    int caplen = int'(w0[45:32]);
    int len = int'(w0[15:0]);
    int wirelen = int'(w2[13:0]);
    int chk = int'(w2[15:14]);
    bit trunc = w2[28];
    longint seq = longint'(w2[63:32]);
    int g;
    real t = rec_ns(w1, w0[63:48]);
    bit [7:0] tag[6];
    rec_ref_t r;

    frame_records++;
    for (int i = 0; i < 6; i++) tag[i] = mem_read8(at + 32 + i);
    g = {tag[5], tag[4], tag[3], tag[2]};
    if (caplen < 6 || tag[0] != 8'h02 || g < 0 || g >= frames.size()) begin
      fail($sformatf("record at 0x%0h has no frame tag (caplen %0d)", at, caplen));
      return;
    end
    check(frames[g].port == port && tag[1] == port, $sformatf(
          "frame %0d sent on port %0d, record says %0d", g, frames[g].port, port));
    check(frames[g].started, $sformatf("frame %0d recorded but never sent", g));
    check(frames[g].seen == 0, $sformatf("frame %0d recorded twice", g));
    frames[g].seen++;
    frames[g].seg = segment;
    frames[g].seq = seq;
    frames[g].rec_time = t;
    frames[g].rec_unlocked = w0[27];
    frames[g].rec_late = w0[26];
    frames[g].rec_end_addr = at + len - 1;
    if (w0[27]) unlocked_records++;
    if (w0[26]) late_records++;

    // Analysis fields, none on a truncated record
    words_checked++;
    check(w2[31:29] == (trunc ? 3'd0 : expect_word2(port, seq)) &&
          w3 == (trunc ? 64'd0 : expect_word3(port, seq)), $sformatf(
          "frame %0d port %0d SEQ %0d analysis fields 0x%0h 0x%016h, expected 0x%0h 0x%016h", g,
          port, seq, w2[31:29], w3, trunc ? 3'd0 : expect_word2(port, seq),
          trunc ? 64'd0 : expect_word3(port, seq)));

    // Length, capture and check result
    if (trunc) begin
      check(frames[g].cut || frames[g].must_trunc, $sformatf(
            "frame %0d truncated though it was sent whole", g));
      check(wirelen <= frames[g].len && chk == 3, $sformatf(
            "frame %0d truncated record wirelen %0d check %0d", g, wirelen, chk));
    end else begin
      check(!frames[g].must_trunc, $sformatf("frame %0d should be truncated", g));
      check(wirelen == frames[g].len, $sformatf(
            "frame %0d wirelen %0d, sent %0d", g, wirelen, frames[g].len));
      check(chk == (frames[g].bad_fcs ? 0 : 1), $sformatf(
            "frame %0d check %0d, FCS %s", g, chk, frames[g].bad_fcs ? "bad" : "good"));
      check(w2[25] == (frames[g].len < 64), $sformatf("frame %0d runt flag", g));
      check(w2[24] == 0 && w2[23] == 0 && w2[27] == 0 && w2[18:16] == 0, $sformatf(
            "frame %0d unexpected flags 0x%016h", g, w2));
    end
    check(caplen == ((wirelen < SNAP) ? wirelen : SNAP), $sformatf(
          "frame %0d caplen %0d wirelen %0d", g, caplen, wirelen));
    check(len == 32 + 8 * ((caplen + 7) / 8), $sformatf("frame %0d record length %0d", g, len));
    for (int i = 0; i < caplen; i++)
      if (mem_read8(at + 32 + i) != wire_octet(g, i)) begin
        fail($sformatf(
             "frame %0d data octet %0d is 0x%02h, sent 0x%02h",
             g,
             i,
             mem_read8(
                 at + 32 + i
             ),
             wire_octet(
                 g, i
             )
             ));
        break;
      end
    for (int i = caplen; i < len - 32; i++)
      if (mem_read8(at + 32 + i) != 0) begin
        fail($sformatf("frame %0d padding octet %0d not zero", g, i));
        break;
      end

    // Time against the pin time of the /S/ word
    if (w0[27]) begin
      real err = t - (frames[g].sop_edge - t0_core + lane_offset[frames[g].lane+8] / 65536.0 - frames[g].latcomp);
      if (err < 0) err = -err;
      if (err > max_unlocked_err) max_unlocked_err = err;
      if (err > 1.0) unlocked_far++;
    end else if (!w0[26]) begin
      real expect_t = frames[g].sop_edge - t0_core + lane_offset[frames[g].lane+8] / 65536.0 - frames[g].latcomp;
      real err = t - expect_t;
      if (err < 0) err = -err;
      if (err > max_time_err) max_time_err = err;
      sum_time_err += t - expect_t;
      n_time_err++;
      check(err <= TIME_TOL_NS, $sformatf("frame %0d time %.3f, expected %.3f", g, t, expect_t));
    end

    r.port  = port;
    r.seg   = segment;
    r.seq   = seq;
    r.frame = g;
    port_recs[port].push_back(r);
  endtask

  task automatic parse_buffer(input longint base, input int octets, input int records,
                              input bit [63:0] first_ns, input bit [63:0] last_ns);
    longint at = base;
    int n = 0;
    check(octets > 0 && octets % 64 == 0 && octets <= 4096, $sformatf(
          "buffer 0x%0h octets %0d", base, octets));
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
        if (n == 0) check(w1 == first_ns, $sformatf("buffer 0x%0h first time", base));
        if (at + len == base + octets || (at + len < base + octets && mem_read64(
                at + len
            ) [19:16] == 15 && at + len + mem_read64(
                at + len
            ) [15:0] == base + octets))
          check(w1 == last_ns, $sformatf("buffer 0x%0h last time", base));
        n++;
        records_checked++;
        check(t >= last_ring_time, $sformatf(
              "record at 0x%0h time %.3f before previous %.3f", at, t, last_ring_time));
        last_ring_time = t;
        check(w0[25:22] == 0, "epoch without a step");
      end
      case (kind)
        0: parse_frame_record(at, w0, w1, w2, w3);
        2: begin
          if (w0[31:28] == 0) begin
            bld_drop_records++;
            bld_drop_port.push_back(int'(w0[21:20]));
            bld_drop_seg.push_back(segment);
            bld_drop_seq_first.push_back(int'(w3[31:0]));
            bld_drop_seq_count.push_back(int'(w2[31:0]));
            $display("INFO builder drop marker port %0d: %0d records from SEQ %0d", w0[21:20],
                     w2[31:0], w3[31:0]);
          end else begin
            pk_drop_records++;
            pk_dropped_count += w2[31:0];
            if (segment > 0) begin
              seg_pk_markers++;
              seg_pk_dropped += w2[31:0];
            end
            $display("INFO packer drop marker source %0d: %0d records, first %0d ns, last %.3f ns",
                     w0[31:28], w2[31:0], w3, rec_ns(w1, w0[63:48]));
          end
        end
        15: begin
          pad_records++;
          check(at + len == base + octets && (at + len) % 64 == 0 && w0[63:20] == 0, $sformatf(
                "pad record at 0x%0h", at));
          for (int i = 8; i < len; i += 8)
          check(mem_read64(at + i) == 0, $sformatf("pad record at 0x%0h not zero", at));
        end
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
      longint e = cmpl_base + 32 * (cmpl_cons % CMPL_SIZE);
      bit [63:0] c0 = mem_read64(e);
      bit [63:0] c3 = mem_read64(e + 24);
      int desc = int'(c3[7:0]);
      bit phase = (cmpl_cons < CMPL_SIZE);
      check(c3[31] == phase, $sformatf("completion %0d phase", cmpl_cons));
      check(!c3[8], $sformatf("completion %0d has ERROR", cmpl_cons));
      parse_buffer(desc_addr[desc], int'(c0[20:0]), int'(c0[63:32]), mem_read64(e + 8), mem_read64(
                   e + 16));
      buffers_done++;
      cmpl_cons = (cmpl_cons + 1) % (2 * CMPL_SIZE);
      processed++;
    end
    if (processed > 0) reg_write(REG_DMA_CMPL_CONS, cmpl_cons);
    desc_owed += processed;
    if (desc_owed > 0 && !starve) begin
      for (int i = 0; i < desc_owed; i++) post_descriptor();
      reg_write(REG_DMA_DESC_PROD, desc_prod);
      desc_owed = 0;
    end
  endtask

  // Poll the ring until traffic has left the pins and nothing new arrives
  // for a while after the last buffer or descriptor
  task automatic drain(input real quiet_ns);
    real last_change;
    int  done_before;
    int  posted_before;
    while (queued_octets() > 0) service_completions();
    last_change = $realtime;
    while ($realtime - last_change < quiet_ns) begin
      done_before   = buffers_done;
      posted_before = desc_posted;
      repeat (200) @(posedge core_clk);
      service_completions();
      if (buffers_done != done_before || desc_posted != posted_before) last_change = $realtime;
    end
  endtask

  // ===========================================================================
  // Core time origin
  // ===========================================================================
  // Core time is sampled just after each edge, so it holds the value of the
  // cycle that the edge opens.
  always @(posedge core_clk) begin
    #0.1;
    if (dut.core_rst_sync_n)
      t0_core = $realtime - 0.1 - real'(dut.core_time[79:16]) -
        real'(dut.core_time[15:0]) / 65536.0;
  end

  // ===========================================================================
  // Traffic
  // ===========================================================================
  task automatic random_traffic(input int phase, input real duration_ns, input int load_pct);
    real stop = $realtime + duration_ns;
    while ($realtime < stop) begin
      for (int p = 0; p < P; p++)
      while (octq[p].size() < 4000) begin
        int r = traffic_range(0, 99);
        int len = (r < 30) ? traffic_range(
            64, 128
        ) : (r < 85) ? traffic_range(
            129, 1518
        ) : (r < 95) ? traffic_range(
            1519, 9000
        ) : traffic_range(
            60, 63
        );
        int ipg = 12 + (len + 20) * (100 - load_pct) / load_pct;
        push_frame(p, len, traffic_range(0, 9) == 0, ipg, phase, 1);
      end
      service_completions();
    end
  endtask

  task automatic line_rate_traffic(input int phase, input real duration_ns);
    for (int p = 0; p < P; p++)
      for (int i = 0; i < int'(duration_ns / FRAME_65_NS); i++) push_frame(p, 65, 0, 12, phase, 1);
    while (queued_octets() > 0) service_completions();
  endtask

  // ===========================================================================
  // Measurements
  // ===========================================================================
  // Latency runs from the receive cycle that holds a frame's last octet at
  // the pins to the write handshake of the beat that holds its record's last
  // octet, per frame length.
  task automatic report_latency(input int phase);
    int lengths[3] = '{64, 300, 1500};
    for (int k = 0; k < 3; k++) begin
      real worst = 0.0;
      real best = 1.0e30;
      real sum = 0.0;
      int  n = 0;
      foreach (frames[g]) begin
        if (frames[g].phase == phase && frames[g].seen == 1 && frames[g].len == lengths[k]) begin
          longint line = frames[g].rec_end_addr >> 6;
          if (line_time.exists(line)) begin
            real lat = line_time[line] - frames[g].eop_edge;
            if (lat > worst) worst = lat;
            if (lat < best) best = lat;
            sum += lat;
            n++;
          end
        end
      end
      check(n > 0, $sformatf("no latency sample for %0d octets", lengths[k]));
      if (n > 0)
        $display(
            "MEASURE latency, last octet at pins to last record beat on AXI, low load, %0d-octet frames: %.1f to %.1f ns, mean %.1f ns over %0d (CLOSE_TIMEOUT 1)",
            lengths[k],
            best,
            worst,
            sum / n,
            n
        );
    end
  endtask

  // The written rate is taken from 5 us after the traffic starts, once the
  // first buffers have filled, to the end of the traffic at the pins.
  task automatic report_rate(input int phase, input real t_start, input real t_end);
    int  n = 0;
    int  sent = 0;
    int  in_window = 0;
    real last = 0.0;
    foreach (frames[g]) begin
      if (frames[g].phase == phase) begin
        sent++;
        if (frames[g].seen == 1) begin
          longint line = frames[g].rec_end_addr >> 6;
          n++;
          if (line_time.exists(line)) begin
            if (line_time[line] > last) last = line_time[line];
            if (line_time[line] >= t_start + 5000.0 && line_time[line] < t_end) in_window++;
          end
        end
      end
    end
    check(n == sent, $sformatf("line rate: %0d of %0d frames recorded", n, sent));
    check(in_window / (t_end - t_start - 5000.0) >= 0.97 * sent / (t_end - t_start),
          "line rate: records written slower than offered");
    $display(
        "MEASURE line rate, 4 ports of 65-octet frames, snap 128, AXI 80%% and responses within 2 us: %0d frames in %.1f us, %0d records, offered %.1f M records/s, written %.1f M records/s, last record %.1f us after the last frame",
        sent, (t_end - t_start) / 1000.0, n, sent / (t_end - t_start) * 1000.0,
        in_window / (t_end - t_start - 5000.0) * 1000.0, (last - t_end) / 1000.0);
  endtask

  // ===========================================================================
  // Accounting
  // ===========================================================================
  task automatic check_accounting();
    int missing = 0;
    longint bld_covered = 0;
    for (int p = 0; p < P; p++) begin
      for (int i = 0; i < port_recs[p].size(); i++) begin
        rec_ref_t b = port_recs[p][i];
        longint   gap_first = 0;
        longint   gap = b.seq;
        if (i > 0 && port_recs[p][i-1].seg == b.seg) begin
          rec_ref_t a = port_recs[p][i-1];
          check(b.seq > a.seq, $sformatf("port %0d SEQ %0d after %0d", p, b.seq, a.seq));
          check(b.frame > a.frame, $sformatf("port %0d frame %0d after %0d", p, b.frame, a.frame));
          check(b.frame - a.frame >= b.seq - a.seq, $sformatf(
                "port %0d SEQ advanced past the frames sent", p));
          gap_first = a.seq + 1;
          gap = b.seq - a.seq - 1;
        end
        if (gap > 0) begin
          longint covered = 0;
          foreach (bld_drop_seq_first[k])
          if (bld_drop_port[k] == p && bld_drop_seg[k] == b.seg &&
                bld_drop_seq_first[k] >= gap_first && bld_drop_seq_first[k] < gap_first + gap)
            covered += bld_drop_seq_count[k];
          bld_covered += covered;
          uncovered_gaps += gap - covered;
          $display(
              "INFO port %0d segment %0d: SEQ %0d to %0d without a record, %0d in builder markers",
              p, b.seg, gap_first, gap_first + gap - 1, covered);
        end
      end
    end
    // A required frame without a record must sit in a SEQ gap of its port,
    // between the records that bracket it, and the gaps are checked against
    // the drop counts above.
    for (int p = 0; p < P; p++) begin
      int k = 0;
      int lost = 0;
      for (int g = 0; g < frames.size(); g++) begin
        if (frames[g].port != p) continue;
        if (k < port_recs[p].size() && port_recs[p][k].frame == g) begin
          longint room = port_recs[p][k].seq;
          if (k > 0 && port_recs[p][k-1].seg == port_recs[p][k].seg)
            room = port_recs[p][k].seq - port_recs[p][k-1].seq - 1;
          check(lost <= room, $sformatf(
                "port %0d: %0d required frames before SEQ %0d, gap %0d",
                p,
                lost,
                port_recs[p][k].seq,
                room
                ));
          lost = 0;
          k++;
        end else if (frames[g].required && frames[g].started && frames[g].seen == 0) begin
          lost++;
          missing++;
          if (missing <= 10)
            $display(
                "INFO frame %0d (port %0d, phase %0d, %0d octets) has no record",
                g,
                frames[g].port,
                frames[g].phase,
                frames[g].len
            );
        end
      end
      check(lost == 0, $sformatf("port %0d: %0d required frames after its last record", p, lost));
    end
    $display(
        "INFO required frames without a record %0d, SEQ gaps %0d in builder markers and %0d not, packer drop count %0d",
        missing, bld_covered, uncovered_gaps, pk_dropped_count);
    check(bld_covered == bld_seq_total(), "builder drop markers that fall in no SEQ gap");
    check(uncovered_gaps == pk_dropped_count, "SEQ gaps do not match the packer drop counts");
  endtask

  function automatic longint bld_seq_total();
    longint n = 0;
    foreach (bld_drop_seq_count[k]) n += bld_drop_seq_count[k];
    return n;
  endfunction

  // Compensation applied at once on an idle port, after any earlier apply
  // has settled
  task automatic set_latcomp(input int port, input int ns);
    int unsigned v;
    do begin
      repeat (200) @(posedge core_clk);
      reg_read(REG_APPLY_STATUS, v);
    end while (v & APPLY_BUSY);
    reg_write(REG_PORT_BASE + REG_PORT_STRIDE * port + REG_PORT_LATCOMP, ns << 16);
    reg_write(REG_APPLY_CMD, APPLY_GO);
    do reg_read(REG_APPLY_STATUS, v); while (v & APPLY_PENDING);
    check((v & APPLY_REFUSED) == 0, "LATCOMP apply refused");
    repeat (200) @(posedge core_clk);
    port_latcomp[port] = real'(ns);
  endtask

  // ===========================================================================
  // Analysis results at the record builders
  // ===========================================================================
  // The analysis units are stood in for here. Every END taken by a builder
  // gets results derived from its port and SEQ, driven at the latencies of
  // the per-port analysis contract, and every frame record's words 2 and 3
  // are checked against them.
  function automatic bit [31:0] mix(input bit [31:0] x);
    x ^= x >> 16;
    x *= 32'h7FEB_352D;
    x ^= x >> 15;
    x *= 32'h846C_A68B;
    x ^= x >> 16;
    return x;
  endfunction

  function automatic bit [159:0] result_bits(input int port, input longint seq, input int salt);
    bit [159:0] r;
    for (int i = 0; i < 5; i++) r[32*i+:32] = mix(32'(seq) ^ (32'(port) << 28) ^ (32'(salt) << 24) ^ 32'(i * 32'h9E37_79B9));
    return r;
  endfunction

  function automatic bit [2:0] expect_word2(input int port, input longint seq);
    bit [95:0] pt = result_bits(port, seq, 3)[95:0];
    return {pt[8], pt[4] | pt[5], pt[0] | pt[1] | pt[2]};
  endfunction

  function automatic bit [63:0] expect_word3(input int port, input longint seq);
    bit [151:0] ph = result_bits(port, seq, 1)[151:0];
    bit [71:0] pg = result_bits(port, seq, 2)[71:0];
    bit [95:0] pt = result_bits(port, seq, 3)[95:0];
    bit [13:0] ckey = ph[13:0];
    bit [63:0] w = '0;
    w[15:0]  = ph[29:14];
    w[27:16] = ph[42:31];
    w[28]    = ph[30];
    w[31:29] = ckey[2:0];
    w[47:32] = ckey[5] ? ph[58:43] : ckey[9] ? ph[82:67] : 16'd0;
    w[48]    = ckey[5];
    w[50:49] = ckey[4:3];
    w[52:51] = ckey[7:6];
    w[53]    = ckey[8];
    w[54]    = ckey[9];
    w[58:55] = ckey[13:10];
    w[62:59] = pg[3:0];
    w[63]    = pt[6] | pt[7];
    return w;
  endfunction

  logic [P-1:0] res_ph_valid = '0;
  logic [P-1:0] res_pg_valid = '0;
  logic [P-1:0] res_pt_valid = '0;
  logic [151:0] res_ph_data[P];
  logic [71:0] res_pg_data[P];
  logic [95:0] res_pt_data[P];
  int results_driven = 0;
  int words_checked = 0;

  for (genvar gp = 0; gp < P; gp++) begin : g_results
    longint front_seq = 0;
    longint end_seq[longint];
    longint core_cycle = 0;

    initial begin
      force dut.g_port[gp].u_port_pipe.u_record_builder.ph_valid = res_ph_valid[gp];
      force dut.g_port[gp].u_port_pipe.u_record_builder.ph_data = res_ph_data[gp];
      force dut.g_port[gp].u_port_pipe.u_record_builder.pg_valid = res_pg_valid[gp];
      force dut.g_port[gp].u_port_pipe.u_record_builder.pg_data = res_pg_data[gp];
      force dut.g_port[gp].u_port_pipe.u_record_builder.pt_valid = res_pt_valid[gp];
      force dut.g_port[gp].u_port_pipe.u_record_builder.pt_data = res_pt_data[gp];
      force dut.g_port[gp].u_port_pipe.u_record_builder.cfg_filter_cmp = 16'd0;
    end

    // SEQ counts STARTs taken from the FIFO, as the builder numbers them
    always @(posedge core_clk) begin
      if (!dut.core_rst_sync_n) begin
        front_seq = 0;
        end_seq.delete();
      end else if (dut.g_port[gp].u_port_pipe.u_record_builder.s_rx_valid) begin
        if (dut.g_port[gp].u_port_pipe.u_record_builder.s_rx_entry[107:106] == 2'd1) front_seq++;
        if (dut.g_port[gp].u_port_pipe.u_record_builder.s_rx_entry[107:106] == 2'd0 &&
            dut.g_port[gp].u_port_pipe.u_record_builder.s_rx_entry[4])
          end_seq[core_cycle] = front_seq - 1;
      end
      res_pg_valid[gp] <= end_seq.exists(core_cycle - (`ISL_GATE_LAT - 1));
      res_pg_data[gp]  <= end_seq.exists(core_cycle - (`ISL_GATE_LAT - 1)) ?
          result_bits(gp, end_seq[core_cycle-(`ISL_GATE_LAT-1)], 2)[71:0] : '0;
      res_pt_valid[gp] <= end_seq.exists(core_cycle - (`ISL_PT_LAT - 1));
      res_pt_data[gp]  <= end_seq.exists(core_cycle - (`ISL_PT_LAT - 1)) ?
          result_bits(gp, end_seq[core_cycle-(`ISL_PT_LAT-1)], 3)[95:0] : '0;
      res_ph_valid[gp] <= end_seq.exists(core_cycle - (`ISL_ANL_LAT - 1));
      res_ph_data[gp]  <= end_seq.exists(core_cycle - (`ISL_ANL_LAT - 1)) ?
          result_bits(gp, end_seq[core_cycle-(`ISL_ANL_LAT-1)], 1)[151:0] : '0;
      if (end_seq.exists(core_cycle - (`ISL_ANL_LAT - 1))) begin
        end_seq.delete(core_cycle - (`ISL_ANL_LAT - 1));
        results_driven++;
      end
      core_cycle++;
    end
  end

  // ===========================================================================
  // Receive latency at the record builders
  // ===========================================================================
  // Core time when a START that kept its own time is handled, less that time,
  // on ports without compensation. The replacement allowance must stay above
  // it.
  real pipe_min = 1.0e30;
  real pipe_max = -1.0e30;
  int  pipe_count = 0;

  for (genvar gp = 0; gp < P; gp++) begin : g_pipe
    always @(posedge core_clk) begin
      if (dut.g_port[gp].u_port_pipe.u_record_builder.u_delay.in_start &&
          !dut.g_port[gp].u_port_pipe.u_record_builder.u_delay.replace &&
          !dut.g_port[gp].u_port_pipe.u_record_builder.u_delay.in_entry_reg[25] && dut.core_rst_sync_n &&
          dut.g_port[gp].u_port_pipe.u_record_builder.cfg_latcomp == 0) begin
        real delay;
        delay = (real'(dut.g_port[gp].u_port_pipe.u_record_builder.core_time) -
                 real'({dut.g_port[gp].u_port_pipe.u_record_builder.u_delay.in_entry_reg[105:42],
                        dut.g_port[gp].u_port_pipe.u_record_builder.u_delay.in_entry_reg[15:0]}) -
                 real'(dut.g_port[gp].u_port_pipe.u_record_builder.cfg_latcomp)) / 65536.0;
        if (delay < pipe_min) pipe_min = delay;
        if (delay > pipe_max) pipe_max = delay;
        pipe_count++;
      end
    end
  end

  // Records of a port reset under back-to-back frames: a leading run whose
  // times were replaced while the port time was not acquired, then records
  // that carry their own times, within the acquisition error
  task automatic check_reacquired(input int first, input int count);
    int  replaced = 0;
    bit  acquired = 0;
    real worst = 0.0;
    for (int g = first; g < first + count; g++) begin
      real err;
      check(frames[g].seen == 1, $sformatf("frame %0d after the port reset: %s", g, fate(g)));
      if (frames[g].seen != 1) continue;
      err = frames[g].rec_time -
          (frames[g].sop_edge - t0_core + lane_offset[frames[g].lane+8] / 65536.0 - frames[g].latcomp);
      if (err < 0) err = -err;
      if (!acquired && err > 1.0) begin
        replaced++;
      end else begin
        acquired = 1;
        if (err > worst) worst = err;
        check(err <= 1.0, $sformatf(
              "frame %0d after the port time was acquired again is off by %.3f ns", g, err));
      end
    end
    check(replaced > 0 && replaced <= MAX_REPLACED, $sformatf(
          "%0d records replaced after the port reset, expected 1 to %0d", replaced, MAX_REPLACED));
    $display(
        "MEASURE port reset under 64-octet frames: %0d records replaced, then %0d within %.3f ns of pin time",
        replaced, count - replaced, worst);
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================
  task automatic port_reset(input int port, input int big_frame, input int dense,
                            output int first_after);
    // Reset in the middle of a long frame, well after its START crossed
    wait (frames[big_frame].started);
    repeat (60) @(posedge rx_clk[port]);
    frames[big_frame].must_trunc = 1;
    #0.3;
    rx_rst_n[port] = 1'b0;
    cut_port(port);

    // Arm the release only once the synchronizer has seen the reset
    repeat (2) @(posedge rx_clk[port]);
    hold_mode[port] = 1;
    if (dense > 0) begin
      first_after = frames.size();
      for (int i = 0; i < dense; i++) push_frame(port, 64, 0, 12, 10, 1);
    end else begin
      push_frame(port, 100, 0, 20, 5, 1);
      first_after = frames.size() - 1;
      for (int i = 0; i < 20; i++) push_frame(port, traffic_range(64, 1518), 0, 40, 5, 1);
    end
    repeat (18) @(posedge rx_clk[port]);
    #0.3;
    rx_rst_n[port] = 1'b1;
  endtask

  task automatic core_reset(output int first_after[P]);
    #0.3;
    core_rst_n = 1'b0;
    for (int p = 0; p < P; p++) cut_after_frame(p);
    repeat (2) @(posedge core_clk);
    for (int p = 0; p < P; p++) begin
      hold_mode[p] = 2;
      push_frame(p, 100, 0, 20, 7, 0);
      first_after[p] = frames.size() - 1;
    end
    s_axil_awvalid <= 0;
    s_axil_wvalid  <= 0;
    s_axil_arvalid <= 0;
    s_axil_bready  <= 0;
    s_axil_rready  <= 0;
    repeat (18) @(posedge core_clk);
    #0.3;
    core_rst_n = 1'b1;
    segment++;
    last_ring_time = -1.0e30;

    // Register read presented in the first cycle after the reset ends
    do @(posedge core_clk); while (!dut.u_core_rst_sync.chain_reg[1]);
    s_axil_araddr  <= REG_ID[19:0];
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    @(posedge core_clk);
    check(s_axil_arready, "register read not accepted in the first cycle after the core reset");
    s_axil_arvalid <= 1'b0;
    while (!s_axil_rvalid) @(posedge core_clk);
    check(s_axil_rdata == ID_VALUE, "first read after the core reset");
    @(posedge core_clk);
    s_axil_rready <= 1'b0;
  endtask

  // Frames of a segment that reached the core but have no record are counted
  // in drop markers, so a leading SEQ gap on the port shows the first frame
  // was counted.
  function automatic bit counted_after_core_reset(int g);
    if (frames[g].seen != 0) return 1;
    for (int k = 0; k < port_recs[frames[g].port].size(); k++)
    if (port_recs[frames[g].port][k].seg == segment) return port_recs[frames[g].port][k].seq > 0;
    return 0;
  endfunction

  function automatic string fate_after_core_reset(int g);
    if (frames[g].seen != 0) return fate(g);
    for (int k = 0; k < port_recs[frames[g].port].size(); k++)
    if (port_recs[frames[g].port][k].seg == segment)
      return port_recs[frames[g].port][k].seq > 0 ? "no record, in a drop count (SEQ 0)" :
            "no record, no SEQ (never reached the record builder)";
    return "no record";
  endfunction

  function automatic string fate(int g);
    if (!frames[g].started) return "not sent";
    if (frames[g].seen == 0) return "no record";
    return $sformatf(
        "recorded%s%s%s, SEQ %0d",
        frames[g].rec_unlocked ? ", unlocked" : "",
        frames[g].rec_late ? ", late" : "",
        frames[g].must_trunc ? ", truncated" : "",
        frames[g].seq
    );
  endfunction


  // ===========================================================================
  // Main sequence
  // ===========================================================================
  initial begin
    int unsigned v;
    real t_start;
    real t_end;
    int first_after[P];
    int big;

    axi_state = $urandom() | 1;
    traffic_state = $urandom() | 1;
    for (int p = 0; p < P; p++)
    clock_phase[p] = traffic_range(0, 1000) * CORE_PERIOD / 1000.0 + 0.1;
    for (int p = 0; p < P; p++) begin
      hold_mode[p] = 0;
    end
    m_axi_awready = 0;
    m_axi_wready  = 0;
    m_axi_bvalid  = 0;

    release_resets();

    // Setup, then wait for every servo to lock
    setup_capture(CMPL_BASE_A, 2000);
    wait_servo_lock(v);
    $display("INFO %0t: servos locked", $realtime);

    // Low load, one frame at a time
    reg_write(REG_CLOSE_TIMEOUT, 1);
    for (int i = 0; i < 24; i++) begin
      automatic int p = i % P;
      push_frame(p, (i % 3 == 0) ? 64 : (i % 3 == 1) ? 300 : 1500, 0, 12, 1, 1);
      repeat (800) @(posedge core_clk);
      service_completions();
    end
    drain(4000.0);
    report_latency(1);
    reg_write(REG_CLOSE_TIMEOUT, 2000);

    // Mixed traffic with errors
    $display("INFO %0t: mixed traffic", $realtime);
    random_traffic(2, 30_000.0, 60);
    drain(12_000.0);

    // Line rate
    $display("INFO %0t: line rate", $realtime);
    b_delay_max = 781;
    t_start = $realtime;
    line_rate_traffic(3, 40_000.0);
    t_end = $realtime;
    drain(12_000.0);
    report_rate(3, t_start, t_end);
    b_delay_max = 200;

    // No descriptors posted at line rate. Closed buffers pile up, records
    // wait, and whole records are dropped and counted by drop markers.
    $display("INFO %0t: descriptor starvation", $realtime);
    starve = 1;
    for (int p = 0; p < P; p++)
    for (int i = 0; i < int'(110_000.0 / FRAME_65_NS); i++) push_frame(p, 65, 0, 12, 9, 1);
    while (queued_octets() > 0) service_completions();
    starve = 0;
    drain(12_000.0);
    begin
      int unsigned pk;
      longint bld;
      reg_read(REG_PK_DROPS, pk);
      bld = bld_seq_total();
      check(pk + bld > 0, "no drop while no descriptor was posted");
      $display(
          "INFO drops while no descriptor was posted: %0d in the record builders, %0d in staging",
          bld, pk);
    end

    // Port reset alone in mid-traffic, then a frame in the first cycle after it
    $display("INFO %0t: port reset", $realtime);
    for (int p = 0; p < P; p++)
    if (p != 2) for (int i = 0; i < 40; i++) push_frame(p, traffic_range(64, 1518), 0, 40, 4, 1);
    push_frame(2, 300, 0, 20, 4, 1);
    push_frame(2, 2000, 0, 20, 4, 1);
    big = frames.size() - 1;
    push_frame(2, 300, 0, 20, 4, 1);
    port_reset(2, big, 0, first_after[2]);
    drain(12_000.0);
    $display("INFO cut frame on port 2: %s", fate(big));
    $display("INFO first frame after the port reset: %s", fate(first_after[2]));

    // No item broke its port's bound, the port reset included
    reg_read(REG_MERGE_LATE, v);
    check(v == 0, $sformatf("MERGE_LATE %0d", v));

    // Port reset under back-to-back 64-octet frames that run on while the
    // servo acquires the port time again, then a burst once it has locked.
    // The port's compensation of 130 ns is more than the spacing of the
    // frames, which a replaced time must not carry over to the next.
    $display("INFO %0t: port reset under minimum-size frames, LATCOMP 130 ns", $realtime);
    set_latcomp(1, 130);
    push_frame(1, 1500, 0, 20, 10, 1);
    big = frames.size() - 1;
    port_reset(1, big, DENSE_FRAMES, first_after[1]);
    drain(12_000.0);
    check_reacquired(first_after[1], DENSE_FRAMES);
    do begin
      repeat (400) @(posedge core_clk);
      reg_read(REG_STATUS, v);
    end while (((v >> (STATUS_LOCKED_SHIFT + 1)) & 1) == 0 && $realtime < 800_000.0);
    check(((v >> (STATUS_LOCKED_SHIFT + 1)) & 1) == 1, "port 1 servo lock after its reset");
    $display("INFO %0t: port 1 locked again", $realtime);

    // The receive domain takes the lock with the servo's next correction, up
    // to two sample periods after STATUS shows it, so wait that long before
    // the frames that must be recorded locked.
    repeat (2 * SAMPLE_CYCLES) @(posedge rx_clk[1]);
    begin
      int first_locked = frames.size();
      for (int i = 0; i < 40; i++) push_frame(1, 64, 0, 12, 11, 1);
      drain(12_000.0);
      for (int g = first_locked; g < frames.size(); g++)
      check(frames[g].seen == 1 && !frames[g].rec_unlocked && !frames[g].rec_late, $sformatf(
            "frame %0d after port 1 locked again: %s", g, fate(g)));
    end
    reg_read(REG_MERGE_LATE, v);
    check(v == 0, $sformatf("MERGE_LATE %0d after the second port reset", v));
    set_latcomp(1, 0);

    // Core reset alone in mid-traffic, then traffic
    $display("INFO %0t: core reset", $realtime);
    for (int p = 0; p < P; p++)
    for (int i = 0; i < 60; i++)
    if (p != 3 || i < 15) push_frame(p, traffic_range(64, 1518), 0, 30, 6, 0);
    repeat (3000) @(posedge core_clk);
    service_completions();
    core_reset(first_after);
    setup_capture(CMPL_BASE_B, 2000);
    random_traffic(8, 20_000.0, 50);
    drain(12_000.0);
    // A core reset disables each receiver from the closing of its FIFO until
    // software applies a configuration, so an mPacket in the first cycle after
    // the reset is neither recorded nor counted
    for (int p = 0; p < P; p++) begin
      if (frames[first_after[p]].pin_edge == release_edge[p]) begin
        first_cycle_core++;
        check(!counted_after_core_reset(first_after[p]), $sformatf(
              "port %0d: mPacket in the first cycle after the core reset taken while disabled", p));
      end
      $display(
          "INFO first frame after the core reset on port %0d (%s): %s", p,
          frames[first_after[p]].pin_edge == release_edge[p] ? "in the first cycle" : "after the frame on the wire",
          fate_after_core_reset(first_after[p]));
    end
    check(first_cycle_core > 0, "no port idle when the core reset ended");

    // Counters of the segment after the core reset against the ring
    begin
      int unsigned pk_records;
      int unsigned pk_drops;
      int unsigned bld;
      longint bld_total;
      int seg_frames;
      bld_total  = 0;
      seg_frames = 0;
      reg_read(REG_PK_RECORDS, pk_records);
      reg_read(REG_PK_DROPS, pk_drops);
      for (int p = 0; p < P; p++) begin
        reg_read(REG_BLD_BASE + REG_BLD_STRIDE * p, bld);
        bld_total += bld;
        for (int k = 0; k < port_recs[p].size(); k++)
        if (port_recs[p][k].seg == segment) seg_frames++;
      end
      $display(
          "INFO after the core reset: BLD_RECORDS %0d, PK_RECORDS %0d, PK_DROPS %0d, frame records %0d, packer markers %0d",
          bld_total, pk_records, pk_drops, seg_frames, seg_pk_markers);
      check(pk_records == seg_frames + seg_pk_markers, "PK_RECORDS against the ring");
      check(pk_drops == seg_pk_dropped, "PK_DROPS against the drop markers");
      check(bld_total == seg_frames + seg_pk_dropped,
            "BLD_RECORDS against the ring and drop markers");
    end

    // Final accounting
    check_accounting();
    reg_read(REG_DMA_STATUS, v);
    check((v & DMA_STATUS_ERROR) == 0, $sformatf("DMA status 0x%08h", v));
    reg_read(REG_FIFO_OVERFLOW, v);
    check(v == 0, $sformatf("receive FIFO overflow 0x%x", v));
    reg_read(REG_MERGE_LATE, v);
    check(v == 0, $sformatf("MERGE_LATE %0d after the core reset", v));
    check(late_records == 0, $sformatf("%0d records carry the late flag", late_records));

    $display(
        "RESULT %0d records checked (%0d frames, %0d pads, %0d builder and %0d packer drop markers), %0d buffers, %0d checks, %0d errors",
        records_checked, frame_records, pad_records, bld_drop_records, pk_drop_records,
        buffers_done, checks, errors);
    $display("RESULT analysis results driven for %0d ENDs, words 2 and 3 checked on %0d frame records",
             results_driven, words_checked);
    check(words_checked == frame_records && words_checked > 10000,
          "analysis fields not checked on every frame record");
    $display(
        "MEASURE record time against pin time, locked records: worst %.3f ns, mean %.3f ns over %0d",
        max_time_err, n_time_err > 0 ? sum_time_err / n_time_err : 0.0, n_time_err);
    $display("INFO %0d unlocked and %0d late records, %0d AXI bursts of %0d beats",
             unlocked_records, late_records, axi_bursts, axi_beats);
    $display(
        "MEASURE record time against pin time, unlocked records: worst %.3f ns, %0d of %0d off by more than 1 ns",
        max_unlocked_err, unlocked_far, unlocked_records);
    $display(
        "MEASURE receive latency, first octet at the pins to core time at the record builder: %.2f to %.2f ns over %0d STARTs",
        pipe_min, pipe_max, pipe_count);
    if (errors == 0 && records_checked >= MIN_RECORDS) $display("TEST PASSED");
    else
      $fatal(
          1,
          "TEST FAILED: %0d errors, %0d records checked (minimum %0d)",
          errors,
          records_checked,
          MIN_RECORDS
      );
    $finish;
  end

  initial begin
    #(WATCHDOG_NS);
    $fatal(1, "TEST FAILED: watchdog at %0t", $realtime);
  end

endmodule
