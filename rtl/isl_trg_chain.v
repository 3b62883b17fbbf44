// =============================================================================
// isl_trg_chain.v : one sequencer's stage chain and trigger output
// =============================================================================

`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module isl_trg_chain (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    input  wire [                                  `ISL_TIME_W-1:0] core_time,
    input  wire [                                  `ISL_TIME_W-1:0] core_time_next,
    // batch in the chain stage
    input  wire [                               `ISL_TRG_SLOTS-1:0] slot_valid,
    input  wire [                   `ISL_TRG_SLOTS*`ISL_TIME_W-1:0] slot_time,
    input  wire [                               `ISL_TRG_SLOTS-1:0] slot_view,
    input  wire                                                     wm_valid,
    input  wire [                                  `ISL_TIME_W-1:0] wm_time,
    input  wire [               `ISL_TRG_PAIRS*`ISL_TRG_DIFF_W-1:0] cross_diff,
    input  wire [               `ISL_TRG_SLOTS*`ISL_TRG_DIFF_W-1:0] cross_wm_diff,
    // precomputed terms
    input  wire [               `ISL_TRG_SLOTS*`ISL_TRG_STAGES-1:0] match,
    input  wire [             `ISL_TRG_SLOTS*`ISL_TRG_STAGES*3-1:0] jump,
    input  wire [                             `ISL_TRG_SLOTS*3-1:0] last,
    input  wire [               `ISL_TRG_STAGES*`ISL_TRG_SLOTS-1:0] thr_active,
    input  wire [`ISL_TRG_SLOTS*`ISL_TRG_STAGES*`ISL_TRG_SLOTS-1:0] thr_view,
    input  wire [               `ISL_TRG_PAIRS*`ISL_TRG_STAGES-1:0] expire,
    input  wire [               `ISL_TRG_PAIRS*`ISL_TRG_STAGES-1:0] block,
    input  wire [               `ISL_TRG_SLOTS*`ISL_TRG_STAGES-1:0] wm_expire,
    // configuration views of the batch
    input  wire [                               `ISL_TRG_CFG_W-1:0] cfg_active,
    input  wire [                               `ISL_TRG_CFG_W-1:0] cfg_applied,
    // commands
    input  wire                                                     arm_cmd,
    input  wire                                                     disarm_cmd,
    // trigger output and notice
    output wire                                                     trig_out,
    output wire                                                     notice_valid,
    input  wire                                                     notice_take,
    output wire [                                  `ISL_TIME_W-1:0] notice_event_time,
    output wire [                                  `ISL_TIME_W-1:0] notice_fire_time,
    output wire                                                     notice_late,
    output wire                                                     notice_stop,
    output wire                                                     fire_pulse,
    output wire                                                     late_pulse,
    // status
    output wire                                                     armed,
    output wire [                             `ISL_TRG_STAGE_W-1:0] stage,
    output wire                                                     busy
);

  localparam N = `ISL_TRG_SLOTS;
  localparam S = `ISL_TRG_STAGES;
  localparam TW = `ISL_TIME_W;
  localparam DW = `ISL_TRG_DIFF_W;
  localparam SCW = `ISL_TRG_SC_W;
  localparam QCL = `ISL_TRG_CFG_QC_LSB;
  localparam SW = `ISL_TRG_SEG_W;

  localparam [1:0] REF_NONE = 2'd0;
  localparam [1:0] REF_OLD = 2'd1;
  localparam [1:0] REF_PREV = 2'd2;

  localparam [1:0] CHAIN_NONE = 2'd0;
  localparam [1:0] CHAIN_START = 2'd1;
  localparam [1:0] CHAIN_SLOT = 2'd2;

  integer k;

  // Padded to the reach of the 3-bit slot numbers. Only slots 0 to 4 are ever
  // stored, so the padding is never selected and reads as 0.
  localparam SLOT_REACH = 8;
  localparam PAIR_REACH = 32;

  wire [PAIR_REACH*DW-1:0] cross_diff_padded = {
    {((PAIR_REACH - `ISL_TRG_PAIRS) * DW) {1'b0}}, cross_diff
  };
  wire [SLOT_REACH*DW-1:0] cross_wm_diff_padded = {{((SLOT_REACH - N) * DW) {1'b0}}, cross_wm_diff};
  wire [SLOT_REACH*TW-1:0] slot_time_padded = {{((SLOT_REACH - N) * TW) {1'b0}}, slot_time};
  wire [SLOT_REACH-1:0] slot_view_padded = {{(SLOT_REACH - N) {1'b0}}, slot_view};

  // Slot pairs are numbered earlier * 5 + later
  function [4:0] pair_index;
    input [2:0] earlier;
    input [2:0] later;
    begin
      pair_index = {earlier, 2'b00} + {2'b00, earlier} + {2'b00, later};
    end
  endfunction

  `include "isl_trg_order.vh"
  `include "isl_trg_span.vh"

  // Order of two times, upper 16 bits over the lower 64
  function [1:0] time_order;
    input [TW-1:0] a;
    input [TW-1:0] b;
    reg [1:0] upper;
    reg [1:0] lower;
    begin
      upper      = order({48'd0, a[79:64]}, {48'd0, b[79:64]});
      lower      = order(a[63:0], b[63:0]);
      time_order = {upper[1] || (upper[0] && lower[1]), upper[0] && lower[0]};
    end
  endfunction


  // Sum of two times with a carry in, by a parallel prefix. Synthesis left to
  // itself built ripple chains for the time sums here, which missed the period.
  function [TW:0] sum;
    input [TW:0] a;
    input [TW:0] b;
    input carry_in;
    reg     [TW:0] propagate;
    reg     [TW:0] group_gen;
    reg     [TW:0] group_prop;
    reg     [TW:0] gen_next;
    reg     [TW:0] prop_next;
    integer        bit_index;
    integer        span;
    begin
      propagate    = a ^ b;
      group_prop   = propagate;
      group_gen    = a & b;
      group_gen[0] = group_gen[0] | (propagate[0] & carry_in);
      for (span = 1; span <= TW; span = span * 2) begin
        gen_next  = group_gen;
        prop_next = group_prop;
        for (bit_index = span; bit_index <= TW; bit_index = bit_index + 1) begin
          gen_next[bit_index]  = group_gen[bit_index] | (group_prop[bit_index] & group_gen[bit_index-span]);
          prop_next[bit_index] = group_prop[bit_index] & group_prop[bit_index-span];
        end
        group_gen  = gen_next;
        group_prop = prop_next;
      end
      sum = propagate ^ {group_gen[TW-1:0], carry_in};
    end
  endfunction

  // =========================================================================
  // Sequencer state
  // =========================================================================
  reg           armed_reg;
  reg  [   2:0] stage_reg;
  reg  [   1:0] ref_reg;
  reg  [   2:0] prev_slot_reg;
  reg  [TW-1:0] ref_time_reg;
  reg  [TW-1:0] limit_reg;
  reg  [   1:0] limit_mode_reg;
  reg  [  15:0] base_reg;
  reg  [   2:0] count_reg;
  reg           entered_reg;

  reg           fire_valid_reg;
  reg  [TW-1:0] fire_event_reg;
  reg  [  31:0] fire_delay_reg;
  reg  [  15:0] fire_width_reg;
  reg           fire_stop_reg;
  reg           pend_reg;
  reg           first_reg;
  reg  [TW-1:0] event_time_reg;
  reg  [TW-1:0] fire_time_reg;
  reg  [  15:0] width_reg;
  reg           stop_reg;
  reg           late_reg;
  reg           out_reg;
  reg  [  15:0] left_reg;
  reg           notice_reg;
  reg           late_pulse_reg;

  wire          busy_now = fire_valid_reg || pend_reg || out_reg || notice_reg;
  wire          arm_now = arm_cmd && !busy_now;

  // =========================================================================
  // Values of a stage entered in the batch before
  // =========================================================================
  // The threshold, time and mode of every stage in both views are copied in
  // every cycle, and a stage entered in the batch before takes its values
  // from the copies of that cycle. An adoption or a delayed apply at the end
  // of the entry cycle may already have changed either view.
  localparam COPIES = 2 * S;

  reg [   COPIES-1:0] entry_pick_reg;
  reg [COPIES*16-1:0] thr_copy_reg;
  reg [COPIES*32-1:0] time_copy_reg;
  reg [ COPIES*2-1:0] mode_copy_reg;
  reg [         15:0] entry_thr;
  reg [         31:0] prev_limit;
  reg [          1:0] prev_mode;

  always @* begin
    entry_thr  = 16'd0;
    prev_limit = 32'd0;
    prev_mode  = 2'd0;
    for (k = 0; k < COPIES; k = k + 1) begin
      entry_thr  = entry_thr | (thr_copy_reg[k*16+:16] & {16{entry_pick_reg[k]}});
      prev_limit = prev_limit | (time_copy_reg[k*32+:32] & {32{entry_pick_reg[k]}});
      prev_mode  = prev_mode | (mode_copy_reg[k*2+:2] & {2{entry_pick_reg[k]}});
    end
  end

  // Remaining count before the batch plus the hits of the batch before
  // (count_reg), which the compare below takes off
  wire [  15:0] base_now = entered_reg ? entry_thr : base_reg;

  // =========================================================================
  // Reference at the start of the batch
  // =========================================================================
  reg  [ N-1:0] start_expire;
  reg  [ N-1:0] start_block;
  reg           start_wm_expire;
  reg  [ N-1:0] remain_le;
  reg  [DW-1:0] prev_diff;
  reg  [   1:0] old_rank;
  reg  [   1:0] wm_rank;

  always @* begin
    for (k = 0; k < N; k = k + 1) begin
      prev_diff = cross_diff_padded[pair_index(prev_slot_reg, k[2:0])*DW+:DW];
      old_rank  = time_order(slot_time[k*TW+:TW], limit_reg);
      if (ref_reg == REF_OLD) begin
        start_expire[k] = (limit_mode_reg == `ISL_TRG_MODE_WINDOW) && old_rank[1];
        start_block[k]  = (limit_mode_reg == `ISL_TRG_MODE_TIMER) && !old_rank[1] && !old_rank[0];
      end else if (ref_reg == REF_PREV) begin
        start_expire[k] = (prev_mode == `ISL_TRG_MODE_WINDOW) && diff_gt(prev_diff, prev_limit);
        start_block[k] = (prev_mode == `ISL_TRG_MODE_TIMER) &&
            !diff_ge(prev_diff[DW-1:16], prev_limit);
      end else begin
        start_expire[k] = 1'b0;
        start_block[k]  = 1'b0;
      end
      // the stage's remaining count at most k + 1 after the matches so far
      remain_le[k] = (base_now <= {13'd0, count_reg} + k[15:0] + 16'd1);
    end
    wm_rank = time_order(wm_time, limit_reg);
    if (ref_reg == REF_OLD) begin
      start_wm_expire = (limit_mode_reg == `ISL_TRG_MODE_WINDOW) && wm_rank[1];
    end else if (ref_reg == REF_PREV) begin
      start_wm_expire = (prev_mode == `ISL_TRG_MODE_WINDOW) &&
          diff_gt(cross_wm_diff_padded[prev_slot_reg*DW+:DW], prev_limit);
    end else begin
      start_wm_expire = 1'b0;
    end
  end

  // =========================================================================
  // Outcomes from every entry point in the batch
  // =========================================================================
  wire [N*S*SW-1:0] seg_slot;
  wire [N*S*SW-1:0] seg_timeout;

  isl_trg_segs u_segs (
      .slot_valid (slot_valid),
      .wm_valid   (wm_valid),
      .match      (match),
      .jump       (jump),
      .last       (last),
      .thr_view   (thr_view),
      .expire     (expire),
      .block      (block),
      .wm_expire  (wm_expire),
      .seg_slot   (seg_slot),
      .seg_timeout(seg_timeout)
  );

  // =========================================================================
  // Run from the state at the start of the batch
  // =========================================================================
  wire [  2:0] start_stage = arm_now ? 3'd0 : stage_reg;
  wire [  2:0] start_next = start_stage + 3'd1;
  wire         start_live = arm_now || (armed_reg && !disarm_cmd);
  wire [  1:0] start_ref = (arm_now || ref_reg == REF_NONE) ? CHAIN_NONE : CHAIN_START;
  wire         start_timed = start_ref == CHAIN_START;

  reg  [N-1:0] start_timeout;
  reg  [N-1:0] start_hit;
  reg  [N-1:0] start_reach_at;
  reg  [N-1:0] start_thr;
  wire [N-1:0] start_timeout_first;
  wire [N-1:0] start_reach_first;
  wire [  2:0] start_count_end;
  wire [  2:0] start_count_total;

  always @* begin
    start_thr = thr_active[N-1:0];
    for (k = 1; k < S; k = k + 1) begin
      if (start_stage == k[2:0]) begin
        start_thr = thr_active[k*N+:N];
      end
    end
    for (k = 0; k < N; k = k + 1) begin
      start_timeout[k] = start_live && slot_valid[k] && start_timed && start_expire[k];
      start_hit[k]      = start_live && slot_valid[k] && !(start_timed && (start_expire[k] || start_block[k]))
                          && match[{k[2:0], start_stage}];
      start_reach_at[k] = arm_now ? start_thr[k] : remain_le[k];
    end
  end

  isl_trg_first u_start_first (
      .timeout      (start_timeout),
      .hit          (start_hit),
      .reach_at     (start_reach_at),
      .timeout_first(start_timeout_first),
      .reach_first  (start_reach_first),
      .count_end    (start_count_end),
      .count_total  (start_count_total)
  );

  // The outcome carries one more flag: the run never left the start stage.
  reg     [SW:0] outcome;
  integer        t;

  always @* begin
    outcome = {(SW + 1) {1'b0}};
    if (start_timeout_first == {N{1'b0}} && start_reach_first == {N{1'b0}}) begin
      if (start_live && wm_valid && start_timed && start_wm_expire) begin
        outcome = {1'b0, 3'd0, 3'd4, 1'b0, jump[((N-1)*S+start_stage)*3+:3], 3'd0, 1'b0};
      end else begin
        outcome = {1'b1, start_count_total, 3'd0, 1'b0, start_stage, 3'd0, 1'b0};
      end
    end
    for (k = 0; k < N; k = k + 1) begin
      if (start_reach_first[k] && last[k*3+:3] == start_stage) begin
        outcome = outcome | {1'b1, start_count_end, 3'd0, 1'b0, start_stage, k[2:0], 1'b1};
      end
      for (t = 0; t < S; t = t + 1) begin
        if (start_reach_first[k] && last[k*3+:3] != start_stage && start_next == t[2:0]) begin
          outcome = outcome | {1'b0, seg_slot[(k*S+t)*SW+:SW]};
        end
        if (start_timeout_first[k] && start_stage == t[2:0]) begin
          outcome = outcome | {1'b0, seg_timeout[(k*S+t)*SW+:SW]};
        end
      end
    end
  end

  wire from_start = outcome[SW];
  wire fire = outcome[`ISL_TRG_SEG_FIRE];
  wire [2:0] fire_slot = outcome[`ISL_TRG_SEG_FSLOT];
  wire fire_view = slot_view_padded[fire_slot];
  wire [2:0] st = outcome[`ISL_TRG_SEG_STAGE];
  wire [2:0] ref_slot = outcome[`ISL_TRG_SEG_SLOT];
  wire [2:0] hits = outcome[`ISL_TRG_SEG_HITS];
  wire live = start_live && !fire;
  wire entered = from_start ? arm_now : 1'b1;
  wire entry_view = !from_start && slot_view_padded[ref_slot];
  wire [1:0] chain_ref = from_start ? start_ref : outcome[`ISL_TRG_SEG_REF] ? CHAIN_SLOT : CHAIN_NONE;

  // =========================================================================
  // State update
  // =========================================================================
  localparam THR_LSB = 23;
  localparam TIME_LSB = 39;
  localparam MODE_LSB = 71;
  localparam STOP_BIT = 3;

  function [15:0] clamp_thr;
    input [15:0] thr;
    begin
      clamp_thr = (thr == 16'd0) ? 16'd1 : thr;
    end
  endfunction

  wire [  `ISL_TRG_QC_W-1:0] fire_qc = fire_view ? cfg_applied[QCL+:`ISL_TRG_QC_W] : cfg_active[QCL+:`ISL_TRG_QC_W];
  wire fire_stop = fire_qc[STOP_BIT];

  wire [TW:0] limit_sum = sum({1'b0, ref_time_reg}, {33'd0, prev_limit, 16'd0}, 1'b0);
  wire [TW-1:0] limit_next = limit_sum[TW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg      <= 1'b0;
      stage_reg      <= 3'd0;
      ref_reg        <= REF_NONE;
      prev_slot_reg  <= 3'd0;
      base_reg       <= 16'd1;
      count_reg      <= 3'd0;
      entered_reg    <= 1'b0;
      entry_pick_reg <= {COPIES{1'b0}};
      fire_valid_reg <= 1'b0;
    end else begin
      armed_reg   <= live;
      stage_reg   <= st;
      count_reg   <= hits;
      base_reg    <= base_now - {13'd0, count_reg};
      entered_reg <= entered;
      for (k = 0; k < COPIES; k = k + 1) begin
        entry_pick_reg[k] <= {entry_view, st} == k[3:0];
      end
      fire_valid_reg <= fire;
      case (chain_ref)
        CHAIN_SLOT: begin
          ref_reg       <= REF_PREV;
          prev_slot_reg <= ref_slot;
        end
        CHAIN_START: begin
          if (ref_reg == REF_PREV) begin
            ref_reg <= REF_OLD;
          end
        end
        default: begin
          ref_reg <= REF_NONE;
        end
      endcase
    end
  end

  // Stage values of both views, active first
  always @(posedge clk) begin
    for (k = 0; k < S; k = k + 1) begin
      thr_copy_reg[k*16+:16]      <= clamp_thr(cfg_active[k*SCW+THR_LSB+:16]);
      thr_copy_reg[(S+k)*16+:16]  <= clamp_thr(cfg_applied[k*SCW+THR_LSB+:16]);
      time_copy_reg[k*32+:32]     <= cfg_active[k*SCW+TIME_LSB+:32];
      time_copy_reg[(S+k)*32+:32] <= cfg_applied[k*SCW+TIME_LSB+:32];
      mode_copy_reg[k*2+:2]       <= cfg_active[k*SCW+MODE_LSB+:2];
      mode_copy_reg[(S+k)*2+:2]   <= cfg_applied[k*SCW+MODE_LSB+:2];
    end
  end

  // The reference time is read only in the cycle after a slot entry and the
  // firing values only in the cycle after a firing, so they are loaded in
  // every cycle without an enable from the late outcome.
  always @(posedge clk) begin
    ref_time_reg   <= slot_time_padded[ref_slot*TW+:TW];
    fire_event_reg <= slot_time_padded[fire_slot*TW+:TW];
    fire_delay_reg <= fire_qc[`ISL_TRG_QC_DELAY];
    fire_width_reg <= fire_qc[`ISL_TRG_QC_WIDTH];
    fire_stop_reg  <= fire_stop;
    if (ref_reg == REF_PREV) begin
      limit_reg      <= limit_next;
      limit_mode_reg <= prev_mode;
    end
  end

  // =========================================================================
  // Fire time and output pulse
  // =========================================================================
  // The edge rises in the cycle before the first one whose core_time is at or
  // after the fire time. That cycle's core_time comes from the time base, so
  // the edge holds its cycle under any increment or slew.
  wire [TW:0] delay_wide = {33'd0, fire_delay_reg, 16'd0};
  wire [TW:0] event_wide = {1'b0, fire_event_reg};
  wire [TW:0] fire_sum = sum(event_wide, delay_wide, 1'b0);
  wire [1:0] edge_rank = time_order(core_time_next, fire_time_reg);
  wire [1:0] fire_rank = time_order(core_time, fire_time_reg);
  wire rise = pend_reg && (edge_rank != 2'b00);
  wire late_now = fire_rank != 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg       <= 1'b0;
      first_reg      <= 1'b0;
      late_reg       <= 1'b0;
      out_reg        <= 1'b0;
      left_reg       <= 16'd0;
      notice_reg     <= 1'b0;
      late_pulse_reg <= 1'b0;
      event_time_reg <= {TW{1'b0}};
      fire_time_reg  <= {TW{1'b0}};
      width_reg      <= 16'd1;
      stop_reg       <= 1'b0;
    end else begin
      if (fire_valid_reg) begin
        pend_reg       <= 1'b1;
        first_reg      <= 1'b1;
        event_time_reg <= fire_event_reg;
        fire_time_reg  <= fire_sum[TW-1:0];
        width_reg      <= (fire_width_reg == 16'd0) ? 16'd1 : fire_width_reg;
        stop_reg       <= fire_stop_reg;
      end
      late_pulse_reg <= first_reg && late_now;
      if (first_reg) begin
        first_reg  <= 1'b0;
        late_reg   <= late_now;
        notice_reg <= 1'b1;
      end else if (notice_take) begin
        notice_reg <= 1'b0;
      end
      if (rise) begin
        pend_reg <= 1'b0;
        out_reg  <= 1'b1;
        left_reg <= width_reg - 16'd1;
      end else if (out_reg) begin
        if (left_reg == 16'd0) begin
          out_reg <= 1'b0;
        end else begin
          left_reg <= left_reg - 16'd1;
        end
      end
    end
  end

  assign trig_out          = out_reg;
  assign notice_valid      = notice_reg;
  assign notice_event_time = event_time_reg;
  assign notice_fire_time  = fire_time_reg;
  assign notice_late       = late_reg;
  assign notice_stop       = stop_reg;
  assign fire_pulse        = first_reg;
  assign late_pulse        = late_pulse_reg;
  assign armed             = armed_reg;
  assign stage             = stage_reg;
  assign busy              = busy_now;

  wire unused_bits = &{1'b0, fire_qc[2:0], wm_rank[0], fire_sum[TW], limit_sum[TW]};

endmodule
