// =============================================================================
// isl_gate_left.v : time left to the close at the first octet
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module isl_gate_left (
    input wire clk,
    input wire rst_n,

    // Start entry in stage 1
    input wire                   first_valid,
    input wire [`ISL_TIME_W-1:0] first_time,

    // Cut limits, monotonic ns
    input wire                 step_pending,
    input wire [`ISL_NS_W-1:0] step_time,
    input wire                 step_loaded,
    input wire                 chg_valid,
    input wire [`ISL_NS_W-1:0] chg_e,
    input wire [`ISL_NS_W-1:0] chg_lim,
    input wire [`ISL_NS_W-1:0] chg_pre_e,
    input wire [`ISL_NS_W-1:0] chg_pre_lim,

    // History lookup at the first octet
    input wire [`ISL_GM_REC_W-1:0] s_sel,
    input wire                     s_miss,

    // Close table reads
    output wire                     ct_req,
    output wire                     ct_bank,
    output wire [`ISL_GM_IDX_W-1:0] ct_addr,
    input  wire [ `ISL_GM_CT_W-1:0] ct_rdata,

    // Per-class results, held until the next start entry
    output wire [8*32-1:0] left,
    output wire [     7:0] cut,
    output wire            idle,
    output wire            first_err
);

  localparam W = `ISL_NS_W;
  localparam TW = `ISL_TIME_W;
  localparam [47:0] LEFT_MAX = {32'hFFFFFFFF, 16'h0000};

  integer          c;

  // Stage 1 compares the first-octet time with the cut limits while the
  // history compares it, so the close table row arrives in stage 4.
  reg              q2_start_reg;
  reg              q3_start_reg;
  reg              q4_start_reg;
  reg              q5_start_reg;
  reg     [TW-1:0] q2_t_reg;
  reg     [TW-1:0] q3_t_reg;
  reg              q2_step_reg;
  reg              q2_chg_reg;
  reg     [ W-1:0] q2_e_reg;
  reg     [ W-1:0] q2_lim_reg;
  reg     [ W-1:0] q2_step_time_reg;
  reg              q3_lim_inf_reg;
  reg     [ W-1:0] q3_lim_reg;
  reg     [ W-1:0] q3_cut_reg;
  reg     [  40:0] q4_lim_low_reg;
  reg     [  40:0] q4_cut_low_reg;
  reg     [   9:0] q4_lim_keep_reg;
  reg     [   9:0] q4_lim_less_reg;
  reg     [   9:0] q4_cut_keep_reg;
  reg     [   9:0] q4_cut_less_reg;
  reg              q4_lim_inf_reg;
  reg     [  48:0] q4_back_reg;
  reg     [   7:0] q4_gates_reg;
  reg              q4_list_reg;
  reg              q4_err_reg;
  reg     [  16:0] q5_mid_reg       [0:7];
  reg     [  15:0] q5_keep_reg      [0:7];
  reg     [  15:0] q5_less_reg      [0:7];
  reg     [  15:0] q5_frac_reg;
  reg     [   7:0] q5_neg_reg;
  reg     [   7:0] q5_inf_reg;
  reg     [  47:0] q5_lim_rel_reg;
  reg     [  47:0] q5_cut_rel_reg;
  reg              q5_lim_inf_reg;
  reg     [   7:0] q5_gates_reg;
  reg              q5_list_reg;
  reg              q5_err_reg;
  reg     [  31:0] left_reg         [0:7];
  reg     [   7:0] cut_reg;
  reg              idle_reg;
  reg              first_err_reg;

  wire             t_before_step;
  wire             t_before_e;
  wire             t_before_pre_e;
  wire             use_pre;
  wire    [ W-1:0] t0_ns;

  assign t0_ns          = first_time[TW-1:16];
  assign t_before_step  = t0_ns < step_time;
  assign t_before_e     = t0_ns < chg_e;
  assign t_before_pre_e = t0_ns < chg_pre_e;
  assign use_pre        = step_pending && step_loaded && t_before_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      q2_start_reg <= 1'b0;
      q3_start_reg <= 1'b0;
      q4_start_reg <= 1'b0;
      q5_start_reg <= 1'b0;
    end else begin
      q2_start_reg <= first_valid;
      q3_start_reg <= q2_start_reg;
      q4_start_reg <= q3_start_reg;
      q5_start_reg <= q4_start_reg;
    end
  end

  // Time from the entry's start to the first octet, 2^-16 ns
  wire [31:0] elapsed_high;

  assign elapsed_high = q3_t_reg[47:16] - s_sel[31:0];

  // Compare in halves, so that the select of stage 2 has time for its fanout
  function automatic less_than;
    input [W-1:0] left_value;
    input [W-1:0] right_value;
    begin
      less_than = (left_value[W-1:32] < right_value[W-1:32]) ||
                  ((left_value[W-1:32] == right_value[W-1:32]) && (left_value[31:0] < right_value[31:0]));
    end
  endfunction

  // The upper halves of the limit offsets are formed in stage 3 for both
  // borrows out of the lower half, and stage 4 only selects. Each is split
  // again at bit 20 and formed for both borrows there, because one 42-bit
  // chain with its zero test does not fit the stage. The range code holds
  // the sign, an overflow flag and the eight bits that are kept.
  function automatic [9:0] high_range;
    input [39:0] minuend;
    input [39:0] subtrahend;
    input less;
    reg [20:0] low;
    reg [21:0] high_keep;
    reg [21:0] high_less;
    reg        sign;
    reg        over_keep;
    reg        over_less;
    begin
      low        = {1'b0, minuend[19:0]} + {1'b0, ~subtrahend[19:0]} + {20'd0, !less};
      high_keep  = {2'b00, minuend[39:20]} - {2'b00, subtrahend[39:20]};
      high_less  = {2'b00, minuend[39:20]} + ~{2'b00, subtrahend[39:20]};
      over_keep  = (high_keep[20:0] != 21'd0);
      over_less  = (high_less[20:0] != 21'd0);
      sign       = low[20] ? high_keep[21] : high_less[21];
      high_range = {sign, (low[20] ? over_keep : over_less) || (low[19:8] != 12'd0), low[7:0]};
    end
  endfunction

  wire [9:0] lim_range_keep;
  wire [9:0] lim_range_less;
  wire [9:0] cut_range_keep;
  wire [9:0] cut_range_less;

  assign lim_range_keep = high_range(q3_lim_reg[63:24], q3_t_reg[79:40], 1'b0);
  assign lim_range_less = high_range(q3_lim_reg[63:24], q3_t_reg[79:40], 1'b1);
  assign cut_range_keep = high_range(q3_cut_reg[63:24], q3_t_reg[79:40], 1'b0);
  assign cut_range_less = high_range(q3_cut_reg[63:24], q3_t_reg[79:40], 1'b1);

  always @(posedge clk) begin
    // Stage 1: which limits apply to this first octet
    q2_t_reg         <= first_time;
    q2_step_reg      <= step_pending && t_before_step;
    q2_chg_reg       <= chg_valid && (use_pre ? t_before_pre_e : t_before_e);
    q2_e_reg         <= use_pre ? chg_pre_e : chg_e;
    q2_lim_reg       <= use_pre ? chg_pre_lim : chg_lim;
    q2_step_time_reg <= step_time;

    // Stage 2: the earlier of the change and the step
    q3_t_reg         <= q2_t_reg;
    q3_lim_inf_reg   <= !q2_step_reg && !q2_chg_reg;
    if (q2_step_reg && (!q2_chg_reg || less_than(q2_step_time_reg, q2_lim_reg))) begin
      q3_lim_reg <= q2_step_time_reg;
    end else begin
      q3_lim_reg <= q2_lim_reg;
    end
    if (q2_step_reg && (!q2_chg_reg || less_than(q2_step_time_reg, q2_e_reg))) begin
      q3_cut_reg <= q2_step_time_reg;
    end else begin
      q3_cut_reg <= q2_e_reg;
    end

    // Stage 3: the close table row is read; offsets from the first octet
    q4_lim_low_reg  <= {1'b0, q3_lim_reg[23:0], 16'h0000} - {1'b0, q3_t_reg[39:0]};
    q4_cut_low_reg  <= {1'b0, q3_cut_reg[23:0], 16'h0000} - {1'b0, q3_t_reg[39:0]};
    q4_lim_keep_reg <= lim_range_keep;
    q4_lim_less_reg <= lim_range_less;
    q4_cut_keep_reg <= cut_range_keep;
    q4_cut_less_reg <= cut_range_less;
    q4_lim_inf_reg  <= q3_lim_inf_reg;
    q4_back_reg     <= {{1'b0, s_sel[`ISL_GM_REC_DELTA]} + {1'b0, elapsed_high}, q3_t_reg[15:0]};
    q4_gates_reg    <= s_sel[`ISL_GM_REC_GATES];
    q4_list_reg     <= s_sel[`ISL_GM_REC_LIST];
    q4_err_reg      <= s_sel[`ISL_GM_REC_ERR] || s_miss;
  end

  assign ct_req  = q3_start_reg;
  assign ct_bank = s_sel[`ISL_GM_REC_BANK];
  assign ct_addr = s_sel[`ISL_GM_REC_IDX];

  // Stage 4: distance to the close, and the limits made relative
  wire [ 9:0] lim_high;
  wire [ 9:0] cut_high;
  wire        back_borrow;
  reg  [16:0] d_mid       [0:7];
  reg  [17:0] d_high_keep [0:7];
  reg  [17:0] d_high_less [0:7];

  assign lim_high = q4_lim_low_reg[40] ? q4_lim_less_reg : q4_lim_keep_reg;
  assign cut_high = q4_cut_low_reg[40] ? q4_cut_less_reg : q4_cut_keep_reg;

  // The subtraction from the close table row is split at bit 32, and the
  // upper half is formed for both borrows, to keep the RAM read off a long
  // carry chain. Both upper halves are registered and stage 5 selects, so
  // that synthesis cannot chain them again behind the lower borrow.
  assign back_borrow = (q4_back_reg[15:0] != 16'd0);

  always @* begin
    for (c = 0; c < 8; c = c + 1) begin
      d_mid[c] = {1'b0, ct_rdata[c*32+:16]} - {1'b0, q4_back_reg[31:16]} - {16'd0, back_borrow};
      d_high_keep[c] = {2'b00, ct_rdata[c*32+16+:16]} - {1'b0, q4_back_reg[48:32]};
      d_high_less[c] = {2'b00, ct_rdata[c*32+16+:16]} + ~{1'b0, q4_back_reg[48:32]};
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < 8; c = c + 1) begin
      q5_mid_reg[c]  <= d_mid[c];
      q5_keep_reg[c] <= d_high_keep[c][15:0];
      q5_less_reg[c] <= d_high_less[c][15:0];
      q5_neg_reg[c]  <= d_mid[c][16] ? d_high_less[c][17] : d_high_keep[c][17];
      q5_inf_reg[c]  <= (ct_rdata[c*32+:32] == `ISL_GM_NEVER) || !q4_list_reg;
    end
    q5_frac_reg    <= 16'd0 - q4_back_reg[15:0];
    q5_lim_inf_reg <= q4_lim_inf_reg;
    if (lim_high[9]) begin
      q5_lim_rel_reg <= 48'd0;
    end else if (lim_high[8]) begin
      q5_lim_rel_reg <= {48{1'b1}};
    end else begin
      q5_lim_rel_reg <= {lim_high[7:0], q4_lim_low_reg[39:0]};
    end
    if (cut_high[9]) begin
      q5_cut_rel_reg <= 48'd0;
    end else if (cut_high[8]) begin
      q5_cut_rel_reg <= {48{1'b1}};
    end else begin
      q5_cut_rel_reg <= {cut_high[7:0], q4_cut_low_reg[39:0]};
    end
    q5_gates_reg <= q4_gates_reg;
    q5_list_reg  <= q4_list_reg;
    q5_err_reg   <= q4_err_reg;
  end

  // Stage 5: time left per class, cut where the close lies past a limit. The
  // distance is assembled here, and a close behind the first octet cleared,
  // to keep the borrows off a 48-bit fanout in stage 4.
  reg [47:0] left_units[0:7];
  reg [ 7:0] left_cut;
  reg [47:0] d_clamp   [0:7];

  always @* begin
    for (c = 0; c < 8; c = c + 1) begin
      d_clamp[c] = {48{!q5_neg_reg[c]}} & {q5_mid_reg[c][16] ? q5_less_reg[c] : q5_keep_reg[c],
                                            q5_mid_reg[c][15:0], q5_frac_reg};
      left_cut[c] = 1'b0;
      if (!q5_gates_reg[c]) begin
        left_units[c] = 48'd0;
      end else if (q5_inf_reg[c] ? !q5_lim_inf_reg :
                   (!q5_lim_inf_reg && (d_clamp[c] >= q5_lim_rel_reg))) begin
        left_units[c] = q5_cut_rel_reg;
        left_cut[c]   = 1'b1;
      end else if (q5_inf_reg[c]) begin
        left_units[c] = {48{1'b1}};
      end else begin
        left_units[c] = d_clamp[c];
      end
    end
  end

  always @(posedge clk) begin
    if (q5_start_reg) begin
      for (c = 0; c < 8; c = c + 1) begin
        left_reg[c] <= (left_units[c] >= LEFT_MAX) ? `ISL_GM_NEVER : left_units[c][47:16];
      end
      cut_reg       <= left_cut;
      idle_reg      <= !q5_list_reg;
      first_err_reg <= q5_err_reg;
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_left
      assign left[k*32+:32] = left_reg[k];
    end
  endgenerate

  assign cut       = cut_reg;
  assign idle      = idle_reg;
  assign first_err = first_err_reg;

  wire unused_bits = ^{s_sel};

endmodule
