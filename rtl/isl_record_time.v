// =============================================================================
// isl_record_time.v : item time checks and configuration activation
// =============================================================================

`include "isl_defs.vh"
`include "isl_record_builder.vh"

module isl_record_time (
    input wire                      clk,
    input wire                      rst_n,
    input wire [   `ISL_TIME_W-1:0] core_time,
    input wire [`ISL_LATCOMP_W-1:0] cfg_latcomp,
    input wire                      cfg_apply,
    input wire [     `ISL_NS_W-1:0] cfg_key,
    input wire [    `ISL_LEN_W-1:0] cfg_snap_len,
    input wire                      cfg_filter_en,
    input wire [   `ISL_FILT_W-1:0] cfg_filter_mask,

    // Entry time before and after the input register
    input wire [`ISL_TIME_W-1:0] entry_time,
    input wire                   item_start,
    input wire                   item_valid,
    input wire [`ISL_TIME_W-1:0] item_time,

    // Item time
    output wire                   replace,
    output wire [`ISL_TIME_W-1:0] time_out,

    // Configuration in effect
    output wire                      adopt,
    output wire [    `ISL_LEN_W-1:0] snap_use,
    output reg  [`ISL_REC_LEN_W-1:0] need_next,
    output wire [`ISL_BLD_PTR_W-1:0] pre_keep_limit,
    output wire                      filter_en,
    output wire [   `ISL_FILT_W-1:0] filter_mask
);

  localparam TW = `ISL_TIME_W;
  localparam NS_W = `ISL_NS_W;
  localparam FRAC_W = `ISL_FRAC_W;
  localparam PTR_W = `ISL_BLD_PTR_W;
  localparam LEN_W = `ISL_LEN_W;
  localparam RLEN_W = `ISL_REC_LEN_W;

  localparam [RLEN_W-1:0] HDR_WORDS = `ISL_BLD_HDR_WORDS;
  localparam [PTR_W-1:0] KEEP_BASE = `ISL_BLD_BUF_WORDS - `ISL_BLD_RESERVE_WORDS;

  wire [NS_W-1:0] entry_ns;
  wire            key_reached;
  reg  [  TW-1:0] last_time_reg;
  wire [  TW-1:0] last_time_next;

  assign entry_ns = entry_time[TW-1:FRAC_W];

  // =========================================================================
  // Activation key
  // =========================================================================
  // The key compare is split in halves here and joined in the next stage.
  // A START compared in the cycle of an apply is marked so that it does not
  // adopt against the old key.
  reg [NS_W-1:0] cfg_key_reg;
  reg            cmp_hi_gt_reg;
  reg            cmp_hi_eq_reg;
  reg            cmp_lo_ge_reg;
  reg            cmp_ok_reg;

  always @(posedge clk) begin
    cmp_hi_gt_reg <= entry_ns[63:32] > cfg_key_reg[63:32];
    cmp_hi_eq_reg <= entry_ns[63:32] == cfg_key_reg[63:32];
    cmp_lo_ge_reg <= entry_ns[31:0] >= cfg_key_reg[31:0];
    cmp_ok_reg    <= !cfg_apply;
    if (cfg_apply) begin
      cfg_key_reg <= cfg_key;
    end
    if (!rst_n) begin
      cfg_key_reg <= {NS_W{1'b0}};
    end
  end

  assign key_reached = cmp_ok_reg && (cmp_hi_gt_reg || (cmp_hi_eq_reg && cmp_lo_ge_reg));

  // =========================================================================
  // Time checks
  // =========================================================================
  // A first-octet time far ahead of core time comes from a port time that has
  // not been acquired since a core reset. It is replaced and the record is
  // marked time-unlocked, so it cannot stall the record lane.
  reg  [NS_W-1:0] future_bound_reg;
  reg             future_hi_gt_reg;
  reg             future_hi_eq_reg;
  reg             future_lo_gt_reg;
  wire            in_future;

  always @(posedge clk) begin
    future_bound_reg <= core_time[TW-1:FRAC_W] + `ISL_BLD_FUTURE_NS;
    future_hi_gt_reg <= entry_ns[63:32] > future_bound_reg[63:32];
    future_hi_eq_reg <= entry_ns[63:32] == future_bound_reg[63:32];
    future_lo_gt_reg <= entry_ns[31:0] > future_bound_reg[31:0];
  end

  assign in_future = future_hi_gt_reg || (future_hi_eq_reg && future_lo_gt_reg);

  // A time below the port's previous START or line event comes from a port
  // time that restarted after a port reset, and is replaced in the same way.
  // Both compares see the time that the entry ahead takes in this cycle, so
  // back-to-back items are ordered too.
  reg  past_hi_lt_reg;
  reg  past_hi_eq_reg;
  reg  past_mid_lt_reg;
  reg  past_mid_eq_reg;
  reg  past_lo_lt_reg;
  wire in_past;

  always @(posedge clk) begin
    past_hi_lt_reg  <= entry_time[79:48] < last_time_next[79:48];
    past_hi_eq_reg  <= entry_time[79:48] == last_time_next[79:48];
    past_mid_lt_reg <= entry_time[47:16] < last_time_next[47:16];
    past_mid_eq_reg <= entry_time[47:16] == last_time_next[47:16];
    past_lo_lt_reg  <= entry_time[15:0] < last_time_next[15:0];
  end

  assign in_past = past_hi_lt_reg || (past_hi_eq_reg && (past_mid_lt_reg ||
                                                         (past_mid_eq_reg && past_lo_lt_reg)));

  // =========================================================================
  // Replacement time
  // =========================================================================
  // Core time less the pipeline allowance and the port's latency
  // compensation, floored at 0, is raised to the last item's time. The
  // subtraction and the clamp compare take a stage each, so an entry
  // presented in cycle n is given core time of cycle n-1.
  localparam [32:0] PIPE_OFFSET = {1'b0, `ISL_BLD_PIPE_NS, 16'd0};

  reg  [  32:0] repl_offset_reg;
  reg  [TW-1:0] repl_base_reg;
  reg  [TW-1:0] repl_hold_reg;
  reg           clamp_hi_lt_reg;
  reg           clamp_hi_eq_reg;
  reg           clamp_mid_lt_reg;
  reg           clamp_mid_eq_reg;
  reg           clamp_lo_lt_reg;
  wire [  32:0] repl_low;
  wire [   1:0] repl_borrow;
  wire [  48:0] core_high;
  wire [  48:0] core_high_dec1;
  wire [  48:0] core_high_dec2;
  wire [  48:0] repl_high;
  wire          repl_clamp;
  wire [TW-1:0] repl_time;

  // The high part is decremented alongside the low subtraction and picked
  // by its borrow, to keep the stage to one 32-bit subtraction.
  assign repl_low = {1'b0, core_time[31:0]} - {1'b0, repl_offset_reg[31:0]};
  assign repl_borrow = {1'b0, repl_offset_reg[32]} + {1'b0, repl_low[32]};
  assign core_high = {1'b0, core_time[TW-1:32]};
  assign core_high_dec1 = core_high - 49'd1;
  assign core_high_dec2 = core_high - 49'd2;
  assign repl_high      = (repl_borrow == 2'd0) ? core_high :
                          (repl_borrow == 2'd1) ? core_high_dec1 : core_high_dec2;

  always @(posedge clk) begin
    repl_offset_reg  <= PIPE_OFFSET + {1'b0, cfg_latcomp};
    repl_base_reg    <= repl_high[48] ? {TW{1'b0}} : {repl_high[47:0], repl_low[31:0]};
    repl_hold_reg    <= repl_base_reg;
    clamp_hi_lt_reg  <= repl_base_reg[79:48] < last_time_next[79:48];
    clamp_hi_eq_reg  <= repl_base_reg[79:48] == last_time_next[79:48];
    clamp_mid_lt_reg <= repl_base_reg[47:16] < last_time_next[47:16];
    clamp_mid_eq_reg <= repl_base_reg[47:16] == last_time_next[47:16];
    clamp_lo_lt_reg  <= repl_base_reg[15:0] < last_time_next[15:0];
  end

  assign repl_clamp = clamp_hi_lt_reg ||
      (clamp_hi_eq_reg && (clamp_mid_lt_reg || (clamp_mid_eq_reg && clamp_lo_lt_reg)));
  assign repl_time = repl_clamp ? last_time_reg : repl_hold_reg;

  // =========================================================================
  // Item time
  // =========================================================================
  assign replace = in_future || in_past;
  assign time_out = replace ? repl_time : item_time;
  assign last_time_next = item_valid ? time_out : last_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_time_reg <= {TW{1'b0}};
    end else begin
      last_time_reg <= last_time_next;
    end
  end

  // =========================================================================
  // Configuration activation
  // =========================================================================
  reg  [      LEN_W-1:0] pre_snap_reg;
  reg  [     RLEN_W-1:0] pre_need_reg;
  reg  [      PTR_W-1:0] pre_keep_limit_reg;
  reg                    pre_filter_en_reg;
  reg  [`ISL_FILT_W-1:0] pre_filter_mask_reg;
  wire [      LEN_W-1:0] snap_clamped;
  wire [      LEN_W-1:0] snap_round;
  reg  [      LEN_W-1:0] snap_reg;
  reg  [      LEN_W-1:0] snap_next;
  reg  [     RLEN_W-1:0] need_reg;
  reg                    filter_en_reg;
  reg                    filter_en_next;
  reg  [`ISL_FILT_W-1:0] filter_mask_reg;
  reg  [`ISL_FILT_W-1:0] filter_mask_next;
  reg                    cfg_pending_reg;
  reg                    cfg_pending_next;

  assign snap_clamped = (cfg_snap_len > `ISL_BLD_SNAP_MAX) ? `ISL_BLD_SNAP_MAX : cfg_snap_len;
  assign snap_round   = snap_clamped + 14'd7;

  always @(posedge clk) begin
    pre_snap_reg        <= snap_clamped;
    pre_need_reg        <= HDR_WORDS + snap_round[LEN_W-1:3];
    pre_keep_limit_reg  <= KEEP_BASE - {2'd0, pre_need_reg};
    pre_filter_en_reg   <= cfg_filter_en;
    pre_filter_mask_reg <= cfg_filter_mask;
  end

  assign adopt          = item_start && cfg_pending_reg && key_reached;
  assign snap_use       = adopt ? pre_snap_reg : snap_reg;
  assign pre_keep_limit = pre_keep_limit_reg;
  assign filter_en      = filter_en_reg;
  assign filter_mask    = filter_mask_reg;

  always @* begin
    snap_next        = snap_reg;
    need_next        = need_reg;
    filter_en_next   = filter_en_reg;
    filter_mask_next = filter_mask_reg;
    cfg_pending_next = cfg_pending_reg;
    if (cfg_apply) begin
      cfg_pending_next = 1'b1;
    end
    if (adopt) begin
      snap_next        = pre_snap_reg;
      need_next        = pre_need_reg;
      filter_en_next   = pre_filter_en_reg;
      filter_mask_next = pre_filter_mask_reg;
      cfg_pending_next = cfg_apply;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_pending_reg <= 1'b1;
      snap_reg        <= pre_snap_reg;
      need_reg        <= pre_need_reg;
      filter_en_reg   <= pre_filter_en_reg;
      filter_mask_reg <= pre_filter_mask_reg;
    end else begin
      cfg_pending_reg <= cfg_pending_next;
      snap_reg        <= snap_next;
      need_reg        <= need_next;
      filter_en_reg   <= filter_en_next;
      filter_mask_reg <= filter_mask_next;
    end
  end

  // Rounding bits kept only for their carry
  wire unused_inputs = &{1'b0, snap_round[2:0]};

endmodule
