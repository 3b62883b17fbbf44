// =============================================================================
// isl_trigger_seq_checker.sv : trigger sequencer assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module isl_trigger_seq_checker (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              rb_valid,
    input wire [   `ISL_REG_ADDR_W-1:0]     rb_addr,
    input wire                              rb_ack,
    input wire [   `ISL_REG_DATA_W-1:0]     rb_rdata,
    input wire [     `ISL_TRG_SEQS-1:0]     trig_out,
    input wire [     `ISL_TRG_SEQS-1:0]     arm_accept,
    input wire [     `ISL_TRG_SEQS-1:0]     fire_pulse,
    input wire [     `ISL_TRG_SEQS-1:0]     notice_valid,
    input wire [     `ISL_TRG_SEQS-1:0]     notice_take,
    input wire                              m_fire_valid,
    input wire [       `ISL_TIME_W-1:0]     core_time,
    input wire [       `ISL_TIME_W-1:0]     core_time_next,
    input wire [`ISL_TRG_SEQS*`ISL_TIME_W-1:0] notice_event,
    input wire [`ISL_TRG_SEQS*`ISL_TIME_W-1:0] notice_fire,
    input wire                              cfg_apply,
    input wire [         `ISL_NS_W-1:0]     cfg_key,
    input wire                              s_wm_valid,
    input wire [       `ISL_TIME_W-1:0]     s_wm_time,
    input wire                              apply_pending
);

  localparam Q = `ISL_TRG_SEQS;
  localparam TW = `ISL_TIME_W;

  reg [Q-1:0] fired_reg;
  reg [Q-1:0] out_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fired_reg    <= {Q{1'b0}};
      out_prev_reg <= {Q{1'b0}};
    end else begin
      out_prev_reg <= trig_out;
      fired_reg    <= (fired_reg | (trig_out & ~out_prev_reg)) & ~arm_accept;
    end
  end

  // Arm tokens and waiting firings
  reg [     Q-1:0] token_reg;
  reg [     Q-1:0] waiting_reg;
  reg [Q*TW-1:0] due_time_reg;
  integer          s;

  always @(posedge clk) begin
    if (!rst_n) begin
      token_reg   <= {Q{1'b0}};
      waiting_reg <= {Q{1'b0}};
    end else begin
      for (s = 0; s < Q; s = s + 1) begin
        if (arm_accept[s]) begin
          token_reg[s] <= 1'b1;
        end else if (fire_pulse[s]) begin
          token_reg[s] <= 1'b0;
        end
        if (fire_pulse[s]) begin
          waiting_reg[s]            <= 1'b1;
          due_time_reg[s*TW+:TW] <= notice_fire[s*TW+:TW];
        end else if (trig_out[s] && !out_prev_reg[s]) begin
          waiting_reg[s] <= 1'b0;
        end
      end
    end
  end

  // the time base's next-cycle time is the core_time of the next cycle
  a_next_time :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> core_time == $past(core_time_next))
  else $error("core_time differs from the time of the cycle before's next-cycle input");

  genvar q;
  generate
    for (q = 0; q < Q; q = q + 1) begin : g_seq
      // every firing spends the token of one accepted arm
      a_fire_armed :
      assert property (@(posedge clk) disable iff (!rst_n) fire_pulse[q] |-> token_reg[q]);

      // the edge comes in the first cycle after the decision whose core_time
      // is at or after the fire time, whatever the increment
      a_edge_due :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) |-> (trig_out[q] && !out_prev_reg[q]) ==
                           (waiting_reg[q] && core_time >= due_time_reg[q*TW+:TW]));

      // the fire time is the event time plus whole ns
      a_fire_after_event :
      assert property (@(posedge clk) disable iff (!rst_n)
          fire_pulse[q] |-> notice_fire[q*TW+:TW] >= notice_event[q*TW+:TW]
                            && notice_fire[q*TW+:16] == notice_event[q*TW+:16]);

      // at most one output pulse per arm
      a_once_per_arm :
      assert property (@(posedge clk) disable iff (!rst_n) (trig_out[q] && !out_prev_reg[q]) |-> !fired_reg[q]);

      // one decision per pulse
      a_fire_once :
      assert property (@(posedge clk) disable iff (!rst_n) fire_pulse[q] |=> !fire_pulse[q]);

      // a notice is taken only while it waits
      a_take_valid :
      assert property (@(posedge clk) disable iff (!rst_n) notice_take[q] |-> notice_valid[q]);
    end
  endgenerate

  // A token at or above the key of the newest apply leaves that apply active
  // once the token has passed the chain stage, whether or not events came.
  reg [`ISL_NS_W-1:0] key_seen_reg;
  wire [`ISL_NS_W-1:0] key_now = cfg_apply ? cfg_key : key_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      key_seen_reg <= {`ISL_NS_W{1'b0}};
    end else begin
      key_seen_reg <= key_now;
    end
  end

  a_token_activates :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wm_valid && s_wm_time[TW-1:16] >= key_now ##1 !cfg_apply [* 4] |-> !apply_pending)
  else $error("apply still pending after a token at or above its key");

  // one notice a cycle, and none lost
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(notice_take));

  a_notice_out :
  assert property (@(posedge clk) disable iff (!rst_n) (notice_valid != {Q{1'b0}}) |-> m_fire_valid);

  // the event lane answers the first 256 octets of the window
  a_no_low_ack :
  assert property (@(posedge clk) disable iff (!rst_n) (rb_addr[11:8] == 4'd0) |-> !rb_ack && rb_rdata == 32'd0);

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> rb_valid ##1 !rb_ack);

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !rb_ack |-> rb_rdata == 32'd0);

endmodule

bind isl_trigger_seq isl_trigger_seq_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rb_valid      (rb_valid),
    .rb_addr       (rb_addr),
    .rb_ack        (rb_ack),
    .rb_rdata      (rb_rdata),
    .trig_out      (trig_out),
    .arm_accept    ({g_seq[3].u_chain.arm_now, g_seq[2].u_chain.arm_now, g_seq[1].u_chain.arm_now, g_seq[0].u_chain.arm_now}),
    .fire_pulse    (fire_pulse),
    .notice_valid  (notice_valid),
    .notice_take   (notice_take),
    .m_fire_valid  (m_fire_valid),
    .core_time     (core_time),
    .core_time_next(core_time_next),
    .notice_event  (notice_event),
    .notice_fire   (notice_fire),
    .cfg_apply     (cfg_apply),
    .cfg_key       (cfg_key),
    .s_wm_valid    (s_wm_valid),
    .s_wm_time     (s_wm_time),
    .apply_pending (pending_reg)
);
