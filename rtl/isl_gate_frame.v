// =============================================================================
// isl_gate_frame.v : per-entry gate decisions and per-mPacket results
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module isl_gate_frame (
    input wire clk,
    input wire rst_n,

    // Receive entries and the parser's early class
    input wire                  s_rx_valid,
    input wire [`ISL_RXE_W-1:0] s_rx_entry,
    input wire                  pe_valid,
    input wire [ `ISL_TC_W-1:0] pe_class,

    // History lookups
    output wire [                 `ISL_NS_W-1:0] a_time,
    input  wire [             `ISL_GM_REC_W-1:0] a_sel,
    input  wire [             `ISL_GM_REC_W-1:0] a_succ,
    input  wire                                  a_succ_valid,
    input  wire                                  a_miss,
    output wire [                 `ISL_NS_W-1:0] s_time,
    input  wire [             `ISL_GM_REC_W-1:0] s_sel,
    input  wire                                  s_miss,
    input  wire [`ISL_GM_HIST*`ISL_GM_SER_W-1:0] slot_ser,
    input  wire [            `ISL_GM_HIST*8-1:0] slot_gates,
    input  wire [              `ISL_GM_HIST-1:0] slot_valid,
    input  wire                                  age_valid,
    input  wire [             `ISL_GM_SER_W-1:0] age_ser,
    input  wire [                           7:0] age_gates,

    // Close table reads
    output wire                     ct_req,
    output wire                     ct_bank,
    output wire [`ISL_GM_IDX_W-1:0] ct_addr,
    input  wire [ `ISL_GM_CT_W-1:0] ct_rdata,

    // Cut limits, monotonic ns
    input wire                 step_pending,
    input wire [`ISL_NS_W-1:0] step_time,
    input wire                 step_loaded,
    input wire                 chg_valid,
    input wire [`ISL_NS_W-1:0] chg_e,
    input wire [`ISL_NS_W-1:0] chg_lim,
    input wire [`ISL_NS_W-1:0] chg_pre_e,
    input wire [`ISL_NS_W-1:0] chg_pre_lim,

    // Results
    output wire [          7:0] gw_open,
    output wire [          7:0] gw_gap,
    output wire [`ISL_GK_W-1:0] gw_kind,
    output wire [          2:0] gw_oct,
    output wire                 pg_valid,
    output wire [`ISL_PG_W-1:0] pg_data,
    output wire                 overrun
);

  localparam W = `ISL_NS_W;
  localparam TW = `ISL_TIME_W;
  localparam D = `ISL_GM_HIST;
  localparam SW = `ISL_GM_SER_W;
  localparam [23:0] WORD_STEP = `ISL_WORD_STEP;
  localparam [151:0] OCT_STEPS = `ISL_OCT_STEPS;
  localparam [31:0] LAST_BACK = 32'd20971;

  localparam [1:0] ET_START = 2'd1;
  localparam [1:0] ET_DATA = 2'd2;
  localparam [1:0] ET_LINE = 2'd3;

  function [18:0] oct_step;
    input [2:0] j;
    begin
      oct_step = OCT_STEPS[j*19+:19];
    end
  endfunction

  integer          c;
  integer          i;

  // =========================================================================
  // Stage 0: entry decode and octet offsets
  // =========================================================================
  wire    [   1:0] rx_type;
  wire    [  63:0] rx_payload;
  wire    [  41:0] rx_ctrl;
  wire             rx_start;
  wire             rx_data;
  wire             rx_line;
  wire             rx_last;
  wire    [   3:0] rx_nbytes;
  reg     [TW-1:0] t0_reg;
  reg     [  31:0] off_next_reg;
  reg     [   1:0] mpk_id_reg;
  reg     [  31:0] off_t;
  reg     [  31:0] off_x;
  reg     [  31:0] off_back;
  reg     [  31:0] off_last     [0:7];
  reg     [   3:0] nvalid;
  integer          k;

  assign rx_type    = s_rx_entry[`ISL_RXE_TYPE];
  assign rx_payload = s_rx_entry[`ISL_RXE_PAYLOAD];
  assign rx_ctrl    = s_rx_entry[`ISL_RXE_CTRL];
  assign rx_start   = s_rx_valid && (rx_type == `ISL_RXT_START);
  assign rx_data    = s_rx_valid && (rx_type == `ISL_RXT_DATA);
  assign rx_line    = s_rx_valid && (rx_type == `ISL_RXT_LINE);
  assign rx_last    = rx_ctrl[`ISL_RXD_LAST];
  assign rx_nbytes  = rx_ctrl[`ISL_RXD_NBYTES];

  // A last entry without octets is timed at the octet before it. Every
  // candidate offset is formed from the register, and the entry only
  // selects, because the entry arrives late from the receive FIFO.
  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      off_last[k] = off_next_reg + {13'd0, oct_step(k[2:0])};
    end
    off_back = (off_next_reg == 32'd0) ? 32'd0 : off_next_reg - LAST_BACK;
  end

  always @* begin
    off_t  = off_next_reg;
    off_x  = off_last[7];
    nvalid = 4'd8;
    if (rx_last) begin
      nvalid = rx_nbytes;
      if (rx_nbytes == 4'd0) begin
        off_t = off_back;
        off_x = off_back;
      end else begin
        off_x = off_last[rx_nbytes[2:0]-1'b1];
      end
    end
  end

  reg          p1_valid_reg;
  reg [   1:0] p1_type_reg;
  reg          p1_last_reg;
  reg [   3:0] p1_nvalid_reg;
  reg [TW-1:0] p1_base_reg;
  reg [  31:0] p1_off_t_reg;
  reg [  31:0] p1_off_x_reg;
  reg [   1:0] p1_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      off_next_reg <= 32'd0;
      mpk_id_reg   <= 2'd0;
    end else begin
      p1_valid_reg <= s_rx_valid && (rx_start || rx_data || rx_line);
      if (rx_start) begin
        off_next_reg <= 32'd0;
        mpk_id_reg   <= mpk_id_reg + 1'b1;
      end else if (rx_data) begin
        off_next_reg <= off_next_reg + {8'd0, WORD_STEP};
      end
    end
  end

  always @(posedge clk) begin
    if (rx_start) begin
      t0_reg <= {rx_payload, rx_ctrl[`ISL_RXS_FRAC]};
    end
    p1_last_reg <= rx_data && rx_last;
    p1_id_reg   <= rx_start ? mpk_id_reg + 1'b1 : mpk_id_reg;
    if (rx_data) begin
      p1_type_reg   <= ET_DATA;
      p1_base_reg   <= t0_reg;
      p1_off_t_reg  <= off_t;
      p1_off_x_reg  <= off_x;
      p1_nvalid_reg <= nvalid;
    end else begin
      p1_type_reg   <= rx_start ? ET_START : ET_LINE;
      p1_base_reg   <= {rx_payload, rx_start ? rx_ctrl[`ISL_RXS_FRAC] : rx_ctrl[`ISL_RXL_FRAC]};
      p1_off_t_reg  <= 32'd0;
      p1_off_x_reg  <= 32'd0;
      p1_nvalid_reg <= 4'd0;
    end
  end

  // =========================================================================
  // Stages 1 and 2: entry time and last-octet time
  // =========================================================================
  reg          p2_valid_reg;
  reg [   1:0] p2_type_reg;
  reg          p2_last_reg;
  reg [   3:0] p2_nvalid_reg;
  reg [  47:0] p2_high_reg;
  reg [  32:0] p2_low_t_reg;
  reg [  32:0] p2_low_x_reg;
  reg [   1:0] p2_id_reg;

  reg          p3_valid_reg;
  reg [   1:0] p3_type_reg;
  reg          p3_last_reg;
  reg [   3:0] p3_nvalid_reg;
  reg [TW-1:0] p3_t_reg;
  reg [TW-1:0] p3_x_reg;
  reg [   1:0] p3_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    p2_type_reg   <= p1_type_reg;
    p2_last_reg   <= p1_last_reg;
    p2_nvalid_reg <= p1_nvalid_reg;
    p2_high_reg   <= p1_base_reg[79:32];
    p2_low_t_reg  <= {1'b0, p1_base_reg[31:0]} + {1'b0, p1_off_t_reg};
    p2_low_x_reg  <= {1'b0, p1_base_reg[31:0]} + {1'b0, p1_off_x_reg};
    p2_id_reg     <= p1_id_reg;

    p3_type_reg   <= p2_type_reg;
    p3_last_reg   <= p2_last_reg;
    p3_nvalid_reg <= p2_nvalid_reg;
    p3_t_reg      <= {p2_high_reg + {47'd0, p2_low_t_reg[32]}, p2_low_t_reg[31:0]};
    p3_x_reg      <= {p2_high_reg + {47'd0, p2_low_x_reg[32]}, p2_low_x_reg[31:0]};
    p3_id_reg     <= p2_id_reg;
  end

  assign a_time = p3_t_reg[TW-1:16];

  // =========================================================================
  // Stages 3 and 4: history lookup, fields carried alongside
  // =========================================================================
  reg          p4_valid_reg;
  reg [   1:0] p4_type_reg;
  reg          p4_last_reg;
  reg [   3:0] p4_nvalid_reg;
  reg [TW-1:0] p4_t_reg;
  reg [TW-1:0] p4_x_reg;
  reg [   1:0] p4_id_reg;
  reg          p5_valid_reg;
  reg [   1:0] p5_type_reg;
  reg          p5_last_reg;
  reg [   3:0] p5_nvalid_reg;
  reg [TW-1:0] p5_t_reg;
  reg [TW-1:0] p5_x_reg;
  reg [   1:0] p5_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_reg <= 1'b0;
      p5_valid_reg <= 1'b0;
    end else begin
      p4_valid_reg <= p3_valid_reg;
      p5_valid_reg <= p4_valid_reg;
    end
  end

  always @(posedge clk) begin
    p4_type_reg   <= p3_type_reg;
    p4_last_reg   <= p3_last_reg;
    p4_nvalid_reg <= p3_nvalid_reg;
    p4_t_reg      <= p3_t_reg;
    p4_x_reg      <= p3_x_reg;
    p4_id_reg     <= p3_id_reg;
    p5_type_reg   <= p4_type_reg;
    p5_last_reg   <= p4_last_reg;
    p5_nvalid_reg <= p4_nvalid_reg;
    p5_t_reg      <= p4_t_reg;
    p5_x_reg      <= p4_x_reg;
    p5_id_reg     <= p4_id_reg;
  end

  // =========================================================================
  // First-octet path
  // =========================================================================
  wire [8*32-1:0] left;
  wire [     7:0] cut;
  wire            idle;
  wire            first_err;

  assign s_time = p1_base_reg[TW-1:16];

  isl_gate_left u_left (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (p1_valid_reg && (p1_type_reg == ET_START)),
      .first_time  (p1_base_reg),
      .step_pending(step_pending),
      .step_time   (step_time),
      .step_loaded (step_loaded),
      .chg_valid   (chg_valid),
      .chg_e       (chg_e),
      .chg_lim     (chg_lim),
      .chg_pre_e   (chg_pre_e),
      .chg_pre_lim (chg_pre_lim),
      .s_sel       (s_sel),
      .s_miss      (s_miss),
      .ct_req      (ct_req),
      .ct_bank     (ct_bank),
      .ct_addr     (ct_addr),
      .ct_rdata    (ct_rdata),
      .left        (left),
      .cut         (cut),
      .idle        (idle),
      .first_err   (first_err)
  );

  // =========================================================================
  // Stage 5: decisions within the entry
  // =========================================================================
  wire [ W-1:0] sel_time;
  wire [   7:0] sel_gates;
  wire [SW-1:0] sel_ser;
  wire          sel_reload;
  wire [ W-1:0] succ_time;
  wire [   7:0] succ_gates;
  wire [SW-1:0] succ_ser;
  wire          succ_reload;
  wire          succ_in;
  wire [  19:0] succ_diff;
  reg  [   2:0] succ_oct;
  wire          is_start;
  wire          is_data;
  wire          is_end;
  wire          has_octets;

  assign sel_time    = a_sel[`ISL_GM_REC_TIME];
  assign sel_gates   = a_sel[`ISL_GM_REC_GATES];
  assign sel_ser     = a_sel[`ISL_GM_REC_SER];
  assign sel_reload  = a_sel[`ISL_GM_REC_RELOAD];
  assign succ_time   = a_succ[`ISL_GM_REC_TIME];
  assign succ_gates  = a_succ[`ISL_GM_REC_GATES];
  assign succ_ser    = a_succ[`ISL_GM_REC_SER];
  assign succ_reload = a_succ[`ISL_GM_REC_RELOAD];
  assign is_start    = p5_valid_reg && (p5_type_reg == ET_START);
  assign is_data     = p5_valid_reg && (p5_type_reg == ET_DATA);
  assign is_end      = is_data && p5_last_reg;
  assign has_octets  = is_data && (p5_nvalid_reg != 4'd0);
  assign succ_in     = has_octets && a_succ_valid && !a_miss && (succ_time <= p5_x_reg[TW-1:16]);
  assign succ_diff   = {succ_time[3:0], 16'h0000} - p5_t_reg[19:0];

  // First octet at or after the next transition
  always @* begin
    succ_oct = 3'd7;
    for (i = 7; i >= 0; i = i - 1) begin
      if ({1'b0, oct_step(i[2:0])} >= succ_diff) begin
        succ_oct = i[2:0];
      end
    end
  end

  // mPacket state
  reg  [   7:0] closed_in_reg;
  reg  [   7:0] guard_in_reg;
  reg  [   7:0] open_first_reg;
  reg           reload_seen_reg;
  reg  [SW-1:0] last_ser_reg;
  reg           lerr_reg;
  reg  [   7:0] gap_reg;
  reg  [SW-1:0] prev_ser_reg;
  reg  [   7:0] prev_open_reg;
  reg  [   7:0] aged_reg;

  reg  [   7:0] closed_any;
  reg  [   7:0] dec_closed;
  reg  [   7:0] dec_guard;
  reg  [   2:0] closed_oct      [0:7];
  reg  [   7:0] open_last;
  reg  [   7:0] gap_now;
  reg  [   7:0] gap_upto;
  reg  [   7:0] gap_before;
  reg  [SW-1:0] serial;
  reg           after_prev;
  reg           upto_sel;
  reg           before_sel;
  wire          first_on_sel;
  wire          sel_ser_zero;
  wire          upto_flat;
  wire          before_flat;
  wire          sel_new;
  wire [SW-1:0] age_dist;
  wire          reload_here;
  wire          cut_before;
  wire          cut_after;
  wire          entry_err;
  wire [   7:0] closed_in_next;
  wire [   7:0] guard_in_next;

  assign sel_new     = (sel_ser != last_ser_reg);
  assign age_dist    = age_ser - prev_ser_reg;
  assign reload_here = sel_new && sel_reload;
  assign cut_before  = reload_seen_reg || reload_here;
  assign cut_after   = cut_before || (succ_in && succ_reload);
  assign entry_err   = a_miss || (is_start && a_sel[`ISL_GM_REC_ERR]);

  always @* begin
    for (c = 0; c < 8; c = c + 1) begin
      closed_any[c] = has_octets && (!sel_gates[c] || (succ_in && !succ_gates[c]));
      closed_oct[c] = sel_gates[c] ? succ_oct : 3'd0;
      open_last[c] = succ_in ? succ_gates[c] : sel_gates[c];
      dec_closed[c] = closed_any[c] && !closed_in_reg[c];
      dec_guard[c] = dec_closed[c] && open_first_reg[c] && !(sel_gates[c] ? cut_after : cut_before);
    end
  end

  assign closed_in_next = closed_in_reg | closed_any;
  assign guard_in_next  = guard_in_reg | dec_guard;

  // Closed at any instant since the previous mPacket's last octet. A slot
  // counts when its serial follows prev_ser_reg and reaches the selected
  // record, or the one before it when the first octet falls on that record's
  // time. The wrapping range is tested by compares rather than by distances
  // from prev_ser_reg, to keep subtracts off the path into gw_gap_reg.
  assign first_on_sel = (sel_time == p5_t_reg[TW-1:16]) && (p5_t_reg[15:0] == 16'h0000);
  assign sel_ser_zero = (sel_ser == {SW{1'b0}});
  assign upto_flat    = (sel_ser >= prev_ser_reg);
  assign before_flat  = sel_ser_zero || (sel_ser > prev_ser_reg);

  always @* begin
    gap_upto   = 8'd0;
    gap_before = 8'd0;
    for (i = 0; i < D; i = i + 1) begin
      serial = slot_ser[i*SW+:SW];
      after_prev = (serial > prev_ser_reg);
      upto_sel   = upto_flat ? (after_prev && (serial <= sel_ser)) :
                               (after_prev || (serial <= sel_ser));
      before_sel = before_flat ? (after_prev && (sel_ser_zero || (serial < sel_ser))) :
                                 (after_prev || (serial < sel_ser));
      if (slot_valid[i] && upto_sel) begin
        gap_upto = gap_upto | ~slot_gates[i*8+:8];
      end
      if (slot_valid[i] && before_sel) begin
        gap_before = gap_before | ~slot_gates[i*8+:8];
      end
    end
    gap_now = ~prev_open_reg | aged_reg | (first_on_sel ? gap_before : gap_upto);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      closed_in_reg   <= 8'd0;
      guard_in_reg    <= 8'd0;
      open_first_reg  <= 8'hFF;
      reload_seen_reg <= 1'b0;
      last_ser_reg    <= {SW{1'b0}};
      lerr_reg        <= 1'b0;
      gap_reg         <= 8'd0;
      prev_ser_reg    <= {SW{1'b0}};
      prev_open_reg   <= 8'hFF;
      aged_reg        <= 8'd0;
    end else begin
      if (age_valid && (age_dist != {SW{1'b0}}) && !age_dist[SW-1]) begin
        aged_reg <= aged_reg | ~age_gates;
      end
      if (is_start) begin
        closed_in_reg   <= 8'd0;
        guard_in_reg    <= 8'd0;
        open_first_reg  <= sel_gates;
        reload_seen_reg <= 1'b0;
        last_ser_reg    <= sel_ser;
        lerr_reg        <= entry_err;
        gap_reg         <= gap_now;
      end else if (is_data) begin
        closed_in_reg   <= closed_in_next;
        guard_in_reg    <= guard_in_next;
        reload_seen_reg <= cut_after;
        last_ser_reg    <= succ_in ? succ_ser : sel_ser;
        lerr_reg        <= lerr_reg || entry_err;
        if (p5_last_reg) begin
          prev_ser_reg  <= succ_in ? succ_ser : sel_ser;
          prev_open_reg <= open_last;
          aged_reg      <= 8'd0;
        end
      end
    end
  end

  // =========================================================================
  // Class of the frame, from the parser's early class
  // =========================================================================
  // The early class belongs to the entry in stage 3. Older entries of the
  // same mPacket in stages 4 and 5 take it as they pass.
  reg                  mpk_known_reg;
  reg  [`ISL_TC_W-1:0] mpk_cls_reg;
  reg                  p4_known_reg;
  reg  [`ISL_TC_W-1:0] p4_cls_reg;
  reg                  p5_known_reg;
  reg  [`ISL_TC_W-1:0] p5_cls_reg;
  reg                  told_reg;
  wire                 p3_start;
  wire                 p3_known;
  wire [`ISL_TC_W-1:0] p3_cls;
  wire                 p4_take;
  wire                 p5_take;
  wire                 cls_known;
  wire [`ISL_TC_W-1:0] cls;
  wire                 held_closed;
  wire                 held_guard;
  wire                 kind_closed;
  wire                 kind_guard;

  assign p3_start  = p3_valid_reg && (p3_type_reg == ET_START);
  assign p3_known  = pe_valid || (mpk_known_reg && !p3_start);
  assign p3_cls    = pe_valid ? pe_class : mpk_cls_reg;
  assign p4_take   = pe_valid && (p4_id_reg == p3_id_reg);
  assign p5_take   = pe_valid && (p5_id_reg == p3_id_reg);
  assign cls_known = p5_known_reg || p5_take;
  assign cls       = p5_known_reg ? p5_cls_reg : pe_class;

  always @(posedge clk) begin
    if (!rst_n) begin
      mpk_known_reg <= 1'b0;
      p4_known_reg  <= 1'b0;
      p5_known_reg  <= 1'b0;
    end else begin
      if (p3_start || pe_valid) begin
        mpk_known_reg <= pe_valid;
      end
      p4_known_reg <= p3_known;
      p5_known_reg <= p4_known_reg || p4_take;
    end
  end

  always @(posedge clk) begin
    if (pe_valid) begin
      mpk_cls_reg <= pe_class;
    end
    p4_cls_reg <= p3_cls;
    p5_cls_reg <= p4_known_reg ? p4_cls_reg : pe_class;
  end

  // Decisions of entries that left before the class was known are held in
  // the per-class state and told with the first entry that knows it, at its
  // octet 0.
  assign held_closed = is_data && cls_known && !told_reg && closed_in_reg[cls];
  assign held_guard  = is_data && cls_known && !told_reg && guard_in_reg[cls];
  assign kind_closed = cls_known && (dec_closed[cls] || held_closed);
  assign kind_guard  = cls_known && (dec_guard[cls] || held_guard);

  always @(posedge clk) begin
    if (!rst_n) begin
      told_reg <= 1'b0;
    end else if (is_start) begin
      told_reg <= 1'b0;
    end else if (is_data && cls_known) begin
      told_reg <= 1'b1;
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  reg [          7:0] gw_open_reg;
  reg [          7:0] gw_gap_reg;
  reg [`ISL_GK_W-1:0] gw_kind_reg;
  reg [          2:0] gw_oct_reg;
  reg                 pg_valid_reg;
  reg [`ISL_PG_W-1:0] pg_data_reg;
  reg                 overrun_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gw_kind_reg  <= {`ISL_GK_W{1'b0}};
      gw_oct_reg   <= 3'd0;
      gw_gap_reg   <= 8'd0;
      gw_open_reg  <= 8'hFF;
      pg_valid_reg <= 1'b0;
      overrun_reg  <= 1'b0;
    end else begin
      gw_open_reg  <= sel_gates;
      gw_gap_reg   <= is_start ? gap_now : 8'd0;
      gw_kind_reg  <= {`ISL_GK_W{1'b0}};
      gw_oct_reg   <= 3'd0;
      pg_valid_reg <= is_end;
      overrun_reg  <= p5_valid_reg && a_miss;
      if (p5_valid_reg) begin
        gw_kind_reg[`ISL_GK_CLOSED]   <= kind_closed;
        gw_kind_reg[`ISL_GK_GUARD]    <= kind_guard;
        gw_kind_reg[`ISL_GK_LIST_ERR] <= entry_err;
        gw_oct_reg                    <= (kind_closed && !held_closed) ? closed_oct[cls] : 3'd0;
      end
      if (is_end) begin
        pg_data_reg                     <= {`ISL_PG_W{1'b0}};
        pg_data_reg[`ISL_PG_FIRST]      <= open_first_reg[cls];
        pg_data_reg[`ISL_PG_LAST]       <= open_last[cls];
        pg_data_reg[`ISL_PG_CLOSED]     <= closed_in_next[cls];
        pg_data_reg[`ISL_PG_GUARD]      <= guard_in_next[cls];
        pg_data_reg[`ISL_PG_CUT]        <= cut[cls];
        pg_data_reg[`ISL_PG_LIST_ERR]   <= lerr_reg || entry_err || first_err;
        pg_data_reg[`ISL_PG_IDLE]       <= idle;
        pg_data_reg[`ISL_PG_LEFT]       <= left[cls*32+:32];
        pg_data_reg[`ISL_PG_OPEN_FIRST] <= open_first_reg;
        pg_data_reg[`ISL_PG_OPEN_LAST]  <= open_last;
        pg_data_reg[`ISL_PG_CLOSED_IN]  <= closed_in_next;
        pg_data_reg[`ISL_PG_CLOSED_GAP] <= gap_reg;
      end
    end
  end

  assign gw_open  = gw_open_reg;
  assign gw_gap   = gw_gap_reg;
  assign gw_kind  = gw_kind_reg;
  assign gw_oct   = gw_oct_reg;
  assign pg_valid = pg_valid_reg;
  assign pg_data  = pg_data_reg;
  assign overrun  = overrun_reg;

  wire unused_bits = ^{p5_x_reg[15:0], a_sel, a_succ, rx_ctrl[41:16], s_rx_entry[`ISL_RXE_TAG]};

endmodule
