// =============================================================================
// isl_event_builder.v : per-port decision and end events
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_lane.vh"

module isl_event_builder #(
    parameter PORT     = 0,
    parameter MAX_IDLE = `ISL_EVB_MAX_IDLE
) (
    input wire clk,
    input wire rst_n,

    // Receive entries, as the record builder takes them
    input wire                  s_rx_valid,
    input wire [`ISL_RXE_W-1:0] s_rx_entry,
    input wire                  s_rx_src_reset,

    // Per-entry decisions
    input wire [`ISL_CMPS-1:0] pw_cmp,
    input wire [          2:0] pw_oct,
    input wire [`ISL_GK_W-1:0] gw_kind,
    input wire [          2:0] gw_oct,
    input wire [`ISL_PK_W-1:0] tw_kind,
    input wire [          2:0] tw_oct,

    // Per-mPacket results
    input wire                 ph_valid,
    input wire [`ISL_PH_W-1:0] ph_data,
    input wire                 pg_valid,
    input wire [`ISL_PG_W-1:0] pg_data,
    input wire                 pt_valid,
    input wire [`ISL_PT_W-1:0] pt_data,

    // Events
    output wire                 m_ev_valid,
    output wire [`ISL_EV_W-1:0] m_ev_data,

    // Status
    output wire [          `ISL_CNT_W-1:0] drop_count,
    output wire [`ISL_EVB_QUEUE_CNT_W-1:0] queue_peak
);

  localparam TW = `ISL_TIME_W;
  localparam OW = `ISL_EVB_OFF_W;
  localparam LW = `ISL_LEN_W;
  localparam HW = 40;
  localparam IDLE_W = 12;
  localparam [1:0] PORT_ID = PORT;
  localparam [IDLE_W-1:0] IDLE_LIMIT = MAX_IDLE;
  localparam [OW-1:0] WORD_STEP = {6'd0, `ISL_WORD_STEP};
  localparam [8*19-1:0] OCT_STEPS = `ISL_OCT_STEPS;

  // Pipeline stages: the entry is taken in cycle 0 and its events leave in
  // cycle ISL_ANL_LAT. Slot k holds the entry of cycle k - 1 during cycle k.
  localparam ANL = `ISL_ANL_LAT;
  localparam PARSE = `ISL_PARSE_LAT;
  localparam GATE = `ISL_GATE_LAT;
  localparam PT = `ISL_PT_LAT;
  localparam JOIN = `ISL_PT_LAT + 1;

  // End information of an mPacket
  localparam E_TRUNC = 0;
  localparam E_CODE = 1;
  localparam E_GIANT = 2;
  localparam E_RUNT = 3;
  localparam E_FBRK = 4;
  localparam E_BPRE = 5;
  localparam E_UNLK = 6;
  localparam E_BSMD = 7;
  localparam E_CHK = 8;  // 9:8
  localparam E_KIND = 12;  // 12:10
  localparam E_LEN = 26;  // 26:13
  localparam E_BANK = 27;
  localparam E_W = 28;

  function [OW-1:0] oct_step;
    input [2:0] oct;
    begin
      oct_step = {{(OW - 19) {1'b0}}, OCT_STEPS[oct*19+:19]};
    end
  endfunction

  function [2:0] max3;
    input [2:0] a;
    input [2:0] b;
    begin
      max3 = (a > b) ? a : b;
    end
  endfunction

  // =========================================================================
  // Input stage
  // =========================================================================
  reg                  in_valid_reg;
  reg [`ISL_RXE_W-1:0] in_entry_reg;
  reg                  in_src_reset_reg;

  always @(posedge clk) begin
    in_entry_reg <= s_rx_entry;
    if (!rst_n) begin
      in_valid_reg     <= 1'b0;
      in_src_reset_reg <= 1'b0;
    end else begin
      in_valid_reg     <= s_rx_valid;
      in_src_reset_reg <= s_rx_src_reset;
    end
  end

  wire [       1:0] in_type = in_entry_reg[`ISL_RXE_TYPE];
  wire [      63:0] in_payload = in_entry_reg[`ISL_RXE_PAYLOAD];
  wire [      41:0] in_ctrl = in_entry_reg[`ISL_RXE_CTRL];
  wire              is_start = in_valid_reg && in_type == `ISL_RXT_START;
  wire              is_data = in_valid_reg && in_type == `ISL_RXT_DATA;
  wire [       3:0] nbytes = in_ctrl[`ISL_RXD_NBYTES];

  // =========================================================================
  // mPacket state
  // =========================================================================
  reg               open_reg;
  reg               open_next;
  reg  [    TW-1:0] t0_reg;
  reg  [    TW-1:0] t0_next;
  reg  [    OW-1:0] off_reg;
  reg  [    OW-1:0] off_next;
  reg  [    OW-1:0] last_off_reg;
  reg  [    OW-1:0] last_off_next;
  reg  [      10:0] start_reg;
  reg  [      10:0] start_next;
  reg  [    LW-1:0] octets_reg;
  reg  [    LW-1:0] octets_next;
  reg  [IDLE_W-1:0] idle_reg;
  reg  [IDLE_W-1:0] idle_next;

  // Slot built in cycle 1
  reg               s_entry;
  reg               s_end;
  reg               s_code;
  reg  [       2:0] s_code_oct;
  reg  [       2:0] s_end_oct;
  reg  [    OW-1:0] s_base;
  reg  [    TW-1:0] s_t0;
  reg  [   E_W-1:0] s_info;
  wire [    OW-1:0] data_last_off = off_reg + oct_step(nbytes[2:0] - 3'd1);

  always @* begin
    open_next     = open_reg;
    t0_next       = t0_reg;
    off_next      = off_reg;
    last_off_next = last_off_reg;
    start_next    = start_reg;
    octets_next   = octets_reg;
    idle_next     = idle_reg;

    s_entry       = 1'b0;
    s_end         = 1'b0;
    s_code        = 1'b0;
    s_code_oct    = 3'd0;
    s_end_oct     = 3'd0;
    s_base        = off_reg;
    s_t0          = t0_reg;
    s_info        = {E_W{1'b0}};

    // START
    if (is_start) begin
      open_next = 1'b1;
      t0_next = {in_payload, in_ctrl[`ISL_RXS_FRAC]};
      off_next = {OW{1'b0}};
      last_off_next = {OW{1'b0}};
      octets_next = {LW{1'b0}};
      idle_next = {IDLE_W{1'b0}};
      start_next = {
        in_ctrl[`ISL_RXS_KIND],
        in_ctrl[`ISL_RXS_KIND] == `ISL_KIND_BAD_SMD,
        in_ctrl[`ISL_RXS_UNLOCKED],
        in_ctrl[`ISL_RXS_BAD_PRE],
        in_ctrl[`ISL_RXS_FRAG_BREAK],
        3'd0,
        in_entry_reg[`ISL_RXE_BANK]
      };
      s_entry = 1'b1;
      s_code = in_ctrl[`ISL_RXS_CODE_ERR];
      s_base = {OW{1'b0}};
      s_t0 = {in_payload, in_ctrl[`ISL_RXS_FRAC]};
    end

    // DATA of an open mPacket
    if (is_data && open_reg) begin
      s_entry     = 1'b1;
      s_code      = in_ctrl[`ISL_RXD_WCODE];
      s_code_oct  = in_ctrl[`ISL_RXD_WCODE_OCT];
      off_next    = off_reg + WORD_STEP;
      octets_next = octets_reg + {{(LW - 4) {1'b0}}, nbytes};
      idle_next   = {IDLE_W{1'b0}};
      if (nbytes != 4'd0) begin
        last_off_next = data_last_off;
        s_end_oct     = nbytes[2:0] - 3'd1;
      end
      if (in_ctrl[`ISL_RXD_LAST]) begin
        open_next = 1'b0;
        s_end = 1'b1;
        s_info = {
          start_reg[0],
          in_ctrl[`ISL_RXD_LEN],
          start_reg[10:8],
          in_ctrl[`ISL_RXD_CHK],
          start_reg[7:4],
          in_ctrl[`ISL_RXD_RUNT],
          in_ctrl[`ISL_RXD_GIANT],
          in_ctrl[`ISL_RXD_CODE_ERR],
          1'b0
        };
      end
    end

    // Truncation, the same rule as the record builder
    if (!in_valid_reg && open_reg && (in_src_reset_reg || idle_reg >= IDLE_LIMIT)) begin
      open_next = 1'b0;
      s_end = 1'b1;
      s_base = last_off_reg;
      s_info = {
        start_reg[0], octets_reg, start_reg[10:8], `ISL_CHK_NONE, start_reg[7:4], 3'd0, 1'b1
      };
    end

    if (!in_valid_reg && open_reg && idle_reg != {IDLE_W{1'b1}}) begin
      idle_next = idle_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    t0_reg       <= t0_next;
    off_reg      <= off_next;
    last_off_reg <= last_off_next;
    start_reg    <= start_next;
    octets_reg   <= octets_next;
    if (!rst_n) begin
      open_reg <= 1'b0;
      idle_reg <= {IDLE_W{1'b0}};
    end else begin
      open_reg <= open_next;
      idle_reg <= idle_next;
    end
  end

  // =========================================================================
  // Decision delay lines, cycles 2 to 9
  // =========================================================================
  // Slot fields: entry, start, end, code, code octet, end octet, base, t0,
  // info
  localparam SLOT_W = 1 + 1 + 1 + 1 + 3 + 3 + OW + TW + E_W;

  reg     [   SLOT_W-1:0] slot_reg       [      2:JOIN];
  reg     [       JOIN:2] slot_valid_reg;
  reg     [`ISL_CMPS-1:0] cmp_reg        [PARSE+1:JOIN];
  reg     [          2:0] cmp_oct_reg    [PARSE+1:JOIN];
  reg     [`ISL_GK_W-1:0] gate_reg       [ GATE+1:JOIN];
  reg     [          2:0] gate_oct_reg   [ GATE+1:JOIN];
  reg     [`ISL_PK_W-1:0] pre_reg;
  reg     [          2:0] pre_oct_reg;
  integer                 k;

  always @(posedge clk) begin
    slot_reg[2] <= {s_entry, is_start, s_end, s_code, s_code_oct, s_end_oct, s_base, s_t0, s_info};
    for (k = 3; k <= JOIN; k = k + 1) begin
      slot_reg[k] <= slot_reg[k-1];
    end
    cmp_reg[PARSE+1]     <= pw_cmp;
    cmp_oct_reg[PARSE+1] <= pw_oct;
    for (k = PARSE + 2; k <= JOIN; k = k + 1) begin
      cmp_reg[k]     <= cmp_reg[k-1];
      cmp_oct_reg[k] <= cmp_oct_reg[k-1];
    end
    gate_reg[GATE+1]     <= gw_kind;
    gate_oct_reg[GATE+1] <= gw_oct;
    for (k = GATE + 2; k <= JOIN; k = k + 1) begin
      gate_reg[k]     <= gate_reg[k-1];
      gate_oct_reg[k] <= gate_oct_reg[k-1];
    end
    pre_reg     <= tw_kind;
    pre_oct_reg <= tw_oct;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {(JOIN - 1) {1'b0}};
    end else begin
      slot_valid_reg <= {slot_valid_reg[JOIN-1:2], s_entry | s_end};
    end
  end

  // =========================================================================
  // Cycle 9: join the decisions
  // =========================================================================
  wire           j_entry;
  wire           j_start;
  wire           j_end;
  wire           j_code;
  wire [    2:0] j_code_oct;
  wire [    2:0] j_end_oct;
  wire [ OW-1:0] j_base;
  wire [ TW-1:0] j_t0;
  wire [E_W-1:0] j_info;

  assign {j_entry, j_start, j_end, j_code, j_code_oct, j_end_oct, j_base, j_t0, j_info} =
      slot_reg[JOIN];

  reg                 j_valid;
  reg [`ISL_CMPS-1:0] j_cmp;
  reg [`ISL_GK_W-1:0] j_gate;
  reg [`ISL_PK_W-1:0] j_pre;
  reg                 j_has;
  reg [          2:0] j_oct;
  reg [          2:0] j_last_oct;

  always @* begin
    j_valid = slot_valid_reg[JOIN];
    j_cmp   = j_entry ? cmp_reg[JOIN] : {`ISL_CMPS{1'b0}};
    j_gate  = j_entry ? gate_reg[JOIN] : {`ISL_GK_W{1'b0}};
    j_pre   = j_entry ? pre_reg : {`ISL_PK_W{1'b0}};
    j_has   = j_valid & ((|j_cmp) | (|j_gate) | (|j_pre) | (j_entry & j_code));
    j_oct   = 3'd0;
    if (|j_cmp) j_oct = max3(j_oct, cmp_oct_reg[JOIN]);
    if (|j_gate) j_oct = max3(j_oct, gate_oct_reg[JOIN]);
    if (|j_pre) j_oct = max3(j_oct, pre_oct_reg);
    if (j_entry & j_code) j_oct = max3(j_oct, j_code_oct);
    // A decision on a START entry is timed at the first data octet.
    if (j_start) j_oct = 3'd0;
    // The end event never precedes its own entry's event.
    j_last_oct = j_has ? max3(j_end_oct, j_oct) : j_end_oct;
  end

  // =========================================================================
  // Cycles 10 to 12: times
  // =========================================================================
  // Cycle 10 adds the octet step, cycle 11 the low 40 bits of t0, cycle 12
  // the carry into the high 40 bits.
  reg           a_has_reg;
  reg           a_end_reg;
  reg [ OW-1:0] a_ev_off_reg;
  reg [ OW-1:0] a_end_off_reg;
  reg [ TW-1:0] a_t0_reg;

  reg           b_has_reg;
  reg           b_end_reg;
  reg [   HW:0] b_ev_lo_reg;
  reg [   HW:0] b_end_lo_reg;
  reg [TW-1:HW] b_t0_hi_reg;

  reg           c_has_reg;
  reg           c_end_reg;
  reg [ TW-1:0] c_ev_time_reg;
  reg [ TW-1:0] c_end_time_reg;

  // Decisions and end information ride alongside
  localparam DEC_W = `ISL_CMPS + `ISL_GK_W + `ISL_PK_W + 1 + TW + E_W;
  reg [DEC_W-1:0] dec_reg[10:12];

  always @(posedge clk) begin
    a_ev_off_reg <= j_base + oct_step(j_oct);
    a_end_off_reg <= (j_info[E_TRUNC] ? j_base : j_base + oct_step(j_last_oct));
    a_t0_reg <= j_t0;
    b_ev_lo_reg <= {1'b0, a_t0_reg[HW-1:0]} + {{(HW + 1 - OW) {1'b0}}, a_ev_off_reg};
    b_end_lo_reg <= {1'b0, a_t0_reg[HW-1:0]} + {{(HW + 1 - OW) {1'b0}}, a_end_off_reg};
    b_t0_hi_reg <= a_t0_reg[TW-1:HW];
    c_ev_time_reg <= {b_t0_hi_reg + {{(TW - HW - 1) {1'b0}}, b_ev_lo_reg[HW]}, b_ev_lo_reg[HW-1:0]};
    c_end_time_reg <= {
      b_t0_hi_reg + {{(TW - HW - 1) {1'b0}}, b_end_lo_reg[HW]}, b_end_lo_reg[HW-1:0]
    };
    dec_reg[10] <= {j_cmp, j_gate, j_pre, j_code & j_entry, j_t0, j_info};
    for (k = 11; k <= 12; k = k + 1) begin
      dec_reg[k] <= dec_reg[k-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_has_reg <= 1'b0;
      a_end_reg <= 1'b0;
      b_has_reg <= 1'b0;
      b_end_reg <= 1'b0;
      c_has_reg <= 1'b0;
      c_end_reg <= 1'b0;
    end else begin
      a_has_reg <= j_has;
      a_end_reg <= j_valid & j_end;
      b_has_reg <= a_has_reg;
      b_end_reg <= a_end_reg;
      c_has_reg <= b_has_reg;
      c_end_reg <= b_end_reg;
    end
  end

  // =========================================================================
  // Cycle 12: assemble
  // =========================================================================
  wire [`ISL_CMPS-1:0] c_cmp;
  wire [`ISL_GK_W-1:0] c_gate;
  wire [`ISL_PK_W-1:0] c_pre;
  wire                 c_code;
  wire [       TW-1:0] c_t0;
  wire [      E_W-1:0] c_info;

  assign {c_cmp, c_gate, c_pre, c_code, c_t0, c_info} = dec_reg[12];

  reg [ `ISL_EVC_W-1:0] ev_common;
  reg [  `ISL_EV_W-1:0] end_part;
  reg [`ISL_FILT_W-1:0] end_err;

  always @* begin
    ev_common                     = {`ISL_EVC_W{1'b0}};
    ev_common[`ISL_EV_TIME]       = c_ev_time_reg;
    ev_common[`ISL_EV_PORT]       = PORT_ID;
    ev_common[`ISL_EV_CMP]        = c_cmp;
    ev_common[`ISL_EV_GATE]       = c_gate;
    ev_common[`ISL_EV_PRE]        = c_pre;
    ev_common[`ISL_EV_ERR]        = {{(`ISL_FILT_W - 2) {1'b0}}, c_code, 1'b0};

    end_err                       = {`ISL_FILT_W{1'b0}};
    end_err[`ISL_FILT_CHK_BAD]    = c_info[E_CHK+1:E_CHK] == `ISL_CHK_BAD;
    end_err[`ISL_FILT_GIANT]      = c_info[E_GIANT];
    end_err[`ISL_FILT_RUNT]       = c_info[E_RUNT];
    end_err[`ISL_FILT_FRAG_BREAK] = c_info[E_FBRK];
    end_err[`ISL_FILT_BAD_PRE]    = c_info[E_BPRE];
    end_err[`ISL_FILT_TRUNC]      = c_info[E_TRUNC];
    end_err[`ISL_FILT_BAD_SMD]    = c_info[E_BSMD];

    end_part                      = {`ISL_EV_W{1'b0}};
    end_part[`ISL_EV_TIME]        = c_end_time_reg;
    end_part[`ISL_EV_PORT]        = PORT_ID;
    end_part[`ISL_EV_END]         = 1'b1;
    end_part[`ISL_EV_ERR]         = end_err;
    end_part[`ISL_EV_FIRST_TIME]  = c_t0;
    end_part[`ISL_EV_WIRELEN]     = c_info[E_LEN:E_LEN-LW+1];
    end_part[`ISL_EV_KIND]        = c_info[E_KIND:E_KIND-2];
    end_part[`ISL_EV_CHECK]       = c_info[E_CHK+1:E_CHK];
    end_part[`ISL_EV_CODE_ERR]    = c_info[E_CODE];
    end_part[`ISL_EV_GIANT]       = c_info[E_GIANT];
    end_part[`ISL_EV_RUNT]        = c_info[E_RUNT];
    end_part[`ISL_EV_FRAG_BREAK]  = c_info[E_FBRK];
    end_part[`ISL_EV_BAD_PRE]     = c_info[E_BPRE];
    end_part[`ISL_EV_TRUNC]       = c_info[E_TRUNC];
    end_part[`ISL_EV_UNLOCKED]    = c_info[E_UNLK];
    end_part[`ISL_EV_BANK]        = c_info[E_BANK];
  end

  reg                  d_has_reg;
  reg                  d_end_valid_reg;
  reg [`ISL_EVC_W-1:0] d_common_reg;
  reg [ `ISL_EV_W-1:0] d_end_data_reg;

  always @(posedge clk) begin
    d_common_reg   <= ev_common;
    d_end_data_reg <= end_part;
    if (!rst_n) begin
      d_has_reg       <= 1'b0;
      d_end_valid_reg <= 1'b0;
    end else begin
      d_has_reg       <= c_has_reg;
      d_end_valid_reg <= c_end_reg;
    end
  end

  // =========================================================================
  // Gate and tracker results, held until cycle 13 of their END
  // =========================================================================
  reg [`ISL_PG_W:0] pg_line_reg[GATE+1:ANL];
  reg [`ISL_PT_W:0] pt_line_reg[  PT+1:ANL];

  always @(posedge clk) begin
    pg_line_reg[GATE+1] <= {pg_valid, pg_data};
    for (k = GATE + 2; k <= ANL; k = k + 1) begin
      pg_line_reg[k] <= pg_line_reg[k-1];
    end
    pt_line_reg[PT+1] <= {pt_valid, pt_data};
    for (k = PT + 2; k <= ANL; k = k + 1) begin
      pt_line_reg[k] <= pt_line_reg[k-1];
    end
  end

  // =========================================================================
  // Cycle 13: join the mPacket results
  // =========================================================================
  wire [`ISL_PG_W:0] pg_now = pg_line_reg[ANL];
  wire [`ISL_PT_W:0] pt_now = pt_line_reg[ANL];
  wire unused = &{1'b0, in_ctrl[41:28], pt_now[`ISL_PT_RSV], in_entry_reg[`ISL_RXE_STALE]};
  wire pt_frame_end = pt_now[`ISL_PT_W] & pt_now[`ISL_PT_FRAME_END];
  reg [`ISL_EV_W-1:0] end_event;
  reg [`ISL_EV_W-1:0] entry_event;

  always @* begin
    entry_event                  = {`ISL_EV_W{1'b0}};
    entry_event[`ISL_EVC_W-1:0]  = d_common_reg;

    end_event                    = d_end_data_reg;
    end_event[`ISL_EV_PH]        = ph_valid ? ph_data : {`ISL_PH_W{1'b0}};
    end_event[`ISL_EV_PG]        = pg_now[`ISL_PG_W] ? pg_now[`ISL_PG_W-1:0] : {`ISL_PG_W{1'b0}};
    end_event[`ISL_EV_PT_KINDS]  = pt_now[`ISL_PT_W] ? pt_now[`ISL_PT_KINDS] : {`ISL_PK_W{1'b0}};
    end_event[`ISL_EV_FRAME_END] = pt_frame_end;
    if (pt_frame_end) begin
      end_event[`ISL_EV_FIRST_TIME] = pt_now[`ISL_PT_FIRST_TIME];
    end
  end

  // =========================================================================
  // Output queue
  // =========================================================================
  isl_evb_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (d_has_reg),
      .first_data  (entry_event),
      .second_valid(d_end_valid_reg),
      .second_data (end_event),
      .m_ev_valid  (m_ev_valid),
      .m_ev_data   (m_ev_data),
      .drop_count  (drop_count),
      .queue_peak  (queue_peak)
  );

endmodule
