// =============================================================================
// isl_event_lane.v : event lane, five sources into time order
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_lane.vh"

module isl_event_lane #(
    parameter [31:0] L_EVT = `ISL_EVL_L_EVT
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ISL_TIME_W-1:0] core_time,

    // Latency compensation of every port, as the record lane takes it
    input wire [`ISL_PORTS*`ISL_LATCOMP_W-1:0] cfg_latcomp,

    // Port events
    input wire [          `ISL_PORTS-1:0] s_ev_valid,
    input wire [`ISL_PORTS*`ISL_EV_W-1:0] s_ev_data,

    // Trigger-input events
    input wire                 s_tin_valid,
    input wire [`ISL_EV_W-1:0] s_tin_data,

    // Ordered events, slot 0 first, preceded by the watermark token
    output wire [          `ISL_EVL_SOURCES-1:0] m_ev_valid,
    output wire [`ISL_EVL_SOURCES*`ISL_EV_W-1:0] m_ev_data,
    output wire                                  m_wm_valid,
    output wire [                `ISL_EVC_W-1:0] m_wm_data,

    // Arrivals, with the handle of every analyzed frame end
    output wire [              `ISL_EVL_SOURCES-1:0] m_arr_valid,
    output wire [  `ISL_EVL_SOURCES*`ISL_EVL_AW-1:0] m_arr_index,
    output wire [              `ISL_EVL_SOURCES-1:0] m_arr_row,
    output wire [`ISL_EVL_SOURCES*`ISL_HANDLE_W-1:0] m_arr_handle,

    // Releases, one per output slot, two cycles ahead of the slot
    output wire [               `ISL_EVL_SOURCES-1:0] m_rel_valid,
    output wire [`ISL_EVL_SOURCES*`ISL_EVL_SRC_W-1:0] m_rel_source,
    output wire [   `ISL_EVL_SOURCES*`ISL_EVL_AW-1:0] m_rel_index,

    // Row ready of every queue entry, source-major
    input wire [`ISL_EVL_SOURCES*`ISL_EVL_DEPTH-1:0] s_row_ok,

    // Builder status
    input wire [   `ISL_PORTS*`ISL_CNT_W-1:0] bld_drop_count,
    input wire [`ISL_PORTS*`ISL_EVB_QUEUE_CNT_W-1:0] bld_queue_peak,

    // Register bus, window 0x06000-0x060FF
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Late events, for the statistics
    output wire [`ISL_CNT_W-1:0] late_count
);

  localparam S = `ISL_EVL_SOURCES;
  localparam C = 2 * S;
  localparam SLOTS = `ISL_EVL_SOURCES;
  localparam TIN = `ISL_EVL_TIN_SOURCE;
  localparam SW = `ISL_EVL_SRC_W;
  localparam KW = `ISL_EVL_KEY_W;
  localparam EW = `ISL_EV_W;
  localparam TW = `ISL_TIME_W;
  localparam HW = 40;
  localparam LW = `ISL_EVL_LAG_W;
  localparam LCW = `ISL_LATCOMP_W;
  localparam RW = 4;
  localparam AW = `ISL_EVL_AW;
  localparam DEPTH = `ISL_EVL_DEPTH;
  localparam HDW = `ISL_HANDLE_W;
  localparam WARM_W = 3;
  localparam [LW-1:0] LAG_BASE = {{(LW - 32) {1'b0}}, L_EVT};
  localparam [LW-1:0] LAG_STEP = `ISL_EVL_LAG_STEP;
  localparam [RW-1:0] SLOT_LIMIT = SLOTS;

  // =========================================================================
  // Key order
  // =========================================================================
  // Keys are the low bits of the time, compared modulo 2^KW with the source
  // number below them, which breaks ties in port order with the trigger
  // inputs last.
  function key_before;
    input [KW-1:0] a;
    input [SW-1:0] a_src;
    input [KW-1:0] b;
    input [SW-1:0] b_src;
    reg [KW+SW-1:0] diff;
    begin
      diff       = {a, a_src} - {b, b_src};
      key_before = diff[KW+SW-1];
    end
  endfunction

  function key_below;
    input [KW-1:0] a;
    input [KW-1:0] b;
    reg [KW-1:0] diff;
    begin
      diff      = a - b;
      key_below = diff[KW-1];
    end
  endfunction

  // =========================================================================
  // Release lag
  // =========================================================================
  // The lag is L_evt plus the largest LATCOMP of the four ports. A lowered
  // lag is taken at once. A raised one grows by LAG_STEP a cycle, less than
  // core time advances, so the bound never moves backwards.
  reg [LCW-1:0] latcomp_pair_reg[0:1];
  reg [LCW-1:0] latcomp_max_reg;
  reg [LW-1:0] lag_target_reg;
  reg [LW-1:0] lag_reg;
  wire [LCW-1:0] latcomp0 = cfg_latcomp[0*LCW+:LCW];
  wire [LCW-1:0] latcomp1 = cfg_latcomp[1*LCW+:LCW];
  wire [LCW-1:0] latcomp2 = cfg_latcomp[2*LCW+:LCW];
  wire [LCW-1:0] latcomp3 = cfg_latcomp[3*LCW+:LCW];
  wire [LW-1:0] lag_up = lag_reg + LAG_STEP;

  always @(posedge clk) begin
    if (!rst_n) begin
      latcomp_pair_reg[0] <= {LCW{1'b0}};
      latcomp_pair_reg[1] <= {LCW{1'b0}};
      latcomp_max_reg     <= {LCW{1'b0}};
      lag_target_reg      <= LAG_BASE;
      lag_reg             <= LAG_BASE;
    end else begin
      latcomp_pair_reg[0] <= (latcomp0 > latcomp1) ? latcomp0 : latcomp1;
      latcomp_pair_reg[1] <= (latcomp2 > latcomp3) ? latcomp2 : latcomp3;
      latcomp_max_reg     <= (latcomp_pair_reg[0] > latcomp_pair_reg[1]) ? latcomp_pair_reg[0] :
                                                                           latcomp_pair_reg[1];
      lag_target_reg <= LAG_BASE + {{(LW - LCW) {1'b0}}, latcomp_max_reg};
      lag_reg <= (lag_target_reg <= lag_up) ? lag_target_reg : lag_up;
    end
  end

  // =========================================================================
  // Release bound
  // =========================================================================
  // The bound of cycle n is core_time(n - 1) minus the lag, held at 0 while
  // that is negative. The lag is far below 2^40, so the high half of the
  // bound is the high half of core time less the borrow of the low half.
  reg [      HW:0] bound_lo_reg;
  reg [    HW-1:0] ct_lo_reg;
  reg [    HW-1:0] ct_hi_reg;
  reg [    HW-1:0] ct_hi_down_reg;
  reg [    HW-1:0] ct_hi_up_reg;
  reg [WARM_W-1:0] warm_reg;

  always @(posedge clk) begin
    bound_lo_reg   <= {1'b0, core_time[HW-1:0]} - {{(HW + 1 - LW) {1'b0}}, lag_reg};
    ct_lo_reg      <= core_time[HW-1:0];
    ct_hi_reg      <= core_time[TW-1:HW];
    ct_hi_down_reg <= core_time[TW-1:HW] - 1'b1;
    ct_hi_up_reg   <= core_time[TW-1:HW] + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      warm_reg <= {WARM_W{1'b0}};
    end else begin
      warm_reg <= {warm_reg[WARM_W-2:0], 1'b1};
    end
  end

  wire bound_borrow = bound_lo_reg[HW];
  wire bound_neg = bound_borrow && (ct_hi_reg == {HW{1'b0}});
  wire [HW-1:0] bound_hi = bound_borrow ? ct_hi_down_reg : ct_hi_reg;
  wire [HW-1:0] bound_hi_up = bound_borrow ? ct_hi_reg : ct_hi_up_reg;
  wire [TW-1:0] bound_time = bound_neg ? {TW{1'b0}} : {bound_hi, bound_lo_reg[HW-1:0]};
  wire [HW-1:0] bound_up = bound_neg ? {{(HW - 1) {1'b0}}, 1'b1} : bound_hi_up;
  wire [KW-1:0] bound_key = bound_time[KW-1:0];
  wire release_ok = warm_reg[WARM_W-1];

  // =========================================================================
  // Source queues
  // =========================================================================
  wire [S-1:0] in_valid;
  wire [S-1:0] head_valid;
  wire [S*KW-1:0] head_key;
  wire [S-1:0] second_valid;
  wire [S*KW-1:0] second_key;
  wire [S-1:0] third_valid;
  wire [S*KW-1:0] third_key;
  wire [S*EW-1:0] head_data;
  wire [S*EW-1:0] second_data;
  wire [S-1:0] late_pulse;
  wire [S-1:0] drop_pulse;
  wire [S*`ISL_EVL_CNT_W-1:0] peak;
  wire [S-1:0] peak_clear;
  reg [S*2-1:0] pop_count;
  wire [S-1:0] need_row;
  wire [S-1:0] arr_take;
  wire [S*AW-1:0] arr_index;
  wire [S*AW-1:0] head_index;
  wire [S-1:0] head_hold;
  wire [S-1:0] second_hold;

  wire unused_tin = &{1'b0, s_tin_data[EW-1:`ISL_EVC_W]};

  assign in_valid = {s_tin_valid, s_ev_valid};

  wire [S*HDW-1:0] arr_handle;

  genvar g;
  generate
    for (g = 0; g < S; g = g + 1) begin : g_src
      if (g == TIN) begin : g_tin
        wire [`ISL_EVC_W-1:0] narrow_head;
        wire [`ISL_EVC_W-1:0] narrow_second;

        assign need_row[g] = 1'b0;
        assign arr_handle[g*HDW+:HDW] = {HDW{1'b0}};

        isl_evl_fifo #(
            .WIDTH(`ISL_EVC_W)
        ) u_fifo (
            .clk          (clk),
            .rst_n        (rst_n),
            .bound_time   (bound_time),
            .bound_hi_up  (bound_up),
            .limit_lo     (ct_lo_reg),
            .limit_hi     (ct_hi_reg),
            .limit_hi_down(ct_hi_down_reg),
            .s_valid      (in_valid[g]),
            .s_data       (s_tin_data[`ISL_EVC_W-1:0]),
            .s_need_row   (need_row[g]),
            .arr_take     (arr_take[g]),
            .arr_index    (arr_index[g*AW+:AW]),
            .head_valid   (head_valid[g]),
            .head_key     (head_key[g*KW+:KW]),
            .second_valid (second_valid[g]),
            .second_key   (second_key[g*KW+:KW]),
            .third_valid  (third_valid[g]),
            .third_key    (third_key[g*KW+:KW]),
            .pop_count    (pop_count[g*2+:2]),
            .row_ok       (s_row_ok[g*DEPTH+:DEPTH]),
            .head_index   (head_index[g*AW+:AW]),
            .head_hold    (head_hold[g]),
            .second_hold  (second_hold[g]),
            .head_data    (narrow_head),
            .second_data  (narrow_second),
            .late_pulse   (late_pulse[g]),
            .drop_pulse   (drop_pulse[g]),
            .peak         (peak[g*`ISL_EVL_CNT_W+:`ISL_EVL_CNT_W]),
            .peak_clear   (peak_clear[g])
        );

        assign head_data[g*EW+:EW]   = {{(EW - `ISL_EVC_W) {1'b0}}, narrow_head};
        assign second_data[g*EW+:EW] = {{(EW - `ISL_EVC_W) {1'b0}}, narrow_second};
      end else begin : g_port
        // Analyzed frame end, section 20.2.1 of the specification
        wire [EW-1:0] ev = s_ev_data[g*EW+:EW];
        wire [`ISL_PH_W-1:0] ph = ev[`ISL_EV_PH];
        wire [`ISL_CKEY_W-1:0] ckey = ph[`ISL_PH_CKEY];
        wire unused_fields = &{1'b0, ev, ph, ckey};

        assign need_row[g] = ev[`ISL_EV_END] & ev[`ISL_EV_FRAME_END] & ph[`ISL_PH_HIT] &
                             ckey[`ISL_CKEY_RTAG] & (ev[`ISL_EV_CHECK] == `ISL_CHK_FCS);
        assign arr_handle[g*HDW+:HDW] = ph[`ISL_PH_HANDLE];

        isl_evl_fifo #(
            .WIDTH(EW)
        ) u_fifo (
            .clk          (clk),
            .rst_n        (rst_n),
            .bound_time   (bound_time),
            .bound_hi_up  (bound_up),
            .limit_lo     (ct_lo_reg),
            .limit_hi     (ct_hi_reg),
            .limit_hi_down(ct_hi_down_reg),
            .s_valid      (in_valid[g]),
            .s_data       (s_ev_data[g*EW+:EW]),
            .s_need_row   (need_row[g]),
            .arr_take     (arr_take[g]),
            .arr_index    (arr_index[g*AW+:AW]),
            .head_valid   (head_valid[g]),
            .head_key     (head_key[g*KW+:KW]),
            .second_valid (second_valid[g]),
            .second_key   (second_key[g*KW+:KW]),
            .third_valid  (third_valid[g]),
            .third_key    (third_key[g*KW+:KW]),
            .pop_count    (pop_count[g*2+:2]),
            .row_ok       (s_row_ok[g*DEPTH+:DEPTH]),
            .head_index   (head_index[g*AW+:AW]),
            .head_hold    (head_hold[g]),
            .second_hold  (second_hold[g]),
            .head_data    (head_data[g*EW+:EW]),
            .second_data  (second_data[g*EW+:EW]),
            .late_pulse   (late_pulse[g]),
            .drop_pulse   (drop_pulse[g]),
            .peak         (peak[g*`ISL_EVL_CNT_W+:`ISL_EVL_CNT_W]),
            .peak_clear   (peak_clear[g])
        );
      end
    end
  endgenerate

  // =========================================================================
  // Release decision
  // =========================================================================
  // The head and the second entry of every source are candidates, c = 2s + k.
  // A candidate leaves when it is at or below the bound, no third entry of
  // another source comes before it, no held candidate is at or before it, and
  // fewer than five candidates do. All candidates before a leaving one leave
  // too, so the released set is the lowest keys of the lane and a candidate's
  // rank is its output slot.
  reg     [   C-1:0] cand_valid;
  reg     [C*KW-1:0] cand_key;
  reg     [   C-1:0] eligible;
  reg     [   C-1:0] blocked;
  reg     [   C-1:0] held;
  reg     [   C-1:0] stopped;
  reg     [ C*C-1:0] ahead;
  reg     [C*RW-1:0] rank;
  reg     [   C-1:0] pop;
  reg     [   S-1:0] first;
  integer            x;
  integer            y;
  integer            i;
  integer            j;

  always @* begin
    for (x = 0; x < C; x = x + 1) begin
      i                  = x >> 1;
      cand_valid[x]      = (x[0] == 1'b0) ? head_valid[i] : second_valid[i];
      cand_key[x*KW+:KW] = (x[0] == 1'b0) ? head_key[i*KW+:KW] : second_key[i*KW+:KW];
      eligible[x]        = release_ok & cand_valid[x] & ~key_below(bound_key, cand_key[x*KW+:KW]);
      held[x]            = cand_valid[x] & ((x[0] == 1'b0) ? head_hold[i] : second_hold[i]);
    end

    // Order of candidate y before candidate x
    for (x = 0; x < C; x = x + 1) begin
      for (y = 0; y < C; y = y + 1) begin
        if (y == x) begin
          ahead[y*C+x] = 1'b0;
        end else if ((y >> 1) == (x >> 1)) begin
          ahead[y*C+x] = y < x;
        end else if (y < x) begin
          ahead[y*C+x] = key_before(cand_key[y*KW+:KW], y[SW:1], cand_key[x*KW+:KW], x[SW:1]);
        end else begin
          ahead[y*C+x] = ~key_before(cand_key[x*KW+:KW], x[SW:1], cand_key[y*KW+:KW], y[SW:1]);
        end
      end
    end

    for (x = 0; x < C; x = x + 1) begin
      i              = x >> 1;
      rank[x*RW+:RW] = {RW{1'b0}};
      blocked[x]     = 1'b0;
      stopped[x]     = held[x];
      for (y = 0; y < C; y = y + 1) begin
        rank[x*RW+:RW] = rank[x*RW+:RW] + {{(RW - 1) {1'b0}}, cand_valid[y] & ahead[y*C+x]};
        stopped[x]     = stopped[x] | (held[y] & ahead[y*C+x]);
      end
      for (j = 0; j < S; j = j + 1) begin
        if (j != i) begin
          blocked[x] = blocked[x] | (third_valid[j] & key_before(third_key[j*KW+:KW], j[SW-1:0],
                                                                 cand_key[x*KW+:KW], i[SW-1:0]));
        end
      end
      pop[x] = eligible[x] & ~blocked[x] & ~stopped[x] & (rank[x*RW+:RW] < SLOT_LIMIT);
    end

    // The lowest queued key, when at or below the bound, gives the token even
    // while it is held.
    for (i = 0; i < S; i = i + 1) begin
      pop_count[i*2+:2] = {1'b0, pop[2*i]} + {1'b0, pop[2*i+1]};
      first[i]          = eligible[2*i] & (rank[2*i*RW+:RW] == {RW{1'b0}});
    end
  end

  // =========================================================================
  // Arrival and release registers
  // =========================================================================
  reg [   SLOTS-1:0] rel_valid;
  reg [SLOTS*SW-1:0] rel_source;
  reg [SLOTS*AW-1:0] rel_index;
  reg [      AW-1:0] cand_index;

  always @* begin
    rel_valid  = {SLOTS{1'b0}};
    rel_source = {(SLOTS * SW) {1'b0}};
    rel_index  = {(SLOTS * AW) {1'b0}};
    for (x = 0; x < C; x = x + 1) begin
      i          = x >> 1;
      cand_index = head_index[i*AW+:AW] + {{(AW - 1) {1'b0}}, x[0]};
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (pop[x] && rank[x*RW+:RW] == j[RW-1:0]) begin
          rel_valid[j]         = 1'b1;
          rel_source[j*SW+:SW] = rel_source[j*SW+:SW] | i[SW-1:0];
          rel_index[j*AW+:AW]  = rel_index[j*AW+:AW] | cand_index;
        end
      end
    end
  end

  reg [       S-1:0] arr_valid_reg;
  reg [    S*AW-1:0] arr_index_reg;
  reg [       S-1:0] arr_row_reg;
  reg [   S*HDW-1:0] arr_handle_reg;
  reg [   SLOTS-1:0] rel_valid_reg;
  reg [SLOTS*SW-1:0] rel_source_reg;
  reg [SLOTS*AW-1:0] rel_index_reg;

  always @(posedge clk) begin
    arr_index_reg  <= arr_index;
    arr_handle_reg <= arr_handle;
    rel_source_reg <= rel_source;
    rel_index_reg  <= rel_index;
    if (!rst_n) begin
      arr_valid_reg <= {S{1'b0}};
      arr_row_reg   <= {S{1'b0}};
      rel_valid_reg <= {SLOTS{1'b0}};
    end else begin
      arr_valid_reg <= arr_take;
      arr_row_reg   <= arr_take & need_row;
      rel_valid_reg <= rel_valid;
    end
  end

  assign m_arr_valid  = arr_valid_reg;
  assign m_arr_index  = arr_index_reg;
  assign m_arr_row    = arr_row_reg;
  assign m_arr_handle = arr_handle_reg;
  assign m_rel_valid  = rel_valid_reg;
  assign m_rel_source = rel_source_reg;
  assign m_rel_index  = rel_index_reg;

  // =========================================================================
  // Output stage
  // =========================================================================
  reg [   C-1:0] pop_reg;
  reg [C*RW-1:0] rank_reg;
  reg [   S-1:0] first_reg;
  reg [  TW-1:0] bound_time_reg;
  reg            wm_valid_reg;

  always @(posedge clk) begin
    rank_reg       <= rank;
    first_reg      <= first;
    bound_time_reg <= bound_time;
    if (!rst_n) begin
      pop_reg      <= {C{1'b0}};
      wm_valid_reg <= 1'b0;
    end else begin
      pop_reg      <= pop;
      wm_valid_reg <= release_ok;
    end
  end

  // Each released candidate goes to the slot of its rank
  reg [  SLOTS*EW-1:0] slot_data;
  reg [     SLOTS-1:0] slot_valid;
  reg [        EW-1:0] cand_data;
  reg [        TW-1:0] wm_time;
  reg [`ISL_EVC_W-1:0] wm_data;

  always @* begin
    slot_data  = {(SLOTS * EW) {1'b0}};
    slot_valid = {SLOTS{1'b0}};
    for (x = 0; x < C; x = x + 1) begin
      i         = x >> 1;
      cand_data = (x[0] == 1'b0) ? head_data[i*EW+:EW] : second_data[i*EW+:EW];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (pop_reg[x] && rank_reg[x*RW+:RW] == j[RW-1:0]) begin
          slot_data[j*EW+:EW] = slot_data[j*EW+:EW] | cand_data;
          slot_valid[j]       = 1'b1;
        end
      end
    end

    wm_time = bound_time_reg;
    for (i = 0; i < S; i = i + 1) begin
      if (first_reg[i]) begin
        wm_time = head_data[i*EW+:TW];
      end
    end
    wm_data               = {`ISL_EVC_W{1'b0}};
    wm_data[`ISL_EV_TIME] = wm_time;
    wm_data[`ISL_EV_WM]   = 1'b1;
  end

  reg [     SLOTS-1:0] out_valid_reg;
  reg [  SLOTS*EW-1:0] out_data_reg;
  reg                  out_wm_valid_reg;
  reg [`ISL_EVC_W-1:0] out_wm_data_reg;

  always @(posedge clk) begin
    out_data_reg    <= slot_data;
    out_wm_data_reg <= wm_data;
    if (!rst_n) begin
      out_valid_reg    <= {SLOTS{1'b0}};
      out_wm_valid_reg <= 1'b0;
    end else begin
      out_valid_reg    <= slot_valid;
      out_wm_valid_reg <= wm_valid_reg;
    end
  end

  assign m_ev_valid = out_valid_reg;
  assign m_ev_data  = out_data_reg;
  assign m_wm_valid = out_wm_valid_reg;
  assign m_wm_data  = out_wm_data_reg;

  // =========================================================================
  // Counters and registers
  // =========================================================================
  isl_evl_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .late_pulse    (late_pulse),
      .drop_pulse    (drop_pulse),
      .peak          (peak),
      .peak_clear    (peak_clear),
      .tin_rise      (s_tin_valid ? s_tin_data[`ISL_EV_TIN] : {`ISL_TIN_N{1'b0}}),
      .bld_drop_count(bld_drop_count),
      .bld_queue_peak(bld_queue_peak),
      .l_evt         (L_EVT),
      .rb_valid      (rb_valid),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_ack        (rb_ack),
      .rb_rdata      (rb_rdata),
      .late_count    (late_count)
  );

endmodule
