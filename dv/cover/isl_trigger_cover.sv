// =============================================================================
// isl_trigger_cover.sv : trigger sequencer action cover points
// =============================================================================

`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module isl_trg_chain_cover (
    input wire                                        clk,
    input wire                                        rst_n,
    input wire                                        arm_cmd,
    input wire                                        disarm_cmd,
    input wire                                        armed_reg,
    input wire [                                 2:0] stage_reg,
    input wire [                                 2:0] count_reg,
    input wire [                                 2:0] start_stage,
    input wire                                        start_live,
    input wire                                        start_timed,
    input wire                                        start_wm_expire,
    input wire                                        wm_valid,
    input wire [                `ISL_TRG_SLOTS-1:0] slot_valid,
    input wire [                `ISL_TRG_SLOTS-1:0] start_block,
    input wire [                `ISL_TRG_SLOTS-1:0] start_timeout_first,
    input wire [                `ISL_TRG_SLOTS-1:0] start_reach_first,
    input wire [`ISL_TRG_SLOTS*`ISL_TRG_STAGES*3-1:0] jump,
    input wire                                        fire,
    input wire                                        fire_stop,
    input wire                                        late_pulse
);

  localparam N = `ISL_TRG_SLOTS;
  localparam S = `ISL_TRG_STAGES;

  // ===========================================================================
  // Window expiries and their jump targets
  // ===========================================================================
  wire token_expiry = start_live && wm_valid && start_timed && start_wm_expire &&
      start_timeout_first == {N{1'b0}} && start_reach_first == {N{1'b0}};
  wire event_expiry = start_timeout_first != {N{1'b0}};

  reg [2:0] target;
  integer k;

  always @* begin
    target = jump[((N-1)*S+start_stage)*3+:3];
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (start_timeout_first[k]) target = jump[(k*S+start_stage)*3+:3];
    end
  end

  wire expiry = rst_n && (token_expiry || event_expiry);

  // ===========================================================================
  // Stage actions
  // ===========================================================================
  c_trg_arm :
  cover property (@(posedge clk) disable iff (!rst_n) arm_cmd && !armed_reg);
  c_trg_disarm :
  cover property (@(posedge clk) disable iff (!rst_n) disarm_cmd && armed_reg);
  c_trg_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      armed_reg && $past(armed_reg) && stage_reg == $past(stage_reg) && count_reg != $past(count_reg));
  c_trg_advance :
  cover property (@(posedge clk) disable iff (!rst_n)
      armed_reg && $past(armed_reg) && stage_reg > $past(stage_reg));
  c_trg_timer_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_live && start_timed && (slot_valid & start_block) != {N{1'b0}});
  c_trg_window_event :
  cover property (@(posedge clk) disable iff (!rst_n) event_expiry);
  c_trg_window_token :
  cover property (@(posedge clk) disable iff (!rst_n) token_expiry);
  c_trg_jump_back :
  cover property (@(posedge clk) disable iff (!rst_n) expiry && target < start_stage);
  c_trg_jump_same_or_on :
  cover property (@(posedge clk) disable iff (!rst_n) expiry && target >= start_stage);
  c_trg_fire :
  cover property (@(posedge clk) disable iff (!rst_n) fire && !fire_stop);
  c_trg_fire_stop :
  cover property (@(posedge clk) disable iff (!rst_n) fire && fire_stop);
  c_trg_fire_late :
  cover property (@(posedge clk) disable iff (!rst_n) late_pulse);

endmodule

bind isl_trg_chain isl_trg_chain_cover u_trigger_cover (.*);
