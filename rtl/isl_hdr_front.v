// =============================================================================
// isl_hdr_front.v : header parser entry windows and header buffers
// =============================================================================

`include "isl_defs.vh"
`include "isl_hdr_parser.vh"

module isl_hdr_front (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_rx_valid,
    input wire [  `ISL_RXE_W-1:0] s_rx_entry,
    input wire [`ISL_HP_G1_W-1:0] cfg_g1,

    // Stage 0
    output wire s0_start,

    // Stage 1
    output wire                     s1_start,
    output wire [ `ISL_HP_HB_W-1:0] s1_hb_next,
    output wire [`ISL_HP_POS_W-1:0] s1_rel,
    output wire [ `ISL_HP_D1_W-1:0] s1_d1_now,
    output wire [ `ISL_HP_D1_W-1:0] s1_d1_prev,
    output wire                     s1_data,
    output wire                     s1_restart,
    output wire                     s1_ctx,
    output wire                     s1_last,
    output wire                     s1_orphan,
    output wire                     s1_class_done,

    // Stage 2
    output reg                                  s2_valid,
    output reg                                  s2_data,
    output reg                                  s2_start,
    output reg                                  s2_last,
    output reg                                  s2_ctx,
    output reg                                  s2_restart,
    output reg [             `ISL_HP_WIN_W-1:0] s2_window,
    output reg [             `ISL_HP_CNT_W-1:0] s2_cnt,
    output reg                                  s2_tail,
    output reg [             `ISL_HP_POS_W-1:0] s2_rel,
    output reg [  `ISL_CMPS*`ISL_HP_DIST_W-1:0] s2_dist,
    output reg [`ISL_CMPS*`ISL_HP_ANCHOR_W-1:0] s2_anchor,

    // Buffers and layer 2 decode of both contexts
    output wire [2*`ISL_HP_HB_W-1:0] hb,
    output wire [2*`ISL_HP_D1_W-1:0] d1
);

  localparam HBW = `ISL_HP_HB_W;
  localparam D1W = `ISL_HP_D1_W;
  localparam PW = `ISL_HP_POS_W;
  localparam DW = `ISL_HP_DIST_W;
  localparam OW = `ISL_HP_OFS_W;
  localparam N = `ISL_CMPS;

  // ===========================================================================
  // Stage 0: entry fields
  // ===========================================================================
  wire [1:0] in_type = s_rx_entry[`ISL_RXE_TYPE];
  wire [63:0] in_payload = s_rx_entry[`ISL_RXE_PAYLOAD];
  wire [41:0] in_ctrl = s_rx_entry[`ISL_RXE_CTRL];

  wire in_start = s_rx_valid && (in_type == `ISL_RXT_START);
  wire in_data = s_rx_valid && (in_type == `ISL_RXT_DATA);
  wire [2:0] in_kind = in_ctrl[`ISL_RXS_KIND];
  wire in_break = in_ctrl[`ISL_RXS_FRAG_BREAK];
  wire [3:0] in_nbytes = in_ctrl[`ISL_RXD_NBYTES];
  wire in_last = in_ctrl[`ISL_RXD_LAST];
  wire [1:0] in_chk = in_ctrl[`ISL_RXD_CHK];

  // ===========================================================================
  // Stage 0: mPacket and context state
  // ===========================================================================
  reg ctx_reg;
  reg orphan_reg;
  reg tail_valid_reg;
  reg [31:0] tail_reg;
  reg [PW-1:0] pos_reg[0:1];
  reg open_reg;
  reg lost_reg;

  wire is_preempt = (in_kind == `ISL_KIND_START) || (in_kind == `ISL_KIND_CONT);
  wire is_cont = (in_kind == `ISL_KIND_CONT);
  wire resume = is_cont && !in_break && open_reg;
  wire start_ctx = is_preempt;
  wire start_orphan = is_cont && (!resume || lost_reg);

  wire cur_ctx = in_start ? start_ctx : ctx_reg;
  wire [PW-1:0] cur_pos = pos_reg[cur_ctx];

  // Release window: the held upper half of the previous entry, then this
  // entry's lower half, or all of it on the last entry less any mCRC octets.
  reg [`ISL_HP_WIN_W-1:0] window;
  reg [`ISL_HP_CNT_W-1:0] cnt;
  reg [4:0] have;
  reg [4:0] excl;
  wire [4:0] kept = have - excl;

  always @* begin
    window = {`ISL_HP_WIN_W{1'b0}};
    cnt    = {`ISL_HP_CNT_W{1'b0}};
    have   = 5'd0;
    excl   = 5'd0;
    if (in_data && !orphan_reg) begin
      if (tail_valid_reg) begin
        window = {in_payload, tail_reg};
      end else begin
        window = {32'd0, in_payload};
      end
      if (!in_last) begin
        cnt = tail_valid_reg ? 4'd8 : 4'd4;
      end else begin
        have = (tail_valid_reg ? 5'd4 : 5'd0) + {1'b0, in_nbytes};
        excl = (ctx_reg == `ISL_HP_CTX_PREEMPT && in_chk == `ISL_CHK_MCRC) ? 5'd4 : 5'd0;
        cnt  = (have > excl) ? kept[3:0] : 4'd0;
      end
    end
  end

  wire [  PW:0] pos_sum = {1'b0, cur_pos} + {{(PW + 1 - `ISL_HP_CNT_W) {1'b0}}, cnt};
  wire [PW-1:0] pos_next = pos_sum[PW] ? {PW{1'b1}} : pos_sum[PW-1:0];
  wire          restart = in_start && !resume;
  wire [PW-1:0] start_rel = restart ? {PW{1'b0}} : cur_pos;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_reg        <= `ISL_HP_CTX_EXPRESS;
      orphan_reg     <= 1'b0;
      tail_valid_reg <= 1'b0;
      open_reg       <= 1'b0;
      lost_reg       <= 1'b0;
      pos_reg[0]     <= {PW{1'b0}};
      pos_reg[1]     <= {PW{1'b0}};
    end else begin
      if (in_start) begin
        ctx_reg            <= start_ctx;
        orphan_reg         <= start_orphan;
        tail_valid_reg     <= 1'b0;
        pos_reg[start_ctx] <= start_rel;
        if (in_kind == `ISL_KIND_START) begin
          open_reg <= 1'b1;
          lost_reg <= 1'b0;
        end else if (is_cont && !resume) begin
          open_reg <= 1'b1;
          lost_reg <= 1'b1;
        end
      end else if (in_data) begin
        pos_reg[ctx_reg] <= pos_next;
        tail_valid_reg   <= !in_last;
        if (in_last && ctx_reg == `ISL_HP_CTX_PREEMPT) begin
          open_reg <= (in_chk == `ISL_CHK_MCRC);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (in_data) begin
      tail_reg <= in_payload[63:32];
    end
  end

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================
  reg                     s1_valid_reg;
  reg                     s1_data_reg;
  reg                     s1_start_reg;
  reg                     s1_last_reg;
  reg                     s1_ctx_reg;
  reg                     s1_orphan_reg;
  reg                     s1_restart_reg;
  reg [`ISL_HP_WIN_W-1:0] s1_window_reg;
  reg [`ISL_HP_CNT_W-1:0] s1_cnt_reg;
  reg                     s1_tail_reg;
  reg [           PW-1:0] s1_wpos_reg;
  reg [           PW-1:0] s1_rel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg   <= 1'b0;
      s1_data_reg    <= 1'b0;
      s1_start_reg   <= 1'b0;
      s1_last_reg    <= 1'b0;
      s1_restart_reg <= 1'b0;
    end else begin
      s1_valid_reg   <= s_rx_valid;
      s1_data_reg    <= in_data;
      s1_start_reg   <= in_start;
      s1_last_reg    <= in_data && in_last;
      s1_restart_reg <= restart;
    end
  end

  always @(posedge clk) begin
    s1_ctx_reg    <= cur_ctx;
    s1_orphan_reg <= in_start ? start_orphan : orphan_reg;
    s1_window_reg <= window;
    s1_cnt_reg    <= cnt;
    s1_tail_reg   <= tail_valid_reg;
    s1_wpos_reg   <= in_start ? start_rel : cur_pos;
    s1_rel_reg    <= in_start ? start_rel : (in_data ? pos_next : cur_pos);
  end

  // ===========================================================================
  // Stage 1: header buffers
  // ===========================================================================
  reg     [HBW-1:0] hb_reg   [0:1];
  reg     [HBW-1:0] hb_next;
  reg     [   PW:0] slot_pos;
  integer           j;

  always @* begin
    hb_next = hb_reg[s1_ctx_reg];
    for (j = 0; j < `ISL_HP_WIN_OCTETS; j = j + 1) begin
      slot_pos = {1'b0, s1_wpos_reg} + j[PW:0];
      if (j < s1_cnt_reg && slot_pos < `ISL_HP_HB_OCTETS) begin
        hb_next[8*slot_pos[6:0]+:8] = s1_window_reg[8*j+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (s1_data_reg && s1_cnt_reg != {`ISL_HP_CNT_W{1'b0}}) begin
      hb_reg[s1_ctx_reg] <= hb_next;
    end
  end

  // ===========================================================================
  // Stage 1: layer 2 decode
  // ===========================================================================
  function [15:0] word16(input [HBW-1:0] buffer, input [6:0] position);
    word16 = {buffer[8*position+:8], buffer[8*(position+7'd1)+:8]};
  endfunction

  function avail(input [PW-1:0] rel, input [6:0] position);
    avail = rel > {{(PW - 7) {1'b0}}, position};
  endfunction

  wire [               15:0] tpid0 = cfg_g1[`ISL_HP_G1_TPID0];
  wire [               15:0] tpid1 = cfg_g1[`ISL_HP_G1_TPID1];
  wire [               15:0] rtag_type = cfg_g1[`ISL_HP_G1_RTAG];
  wire [               15:0] ptp_type = cfg_g1[`ISL_HP_G1_PTPE];
  wire [               15:0] ipv4_type = cfg_g1[`ISL_HP_G1_IPV4];
  wire [               15:0] ipv6_type = cfg_g1[`ISL_HP_G1_IPV6];
  wire [`ISL_HP_CLASS_W-1:0] class_map = cfg_g1[`ISL_HP_G1_CLASS];

  reg  [            D1W-1:0] d1_now;
  reg  [               15:0] type0;
  reg  [               15:0] type1;
  reg                        tag0_seen;
  reg                        tag1_seen;
  reg                        tag1_done;
  reg                        tag2_done;
  reg                        rpos_known;
  reg  [                6:0] rpos;
  reg                        rtag_seen;
  reg                        rtag_done;
  reg  [                6:0] epos;
  reg                        l2_done;
  reg  [               15:0] etype;
  reg  [                2:0] pcp;
  reg                        class_done;
  wire [                6:0] l3pos = epos + 7'd2;

  always @* begin
    type0      = word16(hb_next, 7'd12);
    type1      = word16(hb_next, 7'd16);
    tag0_seen  = avail(s1_rel_reg, 7'd13) && (type0 == tpid0 || type0 == tpid1);
    tag1_done  = tag0_seen && avail(s1_rel_reg, 7'd15);
    tag1_seen  = tag1_done && avail(s1_rel_reg, 7'd17) && (type1 == tpid0 || type1 == tpid1);
    tag2_done  = tag1_seen && avail(s1_rel_reg, 7'd19);

    rpos_known = 1'b0;
    rpos       = 7'd12;
    if (avail(s1_rel_reg, 7'd13) && !tag0_seen) begin
      rpos_known = 1'b1;
    end else if (tag1_done && avail(s1_rel_reg, 7'd17) && !tag1_seen) begin
      rpos_known = 1'b1;
      rpos = 7'd16;
    end else if (tag2_done) begin
      rpos_known = 1'b1;
      rpos = 7'd20;
    end

    rtag_seen = rpos_known && avail(s1_rel_reg, rpos + 7'd1) && word16(hb_next, rpos) == rtag_type;
    rtag_done = rtag_seen && avail(s1_rel_reg, rpos + 7'd5);
    epos = rtag_seen ? rpos + 7'd6 : rpos;
    l2_done = rpos_known && (!rtag_seen || rtag_done) && avail(s1_rel_reg, epos + 7'd1);
    etype = word16(hb_next, epos);
    pcp = hb_next[8*14+5+:3];

    // Class settled: first tag released, or octets 12 and 13 are no TPID
    class_done = tag1_done || (avail(s1_rel_reg, 7'd13) && !tag0_seen);

    d1_now = {D1W{1'b0}};
    d1_now[`ISL_HP_D1_TAG1] = tag1_done;
    d1_now[`ISL_HP_D1_TAGS] = tag2_done ? 2'd2 : (tag1_done ? 2'd1 : 2'd0);
    d1_now[`ISL_HP_D1_RTAG] = rtag_done;
    d1_now[`ISL_HP_D1_RSEQ] = rtag_done ? word16(hb_next, rpos + 7'd4) : 16'd0;
    d1_now[`ISL_HP_D1_L2] = l2_done;
    d1_now[`ISL_HP_D1_IPV4E] = l2_done && etype == ipv4_type;
    d1_now[`ISL_HP_D1_IPV6E] = l2_done && etype == ipv6_type;
    d1_now[`ISL_HP_D1_L3POS] = l2_done ? l3pos[4:0] : 5'd0;
    d1_now[`ISL_HP_D1_PTPE] = l2_done && etype == ptp_type;
    d1_now[`ISL_HP_D1_CLASS] = tag1_done ? class_map[3*pcp+:3] : class_map[26:24];
  end

  reg [D1W-1:0] d1_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_reg[0] <= {D1W{1'b0}};
      d1_reg[1] <= {D1W{1'b0}};
    end else if (s1_data_reg || s1_start_reg) begin
      d1_reg[s1_ctx_reg] <= d1_now;
    end
  end

  // ===========================================================================
  // Stage 1: comparator distances
  // ===========================================================================
  reg     [N*DW-1:0] distance;
  integer            c;

  always @* begin
    for (c = 0; c < N; c = c + 1) begin
      distance[DW*c+:DW] = {{(DW - OW) {1'b0}}, cfg_g1[`ISL_HP_G1_OFS_LSB+OW*c+:OW]} - {1'b0, s1_wpos_reg};
    end
  end

  // ===========================================================================
  // Stage 2 registers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid   <= 1'b0;
      s2_data    <= 1'b0;
      s2_start   <= 1'b0;
      s2_last    <= 1'b0;
      s2_restart <= 1'b0;
    end else begin
      s2_valid   <= s1_valid_reg;
      s2_data    <= s1_data_reg;
      s2_start   <= s1_start_reg;
      s2_last    <= s1_last_reg;
      s2_restart <= s1_restart_reg;
    end
  end

  always @(posedge clk) begin
    s2_ctx    <= s1_ctx_reg;
    s2_window <= s1_window_reg;
    s2_cnt    <= s1_cnt_reg;
    s2_tail   <= s1_tail_reg;
    s2_rel    <= s1_rel_reg;
    s2_dist   <= distance;
    s2_anchor <= cfg_g1[`ISL_HP_G1_ANC_LSB+:`ISL_CMPS*`ISL_HP_ANCHOR_W];
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign s0_start      = in_start;
  assign s1_start      = s1_start_reg;
  assign s1_hb_next    = hb_next;
  assign s1_rel        = s1_rel_reg;
  assign s1_d1_now     = d1_now;
  assign s1_d1_prev    = d1_reg[s1_ctx_reg];
  assign s1_data       = s1_data_reg;
  assign s1_restart    = s1_restart_reg && s1_start_reg;
  assign s1_ctx        = s1_ctx_reg;
  assign s1_last       = s1_last_reg;
  assign s1_orphan     = s1_orphan_reg;
  assign s1_class_done = class_done;
  assign hb            = {hb_reg[1], hb_reg[0]};
  assign d1            = {d1_reg[1], d1_reg[0]};

  wire unused_front = &{1'b0, l3pos[6:5], kept[4], in_ctrl, s_rx_entry[`ISL_RXE_TAG]};

endmodule
