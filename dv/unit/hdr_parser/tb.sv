// =============================================================================
// tb.sv : header parser unit testbench
// =============================================================================

`include "isl_defs.vh"
`include "isl_hdr_parser.vh"

module tb;

  localparam int PORT = 2;
  localparam int N = `ISL_CMPS;
  localparam int PARSE_LAT = `ISL_PARSE_LAT;
  localparam int ANL_LAT = `ISL_ANL_LAT;
  localparam int SID_LAT = `ISL_SID_LAT;
  localparam string CASES = "dv/tests/cases/parse_frames.hex";
  localparam logic [19:0] BASE = {`ISL_WIN_PARSE, 12'h000} + 20'(PORT * 'h400);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   cfg_apply = 1'b0;
  logic                   rb_valid = 1'b0;
  logic                   rb_write = 1'b0;
  logic [           19:0] rb_addr = '0;
  logic [           31:0] rb_wdata = '0;
  logic                   rb_ack;
  logic [           31:0] rb_rdata;
  logic                   s_rx_valid = 1'b0;
  logic [ `ISL_RXE_W-1:0] s_rx_entry = '0;
  logic [           15:0] pw_cmp;
  logic [            2:0] pw_oct;
  logic                   pe_valid;
  logic [            2:0] pe_class;
  logic                   pc_valid;
  logic [            2:0] pc_class;
  logic                   ph_valid;
  logic [  `ISL_PH_W-1:0] ph_data;
  logic                   m_sid_valid;
  logic [`ISL_SKEY_W-1:0] m_sid_key;
  logic                   s_sid_valid = 1'b0;
  logic                   s_sid_hit = 1'b0;
  logic [           11:0] s_sid_handle = '0;

  always #1.28 clk = ~clk;

  isl_hdr_parser #(
      .PORT(PORT)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_apply   (cfg_apply),
      .rb_valid    (rb_valid),
      .rb_write    (rb_write),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (rb_ack),
      .rb_rdata    (rb_rdata),
      .s_rx_valid  (s_rx_valid),
      .s_rx_entry  (s_rx_entry),
      .pw_cmp      (pw_cmp),
      .pw_oct      (pw_oct),
      .pe_valid    (pe_valid),
      .pe_class    (pe_class),
      .pc_valid    (pc_valid),
      .pc_class    (pc_class),
      .ph_valid    (ph_valid),
      .ph_data     (ph_data),
      .m_sid_valid (m_sid_valid),
      .m_sid_key   (m_sid_key),
      .s_sid_valid (s_sid_valid),
      .s_sid_hit   (s_sid_hit),
      .s_sid_handle(s_sid_handle)
  );

  // ===========================================================================
  // Settings
  // ===========================================================================
  typedef struct {
    logic [15:0]            tpid0;
    logic [15:0]            tpid1;
    logic [15:0]            rtag;
    logic [15:0]            ptpe;
    logic [15:0]            ipv4;
    logic [15:0]            ipv6;
    logic [15:0]            port_event;
    logic [15:0]            port_general;
    logic [7:0][2:0]        pcp_map;
    logic [2:0]             default_class;
    logic [1:0]             method;
    logic                   ip_src;
    logic                   ip_dscp;
    logic                   ip_port;
    logic [N-1:0]           enable;
    logic [N-1:0][1:0]      anchor;
    logic [N-1:0][13:0]     offset;
    logic [N-1:0][31:0]     mask;
    logic [N-1:0][31:0]     value;
  } cfg_t;

  cfg_t cfgs[$];

  function automatic cfg_t reset_cfg();
    cfg_t c;
    c.tpid0 = 16'h8100;
    c.tpid1 = 16'h88A8;
    c.rtag = 16'hF1C1;
    c.ptpe = 16'h88F7;
    c.ipv4 = 16'h0800;
    c.ipv6 = 16'h86DD;
    c.port_event = 16'd319;
    c.port_general = 16'd320;
    for (int p = 0; p < 8; p++) c.pcp_map[p] = 3'(p);
    c.default_class = 3'd0;
    c.method = 2'd0;
    c.ip_src = 1'b0;
    c.ip_dscp = 1'b0;
    c.ip_port = 1'b1;
    c.enable = '0;
    c.anchor = '0;
    c.offset = '0;
    c.mask = '0;
    c.value = '0;
    return c;
  endfunction

  // Register image of one setting, as offset and value pairs
  function automatic void cfg_image(input cfg_t c, output logic [9:0] offs[$], output logic [31:0] vals[$]);
    logic [31:0] w;
    offs = {};
    vals = {};
    offs.push_back(10'h000); vals.push_back({c.tpid1, c.tpid0});
    offs.push_back(10'h004); vals.push_back({16'd0, c.rtag});
    offs.push_back(10'h008); vals.push_back({16'd0, c.ptpe});
    offs.push_back(10'h00C); vals.push_back({c.port_general, c.port_event});
    w = '0;
    for (int p = 0; p < 8; p++) w[3*p+:3] = c.pcp_map[p];
    w[26:24] = c.default_class;
    offs.push_back(10'h010); vals.push_back(w);
    offs.push_back(10'h014); vals.push_back({25'd0, c.ip_port, c.ip_dscp, c.ip_src, 2'd0, c.method});
    offs.push_back(10'h018); vals.push_back({c.ipv6, c.ipv4});
    for (int i = 0; i < N; i++) begin
      offs.push_back(10'(10'h100 + 16 * i)); vals.push_back({c.enable[i], 13'd0, c.anchor[i], 2'd0, c.offset[i]});
      offs.push_back(10'(10'h104 + 16 * i)); vals.push_back(c.mask[i]);
      offs.push_back(10'(10'h108 + 16 * i)); vals.push_back(c.value[i]);
    end
  endfunction

  // ===========================================================================
  // Frame library
  // ===========================================================================
  typedef byte unsigned bytes_t[$];
  bytes_t lib[$];
  string  lib_name[$];

  task automatic load_cases();
    int fd;
    int count;
    int len;
    string name;
    string hex;
    string line;
    int code;
    fd = $fopen(CASES, "r");
    if (fd == 0) $fatal(1, "cannot open %s", CASES);
    code = $fgets(line, fd);
    code = $fscanf(fd, "%d\n", count);
    for (int i = 0; i < count; i++) begin
      bytes_t data;
      code = $fscanf(fd, "%d %s %s\n", len, name, hex);
      if (code != 3) $fatal(1, "bad case line %0d", i);
      for (int k = 0; k < len; k++) begin
        int v;
        code = $sscanf(hex.substr(2 * k, 2 * k + 1), "%h", v);
        data.push_back(8'(v));
      end
      lib.push_back(data);
      lib_name.push_back(name);
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Reference model: header decode of the frame data received so far
  // ===========================================================================
  typedef struct {
    logic        tag1;
    logic [1:0]  tags;
    logic        rtag;
    logic [15:0] rseq;
    logic        l2;
    logic [15:0] etype;
    int          l3;
    logic        ptpe;
    logic [2:0]  cls;
    logic        no_tag;
    logic        v4;
    logic        v6;
    int          l4;
    logic        l3done;
    logic        udpc;
    logic        udp;
    logic        ptp;
    logic [3:0]  ptype;
    logic [7:0]  domain;
    logic [15:0] pseq;
    logic [1:0]  l3kind;
  } dec_t;

  function automatic logic [15:0] w16(bytes_t d, int p);
    return {d[p], d[p+1]};
  endfunction

  function automatic dec_t decode(bytes_t d, cfg_t c);
    dec_t r;
    int n = d.size();
    int rpos;
    int epos;
    logic known;
    logic t0;
    logic t1;
    int base;
    r = '{default: 0};
    // tags
    t0 = n >= 14 && (w16(d, 12) == c.tpid0 || w16(d, 12) == c.tpid1);
    r.no_tag = n >= 14 && !t0;
    r.tag1 = t0 && n >= 16;
    t1 = r.tag1 && n >= 18 && (w16(d, 16) == c.tpid0 || w16(d, 16) == c.tpid1);
    r.tags = (t1 && n >= 20) ? 2'd2 : (r.tag1 ? 2'd1 : 2'd0);
    known = 0;
    rpos = 12;
    if (n >= 14 && !t0) known = 1;
    else if (r.tag1 && n >= 18 && !t1) begin known = 1; rpos = 16; end
    else if (r.tags == 2) begin known = 1; rpos = 20; end
    epos = rpos;
    if (known && n >= rpos + 2 && w16(d, rpos) == c.rtag) begin
      epos = rpos + 6;
      if (n >= rpos + 6) begin
        r.rtag = 1;
        r.rseq = w16(d, rpos + 4);
      end else known = 0;
    end
    r.l2 = known && n >= epos + 2;
    r.cls = r.tag1 ? c.pcp_map[d[14][7:5]] : c.default_class;
    if (!r.l2) return r;
    r.etype = w16(d, epos);
    r.l3 = epos + 2;
    r.ptpe = r.etype == c.ptpe;
    // layer 3
    if (n > r.l3) begin
      r.v4 = r.etype == c.ipv4 && d[r.l3][7:4] == 4 && d[r.l3][3:0] >= 5;
      r.v6 = r.etype == c.ipv6 && d[r.l3][7:4] == 6;
    end
    if (r.v4) r.l4 = r.l3 + 4 * d[r.l3][3:0];
    if (r.v6) r.l4 = r.l3 + 40;
    r.l3done = (r.v4 || r.v6) && n >= r.l4;
    r.l3kind = !r.l3done ? 2'd0 : (r.v4 ? 2'd1 : 2'd2);
    if (r.v4 && n >= r.l3 + 10)
      r.udpc = d[r.l3+9] == 17 && {d[r.l3+6][4:0], d[r.l3+7]} == 0;
    if (r.v6 && n >= r.l3 + 7) r.udpc = d[r.l3+6] == 17;
    r.udp = r.udpc && r.l3done && n >= r.l4 + 8;
    // PTP
    base = -1;
    if (r.ptpe) base = r.l3;
    else if (r.udp && (w16(d, r.l4 + 2) == c.port_event || w16(d, r.l4 + 2) == c.port_general)) base = r.l4 + 8;
    if (base >= 0 && n >= base + 34) begin
      r.ptp = 1;
      r.ptype = d[base][3:0];
      r.domain = d[base+4];
      r.pseq = w16(d, base + 30);
    end
    return r;
  endfunction

  // Anchor of a comparator, -1 when the frame has no such header
  function automatic int anchor_pos(dec_t r, logic [1:0] a);
    case (a)
      2'd0: return 0;
      2'd1: return r.l2 ? r.l3 : -1;
      2'd2: return (r.v4 || r.v6) ? r.l4 : -1;
      default: return r.udpc ? r.l4 + 8 : -1;
    endcase
  endfunction

  // Stream key: returns 1 when complete
  function automatic logic stream_key(bytes_t d, cfg_t c, output logic [97:0] key);
    dec_t r = decode(d, c);
    int n = d.size();
    logic [11:0] vid;
    key = '0;
    key[97:96] = c.method;
    vid = r.tag1 ? {d[14][3:0], d[15]} : 12'd0;
    case (c.method)
      2'd0: begin
        key[11:0] = vid;
        return r.tag1;
      end
      2'd1, 2'd2: begin
        for (int i = 0; i < 6; i++) key[8*(5-i)+:8] = d[i + (c.method == 2 ? 6 : 0)];
        key[59:48] = vid;
        key[60] = r.tag1;
        return r.tag1 || r.no_tag;
      end
      default: begin
        logic use_port;
        int a;
        if (!r.l3done) return 0;
        use_port = c.ip_port && r.udpc;
        if (use_port && n < r.l4 + 8) return 0;
        key[95:94] = r.v4 ? 2'b01 : 2'b10;
        if (c.ip_dscp) key[93:88] = r.v4 ? d[r.l3+1][7:2] : {d[r.l3][3:0], d[r.l3+1][7:6]};
        key[87:80] = r.v4 ? d[r.l3+9] : d[r.l3+6];
        if (use_port) key[79:64] = w16(d, r.l4 + 2);
        if (r.v4) begin
          a = r.l3 + (c.ip_src ? 12 : 16);
          key[31:0] = {d[a], d[a+1], d[a+2], d[a+3]};
        end else begin
          a = r.l3 + (c.ip_src ? 16 : 32);
          for (int i = 0; i < 8; i++) key[8*(7-i)+:8] = d[a+i];
        end
        return 1;
      end
    endcase
  endfunction

  function automatic logic [63:0] crc64(bytes_t d, int n);
    logic [63:0] s = '1;
    for (int i = 0; i < n; i++) begin
      for (int b = 0; b < 8; b++) begin
        if (s[0] ^ d[i][b]) s = (s >> 1) ^ 64'hC96C5795D7870F42;
        else s = s >> 1;
      end
    end
    return ~s;
  endfunction

  // ===========================================================================
  // Reference model: contexts, entries and expected outputs
  // ===========================================================================
  typedef struct {
    logic [15:0] cmp;
    logic [2:0]  oct;
  } pw_t;

  typedef struct {
    logic [`ISL_PH_W-1:0] data;
    int                   req;
  } ph_t;

  typedef struct {
    logic [97:0] key;
    longint      ready;
    int          state;  // 0 waiting, 1 issued, 2 dropped
    logic        hit;
    logic [11:0] handle;
  } req_t;

  pw_t    exp_pw[longint];
  logic [2:0] exp_pe[longint];
  logic [2:0] exp_pc[longint];
  ph_t    exp_ph[longint];
  req_t   reqs[$];
  int     queue[$];
  longint last_issue;
  logic [11:0] stream_table[logic [97:0]];
  logic        rsp_hit_at[longint];
  logic [11:0] rsp_handle_at[longint];

  // context state
  bytes_t ctx_data[2];
  logic   ctx_orphan[2];
  logic   ctx_requested[2];
  int     ctx_req[2];
  logic [15:0] ctx_matched[2];
  logic   p_open;
  logic   p_lost;

  // idle cycles before a DATA entry, at most
  int     gap_max = 3;

  // current mPacket
  logic   pe_due;
  longint first_data;
  int     n_pe = 0;
  int     n_pe_late = 0;
  int     n_pe_start = 0;
  int     n_pe_end = 0;
  int     n_pe_tight = 0;
  int     cur_ctx;
  logic   cur_orphan;
  int     cur_cfg;
  int     active_cfg;
  int     pending_cfg;
  longint pending_key;
  logic   pending;
  // Bank of the apply in force, as the receiver and the tag gate name it:
  // every apply fills the other bank
  int     apply_count;
  logic   pending_bank;
  logic   active_bank;

  task automatic model_reset();
    exp_pw.delete();
    exp_pe.delete();
    exp_pc.delete();
    exp_ph.delete();
    reqs = {};
    queue = {};
    last_issue = -100;
    for (int x = 0; x < 2; x++) begin
      ctx_data[x] = {};
      ctx_orphan[x] = 0;
      ctx_requested[x] = 0;
      ctx_req[x] = -1;
      ctx_matched[x] = '0;
    end
    p_open = 0;
    p_lost = 0;
    pe_due = 1;
    first_data = -1;
    cur_ctx = 0;
    cur_orphan = 0;
    active_cfg = 0;
    pending = 1;
    pending_key = 0;
    pending_cfg = 0;
    apply_count = 0;
    pending_bank = 0;
    active_bank = 0;
  endtask

  // Frames parsed as IP under EtherTypes other than the standard ones, and
  // standard IP EtherTypes refused under other settings
  int n_ip_moved = 0;
  int n_ip_refused = 0;

  function automatic void model_apply(int index, longint key);
    pending = 1;
    pending_key = key;
    pending_cfg = index;
    apply_count++;
    pending_bank = apply_count[0];
  endfunction

  // The class is settled by a released first tag, or by octets 12 and 13
  // that are no TPID
  function automatic logic class_settled(dec_t r);
    return r.tag1 || r.no_tag;
  endfunction

  // Early class of the current mPacket, decided by the entry taken in cycle t
  function automatic void model_early(longint t, logic [2:0] cls, logic at_start);
    exp_pe[t+PARSE_LAT] = cls;
    pe_due = 0;
    n_pe++;
    if (at_start) n_pe_start++;
    if (!at_start && gap_max == 0) n_pe_tight++;
    if (!at_start && t + PARSE_LAT > first_data + 5) begin
      n_pe_late++;
      if (gap_max == 0) fail($sformatf("early class at cycle %0d, first DATA entry at %0d", t + PARSE_LAT, first_data));
    end
  endfunction

  function automatic void model_start(logic [2:0] kind, logic frag_break, longint ns, longint t);
    logic is_p = kind == `ISL_KIND_START || kind == `ISL_KIND_CONT;
    logic resume = kind == `ISL_KIND_CONT && !frag_break && p_open;
    dec_t r;
    if (pending && ns >= pending_key) begin
      active_cfg = pending_cfg;
      active_bank = pending_bank;
      pending = 0;
    end
    cur_cfg = active_cfg;
    cur_ctx = is_p;
    cur_orphan = kind == `ISL_KIND_CONT && (!resume || p_lost);
    if (!resume) begin
      ctx_data[cur_ctx] = {};
      ctx_requested[cur_ctx] = 0;
      ctx_req[cur_ctx] = -1;
      ctx_matched[cur_ctx] = '0;
    end
    if (kind == `ISL_KIND_START) begin
      p_open = 1;
      p_lost = 0;
    end else if (kind == `ISL_KIND_CONT && !resume) begin
      p_open = 1;
      p_lost = 1;
    end
    // a continuation of a settled frame, and an orphan, know the class now
    pe_due = 1;
    first_data = -1;
    r = decode(ctx_data[cur_ctx], cfgs[cur_cfg]);
    if (cur_orphan || class_settled(r)) model_early(t, r.cls, 1'b1);
  endfunction

  // One DATA entry k of an mPacket with all its data octets in mp
  function automatic void model_data(bytes_t mp, int k, logic [1:0] chk, longint t);
    int total = mp.size();
    int entries = (total + 7) / 8;
    logic last = (entries == 0) ? 1 : (k == entries - 1);
    int lo;
    int hi;
    int p0;
    int p1;
    int lanes[$];
    cfg_t c = cfgs[cur_cfg];
    dec_t r;
    pw_t pw;
    logic [97:0] key;
    if (entries == 0) last = 1;
    lo = (k == 0) ? 0 : 8 * k - 4;
    if (!last) hi = 8 * k + 4;
    else hi = total - ((cur_ctx == 1 && chk == `ISL_CHK_MCRC) ? 4 : 0);
    p0 = ctx_data[cur_ctx].size();
    if (!cur_orphan) begin
      for (int m = lo; m < hi; m++) begin
        if (ctx_data[cur_ctx].size() < 65535) ctx_data[cur_ctx].push_back(mp[m]);
        lanes.push_back(m >= 8 * k ? m - 8 * k : 0);
      end
    end
    p1 = ctx_data[cur_ctx].size();
    r = decode(ctx_data[cur_ctx], c);
    if (k == 0) first_data = t;
    if (pe_due && (class_settled(r) || last)) begin
      if (!class_settled(r)) n_pe_end++;
      model_early(t, r.cls, 1'b0);
    end

    // comparators
    pw.cmp = '0;
    pw.oct = '0;
    for (int i = 0; i < N; i++) begin
      int a = anchor_pos(r, c.anchor[i]);
      int f;
      logic ok;
      if (!c.enable[i] || a < 0) continue;
      f = a + c.offset[i] + 3;
      if (f < p0 || f >= p1) continue;
      ok = 1;
      for (int b = 0; b < 4; b++)
        if (((ctx_data[cur_ctx][f-3+b] ^ c.value[i][8*(3-b)+:8]) & c.mask[i][8*(3-b)+:8]) != 0) ok = 0;
      if (ok) begin
        pw.cmp[i] = 1;
        if (3'(lanes[f-p0]) > pw.oct) pw.oct = 3'(lanes[f-p0]);
      end
    end
    ctx_matched[cur_ctx] |= pw.cmp;
    if (pw.cmp != 0) exp_pw[t+PARSE_LAT] = pw;

    // stream key
    if (!ctx_requested[cur_ctx] && !cur_orphan && stream_key(ctx_data[cur_ctx], c, key)) begin
      req_t q;
      q.key = key;
      q.ready = t + 2;
      q.state = 0;
      q.hit = 0;
      q.handle = 0;
      reqs.push_back(q);
      queue.push_back(reqs.size() - 1);
      ctx_requested[cur_ctx] = 1;
      ctx_req[cur_ctx] = reqs.size() - 1;
    end

    // results
    if (last) begin
      ph_t ph;
      int n = ctx_data[cur_ctx].size();
      exp_pc[t+PARSE_LAT] = r.cls;
      ph.data = '0;
      ph.data[`ISL_CKEY_TC] = r.cls;
      ph.data[`ISL_CKEY_VLANS] = r.tags;
      ph.data[`ISL_CKEY_RTAG] = r.rtag;
      ph.data[`ISL_CKEY_L3] = r.l3kind;
      ph.data[`ISL_CKEY_UDP] = r.udp;
      ph.data[`ISL_CKEY_PTP] = r.ptp;
      ph.data[`ISL_CKEY_PTP_TYPE] = r.ptype;
      ph.data[`ISL_PH_CMP] = ctx_matched[cur_ctx];
      ph.data[`ISL_PH_RSEQ] = r.rseq;
      ph.data[`ISL_PH_PTP_DOMAIN] = r.domain;
      ph.data[`ISL_PH_PTP_SEQ] = r.pseq;
      if (n >= 64) begin
        ph.data[`ISL_PH_SIG] = crc64(ctx_data[cur_ctx], 64);
        ph.data[`ISL_PH_SIG_VALID] = 1;
      end
      ph.req = ctx_req[cur_ctx];
      exp_ph[t+ANL_LAT] = ph;
      if (r.l3kind != 0 && r.etype != 16'h0800 && r.etype != 16'h86DD) n_ip_moved++;
      if (r.l2 && r.l3kind == 0 && (r.etype == 16'h0800 || r.etype == 16'h86DD) &&
          (r.etype != c.ipv4 && r.etype != c.ipv6)) n_ip_refused++;
      if (cur_ctx == 1) p_open = chk == `ISL_CHK_MCRC;
    end
  endfunction

  // ===========================================================================
  // Cycle loop: checks, lookup model and stream table
  // ===========================================================================
  longint cyc = 0;
  int     errors = 0;
  int     checks = 0;
  int     n_pw = 0;
  int     n_ph = 0;
  int     n_req = 0;
  int     n_drop = 0;
  int     n_hit = 0;
  logic   checking = 0;

  function automatic void fail(string what);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cyc, what);
  endfunction

  task automatic check_cycle();
    pw_t e;
    logic want_req;
    int issue;
    // per-entry comparators
    e.cmp = 16'd0;
    e.oct = 3'd0;
    if (exp_pw.exists(cyc)) e = exp_pw[cyc];
    if (pw_cmp !== e.cmp || pw_oct !== e.oct)
      fail($sformatf("pw %h/%0d, expected %h/%0d", pw_cmp, pw_oct, e.cmp, e.oct));
    if (e.cmp != 0) n_pw++;
    exp_pw.delete(cyc);
    // early class
    if (exp_pe.exists(cyc)) begin
      if (pe_valid !== 1'b1 || pe_class !== exp_pe[cyc])
        fail($sformatf("pe %b/%0d, expected class %0d", pe_valid, pe_class, exp_pe[cyc]));
      exp_pe.delete(cyc);
    end else if (pe_valid !== 1'b0) fail("pe_valid unexpected");
    // class at the end
    if (exp_pc.exists(cyc)) begin
      if (pc_valid !== 1'b1 || pc_class !== exp_pc[cyc])
        fail($sformatf("pc %b/%0d, expected class %0d", pc_valid, pc_class, exp_pc[cyc]));
      exp_pc.delete(cyc);
    end else if (pc_valid !== 1'b0) fail("pc_valid without END");
    // result
    if (exp_ph.exists(cyc)) begin
      ph_t p = exp_ph[cyc];
      if (p.req >= 0 && reqs[p.req].state == 1) begin
        p.data[`ISL_PH_KEY_VALID] = 1;
        p.data[`ISL_PH_HIT] = reqs[p.req].hit;
        p.data[`ISL_PH_HANDLE] = reqs[p.req].handle;
        if (reqs[p.req].hit) n_hit++;
      end
      if (ph_valid !== 1'b1 || ph_data !== p.data)
        fail($sformatf("ph %b %h, expected %h", ph_valid, ph_data, p.data));
      n_ph++;
      exp_ph.delete(cyc);
    end else if (ph_valid !== 1'b0) fail("ph_valid without END");
    // lookup requests: the oldest waiting request goes when the gap allows
    issue = -1;
    while (queue.size() > 0 && reqs[queue[0]].ready + 2 < cyc) begin
      reqs[queue[0]].state = 2;
      n_drop++;
      void'(queue.pop_front());
    end
    if (queue.size() > 0 && reqs[queue[0]].ready <= cyc && cyc - last_issue >= 4) begin
      issue = queue.pop_front();
    end
    want_req = issue >= 0;
    if (m_sid_valid !== want_req) fail($sformatf("m_sid_valid %b, expected %b", m_sid_valid, want_req));
    else if (want_req && m_sid_key !== reqs[issue].key)
      fail($sformatf("m_sid_key %h, expected %h", m_sid_key, reqs[issue].key));
    if (want_req) begin
      last_issue = cyc;
      reqs[issue].state = 1;
      n_req++;
      if (stream_table.exists(reqs[issue].key)) begin
        reqs[issue].hit = 1;
        reqs[issue].handle = stream_table[reqs[issue].key];
      end
      rsp_hit_at[cyc+SID_LAT] = reqs[issue].hit;
      rsp_handle_at[cyc+SID_LAT] = reqs[issue].hit ? reqs[issue].handle : 12'd0;
    end
    checks++;
  endtask

  // Acknowledge latency: one cycle, and up to three for a write that arrives
  // in the cycle of an apply or in the cycle after it. An access presented in
  // the acknowledge cycle of the previous one arrives a cycle later, because
  // the slave cannot tell it from the valid still held for the previous one.
  longint last_apply_cyc = -100;
  longint last_ack_cyc = -100;
  int     n_ack_checked = 0;
  int     n_ack_first = 0;
  int     n_ack_held = 0;
  int     held_wait_max = 0;
  longint reset_end_cyc = -100;

  // One cycle: outputs of the cycle are checked, then inputs are cleared
  task automatic tick();
    @(negedge clk);
    cyc++;
    if (checking) check_cycle();
    if (cfg_apply) last_apply_cyc = cyc - 1;
    s_rx_valid = 1'b0;
    s_rx_entry = '0;
    cfg_apply = 1'b0;
    s_sid_valid = rsp_hit_at.exists(cyc);
    s_sid_hit = s_sid_valid ? rsp_hit_at[cyc] : 1'b0;
    s_sid_handle = s_sid_valid ? rsp_handle_at[cyc] : 12'd0;
    rsp_hit_at.delete(cyc);
    rsp_handle_at.delete(cyc);
  endtask

  // ===========================================================================
  // Register bus
  // ===========================================================================
  task automatic reg_access(input logic write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int wait_cycles = 0;
    longint arrive = (cyc == last_ack_cyc) ? cyc + 1 : cyc;
    int allowed = (cyc == last_ack_cyc) ? 1 : 0;
    rb_valid = 1'b1;
    rb_write = write;
    rb_addr = addr;
    rb_wdata = wdata;
    forever begin
      tick();
      rb_valid = 1'b1;
      if (rb_ack === 1'b1) break;
      if (++wait_cycles > 20) begin
        fail($sformatf("no ack at %h", addr));
        break;
      end
    end
    if (write && (last_apply_cyc == arrive || last_apply_cyc == arrive - 1)) begin
      allowed += 2;
      if (wait_cycles > held_wait_max) held_wait_max = wait_cycles;
    end
    last_ack_cyc = cyc;
    if (wait_cycles > allowed)
      fail($sformatf("%s at %h acknowledged %0d cycles after it arrived", write ? "write" : "read",
                     addr, wait_cycles + 1));
    n_ack_checked++;
    if (arrive == reset_end_cyc) n_ack_first++;
    rdata = rb_rdata;
    rb_valid = 1'b0;
    rb_write = 1'b0;
  endtask

  task automatic write_cfg(cfg_t c);
    logic [9:0] offs[$];
    logic [31:0] vals[$];
    logic [31:0] rd;
    cfg_image(c, offs, vals);
    foreach (offs[i]) reg_access(1'b1, BASE + 20'(offs[i]), vals[i], rd);
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================
  longint now_ns = 1000;
  int     frame_number = 0;

  // Apply driven with the next mPacket: in its take cycle (0), in the cycle
  // after it (1), or none (-1)
  int     apply_cycle = -1;
  int     apply_index;
  longint apply_key;
  int     n_apply_take = 0;
  int     n_apply_after = 0;

  task automatic drive_apply();
    cfg_apply = 1'b1;
    model_apply(apply_index, apply_key);
    apply_cycle = -1;
  endtask

  task automatic drive_entry(logic [1:0] kind, logic [63:0] payload, logic [41:0] ctrl);
    s_rx_valid = 1'b1;
    s_rx_entry = {1'b0, active_bank, kind, payload, ctrl};
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  // One mPacket: START and DATA entries, with random gaps when gap_max > 0
  task automatic send_mpacket(bytes_t mp, logic [2:0] kind, logic [1:0] fnum, logic [1:0] fcount,
                              logic frag_break, logic [1:0] chk);
    logic [41:0] ctrl;
    int total = mp.size();
    int entries = (total + 7) / 8;
    if (entries == 0) entries = 1;
    tick();
    ctrl = '0;
    ctrl[`ISL_RXS_KIND] = kind;
    ctrl[`ISL_RXS_FRAME] = fnum;
    ctrl[`ISL_RXS_FRAG] = fcount;
    ctrl[`ISL_RXS_FRAG_BREAK] = frag_break;
    drive_entry(`ISL_RXT_START, 64'(now_ns), ctrl);
    if (apply_cycle == 0) begin
      drive_apply();
      model_start(kind, frag_break, now_ns, cyc);
      if (!pending) n_apply_take++;
    end else begin
      model_start(kind, frag_break, now_ns, cyc);
    end
    s_rx_entry[`ISL_RXE_BANK] = active_bank;
    now_ns += 10;
    for (int k = 0; k < entries; k++) begin
      logic [63:0] payload = '0;
      int nb = (k == entries - 1) ? total - 8 * k : 8;
      if (gap_max > 0 && $urandom_range(0, 3) == 0) idle($urandom_range(1, gap_max));
      tick();
      if (apply_cycle == 1) begin
        drive_apply();
        n_apply_after++;
      end
      for (int b = 0; b < nb; b++) payload[8*b+:8] = mp[8*k+b];
      ctrl = '0;
      ctrl[`ISL_RXD_NBYTES] = 4'(nb);
      if (k == entries - 1) begin
        ctrl[`ISL_RXD_LAST] = 1'b1;
        ctrl[`ISL_RXD_CHK] = chk;
        ctrl[`ISL_RXD_LEN] = 14'(total);
        ctrl[`ISL_RXD_RUNT] = total < 64;
      end
      drive_entry(`ISL_RXT_DATA, payload, ctrl);
      model_data(mp, k, chk, cyc);
    end
    if (gap_max > 0 && $urandom_range(0, 7) == 0) begin
      tick();
      drive_entry(`ISL_RXT_LINE, 64'(now_ns), 42'd0);
    end
    if (gap_max > 0) idle($urandom_range(0, gap_max));
  endtask

  task automatic send_express(bytes_t frame);
    send_mpacket(frame, `ISL_KIND_EXPRESS, 2'd0, 2'd0, 1'b0, frame.size() >= 4 ? `ISL_CHK_FCS : `ISL_CHK_NONE);
  endtask

  // A preemptable frame cut into fragments, with express frames between them
  task automatic send_preempted(bytes_t frame, int pieces, logic with_express);
    int cuts[$];
    int at = 0;
    logic [1:0] fnum = 2'(frame_number++);
    for (int i = 1; i < pieces; i++) cuts.push_back($urandom_range(1, frame.size() - 1));
    cuts.sort();
    cuts.push_back(frame.size());
    foreach (cuts[i]) begin
      bytes_t mp;
      logic final_piece = i == cuts.size() - 1;
      if (cuts[i] < at) continue;
      for (int m = at; m < cuts[i]; m++) mp.push_back(frame[m]);
      if (!final_piece) repeat (4) mp.push_back(8'($urandom));
      send_mpacket(mp, i == 0 ? `ISL_KIND_START : `ISL_KIND_CONT, fnum, 2'(i - 1), 1'b0,
                   final_piece ? `ISL_CHK_FCS : `ISL_CHK_MCRC);
      at = cuts[i];
      if (!final_piece && with_express) send_express(lib[$urandom_range(0, lib.size() - 1)]);
    end
  endtask

  // ===========================================================================
  // Settings for the tests
  // ===========================================================================
  // Comparators aimed at octets of library frames, so that many of them match
  function automatic cfg_t random_cfg(logic [1:0] method);
    cfg_t c = reset_cfg();
    c.method = method;
    c.ip_src = 1'($urandom);
    c.ip_dscp = 1'($urandom);
    c.ip_port = 1'($urandom);
    c.default_class = 3'($urandom);
    for (int p = 0; p < 8; p++) c.pcp_map[p] = 3'($urandom);
    for (int i = 0; i < N; i++) begin
      bytes_t d = lib[$urandom_range(0, lib.size() - 1)];
      dec_t r = decode(d, c);
      int a;
      c.enable[i] = ($urandom_range(0, 7) != 0);
      c.anchor[i] = 2'(i % 4);
      c.offset[i] = (i >= 12) ? 14'($urandom_range(0, 600)) : 14'($urandom_range(0, 40));
      c.mask[i] = ($urandom_range(0, 3) == 0) ? 32'($urandom) : 32'hFFFF_FFFF;
      a = anchor_pos(r, c.anchor[i]);
      if (a >= 0 && a + c.offset[i] + 4 <= d.size())
        c.value[i] = {d[a+c.offset[i]], d[a+c.offset[i]+1], d[a+c.offset[i]+2], d[a+c.offset[i]+3]};
      else c.value[i] = $urandom;
    end
    return c;
  endfunction

  // Copy of a library IP frame with its EtherType replaced by the one that a
  // setting gives for its IP version
  function automatic bytes_t retyped(bytes_t d, cfg_t c);
    bytes_t f = d;
    dec_t r = decode(d, reset_cfg());
    if (r.v4) {f[r.l3-2], f[r.l3-1]} = c.ipv4;
    if (r.v6) {f[r.l3-2], f[r.l3-1]} = c.ipv6;
    return f;
  endfunction

  // Stream table contents: the keys of every other library frame under a setting
  task automatic fill_table(cfg_t c);
    logic [97:0] key;
    foreach (lib[i]) begin
      if (i % 2 == 0 && stream_key(lib[i], c, key)) stream_table[key] = 12'(i * 7 + c.method);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic reset_dut();
    rst_n = 1'b0;
    checking = 0;
    idle(4);
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
    reset_end_cyc = cyc;
  endtask

  // Every register is read and written in the first cycle after a reset
  task automatic test_registers();
    logic [9:0] offs[$];
    logic [31:0] vals[$];
    logic [31:0] rd;
    cfg_t c = reset_cfg();
    cfg_image(c, offs, vals);
    foreach (offs[i]) begin
      logic [31:0] pattern = $urandom;
      logic [31:0] expect_back;
      // read of the reset value
      reset_dut();
      release_reset();
      reg_access(1'b0, BASE + 20'(offs[i]), 32'd0, rd);
      if (rd !== vals[i]) fail($sformatf("reset value of %h is %h, expected %h", offs[i], rd, vals[i]));
      // write, then read back
      reset_dut();
      release_reset();
      reg_access(1'b1, BASE + 20'(offs[i]), pattern, rd);
      reg_access(1'b0, BASE + 20'(offs[i]), 32'd0, rd);
      case (offs[i])
        10'h004, 10'h008: expect_back = {16'd0, pattern[15:0]};
        10'h010: expect_back = {5'd0, pattern[26:0]};
        10'h014: expect_back = {25'd0, pattern[6:4], 2'd0, pattern[1:0]};
        default: begin
          if (offs[i] >= 10'h100 && offs[i][3:2] == 2'd0) expect_back = pattern & 32'h8003_3FFF;
          else expect_back = pattern;
        end
      endcase
      if (rd !== expect_back) fail($sformatf("register %h reads %h, expected %h", offs[i], rd, expect_back));
      checks++;
    end
    // unassigned offsets of this slice read zero; other slices never answer
    reset_dut();
    release_reset();
    reg_access(1'b1, BASE + 20'h3FC, 32'hFFFF_FFFF, rd);
    reg_access(1'b0, BASE + 20'h3FC, 32'd0, rd);
    if (rd !== 0) fail("unassigned offset reads non-zero");
    reg_access(1'b0, BASE + 20'h10C, 32'd0, rd);
    if (rd !== 0) fail("reserved comparator word reads non-zero");
    // writes with an apply in their arrival cycle or the cycle before
    for (int d = 0; d < 2; d++) begin
      logic [31:0] pattern = $urandom;
      reset_dut();
      release_reset();
      idle(3);
      cfg_apply = 1'b1;
      if (d == 1) tick();
      reg_access(1'b1, BASE + 20'h000, pattern, rd);
      reg_access(1'b0, BASE + 20'h000, 32'd0, rd);
      if (rd !== pattern) fail($sformatf("write beside an apply reads back %h, expected %h", rd, pattern));
      n_ack_held++;
    end
    rb_valid = 1'b1;
    rb_write = 1'b0;
    rb_addr = BASE ^ 20'h400;
    repeat (6) begin
      tick();
      rb_valid = 1'b1;
      if (rb_ack !== 1'b0 || rb_rdata !== 32'd0) fail("answer to another port's slice");
    end
    rb_valid = 1'b0;
  endtask

  task automatic apply_at(int index, longint key);
    tick();
    cfg_apply = 1'b1;
    model_apply(index, key);
    tick();
  endtask

  initial begin
    logic [97:0] key;
    logic [63:0] check;
    bytes_t text;
    automatic string digits = "123456789";
    $display("INFO: header parser testbench, port %0d", PORT);
    load_cases();
    $display("INFO: %0d library frames", lib.size());

    // CRC-64/XZ check value
    for (int i = 0; i < digits.len(); i++) text.push_back(8'(digits[i]));
    check = crc64(text, 9);
    if (check !== 64'h995DC9BBDF1939FA) fail($sformatf("model CRC-64 check value %h", check));

    test_registers();

    // Traffic starts from a reset with the reset settings
    reset_dut();
    release_reset();
    model_reset();
    cfgs = {};
    cfgs.push_back(reset_cfg());
    checking = 1;
    idle(2);

    // 1: every library frame alone, reset settings
    fill_table(cfgs[0]);
    foreach (lib[i]) send_express(lib[i]);

    // 2: settings switched at a key between two frames, every method
    for (int m = 0; m < 8; m++) begin
      automatic cfg_t c = random_cfg(2'(m % 4));
      if (m == 5) begin
        c.tpid0 = 16'h9100;
        c.rtag = 16'h88F7;
        c.ptpe = 16'hF1C1;
      end
      if (m == 6) begin
        c.port_event = 16'd2000;
        c.port_general = 16'd3000;
      end
      // IP EtherTypes moved: one value for both, where the version decides,
      // and the standard IPv4 one taken for IPv6
      if (m == 3) begin
        c.ipv4 = 16'h88B5;
        c.ipv6 = 16'h88B5;
      end
      if (m == 7) begin
        c.ipv4 = 16'h88B6;
        c.ipv6 = 16'h0800;
      end
      cfgs.push_back(c);
      fill_table(c);
      idle(ANL_LAT + 4);
      write_cfg(c);
      // the first frame after the apply is older than the key, the second is not
      apply_at(cfgs.size() - 1, now_ns + 10);
      foreach (lib[i]) send_express(lib[i]);
      // 3: the same frames preempted, with express frames in between
      foreach (lib[i]) send_preempted(lib[i], $urandom_range(2, 4), 1'b1);
      if (m == 3 || m == 7) begin
        foreach (lib[i]) send_express(retyped(lib[i], c));
        foreach (lib[i]) send_preempted(retyped(lib[i], c), $urandom_range(2, 4), 1'b1);
      end
    end

    // 4: headers split at every point of a fragment boundary, tagged and
    // untagged
    gap_max = 0;
    for (int cut = 1; cut < 80; cut++) begin
      automatic bytes_t f = lib[cut < 40 ? 11 : 0];
      automatic bytes_t a;
      automatic bytes_t b;
      for (int m = 0; m < f.size(); m++) if (m < cut) a.push_back(f[m]); else b.push_back(f[m]);
      repeat (4) a.push_back(8'($urandom));
      send_mpacket(a, `ISL_KIND_START, 2'd1, 2'd0, 1'b0, `ISL_CHK_MCRC);
      send_express(lib[cut % lib.size()]);
      send_mpacket(b, `ISL_KIND_CONT, 2'd1, 2'd0, 1'b0, `ISL_CHK_FCS);
    end

    // 5: orphan continuation and abandoned frames
    gap_max = 2;
    send_mpacket(lib[5], `ISL_KIND_CONT, 2'd0, 2'd0, 1'b1, `ISL_CHK_FCS);
    send_mpacket(lib[6], `ISL_KIND_START, 2'd0, 2'd0, 1'b0, `ISL_CHK_MCRC);
    send_mpacket(lib[7], `ISL_KIND_START, 2'd1, 2'd0, 1'b0, `ISL_CHK_FCS);
    send_mpacket(lib[8], `ISL_KIND_CONT, 2'd1, 2'd0, 1'b0, `ISL_CHK_FCS);

    // 6: back-to-back minimum frames and runts at one entry per cycle
    gap_max = 0;
    for (int m = 0; m < 4; m++) begin
      automatic cfg_t c = random_cfg(2'(m));
      cfgs.push_back(c);
      fill_table(c);
      idle(ANL_LAT + 4);
      write_cfg(c);
      apply_at(cfgs.size() - 1, now_ns);
      for (int i = 0; i < 40; i++) send_express(lib[22]);
      for (int i = 0; i < lib.size(); i++) if (lib_name[i].substr(0, 3) == "runt") send_express(lib[i]);
      for (int i = 0; i < 30; i++) send_preempted(lib[$urandom_range(0, lib.size() - 1)], 3, 1'b1);
      // keys completing every three cycles outrun the spacing rule, so some are dropped
      for (int i = 0; i < 20; i++) begin
        automatic bytes_t runt;
        for (int b = 0; b < (m == 0 ? 16 : 14); b++) runt.push_back(lib[m == 0 ? 4 : 0][b]);
        runt[15 - (m == 0 ? 0 : 2)] = 8'(i);
        send_express(runt);
      end
    end

    // 7: applies in the take cycle of a START and in the cycle after it, with
    // keys at, below and above the START time
    for (int m = 0; m < 12; m++) begin
      automatic cfg_t c = random_cfg(2'(m % 4));
      cfgs.push_back(c);
      fill_table(c);
      idle(ANL_LAT + 4);
      write_cfg(c);
      apply_cycle = m % 2;
      apply_index = cfgs.size() - 1;
      case (m % 3)
        0: apply_key = now_ns;
        1: apply_key = now_ns - 5;
        default: apply_key = now_ns + 10;
      endcase
      for (int i = 0; i < 3; i++) send_express(lib[$urandom_range(0, lib.size() - 1)]);
    end

    idle(ANL_LAT + SID_LAT + 8);
    if (n_apply_take < 4 || n_apply_after < 6) fail("applies about a take cycle not reached");
    if (n_ack_first < 40 || n_ack_held != 2) fail("acknowledge cases not reached");
    $display("RESULT: %0d acknowledge latencies checked, %0d of accesses in the first cycle after a reset, writes beside an apply held up to %0d cycles",
             n_ack_checked, n_ack_first, held_wait_max);
    $display("RESULT: %0d applies adopted by the START of their own cycle, %0d applies in the cycle after a START",
             n_apply_take, n_apply_after);
    if (exp_pw.size() != 0 || exp_pe.size() != 0 || exp_pc.size() != 0 || exp_ph.size() != 0)
      fail("expected outputs left over");
    if (n_ph < 1000 || n_pw < 200 || n_req < 200 || n_hit < 50 || n_drop < 5) fail("too little exercised");
    if (n_ip_moved < 20 || n_ip_refused < 20) fail("moved IP EtherTypes not exercised");
    $display("RESULT: %0d results of IP frames under moved EtherTypes, %0d standard IP EtherTypes refused",
             n_ip_moved, n_ip_refused);
    if (n_pe != n_ph || n_pe_start < 20 || n_pe_end < 20 || n_pe_late < 5 || n_pe_tight < 500)
      fail("early class cases not reached");
    $display("RESULT: %0d early classes, %0d at a START, %0d unsettled at END, %0d after cycle 5 behind idle cycles",
             n_pe, n_pe_start, n_pe_end, n_pe_late);
    $display("RESULT: %0d early classes from DATA entries without idle cycles, all by cycle 5", n_pe_tight);
    $display("RESULT: %0d cycles checked, %0d results (%0d with a hit), %0d comparator decisions, %0d lookups, %0d dropped",
             checks, n_ph, n_hit, n_pw, n_req, n_drop);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $error("watchdog");
    $finish;
  end

endmodule
