// =============================================================================
// chain_fire.sv : trigger sequencer firing harness
// =============================================================================

`default_nettype none
`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module chain_fire (
    input wire                                        clk,
    input wire                                        rst_n,
    input wire [                     `ISL_TIME_W-2:0] core_start,
    input wire [                                19:0] core_step,
    input wire [                  `ISL_TRG_SLOTS-1:0] slot_valid,
    input wire [    `ISL_TRG_SLOTS*(`ISL_TIME_W-1)-1:0] slot_low,
    input wire [                  `ISL_TRG_SLOTS-1:0] slot_view,
    input wire                                        wm_valid,
    input wire [                     `ISL_TIME_W-2:0] wm_low,
    input wire [  `ISL_TRG_PAIRS*`ISL_TRG_DIFF_W-1:0] cross_diff,
    input wire [  `ISL_TRG_SLOTS*`ISL_TRG_DIFF_W-1:0] cross_wm_diff,
    input wire [  `ISL_TRG_SLOTS*`ISL_TRG_STAGES-1:0] match,
    input wire [`ISL_TRG_SLOTS*`ISL_TRG_STAGES*3-1:0] jump,
    input wire [                `ISL_TRG_SLOTS*3-1:0] last,
    input wire [  `ISL_TRG_STAGES*`ISL_TRG_SLOTS-1:0] thr_active,
    input wire [`ISL_TRG_SLOTS*`ISL_TRG_STAGES*`ISL_TRG_SLOTS-1:0] thr_view,
    input wire [  `ISL_TRG_PAIRS*`ISL_TRG_STAGES-1:0] expire,
    input wire [  `ISL_TRG_PAIRS*`ISL_TRG_STAGES-1:0] block,
    input wire [  `ISL_TRG_SLOTS*`ISL_TRG_STAGES-1:0] wm_expire,
    input wire [                  `ISL_TRG_CFG_W-1:0] cfg_active,
    input wire [                  `ISL_TRG_CFG_W-1:0] cfg_applied,
    input wire                                        arm_cmd,
    input wire                                        disarm_cmd,
    input wire                                        notice_take
);

  localparam N = `ISL_TRG_SLOTS;
  localparam TW = `ISL_TIME_W;

  // -------------------------------------------------------------------------
  // Times below half the range
  // -------------------------------------------------------------------------
  // Event times and the core time keep their top bit clear, so that the
  // fire time (event time plus at most 2^32 ns) never wraps. Monotonic time
  // reaches 2^63 ns only after centuries.
  wire [  N*TW-1:0] slot_time;
  wire [    TW-1:0] wm_time = {1'b0, wm_low};
  reg  [    TW-1:0] core_time_reg;
  wire [    TW-1:0] core_time = core_time_reg;
  wire [    TW-1:0] core_time_next;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_slot
      assign slot_time[g*TW+:TW] = {1'b0, slot_low[g*(TW-1)+:TW-1]};
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Reset at the start only, and a free increment
  // -------------------------------------------------------------------------
  // The core time starts at a free value and advances by a free nonzero
  // increment of up to 16 ns in every cycle, which covers the nominal
  // 0x2_8F5C and 0x2_8F5D and any slew.
  reg started_reg = 1'b0;

  assign core_time_next = started_reg ? core_time_reg + {60'd0, core_step} : {1'b0, core_start};

  always @(posedge clk) begin
    started_reg   <= 1'b1;
    core_time_reg <= core_time_next;
  end

  always @* begin
    assume (rst_n == started_reg);
    assume (core_step != 20'd0);
    if (started_reg) begin
      assume (!core_time_reg[TW-1]);
    end
  end

  // -------------------------------------------------------------------------
  // Sequencer under proof
  // -------------------------------------------------------------------------
  wire          trig_out;
  wire          notice_valid;
  wire [TW-1:0] notice_event_time;
  wire [TW-1:0] notice_fire_time;
  wire          notice_late;
  wire          notice_stop;
  wire          fire_pulse;
  wire          late_pulse;
  wire          armed;
  wire [   2:0] stage;
  wire          busy;

  isl_trg_chain u_chain (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_time        (core_time),
      .core_time_next   (core_time_next),
      .slot_valid       (slot_valid),
      .slot_time        (slot_time),
      .slot_view        (slot_view),
      .wm_valid         (wm_valid),
      .wm_time          (wm_time),
      .cross_diff       (cross_diff),
      .cross_wm_diff    (cross_wm_diff),
      .match            (match),
      .jump             (jump),
      .last             (last),
      .thr_active       (thr_active),
      .thr_view         (thr_view),
      .expire           (expire),
      .block            (block),
      .wm_expire        (wm_expire),
      .cfg_active       (cfg_active),
      .cfg_applied      (cfg_applied),
      .arm_cmd          (arm_cmd),
      .disarm_cmd       (disarm_cmd),
      .trig_out         (trig_out),
      .notice_valid     (notice_valid),
      .notice_take      (notice_take),
      .notice_event_time(notice_event_time),
      .notice_fire_time (notice_fire_time),
      .notice_late      (notice_late),
      .notice_stop      (notice_stop),
      .fire_pulse       (fire_pulse),
      .late_pulse       (late_pulse),
      .armed            (armed),
      .stage            (stage),
      .busy             (busy)
  );

  // -------------------------------------------------------------------------
  // Arms and firings
  // -------------------------------------------------------------------------
  // An arm is accepted while the sequencer is idle. Each accepted arm gives
  // one token, and each firing (the decision cycle, fire_pulse) spends it.
  wire arm_accept = arm_cmd && !busy;
  reg  token_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      token_reg <= 1'b0;
    end else if (arm_accept) begin
      token_reg <= 1'b1;
    end else if (fire_pulse) begin
      token_reg <= 1'b0;
    end
  end

  always @* begin
    if (started_reg) begin
      a_fire_armed : assert (!fire_pulse || token_reg);
      a_arm_idle : assert (!(fire_pulse && arm_accept));
    end
  end

  // -------------------------------------------------------------------------
  // Edge cycle
  // -------------------------------------------------------------------------
  // After the decision cycle the firing waits with fire time F. The edge
  // must come in the first cycle after the decision cycle whose core time is
  // at or after F, and never otherwise.
  reg          waiting_reg = 1'b0;
  reg [TW-1:0] fire_time_reg = {TW{1'b0}};
  reg          out_prev_reg = 1'b0;
  wire         edge_now = trig_out && !out_prev_reg;
  wire         due = waiting_reg && core_time >= fire_time_reg;

  always @(posedge clk) begin
    out_prev_reg <= trig_out;
    if (!rst_n) begin
      waiting_reg <= 1'b0;
    end else if (fire_pulse) begin
      waiting_reg   <= 1'b1;
      fire_time_reg <= notice_fire_time;
    end else if (edge_now) begin
      waiting_reg <= 1'b0;
    end
  end

  always @* begin
    if (started_reg) begin
      a_edge_due : assert (edge_now == due);
    end
  end

  // The fire time is the completing event's time plus the delay, in whole
  // ns, so the decision's fire time lies at or after its event time and has
  // no fraction of its own.
  always @* begin
    if (started_reg && fire_pulse) begin
      a_fire_after_event : assert (notice_fire_time >= notice_event_time);
      a_fire_fraction : assert (notice_fire_time[15:0] == notice_event_time[15:0]);
    end
  end

  // -------------------------------------------------------------------------
  // Reach
  // -------------------------------------------------------------------------
  reg [1:0] fires_reg = 2'd0;

  always @(posedge clk) begin
    if (started_reg && fire_pulse && fires_reg != 2'd3) begin
      fires_reg <= fires_reg + 2'd1;
    end
  end

  always @* begin
    if (started_reg) begin
      c_edge : cover (edge_now);
      c_late_edge : cover (edge_now && notice_late);
      c_second_fire : cover (fire_pulse && fires_reg == 2'd1);
    end
  end

endmodule
