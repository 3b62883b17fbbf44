// =============================================================================
// tb.sv : preemption tracker testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

`include "isl_defs.vh"
`include "isl_preempt_tracker.vh"

// One mPacket as the transmitter sends it
class wire_pkt;
  int smd;  // ISL_KIND_* code of the SMD on the wire
  int frame;
  int frag;
  int len;
  int intent;  // check octets the transmitter wrote
  bit scope_own;  // check covers this mPacket alone
  int uid;  // transmitter frame, 0 for none
  int idx;  // fragment index within the frame
  int tclass;
  bit zero_data;
  int nonzero_at = -1;
  bit code_err_start;
  bit code_err_end;
  bit truncate;
  int keep_entries;
  longint min_gap = 0;  // extra gap before, 2^-16 ns
  longint not_before = 0;  // earliest first-octet time, 0 for none
  logic [79:0] t0;
endclass

module tb;

  // -------------------------------------------------------------------------
  // Parameters
  // -------------------------------------------------------------------------
  localparam PORT = 2;
  localparam OTHER_PORT = 0;
  localparam LAT = `ISL_PT_LAT;
  localparam CN = `ISL_PT_CNT_N;
  localparam longint OCT = 20972;  // one octet, 2^-16 ns, rounded
  localparam longint NS = 65536;
  localparam logic [63:0] BASE_NS = 64'h0000_0012_3456_0000;
  localparam MIN_RANDOM_PKTS = 3000;
  localparam [19:0] WIN = {`ISL_WIN_PT, 12'h000};

  localparam K_EXP = `ISL_KIND_EXPRESS;
  localparam K_START = `ISL_KIND_START;
  localparam K_CONT = `ISL_KIND_CONT;
  localparam K_VER = `ISL_KIND_VERIFY;
  localparam K_RESP = `ISL_KIND_RESPOND;
  localparam K_BAD = `ISL_KIND_BAD_SMD;
  localparam C_BAD = `ISL_CHK_BAD;
  localparam C_FCS = `ISL_CHK_FCS;
  localparam C_MCRC = `ISL_CHK_MCRC;
  localparam C_NONE = `ISL_CHK_NONE;

  reg clk = 0;
  always #1.28 clk = ~clk;

  // -------------------------------------------------------------------------
  // Design under test, and the port 0 instance for the window split
  // -------------------------------------------------------------------------
  reg                   rst_n = 0;
  reg                   cfg_preempt = 0;
  reg                   cfg_apply = 0;
  reg                   rb_valid = 0;
  reg                   rb_write = 0;
  reg  [          19:0] rb_addr = '0;
  reg  [          31:0] rb_wdata = '0;
  wire                  rb_ack_main;
  wire [          31:0] rb_rdata_main;
  wire                  rb_ack_other;
  wire [          31:0] rb_rdata_other;
  reg                   s_rx_valid = 0;
  reg  [`ISL_RXE_W-1:0] s_rx_entry = '0;
  reg                   pc_valid = 0;
  reg  [           2:0] pc_class = '0;
  reg  [           7:0] gw_open = 8'hFF;
  reg  [           7:0] gw_gap = '0;
  reg                   pg_valid = 0;
  reg  [ `ISL_PG_W-1:0] pg_data = '0;
  wire [           7:0] tw_kind;
  wire [           2:0] tw_oct;
  wire                  pt_valid;
  wire [ `ISL_PT_W-1:0] pt_data;
  wire [           7:0] other_tw_kind;
  wire [           2:0] other_tw_oct;
  wire                  other_pt_valid;
  wire [ `ISL_PT_W-1:0] other_pt_data;

  // Port reset seen through the receive FIFO
  reg                   s_rx_src_reset = 0;

  isl_preempt_tracker #(
      .PORT(PORT)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_preempt(cfg_preempt),
      .cfg_apply  (cfg_apply),
      .rb_valid   (rb_valid),
      .rb_write   (rb_write),
      .rb_addr    (rb_addr),
      .rb_wdata   (rb_wdata),
      .rb_ack     (rb_ack_main),
      .rb_rdata   (rb_rdata_main),
      .s_rx_valid (s_rx_valid),
      .s_rx_entry (s_rx_entry),
      .s_rx_src_reset(s_rx_src_reset),
      .pc_valid   (pc_valid),
      .pc_class   (pc_class),
      .gw_open    (gw_open),
      .gw_gap     (gw_gap),
      .pg_valid   (pg_valid),
      .pg_data    (pg_data),
      .tw_kind    (tw_kind),
      .tw_oct     (tw_oct),
      .pt_valid   (pt_valid),
      .pt_data    (pt_data)
  );

  isl_preempt_tracker #(
      .PORT(OTHER_PORT)
  ) u_other (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_preempt(cfg_preempt),
      .cfg_apply  (cfg_apply),
      .rb_valid   (rb_valid),
      .rb_write   (rb_write),
      .rb_addr    (rb_addr),
      .rb_wdata   (rb_wdata),
      .rb_ack     (rb_ack_other),
      .rb_rdata   (rb_rdata_other),
      .s_rx_valid (1'b0),
      .s_rx_entry (s_rx_entry),
      .s_rx_src_reset(1'b0),
      .pc_valid   (1'b0),
      .pc_class   (3'd0),
      .gw_open    (8'hFF),
      .gw_gap     (8'h00),
      .pg_valid   (1'b0),
      .pg_data    ({`ISL_PG_W{1'b0}}),
      .tw_kind    (other_tw_kind),
      .tw_oct     (other_tw_oct),
      .pt_valid   (other_pt_valid),
      .pt_data    (other_pt_data)
  );

  wire        rb_ack = rb_ack_main | rb_ack_other;
  wire [31:0] rb_rdata = rb_rdata_main | rb_rdata_other;

  // -------------------------------------------------------------------------
  // Results
  // -------------------------------------------------------------------------
  int         errors = 0;
  int         entry_checks = 0;
  int         result_checks = 0;
  int         reg_checks = 0;
  int         break_checks = 0;
  int         kind_seen                                 [8];
  int         frame_ends = 0;
  int         fragmented_ends = 0;
  int         pkts_sent = 0;

  task automatic fail(input string message);
    errors++;
    if (errors < 400) $display("ERROR %0t: %s", $time, message);
  endtask

  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // =========================================================================
  // Gate schedule: class c is closed in [off + k x period, + len)
  // =========================================================================
  longint g_period[8];
  longint g_off[8];
  longint g_len[8];

  function automatic longint floor_div(longint a, longint b);
    longint q = a / b;
    if (a < 0 && q * b != a) q--;
    return q;
  endfunction

  // Classes closed at some instant of [a, b] (closed) or (a, b) (open)
  function automatic logic [7:0] gate_closed_span(longint a, longint b, bit open_span);
    logic [7:0] result = '0;
    for (int c = 0; c < 8; c++) begin
      longint k0, k1, tb, te;
      if (g_len[c] == 0) continue;
      k0 = floor_div(a - g_off[c], g_period[c]) - 1;
      k1 = floor_div(b - g_off[c], g_period[c]) + 1;
      for (longint k = k0; k <= k1; k++) begin
        tb = g_off[c] + k * g_period[c];
        te = tb + g_len[c];
        if (open_span ? (tb < b && te > a) : (tb <= b && te > a)) result[c] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic [7:0] gate_open_at(longint t);
    return ~gate_closed_span(t, t, 1'b0);
  endfunction

  function automatic void gate_random();
    for (int c = 0; c < 8; c++) begin
      g_period[c] = longint'($urandom_range(800, 5000)) * NS;
      g_off[c] = longint'($urandom_range(0, 4000)) * NS;
      g_len[c] = ($urandom_range(0, 3) == 0) ? 0 : longint'($urandom_range(20, 700)) * NS;
      if (g_len[c] >= g_period[c]) g_len[c] = g_period[c] / 2;
    end
  endfunction

  function automatic void gate_all_open();
    for (int c = 0; c < 8; c++) begin
      g_period[c] = 1000 * NS;
      g_off[c] = 0;
      g_len[c] = 0;
    end
  endfunction

  // Octet i of an mPacket, 6.2 of the microarchitecture
  localparam longint OSTEP[8] = '{0, 20972, 41943, 62915, 83886, 104858, 125829, 146801};

  function automatic longint octet_time(longint t0, int i);
    return t0 + longint'(i / 8) * 167772 + OSTEP[i%8];
  endfunction

  // =========================================================================
  // Schedules of the other units' outputs and of the expected outputs
  // =========================================================================
  logic [          7:0] sch_gw_open     [int];
  logic [          7:0] sch_gw_gap      [int];
  logic [          7:0] sch_pg_closed_in[int];
  logic [          2:0] sch_pc_class    [int];
  logic [          7:0] exp_kind        [int];
  logic [          2:0] exp_oct         [int];
  logic [`ISL_PT_W-1:0] exp_pt          [int];
  bit                   checking = 0;

  always @(negedge clk) begin
    gw_open  <= sch_gw_open.exists(cyc) ? sch_gw_open[cyc] : 8'hA5;
    gw_gap   <= sch_gw_gap.exists(cyc) ? sch_gw_gap[cyc] : 8'h5A;
    pg_valid <= sch_pg_closed_in.exists(cyc);
    pg_data  <= '0;
    if (sch_pg_closed_in.exists(cyc)) begin
      pg_data[`ISL_PG_CLOSED_IN] <= sch_pg_closed_in[cyc];
      pg_data[`ISL_PG_CLOSED_GAP] <= $urandom;
      pg_data[`ISL_PG_OPEN_FIRST] <= $urandom;
      pg_data[`ISL_PG_OPEN_LAST] <= $urandom;
      pg_data[`ISL_PG_LEFT] <= $urandom;
    end
    pc_valid <= sch_pc_class.exists(cyc);
    pc_class <= sch_pc_class.exists(cyc) ? sch_pc_class[cyc] : 3'($urandom);
    sch_gw_open.delete(cyc);
    sch_gw_gap.delete(cyc);
    sch_pg_closed_in.delete(cyc);
    sch_pc_class.delete(cyc);

    if (checking) begin
      logic [7:0] k;
      logic [2:0] o;
      k = exp_kind.exists(cyc) ? exp_kind[cyc] : 8'd0;
      o = exp_oct.exists(cyc) ? exp_oct[cyc] : 3'd0;
      entry_checks++;
      if (tw_kind !== k || tw_oct !== o)
        fail($sformatf(
             "cycle %0d tw_kind %h oct %0d, expected %h oct %0d", cyc, tw_kind, tw_oct, k, o));
      if (pt_valid !== exp_pt.exists(cyc))
        fail($sformatf("cycle %0d pt_valid %b, expected %0d", cyc, pt_valid, exp_pt.exists(cyc)));
      else if (pt_valid) begin
        result_checks++;
        if (pt_data !== exp_pt[cyc])
          fail($sformatf("cycle %0d pt_data %h, expected %h", cyc, pt_data, exp_pt[cyc]));
      end
      if (other_tw_kind !== 8'd0 || other_pt_valid !== 1'b0)
        fail("port 0 instance reported without entries");
      exp_kind.delete(cyc);
      exp_oct.delete(cyc);
      exp_pt.delete(cyc);
    end
  end

  // =========================================================================
  // Reference model, from the tracker's specification
  // =========================================================================
  // Configuration
  bit m_apl_mode;
  int m_apl_frag, m_apl_final;
  bit          m_pending;
  logic [63:0] m_key;
  // Applies so far, and the bank of the apply in force, as the receiver and
  // the tag gate name it: every apply fills the other bank
  int          m_apl_count;
  bit          m_act_bank;
  bit          m_act_mode;
  int m_act_frag, m_act_final;
  int m_shadow_frag, m_shadow_final;

  // Express context
  bit m_cur_open;
  int m_cur_kind;
  bit m_cur_mode, m_cur_resume;
  int m_cur_frame, m_cur_frag;
  logic [79:0] m_cur_first;
  logic [ 7:0] m_cur_kinds;

  // Preemptable context
  bit          m_pre_open;
  int m_pre_frame, m_pre_expect, m_pre_class;
  logic [79:0] m_pre_time;
  logic [ 7:0] m_pre_closed;

  // Counters, as the cycles from which each count is visible
  int          m_count_base              [CN];
  int          m_count_at                [CN] [$];
  int          m_last_entry_cycle = -100;

  function automatic void model_count(int index, int cycle);
    m_count_at[index].push_back(cycle);
  endfunction

  function automatic int model_counter(int index, int cycle);
    int n = m_count_base[index];
    for (int i = 0; i < m_count_at[index].size(); i++) if (m_count_at[index][i] <= cycle) n++;
    return n;
  endfunction

  function automatic void model_reset();
    m_apl_mode = 0;
    m_apl_frag = 64;
    m_apl_final = 64;
    m_pending = 1;
    m_key = '0;
    m_apl_count = 0;
    m_act_bank = 0;
    m_act_mode = 0;
    m_act_frag = 64;
    m_act_final = 64;
    m_shadow_frag = 64;
    m_shadow_final = 64;
    m_cur_open = 0;
    m_pre_open = 0;
    m_pre_closed = '0;
    m_pre_frame = 0;
    m_pre_expect = 0;
    m_pre_class = 0;
    for (int i = 0; i < CN; i++) begin
      m_count_base[i] = 0;
      m_count_at[i].delete();
    end
  endfunction

  function automatic void model_apply(bit mode, logic [63:0] key);
    m_apl_mode = mode;
    m_apl_frag = m_shadow_frag;
    m_apl_final = m_shadow_final;
    m_pending = 1;
    m_key = key;
    m_apl_count++;
  endfunction

  // Apply of a START, decided by the receiver as 1.2 states, and carried as a
  // bank in the entries of its mPacket
  function automatic void model_adopt(logic [63:0] ns);
    if (m_pending && ns >= m_key) begin
      m_act_bank  = m_apl_count[0];
      m_act_mode  = m_apl_mode;
      m_act_frag  = m_apl_frag;
      m_act_final = m_apl_final;
      m_pending   = 0;
    end
  endfunction

  function automatic void expect_entry(int cycle, logic [7:0] kinds, logic [2:0] oct);
    if (kinds != 0) begin
      exp_kind[cycle+LAT] = kinds;
      exp_oct[cycle+LAT]  = oct;
      for (int b = 0; b < 8; b++) begin
        if (kinds[b]) begin
          kind_seen[b]++;
          model_count(b, cycle + LAT);
        end
      end
    end
  endfunction

  // START entry, 1.3 and 1.5. Returns the decisions.
  function automatic logic [7:0] model_start(int cycle, int kind, int frame, int frag,
                                             logic [79:0] t, logic [7:0] gap, logic [7:0] open);
    logic [7:0] kinds = '0;
    bit resume = 0;
    bit open_now = m_pre_open;

    // A resumed fragment whose END was lost closes its frame
    if (m_cur_open && m_cur_resume && m_pre_open) begin
      open_now   = 0;
      m_pre_open = 0;
      model_count(`ISL_PT_CNT_ABANDONED, cycle + LAT);
    end

    if (m_act_mode) begin
      if (kind == K_START) begin
        if (open_now) begin
          kinds[`ISL_PK_START_OPEN] = 1;
          m_pre_open = 0;
          model_count(`ISL_PT_CNT_ABANDONED, cycle + LAT);
        end
      end else if (kind == K_CONT) begin
        model_count(`ISL_PT_CNT_FRAGMENTS, cycle + LAT);
        if (!open_now) kinds[`ISL_PK_CONT_NO_OPEN] = 1;
        else if (frame != m_pre_frame) kinds[`ISL_PK_CONT_FRAME] = 1;
        else if (frag != m_pre_expect) kinds[`ISL_PK_FRAG_COUNT] = 1;
        else resume = 1;
        if (open_now && !resume) begin
          m_pre_open = 0;
          model_count(`ISL_PT_CNT_ABANDONED, cycle + LAT);
        end
        if (resume) begin
          logic [7:0] closed_all = m_pre_closed | gap;
          kinds[`ISL_PK_GATE_CLOSE]  = closed_all[m_pre_class];
          kinds[`ISL_PK_GATE_RESUME] = !open[m_pre_class];
        end
      end else if (open_now) begin
        m_pre_closed |= gap;
        if (kind == K_EXP) model_count(`ISL_PT_CNT_PREEMPTING, cycle + LAT);
      end
    end else if (open_now) begin
      m_pre_open = 0;
      model_count(`ISL_PT_CNT_ABANDONED, cycle + LAT);
    end

    m_cur_open   = 1;
    m_cur_kind   = kind;
    m_cur_mode   = m_act_mode;
    m_cur_resume = resume;
    m_cur_frame  = frame;
    m_cur_frag   = frag;
    m_cur_first  = resume ? m_pre_time : t;
    m_cur_kinds  = kinds;
    expect_entry(cycle, kinds, 3'd0);
    return kinds;
  endfunction

  // END entry, 1.3, 1.4, 1.6 and 1.7
  function automatic void model_end(int cycle, int chk, int len, int nbytes, bit vr_content,
                                    logic [7:0] closed_in, int tclass);
    logic [7:0] kinds = '0;
    bit frame_end = 0;
    logic [`ISL_PT_W-1:0] pt = '0;
    bit fragment = m_cur_kind == K_START || m_cur_kind == K_CONT;
    bit vr = m_cur_kind == K_VER || m_cur_kind == K_RESP;

    if (m_cur_open) begin
      if (m_cur_mode && fragment) begin
        if (chk == C_MCRC && len < m_act_frag) kinds[`ISL_PK_SHORT] = 1;
        if (chk == C_FCS && m_cur_kind == K_CONT && len < m_act_final)
          kinds[`ISL_PK_SHORT_FINAL] = 1;
        if (chk == C_MCRC) begin
          m_pre_open   = 1;
          m_pre_frame  = m_cur_frame;
          m_pre_expect = (m_cur_kind == K_START) ? 0 : (m_cur_frag + 1) % 4;
          m_pre_time   = m_cur_first;
          m_pre_class  = tclass;
          m_pre_closed = '0;
        end else begin
          m_pre_open = 0;
          frame_end  = m_cur_kind == K_START || m_cur_resume;
          if (m_cur_resume && chk == C_FCS) model_count(`ISL_PT_CNT_ASSEMBLED, cycle + LAT);
          if (m_cur_resume && chk != C_FCS) model_count(`ISL_PT_CNT_ABANDONED, cycle + LAT);
          if (m_cur_resume) fragmented_ends++;
        end
      end else if (m_cur_mode) begin
        if (m_pre_open) m_pre_closed |= closed_in;
        frame_end = m_cur_kind == K_EXP || vr;
        if (vr) begin
          bit good = chk == C_MCRC && vr_content;
          if (good && m_cur_kind == K_VER) model_count(`ISL_PT_CNT_VERIFY_OK, cycle + LAT);
          if (good && m_cur_kind == K_RESP) model_count(`ISL_PT_CNT_RESPOND_OK, cycle + LAT);
          if (!good) model_count(`ISL_PT_CNT_VR_BAD, cycle + LAT);
        end
      end else begin
        frame_end = m_cur_kind == K_EXP;
      end
      pt[`ISL_PT_KINDS] = m_cur_kinds | kinds;
      pt[`ISL_PT_FRAME_END] = frame_end;
      pt[`ISL_PT_FIRST_TIME] = m_cur_first;
    end
    m_cur_open = 0;
    if (frame_end) frame_ends++;
    expect_entry(cycle, kinds, (nbytes == 0) ? 3'd0 : 3'(nbytes - 1));
    exp_pt[cycle+LAT] = pt;
  endfunction

  // =========================================================================
  // Receiver model: classification, fragment break and check result
  // =========================================================================
  bit rx_mode = 0;
  bit rx_open = 0;
  int rx_frame, rx_expect, rx_uid, rx_idx;
  int            rogue_uid = -1;

  // Traffic state on the wire
  longint        wire_last = 0;  // last octet of the previous mPacket
  bit            wire_any = 0;
  longint        wire_next;

  // =========================================================================
  // Entry driver
  // =========================================================================
  bit            apply_armed = 0;
  bit            apply_mode;
  logic   [63:0] apply_key;

  // One core cycle: an entry or none, and an armed apply
  task automatic drive_cycle(input bit valid, input logic [`ISL_RXE_W-1:0] entry, output int cycle);
    @(negedge clk);
    cycle = cyc;
    cfg_apply = 0;
    if (apply_armed) begin
      cfg_apply   = 1;
      cfg_preempt = apply_mode;
      model_apply(apply_mode, apply_key);
      apply_armed = 0;
    end
    s_rx_valid = valid;
    s_rx_entry = valid ? entry : {`ISL_RXE_W{1'bx}};
    if (valid) m_last_entry_cycle = cycle;
  endtask

  task automatic idle(input int n);
    int cycle;
    repeat (n) drive_cycle(0, '0, cycle);
  endtask

  function automatic logic [`ISL_RXE_W-1:0] start_entry(logic [79:0] t, int kind, int frame,
                                                        int frag, bit brk, bit mode, bit code_err);
    logic [`ISL_RXE_W-1:0] e = '0;
    logic [41:0] ctrl = '0;
    ctrl[`ISL_RXS_FRAC] = t[15:0];
    ctrl[`ISL_RXS_KIND] = 3'(kind);
    ctrl[`ISL_RXS_FRAME] = 2'(frame);
    ctrl[`ISL_RXS_FRAG] = 2'(frag);
    ctrl[`ISL_RXS_FRAG_BREAK] = brk;
    ctrl[`ISL_RXS_PREEMPT] = mode;
    ctrl[`ISL_RXS_CODE_ERR] = code_err;
    ctrl[`ISL_RXS_UNLOCKED] = $urandom_range(0, 1);
    e[`ISL_RXE_TYPE] = `ISL_RXT_START;
    e[`ISL_RXE_BANK] = m_act_bank;
    e[`ISL_RXE_PAYLOAD] = t[79:16];
    e[`ISL_RXE_CTRL] = ctrl;
    return e;
  endfunction

  function automatic logic [`ISL_RXE_W-1:0] data_entry(logic [63:0] octets, int nbytes, bit last,
                                                       int chk, bit code_err, int len);
    logic [`ISL_RXE_W-1:0] e = '0;
    logic [41:0] ctrl = '0;
    ctrl[`ISL_RXD_NBYTES] = 4'(nbytes);
    ctrl[`ISL_RXD_LAST]   = last;
    if (last) begin
      ctrl[`ISL_RXD_CHK] = 2'(chk);
      ctrl[`ISL_RXD_CODE_ERR] = code_err;
      ctrl[`ISL_RXD_RUNT] = len < 64;
      ctrl[`ISL_RXD_LEN] = 14'(len);
    end
    e[`ISL_RXE_TYPE] = `ISL_RXT_DATA;
    e[`ISL_RXE_BANK] = m_act_bank;
    for (int j = 0; j < 8; j++) e[42+8*j+:8] = (j < nbytes) ? octets[8*j+:8] : 8'h00;
    e[`ISL_RXE_CTRL] = ctrl;
    return e;
  endfunction

  int gap_max = 2;  // idle cycles between entries, at most

  task automatic send_pkt(wire_pkt p);
    int cycle;
    int kind, frame, frag, chk, nent;
    bit brk, resume_rx, x_match;
    logic [63:0] t0_ns;
    logic [7:0] gap, open, closed_in, tw;
    longint t0, tlast;
    bit vr_content;
    int pre_open_model, pre_frame_model, pre_expect_model;

    // First-octet time
    if (p.not_before != 0) t0 = (p.not_before > wire_next) ? p.not_before : wire_next;
    else t0 = wire_next + p.min_gap + longint'($urandom_range(0, 400)) * NS / 4;
    if (wire_any && t0 < wire_last + 20 * OCT) t0 = wire_last + 20 * OCT;
    p.t0  = {BASE_NS, 16'd0} + 80'(t0);
    t0_ns = p.t0[79:16];
    tlast = octet_time(t0, (p.len == 0) ? 0 : p.len - 1);

    idle($urandom_range(0, gap_max));
    drive_cycle(0, '0, cycle);

    // Mode of this mPacket, shared by the receiver and the tracker
    model_adopt(t0_ns);
    rx_mode = m_act_mode;
    if (!rx_mode) rx_open = 0;

    // Classification and fragment break, 5.3 and 5.4 of the interface
    kind  = p.smd;
    frame = p.frame;
    frag  = p.frag;
    if (!rx_mode) begin
      kind  = (p.smd == K_EXP) ? K_EXP : K_BAD;
      frame = 0;
      frag  = 0;
    end
    if (kind != K_START && kind != K_CONT) frame = 0;
    if (kind != K_CONT) frag = 0;
    resume_rx = kind == K_CONT && rx_open && frame == rx_frame && frag == rx_expect;
    brk = kind == K_CONT && !resume_rx;

    // Check result seen by the receiver
    if (p.scope_own || p.uid == 0 || p.idx == 0) x_match = !(kind == K_CONT && resume_rx);
    else x_match = resume_rx && rx_uid == p.uid && rx_idx + 1 == p.idx;
    chk = x_match ? p.intent : C_BAD;
    if (p.len < 4) chk = C_NONE;

    // Gate states from the schedule
    gap = wire_any ? gate_closed_span(wire_last, t0, 1'b1) : 8'h00;
    open = gate_open_at(t0);
    closed_in = gate_closed_span(t0, tlast, 1'b0);

    // The fragment-break relation holds while both contexts agree
    pre_open_model = m_pre_open && !(m_cur_open && m_cur_resume);
    pre_frame_model = m_pre_frame;
    pre_expect_model = m_pre_expect;

    s_rx_entry = start_entry(p.t0, kind, frame, frag, brk, rx_mode, p.code_err_start);
    s_rx_valid = 1;
    m_last_entry_cycle = cycle;
    sch_gw_open[cycle+`ISL_GATE_LAT] = open;
    sch_gw_gap[cycle+`ISL_GATE_LAT] = gap;
    tw = model_start(cycle, kind, frame, frag, p.t0, gap, open);
    pkts_sent++;

    if (kind == K_CONT && rx_mode && pre_open_model == rx_open &&
        (!rx_open || pre_frame_model == rx_frame && pre_expect_model == rx_expect)) begin
      break_checks++;
      if ((tw[3:1] != 0) != brk)
        fail($sformatf("model break %b against receiver fragment break %b", tw[3:1], brk));
    end

    // Data entries
    vr_content = p.len == 64 && p.zero_data && (p.nonzero_at < 0 || p.nonzero_at >= 60) &&
        !p.code_err_start && !p.code_err_end;
    nent = (p.len == 0) ? 1 : (p.len + 7) / 8;
    if (p.truncate) nent = (p.keep_entries < nent) ? p.keep_entries : nent - 1;
    for (int k = 0; k < nent; k++) begin
      logic [63:0] octets;
      int nbytes;
      bit last;
      last   = !p.truncate && k == nent - 1;
      nbytes = last ? p.len - 8 * k : 8;
      octets = p.zero_data ? 64'd0 : {$urandom, $urandom};
      if (p.zero_data && last && nbytes >= 4) octets[63:32] = $urandom;
      if (p.nonzero_at >= 8 * k && p.nonzero_at < 8 * k + 8)
        octets[8*(p.nonzero_at-8*k)+:8] = 8'h01 << $urandom_range(0, 7);
      idle($urandom_range(0, gap_max));
      drive_cycle(1, data_entry(octets, nbytes, last, chk, p.code_err_end, p.len), cycle);
      sch_gw_open[cycle+`ISL_GATE_LAT] = gate_open_at(octet_time(t0, 8 * k));
      sch_gw_gap[cycle+`ISL_GATE_LAT]  = $urandom;
      if (last) begin
        sch_pc_class[cycle+`ISL_PARSE_LAT] = 3'(p.tclass);
        sch_pg_closed_in[cycle+`ISL_GATE_LAT] = closed_in;
        model_end(cycle, chk, p.len, nbytes, vr_content, closed_in, p.tclass);
      end
    end

    // The receiver sees every mPacket whole
    if (kind == K_START || kind == K_CONT) begin
      if (chk == C_MCRC) begin
        rx_open   = 1;
        rx_frame  = frame;
        rx_expect = (kind == K_START) ? 0 : (frag + 1) % 4;
        if (p.scope_own && kind == K_CONT && !resume_rx) begin
          rx_uid = rogue_uid--;
          rx_idx = 0;
        end else begin
          rx_uid = p.uid;
          rx_idx = p.idx;
        end
      end else begin
        rx_open = 0;
      end
    end

    wire_last = tlast;
    wire_any  = 1;
    wire_next = tlast + 20 * OCT;
  endtask

  // =========================================================================
  // Traffic builders
  // =========================================================================
  int next_uid = 1;
  int tx_frame = 0;

  function automatic wire_pkt mk_express(int len, int intent = C_FCS);
    wire_pkt p = new();
    p.smd = K_EXP;
    p.len = len;
    p.intent = intent;
    p.tclass = $urandom_range(0, 7);
    return p;
  endfunction

  function automatic wire_pkt mk_vr(bit respond, int len = 64);
    wire_pkt p = new();
    p.smd = respond ? K_RESP : K_VER;
    p.len = len;
    p.intent = C_MCRC;
    p.zero_data = 1;
    p.tclass = $urandom_range(0, 7);
    return p;
  endfunction

  // Fragments of one preemptable frame, lengths given, last with FCS
  function automatic void mk_frame(ref wire_pkt q[$], input int lens[$], input int tclass,
                                   input int frame = -1);
    int uid = next_uid++;
    int f = (frame < 0) ? tx_frame : frame;
    if (frame < 0) tx_frame = (tx_frame + 1) % 4;
    foreach (lens[i]) begin
      wire_pkt p = new();
      p.smd = (i == 0) ? K_START : K_CONT;
      p.frame = f;
      p.frag = (i == 0) ? 0 : (i - 1) % 4;
      p.len = lens[i];
      p.intent = (i == lens.size() - 1) ? C_FCS : C_MCRC;
      p.uid = uid;
      p.idx = i;
      p.tclass = tclass;
      q.push_back(p);
    end
  endfunction

  task automatic send_all(ref wire_pkt q[$]);
    foreach (q[i]) send_pkt(q[i]);
    q.delete();
  endtask

  // =========================================================================
  // Register bus
  // =========================================================================
  int first_cycle_accesses = 0;

  // One access; port selects which instance must answer (-1 for none)
  int exec_cycle;

  task automatic rb_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, input int port);
    int cycle;
    int waited = 0;
    bit acked = 0;

    // A request raised in an acknowledge cycle is taken one cycle later
    int latency = (port == PORT && rb_ack_main || port == OTHER_PORT && rb_ack_other) ? 2 : 1;
    exec_cycle = cyc + latency - 1;
    rb_valid = 1;
    rb_write = write;
    rb_addr = addr;
    rb_wdata = write ? wdata : $urandom;
    while (!acked && waited < 6) begin
      drive_cycle(0, '0, cycle);
      waited++;
      if (rb_ack) begin
        acked = 1;
        rdata = rb_rdata;
        if (port == PORT && !rb_ack_main || port == OTHER_PORT && !rb_ack_other)
          fail($sformatf("access %h answered by the wrong port", addr));
        if (rb_ack_main && rb_ack_other) fail($sformatf("access %h answered twice", addr));
      end
    end
    if (port < 0 && acked) fail($sformatf("access %h to an absent port answered", addr));
    if (port >= 0 && !acked) fail($sformatf("access %h not answered", addr));
    if (port >= 0 && waited != latency)
      fail($sformatf("access %h answered after %0d cycles", addr, waited));
    if ($urandom_range(0, 1)) rb_valid = 0;
    else begin
      drive_cycle(0, '0, cycle);
      rb_valid = 0;
      if (rb_ack) fail("second acknowledge for one access");
    end
    reg_checks++;
  endtask

  function automatic logic [19:0] pt_addr(int port, int offset);
    return WIN + 20'(port * 'h400 + offset);
  endfunction

  task automatic reg_expect(input int offset, input logic [31:0] value);
    logic [31:0] rdata;
    rb_access(0, pt_addr(PORT, offset), 0, rdata, PORT);
    if (rdata !== value) fail($sformatf("register %h read %h, expected %h", offset, rdata, value));
  endtask

  task automatic reg_write(input int offset, input logic [31:0] value);
    logic [31:0] rdata;
    rb_access(1, pt_addr(PORT, offset), value, rdata, PORT);
    if (offset == `ISL_PT_REG_MIN_FRAG) m_shadow_frag = value[13:0];
    if (offset == `ISL_PT_REG_MIN_FINAL) m_shadow_final = value[13:0];
  endtask

  // Counters at the cycle in which the read is presented
  task automatic check_counters();
    for (int k = 0; k < CN; k++) begin
      logic [31:0] rdata;
      int expect_value;
      rb_access(0, pt_addr(PORT, `ISL_PT_REG_CNT_BASE + 4 * k), 0, rdata, PORT);
      expect_value = model_counter(k, exec_cycle);
      if (rdata !== 32'(expect_value))
        fail($sformatf("counter %0d read %0d, expected %0d", k, rdata, expect_value));
    end
  endtask

  task automatic check_state();
    logic [31:0] st = '0;
    idle(LAT + 2);
    st[`ISL_PT_ST_PREEMPT] = m_act_mode;
    st[`ISL_PT_ST_OPEN] = m_pre_open;
    st[`ISL_PT_ST_FRAME] = 2'(m_pre_frame);
    st[`ISL_PT_ST_EXPECT] = 2'(m_pre_expect);
    st[`ISL_PT_ST_CLASS] = 3'(m_pre_class);
    reg_expect(`ISL_PT_REG_STATE, st);
  endtask

  task automatic apply(input bit mode, input logic [63:0] key);
    apply_armed = 1;
    apply_mode  = mode;
    apply_key   = key;
    idle(2);
  endtask

  function automatic logic [63:0] wire_ns_after(longint delta);
    return BASE_NS + 64'((wire_next + delta) / NS);
  endfunction

  // =========================================================================
  // Reset
  // =========================================================================
  task automatic core_reset(input int cycles, input bit access_after);
    int cycle;
    drive_cycle(0, '0, cycle);
    rst_n = 0;
    begin
      int late[$];
      foreach (exp_kind[c]) if (c > cycle) late.push_back(c);
      foreach (exp_pt[c]) if (c > cycle) late.push_back(c);
      foreach (late[i]) begin
        exp_kind.delete(late[i]);
        exp_oct.delete(late[i]);
        exp_pt.delete(late[i]);
      end
    end
    rb_valid = 1;
    rb_write = 0;
    rb_addr  = pt_addr(PORT, `ISL_PT_REG_MIN_FRAG);
    repeat (cycles) begin
      drive_cycle(0, '0, cycle);
      if (rb_ack !== 1'b0) fail("acknowledge during reset");
    end
    rb_valid = 0;
    model_reset();
    wire_any = 0;
    if (access_after) begin
      logic [31:0] rdata;
      // The access is presented in the first cycle after the reset
      @(negedge clk);
      rst_n = 1;
      rb_valid = 1;
      rb_addr = pt_addr(PORT, `ISL_PT_REG_MIN_FRAG);
      @(negedge clk);
      if (!rb_ack_main || rb_rdata !== 32'd64) fail("access in the first cycle after reset");
      else first_cycle_accesses++;
      rb_valid = 0;
    end else begin
      @(negedge clk);
      rst_n = 1;
    end
  endtask

  // =========================================================================
  // Directed scenarios
  // =========================================================================
  task automatic reg_tests();
    logic [31:0] rdata;
    reg_expect(`ISL_PT_REG_MIN_FRAG, 64);
    reg_expect(`ISL_PT_REG_MIN_FINAL, 64);
    reg_expect(`ISL_PT_REG_MIN_FRAG_APL, 64);
    reg_expect(`ISL_PT_REG_MIN_FINAL_APL, 64);
    reg_expect(`ISL_PT_REG_STATE, 0);
    reg_expect('h3FC, 0);
    reg_expect('h0C0, 0);
    reg_expect(`ISL_PT_REG_CNT_BASE + 4 * CN, 0);
    reg_write(`ISL_PT_REG_MIN_FRAG, 32'hFFFF_C080);
    reg_expect(`ISL_PT_REG_MIN_FRAG, 32'h0000_0080);
    reg_expect(`ISL_PT_REG_MIN_FRAG_APL, 64);
    reg_write(`ISL_PT_REG_STATE, 32'hFFFF_FFFF);
    reg_write(`ISL_PT_REG_CNT_BASE, 32'hFFFF_FFFF);
    reg_expect(`ISL_PT_REG_CNT_BASE, 0);

    // The port 0 instance answers its own part, nobody the parts of 1 and 3
    rb_access(1, pt_addr(OTHER_PORT, `ISL_PT_REG_MIN_FINAL), 32'd200, rdata, OTHER_PORT);
    rb_access(0, pt_addr(OTHER_PORT, `ISL_PT_REG_MIN_FINAL), 0, rdata, OTHER_PORT);
    if (rdata !== 32'd200) fail("port 0 register");
    reg_expect(`ISL_PT_REG_MIN_FINAL, 64);
    rb_access(0, pt_addr(1, `ISL_PT_REG_MIN_FINAL), 0, rdata, -1);
    rb_access(1, pt_addr(3, `ISL_PT_REG_MIN_FINAL), 1, rdata, -1);
    rb_access(0, 20'h04800, 0, rdata, -1);
    reg_write(`ISL_PT_REG_MIN_FRAG, 64);
  endtask

  // Fragment count wrap, with and without a missing continuation
  task automatic scenario_wrap();
    wire_pkt q[$];
    wire_pkt f[$];
    int breaks = kind_seen[`ISL_PK_FRAG_COUNT];

    // Seven fragments wrap the count 0 1 2 3 0 1
    mk_frame(f, '{80, 72, 72, 72, 72, 72, 64}, 5);
    foreach (f[i]) begin
      q.push_back(f[i]);
      if (i < f.size() - 1) q.push_back(mk_express(64));
    end
    f.delete();
    send_all(q);
    if (kind_seen[`ISL_PK_FRAG_COUNT] != breaks) fail("wrap decided as a count break");

    // The same with the second continuation after the wrap missing (0 then 2)
    mk_frame(f, '{80, 72, 72, 72, 72, 72, 72, 64}, 2);
    foreach (f[i]) if (i != 6) q.push_back(f[i]);
    f.delete();
    send_all(q);

    // Count 3 missing, so 2 is followed by 0
    mk_frame(f, '{80, 72, 72, 72, 72, 72}, 1);
    foreach (f[i]) if (i != 4) q.push_back(f[i]);
    f.delete();
    send_all(q);
    if (kind_seen[`ISL_PK_FRAG_COUNT] != breaks + 2) fail("missing continuation not decided");
  endtask

  task automatic scenario_sequence();
    wire_pkt q[$];
    wire_pkt f[$];
    wire_pkt p;
    int start_open = kind_seen[`ISL_PK_START_OPEN];
    int no_open = kind_seen[`ISL_PK_CONT_NO_OPEN];
    int wrong = kind_seen[`ISL_PK_CONT_FRAME];

    // Start while a frame is open
    mk_frame(f, '{100, 100}, 3);
    q.push_back(f[0]);
    f.delete();
    mk_frame(f, '{120, 90}, 3);
    foreach (f[i]) q.push_back(f[i]);
    f.delete();

    // Continuation with no open frame
    mk_frame(f, '{100, 100}, 4);
    q.push_back(f[1]);
    f.delete();

    // Continuation with the wrong frame number
    mk_frame(f, '{100, 100, 80}, 6);
    q.push_back(f[0]);
    p = new f[1];
    p.frame = (p.frame + 1) % 4;
    q.push_back(p);
    q.push_back(f[2]);
    f.delete();
    send_all(q);
    if (kind_seen[`ISL_PK_START_OPEN] != start_open + 1 ||
        kind_seen[`ISL_PK_CONT_NO_OPEN] < no_open + 1 || kind_seen[`ISL_PK_CONT_FRAME] != wrong + 1)
      fail("sequence decisions missing");
  endtask

  task automatic scenario_short_and_check();
    wire_pkt q[$];
    wire_pkt f[$];
    int short_nf = kind_seen[`ISL_PK_SHORT];
    int short_f = kind_seen[`ISL_PK_SHORT_FINAL];

    // Short non-final and final fragments at the reset minimum
    mk_frame(f, '{60, 64, 40}, 1);
    foreach (f[i]) q.push_back(f[i]);
    f.delete();

    // Bad mCRC on a middle fragment, then its continuation
    mk_frame(f, '{100, 100, 100}, 2);
    f[1].intent = C_BAD;
    foreach (f[i]) q.push_back(f[i]);
    f.delete();

    // Bad FCS on the final fragment
    mk_frame(f, '{100, 100}, 2);
    f[1].intent = C_BAD;
    foreach (f[i]) q.push_back(f[i]);
    f.delete();

    // Unfragmented preemptable frame, and one too short to check
    mk_frame(f, '{200}, 0);
    q.push_back(f[0]);
    f.delete();
    mk_frame(f, '{100, 3}, 0);
    foreach (f[i]) q.push_back(f[i]);
    f.delete();

    // A rogue continuation whose mCRC covers itself opens a frame
    mk_frame(f, '{100, 100}, 7);
    f[1].scope_own = 1;
    f[1].intent = C_MCRC;
    f[1].frag = 2;
    q.push_back(f[1]);
    f.delete();
    mk_frame(f, '{100, 100, 100, 70}, 7);
    q.push_back(f[3]);
    f.delete();
    send_all(q);
    if (kind_seen[`ISL_PK_SHORT] != short_nf + 1 || kind_seen[`ISL_PK_SHORT_FINAL] != short_f + 1)
      fail("short fragments at the reset minimum");

    // Raised minimums through an apply
    reg_write(`ISL_PT_REG_MIN_FRAG, 128);
    reg_write(`ISL_PT_REG_MIN_FINAL, 100);
    apply(1, wire_ns_after(0));
    reg_expect(`ISL_PT_REG_MIN_FRAG_APL, 128);
    reg_expect(`ISL_PT_REG_MIN_FINAL_APL, 100);
    mk_frame(f, '{127, 128, 99, 64}, 1);
    f[2].intent = C_FCS;
    foreach (f[i]) if (i < 3) q.push_back(f[i]);
    f.delete();
    mk_frame(f, '{200, 100}, 1);
    foreach (f[i]) q.push_back(f[i]);
    f.delete();
    send_all(q);
    if (kind_seen[`ISL_PK_SHORT] != short_nf + 2 || kind_seen[`ISL_PK_SHORT_FINAL] != short_f + 2)
      fail("short fragments at raised minimums");
    reg_write(`ISL_PT_REG_MIN_FRAG, 64);
    reg_write(`ISL_PT_REG_MIN_FINAL, 64);
    apply(1, wire_ns_after(0));
  endtask

  task automatic scenario_verify();
    wire_pkt q [$];
    wire_pkt p;
    wire_pkt f [$];
    q.push_back(mk_vr(0));
    q.push_back(mk_vr(1));
    p = mk_vr(0);
    p.nonzero_at = 17;
    q.push_back(p);
    p = mk_vr(1);
    p.nonzero_at = 59;
    q.push_back(p);
    p = mk_vr(0);
    p.nonzero_at = 61;
    q.push_back(p);
    q.push_back(mk_vr(0, 68));
    q.push_back(mk_vr(1, 60));
    p = mk_vr(0);
    p.intent = C_FCS;
    q.push_back(p);
    p = mk_vr(1);
    p.code_err_end = 1;
    q.push_back(p);
    p = mk_vr(0);
    p.code_err_start = 1;
    q.push_back(p);

    // Verify between two fragments leaves the frame open
    mk_frame(f, '{100, 100}, 4);
    q.push_back(f[0]);
    q.push_back(mk_vr(0));
    q.push_back(f[1]);
    f.delete();
    send_all(q);
  endtask

  // Express frames preempting across a gate close of the frame's class
  task automatic scenario_gate();
    wire_pkt q[$];
    wire_pkt f[$];
    wire_pkt e;
    longint close_at;
    int gc = kind_seen[`ISL_PK_GATE_CLOSE];
    int gr = kind_seen[`ISL_PK_GATE_RESUME];

    gate_all_open();
    g_period[3] = 100000 * NS;
    g_off[3] = 0;
    g_len[3] = 300 * NS;

    // Closes and reopens during the express frame
    close_at = (floor_div(wire_next + 1000 * NS, g_period[3]) + 1) * g_period[3];
    mk_frame(f, '{200, 200}, 3);
    f[0].not_before = close_at - 150 * NS;
    q.push_back(f[0]);
    q.push_back(mk_express(1500));
    q.push_back(f[1]);
    f.delete();
    send_all(q);

    // Closes in the gap after the express frame and is still closed at the resume
    close_at = (floor_div(wire_next + 1000 * NS, g_period[3]) + 1) * g_period[3];
    mk_frame(f, '{200, 200}, 3);
    f[0].not_before = close_at - 150 * NS;
    e = mk_express(64);
    e.not_before = close_at - 60 * NS;
    f[1].not_before = close_at + 100 * NS;
    q.push_back(f[0]);
    q.push_back(e);
    q.push_back(f[1]);
    f.delete();
    send_all(q);

    // Another class's frame over the same close, so no decision
    close_at = (floor_div(wire_next + 1000 * NS, g_period[3]) + 1) * g_period[3];
    mk_frame(f, '{200, 200}, 6);
    f[0].not_before = close_at - 150 * NS;
    f[1].not_before = close_at + 100 * NS;
    q.push_back(f[0]);
    q.push_back(mk_express(1500));
    q.push_back(f[1]);
    f.delete();
    send_all(q);
    if (kind_seen[`ISL_PK_GATE_CLOSE] != gc + 2 || kind_seen[`ISL_PK_GATE_RESUME] != gr + 1)
      fail($sformatf(
           "gate decisions %0d close %0d resume",
           kind_seen[`ISL_PK_GATE_CLOSE] - gc,
           kind_seen[`ISL_PK_GATE_RESUME] - gr
           ));
  endtask

  // One fixed list, sent with preemption handling off and then on
  task automatic scenario_modes();
    wire_pkt q[$];
    wire_pkt f[$];
    int ends_off, ends_on, saved_frame = tx_frame;
    for (int pass = 0; pass < 2; pass++) begin
      int start_ends = frame_ends;
      apply(pass, wire_ns_after(0));
      tx_frame = saved_frame;
      mk_frame(f, '{100, 100, 100}, 2);
      q.push_back(f[0]);
      q.push_back(mk_express(64));
      q.push_back(f[1]);
      q.push_back(mk_vr(0));
      q.push_back(f[2]);
      f.delete();
      q.push_back(mk_express(80));
      send_all(q);
      if (pass == 0) ends_off = frame_ends - start_ends;
      else ends_on = frame_ends - start_ends;
    end
    if (ends_off != 2 || ends_on != 4)
      fail($sformatf("frame ends %0d off and %0d on", ends_off, ends_on));
  endtask

  // Mode change applied between two frames, with a frame open
  task automatic scenario_mode_change();
    wire_pkt q[$];
    wire_pkt f[$];
    logic [63:0] key;
    apply(1, wire_ns_after(0));
    mk_frame(f, '{100, 100}, 5);
    q.push_back(f[0]);
    send_all(q);
    key = wire_ns_after(1000 * NS);
    apply(0, key);
    q.push_back(mk_express(64));
    send_all(q);
    if (!m_act_mode) fail("mode adopted before its key");
    f[1].min_gap = 1200 * NS;
    q.push_back(f[1]);
    f.delete();
    send_all(q);
    if (m_act_mode) fail("mode not adopted after its key");
    check_state();
    apply(1, wire_ns_after(0));
    mk_frame(f, '{100, 100}, 5);
    q.push_back(f[0]);
    send_all(q);
    check_state();
    q.push_back(f[1]);
    f.delete();
    send_all(q);
  endtask

  // Minimum mPackets with no idle cycle between entries
  task automatic scenario_back_to_back();
    wire_pkt q[$];
    wire_pkt f[$];
    int saved = gap_max;
    gap_max = 0;
    for (int i = 0; i < 40; i++) begin
      case (i % 5)
        0: q.push_back(mk_express(0, C_NONE));
        1: q.push_back(mk_express(8));
        2: begin
          mk_frame(f, '{4, 0}, 1);
          foreach (f[j]) q.push_back(f[j]);
          f.delete();
        end
        3: q.push_back(mk_vr(i % 2));
        default: q.push_back(mk_express(64));
      endcase
    end
    send_all(q);
    gap_max = saved;
  endtask

  // An mPacket that never ends, and a reset in mid-traffic
  task automatic scenario_lost_and_reset();
    wire_pkt q[$];
    wire_pkt f[$];
    mk_frame(f, '{100, 100, 100}, 2);
    q.push_back(f[0]);
    f[1].truncate = 1;
    f[1].keep_entries = 3;
    q.push_back(f[1]);
    q.push_back(f[2]);
    f.delete();
    send_all(q);

    mk_frame(f, '{300, 100}, 2);
    f[0].truncate = 1;
    f[0].keep_entries = 5;
    q.push_back(f[0]);
    send_all(q);
    core_reset(3, 1);
    apply(1, 64'd0);
    q.push_back(f[1]);
    f.delete();
    q.push_back(mk_express(64));
    send_all(q);
  endtask

  // =========================================================================
  // Port resets
  // =========================================================================
  int port_resets = 0;
  int port_reset_closes = 0;

  // The receive FIFO raises m_src_reset for several cycles and presents no
  // entry meanwhile. The receiver returns to reset, closing its open frame,
  // and the tracker closes its own, counted as abandoned.
  task automatic port_reset(input int cycles);
    int cycle;
    drive_cycle(0, '0, cycle);
    s_rx_src_reset = 1;
    if (m_pre_open) begin
      m_pre_open = 0;
      model_count(`ISL_PT_CNT_ABANDONED, cycle + LAT);
      port_reset_closes++;
    end
    m_cur_open = 0;
    rx_open = 0;
    repeat (cycles - 1) drive_cycle(0, '0, cycle);
    drive_cycle(0, '0, cycle);
    s_rx_src_reset = 0;
    port_resets++;
  endtask

  task automatic scenario_port_reset();
    wire_pkt q[$];
    wire_pkt f[$];
    wire_pkt e;
    int no_open = kind_seen[`ISL_PK_CONT_NO_OPEN];
    int ends = frame_ends;
    int closes = port_reset_closes;

    // Start fragment, a reset in the gap, then its final continuation, which
    // the receiver flags as a fragment break with bad check octets
    mk_frame(f, '{124, 100}, 5, 1);
    q.push_back(f[0]);
    send_all(q);
    port_reset(8);
    q.push_back(f[1]);
    f.delete();
    send_all(q);
    if (kind_seen[`ISL_PK_CONT_NO_OPEN] != no_open + 1)
      fail("continuation after a port reset resumed its frame");
    if (frame_ends != ends) fail("continuation after a port reset completed a frame");

    // No frame open: nothing to close
    port_reset(5);

    // Reset inside a resumed continuation, and inside an express frame that
    // preempts a frame
    mk_frame(f, '{100, 300, 100}, 2);
    q.push_back(f[0]);
    f[1].truncate = 1;
    f[1].keep_entries = 2;
    q.push_back(f[1]);
    send_all(q);
    port_reset(6);
    q.push_back(f[2]);
    f.delete();
    mk_frame(f, '{100, 100}, 4);
    q.push_back(f[0]);
    e = mk_express(500);
    e.truncate = 1;
    e.keep_entries = 10;
    q.push_back(e);
    send_all(q);
    port_reset(4);
    q.push_back(f[1]);
    f.delete();
    q.push_back(mk_express(64));
    send_all(q);
    if (port_reset_closes != closes + 3) fail("port resets closed the wrong number of frames");
    idle(LAT + 2);
    check_counters();
    check_state();

    // Random traffic with resets between mPackets and after lost ends
    for (int i = 0; i < 40; i++) begin
      random_traffic($urandom_range(4, 30));
      if ($urandom_range(0, 1)) begin
        mk_frame(f, '{$urandom_range(64, 300), 100}, $urandom_range(0, 7));
        q.push_back(f[0]);
        f.delete();
        send_all(q);
      end
      port_reset($urandom_range(3, 12));
    end
    idle(LAT + 2);
    check_counters();
    check_state();
    $display("RESULT port resets %0d, open frames closed by them %0d", port_resets, port_reset_closes);
    if (port_reset_closes < 6) fail("too few port resets with a frame open");
  endtask

  // =========================================================================
  // Apply at the take cycle
  // =========================================================================
  // A START taken in the cycle of cfg_apply is judged against that apply, and
  // one taken in the cycle before against the previous one.
  task automatic scenario_apply_boundary();
    wire_pkt q[$];
    wire_pkt f[$];
    int saved = gap_max;
    int short_nf = kind_seen[`ISL_PK_SHORT];
    gap_max = 0;

    reg_write(`ISL_PT_REG_MIN_FRAG, 200);
    idle(4);
    mk_frame(f, '{120, 100}, 3);
    apply_armed = 1;
    apply_mode  = 1;
    apply_key   = 64'd0;
    send_all(f);
    if (kind_seen[`ISL_PK_SHORT] != short_nf + 1) fail("START in the apply cycle kept the old minimum");

    reg_write(`ISL_PT_REG_MIN_FRAG, 64);
    idle(4);
    mk_frame(f, '{120, 100}, 3);
    fork
      begin
        @(posedge clk iff (s_rx_valid === 1'b1 && s_rx_entry[`ISL_RXE_TYPE] == `ISL_RXT_START));
        apply_armed = 1;
        apply_mode  = 1;
        apply_key   = 64'd0;
      end
    join_none
    send_all(f);
    if (kind_seen[`ISL_PK_SHORT] != short_nf + 2) fail("START before the apply cycle took the new minimum");
    reg_expect(`ISL_PT_REG_MIN_FRAG_APL, 64);
    gap_max = saved;
  endtask

  // =========================================================================
  // Random traffic
  // =========================================================================
  task automatic random_traffic(input int count);
    wire_pkt q[$];
    wire_pkt f[$];
    int sent = 0;
    while (sent < count) begin
      int pick = $urandom_range(0, 99);
      if (pick < 30) begin
        int nfrag = $urandom_range(1, 7);
        int lens[$];
        for (int i = 0; i < nfrag; i++)
        lens.push_back(($urandom_range(0, 15) == 0) ? $urandom_range(1, 70) : $urandom_range(64, 400
                       ));
        mk_frame(f, lens, $urandom_range(0, 7));
        foreach (f[i]) begin
          int fault = $urandom_range(0, 60);
          if (fault == 0) continue;
          if (fault == 1) f[i].intent = C_BAD;
          if (fault == 2) f[i].frame = (f[i].frame + 1) % 4;
          if (fault == 3) f[i].smd = K_BAD;
          if (fault == 4) begin
            f[i].truncate = 1;
            f[i].keep_entries = $urandom_range(0, 4);
          end
          if (fault == 5) f[i].tclass = $urandom_range(0, 7);
          q.push_back(f[i]);
          repeat ($urandom_range(
              0, (i == f.size() - 1) ? 1 : 3
          )) begin
            int k = $urandom_range(0, 9);
            if (k == 0) q.push_back(mk_vr($urandom_range(0, 1)));
            else
              q.push_back(
                  mk_express(
                  $urandom_range(0, 9) == 0 ? $urandom_range(0, 63) : $urandom_range(64, 1500)));
          end
          if ($urandom_range(0, 40) == 0) break;
        end
        f.delete();
      end else if (pick < 90) begin
        q.push_back(mk_express(
                    $urandom_range(
                        0, 20
                    ) == 0 ? $urandom_range(
                        0, 63
                    ) : $urandom_range(
                        64, 1500
                    ),
                    ($urandom_range(
                        0, 30
                    ) == 0) ? C_BAD : ($urandom_range(
                        0, 30) == 0) ? C_MCRC : C_FCS
                    ));
      end else if (pick < 95) begin
        wire_pkt p = mk_vr($urandom_range(0, 1), ($urandom_range(0, 5) == 0) ? 72 : 64);
        if ($urandom_range(0, 4) == 0) p.nonzero_at = $urandom_range(0, 63);
        q.push_back(p);
      end else if (pick < 97) begin
        wire_pkt p = mk_express(100);
        p.smd = K_BAD;
        q.push_back(p);
      end else if (pick < 98) begin
        reg_write(`ISL_PT_REG_MIN_FRAG, $urandom_range(0, 1) ? 64 : $urandom_range(60, 200));
        reg_write(`ISL_PT_REG_MIN_FINAL, $urandom_range(0, 1) ? 64 : $urandom_range(60, 200));
        apply($urandom_range(0, 4) != 0, wire_ns_after(longint'($urandom_range(0, 3000)) * NS));
      end else begin
        check_counters();
      end
      sent += q.size();
      send_all(q);
    end
  endtask

  // =========================================================================
  // Sequence
  // =========================================================================
  initial begin
    model_reset();
    gate_random();
    wire_next = 0;
    rst_n = 0;
    repeat (5) @(negedge clk);

    // First cycle after reset, with preemption handling off
    core_reset(4, 1);
    checking = 1;
    reg_tests();
    apply(1, 64'd0);

    scenario_wrap();
    scenario_sequence();
    scenario_short_and_check();
    scenario_verify();
    scenario_gate();
    gate_random();
    scenario_modes();
    apply(1, wire_ns_after(0));
    scenario_mode_change();
    scenario_back_to_back();
    idle(LAT + 2);
    check_counters();
    scenario_lost_and_reset();
    idle(LAT + 2);
    check_counters();

    // Port resets and the apply boundary
    scenario_port_reset();
    scenario_apply_boundary();
    idle(LAT + 2);
    check_counters();

    // Random traffic, with a reset in the middle of it
    gate_random();
    random_traffic(MIN_RANDOM_PKTS / 2);
    core_reset($urandom_range(1, 5), $urandom_range(0, 1));
    apply(1, 64'd0);
    random_traffic(MIN_RANDOM_PKTS / 2);
    idle(LAT + 2);
    check_counters();
    check_state();
    idle(LAT + 4);

    for (int b = 0; b < 8; b++)
    if (kind_seen[b] == 0) fail($sformatf("decision kind %0d never made", b));
    if (first_cycle_accesses < 2) fail("too few accesses in the first cycle after reset");
    if (break_checks < 100) fail($sformatf("only %0d fragment-break comparisons", break_checks));
    if (pkts_sent < MIN_RANDOM_PKTS) fail("too few mPackets");

    $display("RESULT mPackets %0d entries checked %0d results %0d frame ends %0d fragmented %0d",
             pkts_sent, entry_checks, result_checks, frame_ends, fragmented_ends);
    $display("RESULT decisions %0d %0d %0d %0d %0d %0d %0d %0d break comparisons %0d registers %0d",
             kind_seen[0], kind_seen[1], kind_seen[2], kind_seen[3], kind_seen[4], kind_seen[5],
             kind_seen[6], kind_seen[7], break_checks, reg_checks);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

endmodule
