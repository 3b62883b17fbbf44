// =============================================================================
// tb.sv : gate mirror unit testbench
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module tb;

  localparam int TW = `ISL_TIME_W;
  localparam longint CYCLE_UNITS = 167772;
  localparam longint LAG_UNITS = 120 * 65536;
  longint            lag_units = LAG_UNITS;
  localparam longint SEC = 1000000000;
  localparam int LAT = `ISL_GATE_LAT;

  import "DPI-C" function void gm_init();
  import "DPI-C" function void gm_entry(input int k, input int gates, input int ivl);
  import "DPI-C" function int gm_commit(input int len, input longint cycle, input longint ext,
                                        input longint base, input longint change, input longint now);
  import "DPI-C" function void gm_step(input longint ts, input longint new_off);
  import "DPI-C" function void gm_disable(input longint t);
  import "DPI-C" function int gm_gates(input longint t);
  import "DPI-C" function int gm_idle(input longint t);
  import "DPI-C" function int gm_list_err(input longint t);
  import "DPI-C" function int gm_reload_between(input longint a, input longint b);
  import "DPI-C" function int gm_closed_between(input longint a, input longint b);
  import "DPI-C" function longint gm_left(input longint t_units, input int c, input int step_on,
                                          input longint step_mono, input int chg_on, output int cut);

  // =========================================================================
  // Design under test
  // =========================================================================
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic [          TW-1:0] core_time = '0;
  logic                    step_pending = 1'b0;
  logic [          TW-1:0] step_time = '0;
  logic [             3:0] step_epoch = '0;
  logic [          TW-1:0] step_offset = '0;
  logic                    rb_valid = 1'b0;
  logic                    rb_write = 1'b0;
  logic [            19:0] rb_addr = '0;
  logic [            31:0] rb_wdata = '0;
  logic                    rb_ack;
  logic [            31:0] rb_rdata;
  logic                    s_rx_valid = 1'b0;
  logic [`ISL_RXE_W-1:0]   s_rx_entry = '0;
  logic                    pe_valid = 1'b0;
  logic [             2:0] pe_class = '0;
  logic [             7:0] gw_open;
  logic [             7:0] gw_gap;
  logic [   `ISL_GK_W-1:0] gw_kind;
  logic [             2:0] gw_oct;
  logic                    pg_valid;
  logic [   `ISL_PG_W-1:0] pg_data;

  isl_gate_mirror #(
      .PORT(1)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_time   (core_time),
      .step_pending(step_pending),
      .step_time   (step_time),
      .step_epoch  (step_epoch),
      .step_offset (step_offset),
      .cfg_apply   (1'b0),
      .cfg_key     (64'd0),
      .rb_valid    (rb_valid),
      .rb_write    (rb_write),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (rb_ack),
      .rb_rdata    (rb_rdata),
      .s_rx_valid  (s_rx_valid),
      .s_rx_entry  (s_rx_entry),
      .pe_valid    (pe_valid),
      .pe_class    (pe_class),
      .gw_open     (gw_open),
      .gw_gap      (gw_gap),
      .gw_kind     (gw_kind),
      .gw_oct      (gw_oct),
      .pg_valid    (pg_valid),
      .pg_data     (pg_data)
  );

  always #1.28 clk = ~clk;

  longint cycle_count = 0;
  always @(posedge clk) begin
    core_time <= core_time + TW'(CYCLE_UNITS);
    cycle_count <= cycle_count + 1;
  end

  // =========================================================================
  // Checks
  // =========================================================================
  int errors = 0;
  int checks = 0;
  int frames = 0;
  int cut_seen = 0;
  int guard_seen = 0;
  int closed_seen = 0;
  int gap_seen = 0;
  int change_in_frame = 0;
  int step_in_flight = 0;
  int long_left = 0;
  int unknown_entries = 0;
  int held_told = 0;
  int class_changes = 0;
  int fragments = 0;
  int own_mid[8];
  int class_frames[8];
  int hold_frames = 0;
  longint hold_from_ns = -1;
  longint hold_to_ns = -1;
  int prev_class = -1;

  task automatic check(input bit cond, input string msg);
    checks++;
    if (!cond) begin
      errors++;
      if (errors < 40) $error("%0t: %s", $time, msg);
    end
  endtask

  // =========================================================================
  // Register bus
  // =========================================================================
  function automatic logic [19:0] addr(input logic [11:0] off);
    return 20'h11000 + {8'd0, off};
  endfunction

  task automatic reg_write(input logic [11:0] off, input logic [31:0] data);
    @(posedge clk);
    rb_valid <= 1'b1;
    rb_write <= 1'b1;
    rb_addr  <= addr(off);
    rb_wdata <= data;
    do @(posedge clk); while (!rb_ack);
    rb_valid <= 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] off, output logic [31:0] data);
    @(posedge clk);
    rb_valid <= 1'b1;
    rb_write <= 1'b0;
    rb_addr  <= addr(off);
    do @(posedge clk); while (!rb_ack);
    data = rb_rdata;
    rb_valid <= 1'b0;
  endtask

  // =========================================================================
  // Time base stand-in
  // =========================================================================
  longint offset_now = 0;
  longint step_mono = 0;
  int     step_on_model = 0;

  function automatic longint now_ns();
    return longint'(core_time[TW-1:16]);
  endfunction

  // A step at mono ts, acknowledged well after its instant
  task automatic do_step(input longint lead, input longint delta);
    longint ts;
    ts = now_ns() + lead;
    step_mono = ts;
    @(posedge clk);
    step_time    <= {ts[63:0], 16'd0};
    step_offset  <= {(offset_now + delta), 16'd0};
    step_epoch   <= step_epoch + 1;
    step_pending <= 1'b1;
    step_on_model = 1;
    gm_step(ts, offset_now + delta);
    while (now_ns() < ts + 3000) @(posedge clk);
    offset_now = offset_now + delta;
    step_pending <= 1'b0;
    @(posedge clk);
    step_on_model = 0;
  endtask

  // =========================================================================
  // Lists
  // =========================================================================
  int     chg_state = 0;  // 0 none, 1 pending known, 2 uncertain
  longint chg_open_from = 0;
  int     list_len;

  task automatic write_list(input int len, input int ivl_min, input int ivl_max, input int mode);
    reg_write(`ISL_GM_INDEX, 32'd0);
    for (int k = 0; k < len; k++) begin
      int g;
      int ivl;
      ivl = $urandom_range(ivl_max, ivl_min);
      case (mode)
        0: g = $urandom_range(255, 0);
        default: g = (k % 2 == 0) ? 8'hF0 : 8'h0F;
      endcase
      reg_write(`ISL_GM_GATES, 32'(g));
      reg_write(`ISL_GM_INTERVAL, 32'(ivl));
      gm_entry(k, g, ivl);
    end
    list_len = len;
  endtask

  // Reset values, every RW register read back within its field, and admin
  // rows read back through INDEX
  task automatic check_registers();
    logic [11:0] offsets[12] = '{`ISL_GM_CTRL, `ISL_GM_LIST_LEN, `ISL_GM_BASE_NS, `ISL_GM_BASE_SEC_LO,
                                `ISL_GM_BASE_SEC_HI, `ISL_GM_CYCLE, `ISL_GM_EXTENSION, `ISL_GM_CHANGE_NS,
                                `ISL_GM_CHANGE_SEC_LO, `ISL_GM_CHANGE_SEC_HI, `ISL_GM_INDEX,
                                `ISL_GM_OPER_LEN};
    logic [31:0] values[11] = '{32'h0000_0001, 32'h0000_03E8, 32'h3B9A_C9FF, 32'hA5A5_5A5A,
                                32'h0000_1234, 32'h0012_3456, 32'h0000_0789, 32'h1234_5678,
                                32'h5A5A_A5A5, 32'h0000_4321, 32'h0001_0155};
    logic [31:0] rd;
    foreach (offsets[i]) begin
      reg_read(offsets[i], rd);
      check(rd == 32'd0, $sformatf("register 0x%03h reads 0x%08h after reset", offsets[i], rd));
    end
    reg_read(`ISL_GM_CURRENT, rd);
    check(rd == 32'd0, $sformatf("CURRENT reads 0x%08h after reset", rd));
    foreach (values[i]) begin
      reg_write(offsets[i], values[i]);
      reg_read(offsets[i], rd);
      check(rd == values[i], $sformatf("register 0x%03h reads 0x%08h after 0x%08h", offsets[i], rd,
                                       values[i]));
    end
    reg_write(`ISL_GM_CTRL, 32'd0);
    reg_write(`ISL_GM_INDEX, 32'd0);
    for (int k = 0; k < 4; k++) write_entry(k, 8'h3C ^ k, 100 + 7 * k);
    reg_read(`ISL_GM_INDEX, rd);
    check(rd == 32'd4, $sformatf("INDEX reads %0d after four entries", rd));
    for (int k = 0; k < 4; k++) begin
      reg_write(`ISL_GM_INDEX, 32'(k));
      reg_read(`ISL_GM_GATES, rd);
      check(rd == 32'(8'h3C ^ k), $sformatf("admin entry %0d gates 0x%02h", k, rd));
      reg_read(`ISL_GM_INTERVAL, rd);
      check(rd == 32'(100 + 7 * k), $sformatf("admin entry %0d interval %0d", k, rd));
    end
  endtask

  // The operational list of a commit read back (arguments: length, cycle,
  // extension, every interval)
  task automatic check_oper(input int len, input longint cycle, input longint ext, input int ivl);
    logic [31:0] rd;
    reg_read(`ISL_GM_OPER_LEN, rd);
    check(rd == 32'(len), $sformatf("OPER_LEN %0d, expected %0d", rd, len));
    reg_read(`ISL_GM_OPER_CYCLE, rd);
    check(rd == 32'(cycle), $sformatf("OPER_CYCLE %0d, expected %0d", rd, cycle));
    reg_read(`ISL_GM_OPER_EXT, rd);
    check(rd == 32'(ext), $sformatf("OPER_EXT %0d, expected %0d", rd, ext));
    reg_read(`ISL_GM_CURRENT, rd);
    check(rd[17], "CURRENT does not show a running list");
    for (int k = 0; k < len; k += len / 4) begin
      reg_write(`ISL_GM_INDEX, 32'h0001_0000 | 32'(k));
      reg_read(`ISL_GM_INTERVAL, rd);
      check(rd == 32'(ivl), $sformatf("operational entry %0d interval %0d, expected %0d", k, rd, ivl));
    end
    reg_write(`ISL_GM_INDEX, 32'd0);
  endtask

  task automatic write_entry(input int k, input int g, input int ivl);
    reg_write(`ISL_GM_INDEX, 32'(k));
    reg_write(`ISL_GM_GATES, 32'(g));
    reg_write(`ISL_GM_INTERVAL, 32'(ivl));
    gm_entry(k, g, ivl);
  endtask

  // Base and change in linear ns; returns 1 when accepted
  task automatic commit(input int len, input longint cycle, input longint ext, input longint base,
                        input longint change, input bit expect_ok);
    logic [31:0] st;
    int ok;
    longint now;
    reg_write(`ISL_GM_LIST_LEN, 32'(len));
    reg_write(`ISL_GM_CYCLE, 32'(cycle));
    reg_write(`ISL_GM_EXTENSION, 32'(ext));
    reg_write(`ISL_GM_BASE_NS, 32'(base % SEC));
    reg_write(`ISL_GM_BASE_SEC_LO, 32'(base / SEC));
    reg_write(`ISL_GM_BASE_SEC_HI, 32'd0);
    reg_write(`ISL_GM_CHANGE_NS, 32'(change % SEC));
    reg_write(`ISL_GM_CHANGE_SEC_LO, 32'(change / SEC));
    reg_write(`ISL_GM_CHANGE_SEC_HI, 32'd0);
    reg_write(`ISL_GM_STATUS, 32'h1FF);
    now = now_ns();
    reg_write(`ISL_GM_COMMIT, 32'd1);
    chg_state = 2;
    do reg_read(`ISL_GM_STATUS, st); while (st[`ISL_GM_ST_BUSY]);
    ok = (st[`ISL_GM_ST_PENDING] == 1'b1);
    check(ok == expect_ok, $sformatf("commit accepted %0d, expected %0d", ok, expect_ok));
    if (expect_ok) begin
      check(gm_commit(len, cycle, ext, base, change, now) == 1, "model refused an accepted commit");
      chg_open_from = cycle_count;
      chg_state = 1;
    end else begin
      check(st[`ISL_GM_ST_REFUSED], "REFUSED not set");
      chg_state = (chg_state == 2) ? 1 : chg_state;
    end
  endtask

  // =========================================================================
  // Traffic: back-to-back mPackets, entries presented after their octets
  // =========================================================================
  // Express frames and preempted frames cut into fragments, with express
  // frames between the fragments. The early class follows the parser's
  // contract: three cycles after the entry that releases octet 15 of a has_tag
  // frame or octet 13 of an untagged one, at the START of a continuation whose
  // frame is already settled, and at the END of an mPacket that never settles
  // (then with the default class).
  typedef struct {
    logic [1:0]  typ;
    int          kind;
    longint      t0;
    int          k;
    int          n;
    bit          last;
    int          len;
    int          cls;
    bit          dec;
    int          mid;
    int          fid;
    longint      ready;
  } entry_t;

  typedef struct {
    int cls;
    int need;
    int released;
    bit settled;
  } frame_t;

  entry_t pending_q[$];
  longint wire_units;
  bit     traffic_on = 1'b0;
  int     long_share = 0;
  int     preempt_share = 0;
  int     bubble_share = 0;
  int     default_class;
  int     fid_next = 0;
  int     mid_next = 0;

  localparam int OCT[8] = '{0, 20972, 41943, 62915, 83886, 104858, 125829, 146801};

  function automatic frame_t new_frame();
    frame_t f;
    bit has_tag;
    has_tag = $urandom_range(3, 0) != 0;
    f.cls = has_tag ? $urandom_range(7, 0) : default_class;
    f.need = has_tag ? 16 : 14;
    f.released = 0;
    f.settled = 1'b0;
    fid_next++;
    return f;
  endfunction

  function automatic int frame_len();
    int pick;
    pick = $urandom_range(99, 0);
    if (pick < 2) return $urandom_range(20, 1);
    if (pick < 2 + long_share) return $urandom_range(2000, 200);
    return $urandom_range(128, 64);
  endfunction

  // One mPacket of len octets; mcrc marks a non-final fragment
  task automatic queue_mpacket(input int kind, input int len, input bit mcrc, inout frame_t f);
    int nd;
    int dec_k;
    int cls;
    int rel;
    entry_t e;
    nd = (len + 7) / 8;
    if (nd == 0) nd = 1;

    // Entry that settles the class: -1 for the START, else a DATA index
    dec_k = f.settled ? -1 : nd - 1;
    cls = f.settled ? f.cls : default_class;
    for (int k = 0; k < nd && !f.settled; k++) begin
      int n;
      n = (k == nd - 1) ? len - 8 * k : 8;
      if (k < nd - 1) rel = (k == 0) ? 4 : 8;
      else rel = ((k > 0) ? 4 : 0) + n - (mcrc ? 4 : 0);
      if (rel < 0) rel = 0;
      f.released += rel;
      if (f.released >= f.need) begin
        f.settled = 1'b1;
        dec_k = k;
        cls = f.cls;
      end
    end

    e.typ = `ISL_RXT_START;
    e.kind = kind;
    e.t0 = wire_units;
    e.k = 0;
    e.n = 0;
    e.last = 0;
    e.len = len;
    e.cls = cls;
    e.dec = (dec_k == -1);
    e.mid = mid_next;
    e.fid = fid_next;
    e.ready = wire_units + lag_units;
    pending_q.push_back(e);
    for (int k = 0; k < nd; k++) begin
      e.typ = `ISL_RXT_DATA;
      e.k = k;
      e.last = (k == nd - 1);
      e.n = e.last ? len - 8 * k : 8;
      e.dec = (dec_k == k);
      e.ready = wire_units + longint'(k) * CYCLE_UNITS + OCT[e.n-1] + lag_units;
      pending_q.push_back(e);
    end
    mid_next++;
    wire_units = wire_units + longint'(len + 20) * 20971;
  endtask

  task automatic queue_frame();
    frame_t f;
    frame_t x;
    int len;
    f = new_frame();
    if ($urandom_range(99, 0) >= preempt_share) begin
      queue_mpacket(`ISL_KIND_EXPRESS, frame_len(), 1'b0, f);
    end else begin
      int pieces;
      pieces = $urandom_range(3, 2);
      for (int i = 0; i < pieces; i++) begin
        bit final_piece;
        final_piece = (i == pieces - 1);
        // short start fragments settle their class only in a continuation
        if (i == 0 && $urandom_range(3, 0) == 0) len = $urandom_range(24, 5);
        else len = frame_len();
        queue_mpacket(i == 0 ? `ISL_KIND_START : `ISL_KIND_CONT, len, !final_piece, f);
        if (!final_piece && $urandom_range(1, 0) == 1) begin
          x = new_frame();
          queue_mpacket(`ISL_KIND_EXPRESS, frame_len(), 1'b0, x);
        end
      end
    end
  endtask

  // Driven entries, checked LAT cycles later
  typedef struct {
    entry_t e;
    longint cyc;
    bit     step_on;
  } sent_t;

  sent_t  sent_q[$];
  longint dec_cycle[int];
  int     pe_at[longint];
  int     hold = 0;

  always @(posedge clk) begin
    s_rx_valid <= 1'b0;
    if (traffic_on && pending_q.size() < 64) queue_frame();
    if (hold > 0) begin
      hold--;
    end else if (pending_q.size() > 0 && longint'(core_time) >= pending_q[0].ready + 0) begin
      entry_t e;
      logic [`ISL_RXE_W-1:0] w;
      sent_t s;
      e = pending_q.pop_front();
      w = '0;
      w[`ISL_RXE_TYPE] = e.typ;
      if (e.typ == `ISL_RXT_START) begin
        w[42+63:42] = 64'(e.t0 >>> 16);
        w[`ISL_RXS_FRAC] = e.t0[15:0];
        w[`ISL_RXS_KIND] = 3'(e.kind);
      end else begin
        w[`ISL_RXD_NBYTES] = 4'(e.n);
        w[`ISL_RXD_LAST] = e.last;
        w[`ISL_RXD_LEN] = 14'(e.len);
      end
      s_rx_valid <= 1'b1;
      s_rx_entry <= w;
      s.e = e;
      s.cyc = cycle_count;
      s.step_on = step_pending;
      sent_q.push_back(s);
      if (e.dec) begin
        dec_cycle[e.mid] = cycle_count;
        pe_at[cycle_count+3] = e.cls;
      end
      // idle cycles from the receive FIFO early in an mPacket
      if (e.typ == `ISL_RXT_DATA && e.k < 2 && !e.last && $urandom_range(99, 0) < bubble_share)
        hold = $urandom_range(2, 1);
    end
  end

  // Early class, ISL_PARSE_LAT cycles after the entry that settles it
  always @(posedge clk) begin
    pe_valid <= pe_at.exists(cycle_count);
    pe_class <= pe_at.exists(cycle_count) ? 3'(pe_at[cycle_count]) : 3'd0;
    pe_at.delete(cycle_count);
  end

  // =========================================================================
  // Expected results from the model
  // =========================================================================
  int     m_closed_in[8];
  int     m_guard_in[8];
  int     m_open_first;
  bit     m_told;
  longint m_t_first;
  longint m_prev_last = 0;
  int     m_gap;
  int     m_err;
  int     m_step_on;
  bit     pend_at[longint];
  int     m_chg_state;
  longint m_step_mono;

  function automatic longint entry_time(input entry_t e);
    return e.t0 + longint'(e.k) * CYCLE_UNITS;
  endfunction

  task automatic check_entry(input sent_t s);
    entry_t e;
    longint tt;
    int g;
    int kind;
    int oct;
    int cls;
    int dec_closed[8];
    int dec_guard[8];
    int held_closed[8];
    int held_guard[8];
    int oct_of[8];
    e = s.e;
    tt = (e.typ == `ISL_RXT_START) ? e.t0 : entry_time(e);
    g = gm_gates(tt >>> 16);
    check(gw_open == 8'(g), $sformatf("frame %0d entry %0d gw_open %h, expected %h", e.fid, e.k,
                                      gw_open, g));
    if (e.typ == `ISL_RXT_START) begin
      m_t_first = e.t0;
      m_open_first = g;
      m_gap = gm_closed_between(m_prev_last, e.t0);
      m_err = gm_list_err(e.t0 >>> 16);
      m_step_on = pend_at.exists(s.cyc + 2) ? pend_at[s.cyc + 2] : 1'b0;
      m_step_mono = step_mono;
      m_chg_state = chg_state;
      m_told = 1'b0;
      if (s.cyc < chg_open_from + 8 && chg_state == 1) m_chg_state = 2;
      foreach (m_closed_in[c]) begin
        m_closed_in[c] = 0;
        m_guard_in[c] = 0;
      end
      if ((e.t0 >>> 16) >= hold_from_ns && (e.t0 >>> 16) < hold_to_ns) hold_frames++;
      check(gw_gap == 8'(m_gap), $sformatf("frame %0d gw_gap %h, expected %h", e.fid, gw_gap, m_gap));
      if (m_gap != 0) gap_seen++;
      check(gw_kind == 4'(m_err << `ISL_GK_LIST_ERR) && gw_oct == 0,
            $sformatf("frame %0d START gw_kind %h", e.fid, gw_kind));
      return;
    end

    // Octet by octet, after the decisions held from earlier entries
    foreach (held_closed[c]) begin
      held_closed[c] = m_closed_in[c];
      held_guard[c] = m_guard_in[c];
    end
    foreach (dec_closed[c]) begin
      dec_closed[c] = 0;
      dec_guard[c] = 0;
      oct_of[c] = 0;
    end
    for (int j = 0; j < e.n; j++) begin
      longint to;
      int gj;
      to = entry_time(e) + OCT[j];
      gj = gm_gates(to >>> 16);
      for (int c = 0; c < 8; c++) begin
        if (!gj[c] && !m_closed_in[c]) begin
          m_closed_in[c] = 1;
          dec_closed[c] = 1;
          oct_of[c] = j;
          if (m_open_first[c] && !gm_reload_between(m_t_first >>> 16, to >>> 16)) begin
            dec_guard[c] = 1;
            m_guard_in[c] = 1;
          end
        end
      end
    end

    // Class: known when the early class came no later than stage 5 of the
    // entry. Decisions of entries before it are told with the first entry
    // that knows it, at octet 0.
    cls = e.cls;
    if (!dec_cycle.exists(e.mid) || dec_cycle[e.mid] > s.cyc + 2) begin
      kind = 0;
      oct = 0;
      unknown_entries++;
    end else begin
      kind = (dec_closed[cls] << `ISL_GK_CLOSED) | (dec_guard[cls] << `ISL_GK_GUARD);
      oct = (dec_closed[cls] != 0) ? oct_of[cls] : 0;
      if (!m_told && held_closed[cls] != 0) begin
        kind = (1 << `ISL_GK_CLOSED) | (held_guard[cls] << `ISL_GK_GUARD);
        oct = 0;
        held_told++;
      end
      m_told = 1'b1;
      if (dec_closed[cls] != 0 && e.k >= 2) own_mid[cls]++;
    end
    check(gw_kind == 4'(kind) && gw_oct == 3'(oct),
          $sformatf("frame %0d mPacket %0d entry %0d class %0d gw_kind %h oct %0d, expected %h oct %0d",
                    e.fid, e.mid, e.k, cls, gw_kind, gw_oct, kind, oct));

    if (e.last) begin
      longint t_last;
      int g_last;
      int closed_vec;
      int c;
      int cut;
      int cut_alt;
      longint left;
      longint left_alt;
      logic [`ISL_PG_W-1:0] x;
      frames++;
      c = e.cls;
      class_frames[c]++;
      if (prev_class >= 0 && prev_class != c) class_changes++;
      prev_class = c;
      if (e.kind != `ISL_KIND_EXPRESS) fragments++;
      t_last = entry_time(e) + OCT[e.n-1];
      m_prev_last = t_last;
      g_last = gm_gates(t_last >>> 16);
      closed_vec = 0;
      for (int q = 0; q < 8; q++) closed_vec |= m_closed_in[q] << q;
      left = gm_left(m_t_first, c, m_step_on, m_step_mono, m_chg_state == 1, cut);
      left_alt = gm_left(m_t_first, c, m_step_on, m_step_mono, m_chg_state != 0, cut_alt);
      if (m_chg_state != 2) begin
        left_alt = left;
        cut_alt = cut;
      end
      x = pg_data;
      check(pg_valid, $sformatf("frame %0d no pg_valid", e.fid));
      check(x[`ISL_PG_FIRST] == m_open_first[c], $sformatf("frame %0d PG_FIRST", e.fid));
      check(x[`ISL_PG_LAST] == g_last[c], $sformatf("frame %0d PG_LAST", e.fid));
      check(x[`ISL_PG_OPEN_FIRST] == 8'(m_open_first), $sformatf("frame %0d OPEN_FIRST", e.fid));
      check(x[`ISL_PG_OPEN_LAST] == 8'(g_last), $sformatf("frame %0d OPEN_LAST %h exp %h", e.fid,
                                                          x[`ISL_PG_OPEN_LAST], g_last));
      check(x[`ISL_PG_CLOSED_IN] == 8'(closed_vec), $sformatf("frame %0d CLOSED_IN", e.fid));
      check(x[`ISL_PG_CLOSED] == m_closed_in[c], $sformatf("frame %0d CLOSED", e.fid));
      check(x[`ISL_PG_GUARD] == m_guard_in[c], $sformatf("frame %0d GUARD", e.fid));
      check(x[`ISL_PG_CLOSED_GAP] == 8'(m_gap), $sformatf("frame %0d CLOSED_GAP", e.fid));
      check(x[`ISL_PG_LIST_ERR] == m_err, $sformatf("frame %0d LIST_ERR", e.fid));
      check(x[`ISL_PG_IDLE] == gm_idle(m_t_first >>> 16), $sformatf("frame %0d IDLE", e.fid));
      check((x[`ISL_PG_LEFT] == 32'(left) && x[`ISL_PG_CUT] == cut) ||
            (x[`ISL_PG_LEFT] == 32'(left_alt) && x[`ISL_PG_CUT] == cut_alt),
            $sformatf("frame %0d class %0d left %0d cut %0d, expected %0d cut %0d (t0 %0d ns)",
                      e.fid, c, x[`ISL_PG_LEFT], x[`ISL_PG_CUT], left, cut, m_t_first >>> 16));
      if (x[`ISL_PG_CUT]) cut_seen++;
      if (!x[`ISL_PG_CUT] && x[`ISL_PG_LEFT] > 32'd17000000 && x[`ISL_PG_LEFT] != 32'hFFFFFFFF)
        long_left++;
      if (m_guard_in[c]) guard_seen++;
      if (m_closed_in[c]) closed_seen++;
      if (gm_reload_between(m_t_first >>> 16, t_last >>> 16)) change_in_frame++;
      dec_cycle.delete(e.mid);
    end else begin
      check(!pg_valid, "pg_valid on an entry that is not last");
    end
  endtask

  always @(posedge clk) begin
    #0.1;
    pend_at[cycle_count] = step_pending;
    if (sent_q.size() > 0 && sent_q[0].cyc + LAT + 1 == cycle_count) begin
      sent_t s;
      s = sent_q.pop_front();
      check_entry(s);
    end
  end

  // =========================================================================
  // Scenarios
  // =========================================================================
  task automatic wait_ns(input longint ns);
    longint until_ns;
    until_ns = now_ns() + ns;
    while (now_ns() < until_ns) @(posedge clk);
  endtask

  function automatic longint ptp_now();
    return now_ns() + offset_now;
  endfunction

  logic [31:0] rd;
  int busy_seen = 0;

  always @(posedge clk) if (u_dut.u_phase.busy) busy_seen++;

  // Wait until the PTP time passes the change time the block reports
  task automatic wait_change(input longint margin);
    logic [31:0] lo_word;
    logic [31:0] hi_word;
    longint e;
    reg_read(`ISL_GM_CHANGE_LO, lo_word);
    reg_read(`ISL_GM_CHANGE_HI, hi_word);
    e = {hi_word, lo_word};
    while (ptp_now() < e + margin) @(posedge clk);
  endtask


  // =========================================================================
  // Close table read point against the swap hold
  // =========================================================================
  // A 9,216-octet frame whose first octet lies 400 ns before a swap is
  // presented 1,700 ns late, so its END comes after a commit accepted at the
  // end of the hold has begun to rebuild the close table of the old bank.
  // Its time left must still come from the old list.
  longint swap_ns = -1;
  longint long_end_cyc = -1;
  longint build_write_cyc = -1;
  bit     build_watch = 0;
  bit     long_watch = 0;
  logic [`ISL_PG_W-1:0] long_pg;

  always @(posedge clk) begin
    if (u_dut.swap) swap_ns = now_ns();
    if (build_watch && u_dut.build_ct_en && build_write_cyc < 0) build_write_cyc = cycle_count;
    if (long_watch && s_rx_valid && s_rx_entry[`ISL_RXE_TYPE] == `ISL_RXT_DATA &&
        s_rx_entry[`ISL_RXD_LAST] && s_rx_entry[`ISL_RXD_LEN] == 14'd9216)
      long_end_cyc = cycle_count;
    if (long_watch && pg_valid) long_pg = pg_data;
  end

  task automatic scenario_hold();
    longint e_ptp;
    longint e_mono;
    longint base_a;
    longint c_ptp;
    longint commit_ns;
    frame_t f;
    logic [31:0] st;
    traffic_on = 1'b0;
    while (pending_q.size() != 0 || sent_q.size() != 0) @(posedge clk);
    do begin
      wait_ns(2000);
      reg_read(`ISL_GM_STATUS, st);
    end while (st[`ISL_GM_ST_PENDING] || st[`ISL_GM_ST_BUSY]);
    wait_ns(5000);

    // List A: class 0 open for 850 ns of every 1,000 ns
    write_entry(0, 8'hFF, 850);
    write_entry(1, 8'h00, 150);
    base_a = ptp_now() - 5000;
    commit(2, 1000, 0, base_a, ptp_now() + 20000, 1);
    wait_change(1000);
    wait_ns(5000);

    // List B from a cycle start of list A
    write_entry(0, 8'h0F, 400);
    write_entry(1, 8'hF0, 600);
    e_ptp = base_a + ((ptp_now() + 25000 - base_a) / 1000 + 1) * 1000;
    e_mono = e_ptp - offset_now;
    commit(2, 1000, 0, e_ptp, e_ptp, 1);
    f = new_frame();
    f.cls = 0;
    f.need = 16;
    wire_units = (e_mono - 400) * 65536;
    lag_units = 1700 * 65536;
    long_watch = 1'b1;
    queue_mpacket(`ISL_KIND_EXPRESS, 9216, 1'b0, f);
    swap_ns = -1;
    while (swap_ns < 0) @(posedge clk);

    // List C into the bank that list A left, committed at the end of the hold
    write_entry(0, 8'hFF, 300);
    write_entry(1, 8'h00, 700);
    c_ptp = e_ptp + 200000;
    reg_write(`ISL_GM_LIST_LEN, 32'd2);
    reg_write(`ISL_GM_CYCLE, 32'd1000);
    reg_write(`ISL_GM_EXTENSION, 32'd0);
    reg_write(`ISL_GM_BASE_NS, 32'(c_ptp % SEC));
    reg_write(`ISL_GM_BASE_SEC_LO, 32'(c_ptp / SEC));
    reg_write(`ISL_GM_BASE_SEC_HI, 32'd0);
    reg_write(`ISL_GM_CHANGE_NS, 32'(c_ptp % SEC));
    reg_write(`ISL_GM_CHANGE_SEC_LO, 32'(c_ptp / SEC));
    reg_write(`ISL_GM_CHANGE_SEC_HI, 32'd0);
    reg_write(`ISL_GM_STATUS, 32'h1FF);
    check(now_ns() < swap_ns + `ISL_GM_HOLD - 20, "list C written too late for the hold test");
    while (now_ns() < swap_ns + `ISL_GM_HOLD - 12) @(posedge clk);
    reg_write(`ISL_GM_COMMIT, 32'd1);
    reg_read(`ISL_GM_STATUS, st);
    check(st[`ISL_GM_ST_REFUSED] && !st[`ISL_GM_ST_BUSY] && !st[`ISL_GM_ST_PENDING],
          "commit inside the swap hold not refused");
    reg_write(`ISL_GM_STATUS, 32'h1FF);
    while (now_ns() < swap_ns + `ISL_GM_HOLD + 4) @(posedge clk);
    build_watch = 1'b1;
    commit_ns = now_ns();
    reg_write(`ISL_GM_COMMIT, 32'd1);
    reg_read(`ISL_GM_STATUS, st);
    check(!st[`ISL_GM_ST_REFUSED] && (st[`ISL_GM_ST_BUSY] || st[`ISL_GM_ST_PENDING]),
          "commit after the swap hold refused");

    // The long frame ends while the build rewrites row 0 of the old bank
    while (pending_q.size() != 0 || sent_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    long_watch = 1'b0;
    check(build_write_cyc >= 0 && long_end_cyc > build_write_cyc,
          $sformatf("END at cycle %0d not after the first rebuilt row at %0d", long_end_cyc,
                    build_write_cyc));
    check(long_pg[`ISL_PG_LEFT] == 32'd250 && !long_pg[`ISL_PG_CUT] && long_pg[`ISL_PG_FIRST],
          $sformatf("long frame time left %0d cut %0d, expected 250 from the old list",
                    long_pg[`ISL_PG_LEFT], long_pg[`ISL_PG_CUT]));
    check(gm_commit(2, 1000, 0, c_ptp, c_ptp, commit_ns) == 1, "model refused list C");
    chg_open_from = cycle_count;
    chg_state = 1;
    lag_units = LAG_UNITS;
    do reg_read(`ISL_GM_STATUS, st); while (st[`ISL_GM_ST_BUSY]);
    $display("RESULT swap at %0d ns, commit at %0d ns, first rebuilt row at cycle %0d, long END at cycle %0d, time left %0d",
             swap_ns, commit_ns, build_write_cyc, long_end_cyc, long_pg[`ISL_PG_LEFT]);
  endtask

  // =========================================================================
  // Commits against the hold of an extended last cycle
  // =========================================================================
  // The running list has a 1,000 ns cycle and a 500 ns extension, and every
  // change lies 450 ns past one of its cycle starts, so its last entry is
  // held for 450 ns before the change. The COMMIT write is timed so that the
  // hold starts a few ns either side of the lead after the sampled commit
  // time, which the test reads back from the sequencer. The first commit
  // measures the delay from the write to that sample.
  localparam longint LATE_CYCLE = 1000;
  localparam longint LATE_EXT = 500;
  localparam longint LATE_HELD = 450;
  longint late_base;
  longint commit_delay_ns = 13;

  task automatic late_commit(input longint margin, input longint tolerance, input bit expect_ok);
    longint e_ptp;
    longint hold_mono;
    longint issue_ns;
    longint sampled_ns;
    longint seen_margin;
    logic [31:0] st;
    logic [31:0] st_before;
    int ok;

    // Change time past a cycle start of the running list
    e_ptp = late_base + ((ptp_now() + 17500 - late_base) / LATE_CYCLE + 1) * LATE_CYCLE + LATE_HELD;
    hold_mono = e_ptp - LATE_HELD - offset_now;
    reg_write(`ISL_GM_LIST_LEN, 32'd2);
    reg_write(`ISL_GM_CYCLE, 32'(LATE_CYCLE));
    reg_write(`ISL_GM_EXTENSION, 32'd0);
    reg_write(`ISL_GM_BASE_NS, 32'(e_ptp % SEC));
    reg_write(`ISL_GM_BASE_SEC_LO, 32'(e_ptp / SEC));
    reg_write(`ISL_GM_BASE_SEC_HI, 32'd0);
    reg_write(`ISL_GM_CHANGE_NS, 32'(e_ptp % SEC));
    reg_write(`ISL_GM_CHANGE_SEC_LO, 32'(e_ptp / SEC));
    reg_write(`ISL_GM_CHANGE_SEC_HI, 32'd0);
    reg_read(`ISL_GM_STATUS, st_before);

    // COMMIT write timed against the hold start
    while (now_ns() + commit_delay_ns + margin < hold_mono - `ISL_GM_CHANGE_LEAD) @(posedge clk);
    issue_ns = now_ns();
    chg_state = 2;
    reg_write(`ISL_GM_COMMIT, 32'd1);
    do reg_read(`ISL_GM_STATUS, st); while (st[`ISL_GM_ST_BUSY]);
    sampled_ns = longint'(u_dut.u_phase.c_now_reg);
    commit_delay_ns = sampled_ns - issue_ns;
    seen_margin = hold_mono - sampled_ns - `ISL_GM_CHANGE_LEAD;
    check(e_ptp - offset_now - sampled_ns >= `ISL_GM_CHANGE_LEAD,
          "late commit: change itself inside the lead");
    check(seen_margin >= margin - tolerance && seen_margin <= margin + tolerance,
          $sformatf("late commit: hold %0d ns past the lead, aimed at %0d", seen_margin, margin));

    // Outcome against the model at the sampled time
    ok = (st[`ISL_GM_ST_PENDING] == 1'b1);
    check(ok == expect_ok, $sformatf("late commit %0d ns past the lead accepted %0d, expected %0d",
                                     seen_margin, ok, expect_ok));
    check(gm_commit(2, LATE_CYCLE, 0, e_ptp, e_ptp, sampled_ns) == ok,
          $sformatf("late commit %0d ns past the lead: model differs", seen_margin));
    if (ok) begin
      chg_open_from = cycle_count;
      chg_state = 1;
      hold_from_ns = hold_mono;
      hold_to_ns = hold_mono + LATE_HELD;
    end else begin
      chg_state = 1;
      check(st[`ISL_GM_ST_REFUSED], "late commit: REFUSED not set");
      check(st[`ISL_GM_ST_REFUSALS] == st_before[`ISL_GM_ST_REFUSALS] + 16'd1,
            $sformatf("late commit: REFUSALS %0d after %0d", st[`ISL_GM_ST_REFUSALS],
                      st_before[`ISL_GM_ST_REFUSALS]));
      reg_read(`ISL_GM_OPER_CYCLE, st);
      check(st == 32'(LATE_CYCLE), "late commit: operational cycle changed");
      reg_read(`ISL_GM_OPER_EXT, st);
      check(st == 32'(LATE_EXT), "late commit: operational extension changed");
    end
    $display("RESULT late commit, hold %0d ns past the lead (change %0d ns past it): %s",
             seen_margin, seen_margin + LATE_HELD, ok ? "accepted" : "refused");
  endtask

  task automatic scenario_late();
    logic [31:0] st;
    do begin
      wait_ns(2000);
      reg_read(`ISL_GM_STATUS, st);
    end while (st[`ISL_GM_ST_PENDING] || st[`ISL_GM_ST_BUSY]);

    // Running list with an extension above the held span
    write_entry(0, 8'h0F, 600);
    write_entry(1, 8'hF0, 400);
    late_base = ptp_now() - 3333;
    commit(2, LATE_CYCLE, LATE_EXT, late_base, ptp_now() + 20000, 1);
    wait_change(1000);
    wait_ns(5000);

    // New list, then two refusals and an acceptance at the lead
    write_entry(0, 8'h33, 500);
    write_entry(1, 8'hCC, 500);
    late_commit(-30, 20, 0);
    late_commit(-2, 3, 0);
    late_commit(4, 3, 1);
    wait_change(2000);
    check(hold_frames > 0, "no mPacket started in the held entry");
    $display("RESULT mPackets started in the held entry %0d", hold_frames);
  endtask

  initial begin
    gm_init();
    wire_units = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2000) @(posedge clk);
    wire_units = longint'(core_time) - LAG_UNITS;
    default_class = $urandom_range(7, 0);
    long_share = 15;
    preempt_share = 30;
    bubble_share = 15;
    traffic_on = 1'b1;

    // No list: every gate open
    wait_ns(3000);
    reg_read(`ISL_GM_STATUS, rd);
    check(!rd[`ISL_GM_ST_RUNNING], "running after reset");
    check_registers();

    // Step while idle, to a PTP time past one second
    do_step(1500, 64'd1000000000 + 64'd314159);

    // 1,024 entries at the minimum interval, base time in the past,
    // cycle shorter than the list
    write_list(1024, 64, 64, 0);
    reg_write(`ISL_GM_CTRL, 32'd1);
    commit(1024, 1024 * 64 - 100, 0, ptp_now() - 777777, ptp_now() + 30000, 1);
    wait_change(1000);
    reg_read(`ISL_GM_STATUS, rd);
    check(rd[`ISL_GM_ST_RUNNING] && !rd[`ISL_GM_ST_PENDING], "list running after the change");
    check_oper(1024, 1024 * 64 - 100, 0, 64);

    // Commit while the old bank is still read, then a change too close to
    // its time, both refused
    commit(1024, 1024 * 64 - 100, 0, ptp_now() + 30000, ptp_now() + 30000, 0);
    wait_ns(4500);
    busy_seen = 0;
    commit(1024, 1024 * 64 - 100, 0, ptp_now() + 6000, ptp_now() + 6000, 0);
    check(busy_seen > 1000, "too-close commit not computed before its refusal");

    // Short list, cycle longer than the list, extension; change mid-cycle
    wait_ns(5000);
    write_list(6, 200, 900, 0);
    commit(6, 7000, 3000, ptp_now() - 5, ptp_now() + 25000, 1);
    wait_change(20000);

    // Backward and forward steps with frames in flight
    do_step(2000, -4321);
    wait_ns(3000);
    do_step(1500, 9876);
    wait_ns(3000);

    // Long window: class 0 open for 18 ms of 20 ms, change in the middle of
    // the running cycle of the short list
    wait_ns(5000);
    write_entry(0, 8'hFF, 18000000);
    write_entry(1, 8'hFE, 2000000);
    commit(2, 20000000, 0, ptp_now() - 12345678, ptp_now() + 22000, 1);
    wait_change(10000);

    // Mid-cycle list again, then a step that jumps past a pending change
    write_list(1024, 64, 96, 0);
    commit(1024, 1024 * 80, 500, ptp_now() + 40000, ptp_now() + 40000, 1);
    do_step(2000, 50000);
    wait_ns(20000);

    // Commits at the lead to the hold of an extended last cycle
    scenario_late();

    // Close table read point at the swap hold
    scenario_hold();

    traffic_on = 1'b0;
    wait_ns(2000);
    repeat (20) @(posedge clk);
    reg_read(`ISL_GM_STATUS, rd);
    check(!rd[`ISL_GM_ST_OVERRUN], "history overrun");
    check(!rd[`ISL_GM_ST_LATE], "tracker late");

    $display("RESULT frames %0d checks %0d errors %0d cut %0d guard %0d closed %0d gap %0d reload-in-frame %0d long-window %0d",
             frames, checks, errors, cut_seen, guard_seen, closed_seen, gap_seen, change_in_frame,
             long_left);
    check(frames > 1000, "too few frames");
    check(long_left > 0, "no frame in the long window");
    check(cut_seen > 0 && guard_seen > 0 && closed_seen > 0 && change_in_frame > 0,
          "a case was not reached");
    $display("RESULT mPackets of a new class %0d fragments %0d entries before the class %0d held decisions told %0d",
             class_changes, fragments, unknown_entries, held_told);
    for (int c = 0; c < 8; c++)
      $display("RESULT class %0d mPackets %0d own-class closes from entry 2 on %0d", c, class_frames[c],
               own_mid[c]);
    check(class_changes > 1000 && fragments > 1000 && unknown_entries > 100 && held_told > 10,
          "a class case was not reached");
    foreach (own_mid[c]) check(own_mid[c] > 0 && class_frames[c] > 0, $sformatf("class %0d not exercised", c));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

endmodule
