// =============================================================================
// isl_trigger_seq.v : four eight-stage trigger sequencers
// =============================================================================

`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module isl_trigger_seq (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [             `ISL_TIME_W-1:0] core_time,
    input  wire [             `ISL_TIME_W-1:0] core_time_next,
    // configuration apply
    input  wire                                cfg_apply,
    input  wire [               `ISL_NS_W-1:0] cfg_key,
    // register bus
    input  wire                                rb_valid,
    input  wire                                rb_write,
    input  wire [         `ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [         `ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                                rb_ack,
    output wire [         `ISL_REG_DATA_W-1:0] rb_rdata,
    // event lane
    input  wire [          `ISL_TRG_SLOTS-1:0] s_ev_valid,
    input  wire [`ISL_TRG_SLOTS*`ISL_EV_W-1:0] s_ev_data,
    input  wire                                s_wm_valid,
    input  wire [             `ISL_TIME_W-1:0] s_wm_time,
    // FRER verdicts, two cycles after their batch
    input  wire [          `ISL_TRG_SLOTS-1:0] s_vd_valid,
    input  wire [        `ISL_TRG_SLOTS*4-1:0] s_vd_kinds,
    // trigger outputs
    output wire [           `ISL_TRG_SEQS-1:0] trig_out,
    // fire notice to the capture packer
    output wire                                m_fire_valid,
    output wire [                         1:0] m_fire_seq,
    output wire [             `ISL_TIME_W-1:0] m_fire_event_time,
    output wire [             `ISL_TIME_W-1:0] m_fire_time,
    output wire                                m_fire_late,
    output wire                                m_fire_stop,
    output wire [                        31:0] cfg_post_count
);

  localparam Q = `ISL_TRG_SEQS;
  localparam N = `ISL_TRG_SLOTS;
  localparam S = `ISL_TRG_STAGES;
  localparam TW = `ISL_TIME_W;
  localparam EW = `ISL_EV_W;
  localparam DW = `ISL_TRG_DIFF_W;
  localparam PR = `ISL_TRG_PAIRS;
  localparam CW = `ISL_TRG_CFG_W;
  localparam NSW = `ISL_NS_W;
  localparam FW = `ISL_FRAC_W;
  localparam RW = `ISL_TRG_RAW_W;
  localparam FLW = `ISL_TRG_FIELDS_W;
  localparam VDL = `ISL_TRG_FRER_LSB;
  localparam WM_BIT = 84;
  localparam [CW-1:0] CFG_RESET = `ISL_TRG_CFG_RESET;

  integer            k;
  integer            q;

  // =========================================================================
  // Registers
  // =========================================================================
  wire    [Q*CW-1:0] shadow;
  wire    [   Q-1:0] arm_cmd;
  wire    [   Q-1:0] disarm_cmd;
  wire               write_hold;
  wire               lat_clear;
  wire    [   Q-1:0] armed;
  wire    [   Q-1:0] busy;
  wire    [ Q*3-1:0] stage;
  wire    [Q*TW-1:0] notice_event;
  wire    [Q*TW-1:0] notice_fire;
  wire    [   Q-1:0] notice_late;
  wire    [   Q-1:0] notice_stop;
  wire    [   Q-1:0] notice_valid;
  reg     [   Q-1:0] notice_take;
  wire    [   Q-1:0] fire_pulse;
  wire    [   Q-1:0] late_pulse;
  reg     [    31:0] fires_reg;
  reg     [    31:0] lates_reg;
  reg     [    31:0] lat_max_reg;

  isl_trg_regs u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .rb_valid  (rb_valid),
      .rb_write  (rb_write),
      .rb_addr   (rb_addr),
      .rb_wdata  (rb_wdata),
      .rb_ack    (rb_ack),
      .rb_rdata  (rb_rdata),
      .write_hold(write_hold),
      .shadow    (shadow),
      .arm_cmd   (arm_cmd),
      .disarm_cmd(disarm_cmd),
      .post_count(cfg_post_count),
      .lat_clear (lat_clear),
      .armed     (armed),
      .busy      (busy),
      .stage     (stage),
      .event_time(notice_event),
      .fire_time (notice_fire),
      .fire_late (notice_late),
      .fires     (fires_reg),
      .lates     (lates_reg),
      .lat_max   (lat_max_reg)
  );

  // =========================================================================
  // Input register
  // =========================================================================
  // The lane's batch and token are taken as they are. The apply pulse and the
  // commands are delayed with them, so each keeps its place in lane order.
  reg [    N-1:0] i_valid_reg;
  reg [ N*TW-1:0] i_time_reg;
  reg [  N*2-1:0] i_port_reg;
  reg [    N-1:0] i_wm_item_reg;
  reg [N*FLW-1:0] i_fields_reg;
  reg             i_wm_valid_reg;
  reg [   TW-1:0] i_wm_time_reg;
  reg             apply_d1_reg;
  reg             apply_d2_reg;
  reg [  NSW-1:0] key_d1_reg;
  reg [  NSW-1:0] key_d2_reg;
  reg [    Q-1:0] arm_d1_reg;
  reg [    Q-1:0] arm_d2_reg;
  reg [    Q-1:0] disarm_d1_reg;
  reg [    Q-1:0] disarm_d2_reg;

  // The lane's own FRER field is not used, the verdict takes its place.
  localparam [FLW-1:0] FRER_FIELD = {{(FLW - VDL - 4) {1'b0}}, 4'hF, {VDL{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      i_valid_reg    <= {N{1'b0}};
      i_wm_valid_reg <= 1'b0;
      apply_d1_reg   <= 1'b0;
      apply_d2_reg   <= 1'b0;
      arm_d1_reg     <= {Q{1'b0}};
      arm_d2_reg     <= {Q{1'b0}};
      disarm_d1_reg  <= {Q{1'b0}};
      disarm_d2_reg  <= {Q{1'b0}};
    end else begin
      i_valid_reg    <= s_ev_valid;
      i_wm_valid_reg <= s_wm_valid;
      apply_d1_reg   <= cfg_apply;
      apply_d2_reg   <= apply_d1_reg;
      arm_d1_reg     <= arm_cmd;
      arm_d2_reg     <= arm_d1_reg;
      disarm_d1_reg  <= disarm_cmd;
      disarm_d2_reg  <= disarm_d1_reg;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < N; k = k + 1) begin
      i_time_reg[k*TW+:TW]     <= s_ev_data[k*EW+:TW];
      i_port_reg[k*2+:2]       <= s_ev_data[k*EW+`ISL_EV_PORT_LSB+:2];
      i_wm_item_reg[k]         <= s_ev_data[k*EW+WM_BIT];
      i_fields_reg[k*FLW+:FLW] <= s_ev_data[k*EW+`ISL_EV_CMP_LSB+:FLW] & ~FRER_FIELD;
    end
    i_wm_time_reg <= s_wm_time;
    key_d1_reg    <= cfg_key;
    key_d2_reg    <= key_d1_reg;
  end

  // A write in the cycle of the pulse or the next would reach the shadow copy
  // before the delayed pulse takes it, so it waits.
  assign write_hold = cfg_apply || apply_d1_reg;

  // =========================================================================
  // Difference stage
  // =========================================================================
  // Subtractions only. The batch of the cycle before is the one the chain
  // stage will hold when this batch reaches the match stage.
  reg  [    N-1:0] d_valid_reg;
  reg  [ N*TW-1:0] d_time_reg;
  reg  [  N*2-1:0] d_port_reg;
  reg  [    N-1:0] d_wm_item_reg;
  reg  [N*FLW-1:0] d_fields_reg;
  reg              d_wm_valid_reg;
  reg  [   TW-1:0] d_wm_time_reg;
  reg  [PR*RW-1:0] d_in_raw_reg;
  reg  [ N*RW-1:0] d_in_wm_raw_reg;
  reg  [PR*RW-1:0] d_cross_raw_reg;
  reg  [ N*RW-1:0] d_cross_wm_raw_reg;

  wire [PR*RW-1:0] in_raw;
  wire [ N*RW-1:0] in_wm_raw;
  wire [PR*RW-1:0] cross_raw;
  wire [ N*RW-1:0] cross_wm_raw;

  isl_trg_diff u_diff (
      .cur_time    (i_time_reg),
      .wm_time     (i_wm_time_reg),
      .prev_time   (d_time_reg),
      .in_raw      (in_raw),
      .in_wm_raw   (in_wm_raw),
      .cross_raw   (cross_raw),
      .cross_wm_raw(cross_wm_raw)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg    <= {N{1'b0}};
      d_wm_valid_reg <= 1'b0;
    end else begin
      d_valid_reg    <= i_valid_reg;
      d_wm_valid_reg <= i_wm_valid_reg;
    end
  end

  always @(posedge clk) begin
    d_time_reg         <= i_time_reg;
    d_port_reg         <= i_port_reg;
    d_wm_item_reg      <= i_wm_item_reg;
    d_fields_reg       <= i_fields_reg;
    d_wm_time_reg      <= i_wm_time_reg;
    d_in_raw_reg       <= in_raw;
    d_in_wm_raw_reg    <= in_wm_raw;
    d_cross_raw_reg    <= cross_raw;
    d_cross_wm_raw_reg <= cross_wm_raw;
  end

  // =========================================================================
  // Configuration adoption
  // =========================================================================
  // The match stage reads the next-cycle copies, so a batch sees the same
  // views there as one cycle later in the chain stage.
  reg  [ Q*CW-1:0] applied_reg;
  reg  [ Q*CW-1:0] active_reg;
  reg  [  NSW-1:0] key_reg;
  reg              pending_reg;

  reg  [    N-1:0] c_valid_reg;
  reg  [ N*TW-1:0] c_time_reg;
  reg  [    N-1:0] c_view_reg;
  reg              c_wm_adopt_reg;
  reg  [    N-1:0] c_wm_item_reg;
  reg              c_wm_valid_reg;
  reg  [   TW-1:0] c_wm_time_reg;
  reg  [PR*DW-1:0] c_cross_reg;
  reg  [ N*DW-1:0] c_cross_wm_reg;

  wire             adopt = pending_reg && ((c_view_reg != {N{1'b0}}) || c_wm_adopt_reg);
  wire [ Q*CW-1:0] applied_next = apply_d2_reg ? shadow : applied_reg;
  wire [ Q*CW-1:0] active_next = adopt ? applied_reg : active_reg;
  wire             pending_next = apply_d2_reg || (pending_reg && !adopt);
  wire [  NSW-1:0] key_next = apply_d2_reg ? key_d2_reg : key_reg;

  `include "isl_trg_order.vh"

  reg [N-1:0] view;
  reg         seen;
  reg [  1:0] key_rank;

  always @* begin
    seen = 1'b0;
    for (k = 0; k < N; k = k + 1) begin
      key_rank = order(d_time_reg[k*TW+FW+:NSW], key_next);
      if (d_valid_reg[k] && !d_wm_item_reg[k] && key_rank != 2'b00) begin
        seen = 1'b1;
      end
      view[k] = pending_next && seen;
    end
  end

  // A token at or above the key shows that no event below it is still on its
  // way, so it activates the apply on an idle lane. Its own batch, the token's
  // expiries included, keeps the views above.
  wire [1:0] wm_key_rank = order(d_wm_time_reg[FW+:NSW], key_next);
  wire wm_adopt = pending_next && d_wm_valid_reg && (wm_key_rank != 2'b00);

  always @(posedge clk) begin
    if (!rst_n) begin
      applied_reg <= {Q{CFG_RESET}};
      active_reg  <= {Q{CFG_RESET}};
      key_reg     <= {NSW{1'b0}};
      pending_reg <= 1'b1;
    end else begin
      applied_reg <= applied_next;
      active_reg  <= active_next;
      key_reg     <= key_next;
      pending_reg <= pending_next;
    end
  end

  // =========================================================================
  // Match stage
  // =========================================================================
  // Later minus earlier, as 48 bits of 2^-16 ns or the far flag. A token may
  // lie below the events of its own batch, so a negative span counts as 0 and
  // expires nothing.
  function [DW-1:0] saturate;
    input [RW-1:0] raw;
    reg borrow;
    reg near;
    reg negative;
    begin
      borrow   = raw[48];
      near     = borrow ? raw[50] : raw[49];
      negative = borrow ? (raw[51] || raw[49]) : raw[51];
      saturate = negative ? {DW{1'b0}} : {!near, raw[47:0]};
    end
  endfunction

  reg [PR*DW-1:0] in_diff;
  reg [ N*DW-1:0] in_wm_diff;
  reg [PR*DW-1:0] cross_diff;
  reg [ N*DW-1:0] cross_wm_diff;
  reg [N*FLW-1:0] slot_fields;

  always @* begin
    for (k = 0; k < PR; k = k + 1) begin
      in_diff[k*DW+:DW]    = saturate(d_in_raw_reg[k*RW+:RW]);
      cross_diff[k*DW+:DW] = saturate(d_cross_raw_reg[k*RW+:RW]);
    end
    for (k = 0; k < N; k = k + 1) begin
      in_wm_diff[k*DW+:DW]    = saturate(d_in_wm_raw_reg[k*RW+:RW]);
      cross_wm_diff[k*DW+:DW] = saturate(d_cross_wm_raw_reg[k*RW+:RW]);
      slot_fields[k*FLW+:FLW] = d_fields_reg[k*FLW+:FLW];
      if (s_vd_valid[k]) begin
        slot_fields[k*FLW+VDL+:4] = s_vd_kinds[k*4+:4];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg    <= {N{1'b0}};
      c_wm_valid_reg <= 1'b0;
      c_view_reg     <= {N{1'b0}};
      c_wm_adopt_reg <= 1'b0;
    end else begin
      c_valid_reg    <= d_valid_reg;
      c_wm_valid_reg <= d_wm_valid_reg;
      c_view_reg     <= view;
      c_wm_adopt_reg <= wm_adopt;
    end
  end

  always @(posedge clk) begin
    c_time_reg     <= d_time_reg;
    c_wm_item_reg  <= d_wm_item_reg;
    c_wm_time_reg  <= d_wm_time_reg;
    c_cross_reg    <= cross_diff;
    c_cross_wm_reg <= cross_wm_diff;
  end

  // =========================================================================
  // Sequencers
  // =========================================================================
  genvar g;

  generate
    for (g = 0; g < Q; g = g + 1) begin : g_seq
      wire [  N*S-1:0] match;
      wire [N*S*3-1:0] jump;
      wire [  N*3-1:0] last;
      wire [  S*N-1:0] thr_active;
      wire [N*S*N-1:0] thr_view;
      wire [ PR*S-1:0] expire;
      wire [ PR*S-1:0] block;
      wire [  N*S-1:0] wm_expire;

      isl_trg_match u_match (
          .clk         (clk),
          .slot_valid  (d_valid_reg),
          .slot_port   (d_port_reg),
          .slot_wm     (d_wm_item_reg),
          .slot_fields (slot_fields),
          .slot_view   (view),
          .in_diff     (in_diff),
          .in_wm_diff  (in_wm_diff),
          .cfg_active  (active_next[g*CW+:CW]),
          .cfg_applied (applied_next[g*CW+:CW]),
          .m_match     (match),
          .m_jump      (jump),
          .m_last      (last),
          .m_thr_active(thr_active),
          .m_thr_view  (thr_view),
          .m_expire    (expire),
          .m_block     (block),
          .m_wm_expire (wm_expire)
      );

      isl_trg_chain u_chain (
          .clk              (clk),
          .rst_n            (rst_n),
          .core_time        (core_time),
          .core_time_next   (core_time_next),
          .slot_valid       (c_valid_reg),
          .slot_time        (c_time_reg),
          .slot_view        (c_view_reg),
          .wm_valid         (c_wm_valid_reg),
          .wm_time          (c_wm_time_reg),
          .cross_diff       (c_cross_reg),
          .cross_wm_diff    (c_cross_wm_reg),
          .match            (match),
          .jump             (jump),
          .last             (last),
          .thr_active       (thr_active),
          .thr_view         (thr_view),
          .expire           (expire),
          .block            (block),
          .wm_expire        (wm_expire),
          .cfg_active       (active_reg[g*CW+:CW]),
          .cfg_applied      (applied_reg[g*CW+:CW]),
          .arm_cmd          (arm_d2_reg[g]),
          .disarm_cmd       (disarm_d2_reg[g]),
          .trig_out         (trig_out[g]),
          .notice_valid     (notice_valid[g]),
          .notice_take      (notice_take[g]),
          .notice_event_time(notice_event[g*TW+:TW]),
          .notice_fire_time (notice_fire[g*TW+:TW]),
          .notice_late      (notice_late[g]),
          .notice_stop      (notice_stop[g]),
          .fire_pulse       (fire_pulse[g]),
          .late_pulse       (late_pulse[g]),
          .armed            (armed[g]),
          .stage            (stage[g*3+:3]),
          .busy             (busy[g])
      );
    end
  endgenerate

  // =========================================================================
  // Fire notices, earliest event first
  // =========================================================================
  reg     [1:0] pick;
  reg           pick_valid;
  reg           wins;
  integer       r;

  always @* begin
    pick        = 2'd0;
    pick_valid  = 1'b0;
    notice_take = {Q{1'b0}};
    for (q = Q - 1; q >= 0; q = q - 1) begin
      wins = notice_valid[q];
      for (r = 0; r < Q; r = r + 1) begin
        if (r != q && notice_valid[r]) begin
          if (notice_event[r*TW+:TW] < notice_event[q*TW+:TW]) begin
            wins = 1'b0;
          end else if (r < q && notice_event[r*TW+:TW] == notice_event[q*TW+:TW]) begin
            wins = 1'b0;
          end
        end
      end
      if (wins) begin
        pick       = q[1:0];
        pick_valid = 1'b1;
      end
    end
    notice_take[pick] = pick_valid;
  end

  assign m_fire_valid      = pick_valid;
  assign m_fire_seq        = pick;
  assign m_fire_event_time = notice_event[pick*TW+:TW];
  assign m_fire_time       = notice_fire[pick*TW+:TW];
  assign m_fire_late       = notice_late[pick];
  assign m_fire_stop       = notice_stop[pick];

  // =========================================================================
  // Counters and decision latency
  // =========================================================================
  // The latency of a batch is that of its earliest event, measured with
  // core_time of the cycle in which a firing on it would first be compared
  // with it. That core_time is registered first, because the port arrives
  // late in the cycle.
  reg          lat_valid_reg;
  reg          lat_late_valid_reg;
  reg          lat_hold_valid_reg;
  reg [TW-1:0] lat_time_reg;
  reg [TW-1:0] lat_late_reg;
  reg [TW-1:0] lat_hold_reg;
  reg [TW-1:0] lat_core_reg;
  reg          lat_diff_valid_reg;
  reg [  32:0] lat_diff_reg;
  reg          first_found;
  reg [TW-1:0] first_time;
  reg [   2:0] fire_sum;
  reg [   2:0] late_sum;

  always @* begin
    first_found = 1'b0;
    first_time  = c_time_reg[TW-1:0];
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (c_valid_reg[k] && !c_wm_item_reg[k]) begin
        first_found = 1'b1;
        first_time  = c_time_reg[k*TW+:TW];
      end
    end
    fire_sum = 3'd0;
    late_sum = 3'd0;
    for (q = 0; q < Q; q = q + 1) begin
      fire_sum = fire_sum + {2'd0, fire_pulse[q]};
      late_sum = late_sum + {2'd0, late_pulse[q]};
    end
  end

  wire [48:0] lat_low = {1'b0, lat_core_reg[47:0]} - {1'b0, lat_hold_reg[47:0]};
  wire lat_near = lat_low[48] ? (lat_core_reg[79:48] == lat_hold_reg[79:48] + 32'd1)
                              : (lat_core_reg[79:48] == lat_hold_reg[79:48]);

  always @(posedge clk) begin
    if (!rst_n) begin
      lat_valid_reg      <= 1'b0;
      lat_late_valid_reg <= 1'b0;
      lat_hold_valid_reg <= 1'b0;
      lat_diff_valid_reg <= 1'b0;
      lat_max_reg        <= 32'd0;
      fires_reg          <= 32'd0;
      lates_reg          <= 32'd0;
    end else begin
      lat_valid_reg      <= first_found;
      lat_late_valid_reg <= lat_valid_reg;
      lat_hold_valid_reg <= lat_late_valid_reg;
      lat_diff_valid_reg <= lat_hold_valid_reg;
      fires_reg          <= fires_reg + {29'd0, fire_sum};
      lates_reg          <= lates_reg + {29'd0, late_sum};
      if (lat_clear) begin
        lat_max_reg <= 32'd0;
      end else if (lat_diff_valid_reg) begin
        if (lat_diff_reg[32]) begin
          lat_max_reg <= 32'hFFFF_FFFF;
        end else if (lat_diff_reg[31:0] > lat_max_reg) begin
          lat_max_reg <= lat_diff_reg[31:0];
        end
      end
    end
  end

  wire unused_frac = &{1'b0, lat_low[15:0]};

  always @(posedge clk) begin
    lat_time_reg <= first_time;
    lat_late_reg <= lat_time_reg;
    lat_hold_reg <= lat_late_reg;
    lat_core_reg <= core_time;
    lat_diff_reg <= {!lat_near, lat_low[47:16]};
  end

endmodule
