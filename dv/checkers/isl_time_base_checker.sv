// =============================================================================
// isl_time_base_checker.sv : time base and servo assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_time_base.vh"

module isl_time_base_checker (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  rb_valid,
    input wire                                  rb_ack,
    input wire [           `ISL_REG_DATA_W-1:0] rb_rdata,
    input wire [               `ISL_TIME_W-1:0] core_time,
    input wire                                  pps_out,
    input wire                                  irq,
    input wire [                `ISL_PORTS-1:0] srv_corr_toggle,
    input wire [`ISL_PORTS*`ISL_SRV_CORR_W-1:0] srv_corr_data,
    input wire [                `ISL_PORTS-1:0] port_locked,
    input wire                                  sched_valid,
    input wire                                  act_valid,
    input wire                                  step_pending,
    input wire [               `ISL_TIME_W-1:0] step_time,
    input wire [              `ISL_EPOCH_W-1:0] step_epoch,
    input wire [               `ISL_TIME_W-1:0] step_offset,
    input wire                                  step_ack,
    input wire [                 `ISL_NS_W-1:0] offset_now,
    input wire [              `ISL_EPOCH_W-1:0] epoch_now
);

  localparam P = `ISL_PORTS;
  localparam CW = `ISL_SRV_CORR_W;

  // =========================================================================
  // Known outputs
  // =========================================================================
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rb_ack, pps_out, irq, srv_corr_toggle, port_locked, act_valid, step_pending, core_time}
  ))
  else $error("time base output unknown");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rb_ack && !act_valid && !step_pending)
  else $error("time base active after a reset cycle");

  // =========================================================================
  // Register bus
  // =========================================================================
  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> !$isunknown(rb_rdata))
  else $error("read data unknown");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |=> !rb_ack)
  else $error("rb_ack longer than one cycle");

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> $past(rb_valid))
  else $error("rb_ack without a request");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ack |=> rb_valid || rb_ack)
  else $error("rb_valid dropped before rb_ack");

  // =========================================================================
  // Time
  // =========================================================================
  a_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> core_time >= $past(
      core_time
  ))
  else $error("core_time decreased");

  a_offset_with_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) offset_now != $past(
      offset_now
  ) |-> epoch_now == $past(
      epoch_now
  ) + 1'b1)
  else $error("offset changed without a new epoch");

  a_epoch_single_step :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_now != $past(
      epoch_now
  ) |-> epoch_now == $past(
      epoch_now
  ) + 1'b1)
  else $error("epoch moved by more than one");

  // =========================================================================
  // Step hand-over
  // =========================================================================
  // An acknowledge may come before the instant, and the step then ends when
  // it takes effect.
  reg step_acked;

  always @(posedge clk) begin
    if (!rst_n || !step_pending) begin
      step_acked <= 1'b0;
    end else if (step_ack) begin
      step_acked <= 1'b1;
    end
  end

  a_step_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_pending && !step_ack && !step_acked |=> step_pending && $stable(
      {step_time, step_epoch, step_offset}
  ))
  else $error("pending step changed or dropped before its acknowledge");

  a_step_ack_pending :
  assert property (@(posedge clk) disable iff (!rst_n) step_ack |-> step_pending)
  else $error("step_ack without a pending step");

  a_step_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) step_ack |=> !step_ack)
  else $error("step_ack longer than one cycle");

  // The step takes effect in the first cycle at or after its instant. Its
  // offset change can be 0, so the offset alone does not show that.
  a_step_epoch_after :
  assert property (@(posedge clk) disable iff (!rst_n)
        step_pending && core_time >= step_time |->
        epoch_now == step_epoch && offset_now == step_offset[`ISL_TIME_W-1:16])
  else $error("step in force with a different epoch or offset");

  a_step_epoch_before :
  assert property (@(posedge clk) disable iff (!rst_n)
        step_pending && core_time < step_time |-> step_epoch == epoch_now + 1'b1)
  else $error("step in force before its instant");

  // =========================================================================
  // Scheduled actions
  // =========================================================================
  reg sched_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_open <= 1'b0;
    end else if (sched_valid) begin
      sched_open <= 1'b1;
    end else if (act_valid) begin
      sched_open <= 1'b0;
    end
  end

  a_act_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) act_valid |=> !act_valid)
  else $error("act_valid longer than one cycle");

  a_act_requested :
  assert property (@(posedge clk) disable iff (!rst_n) act_valid |-> sched_open || $past(
      sched_valid
  ))
  else $error("act_valid without a request");

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) sched_valid |-> !sched_open)
  else $error("scheduling request while one is open");

  // =========================================================================
  // Servo corrections
  // =========================================================================
  // A correction word must hold while the receive side samples it.
  for (genvar p = 0; p < P; p++) begin : g_port
    a_corr_hold :
    assert property (@(posedge clk) disable iff (!rst_n) srv_corr_toggle[p] != $past(
        srv_corr_toggle[p]
    ) |=> $stable(
        srv_corr_data[p*CW+:CW]
    ) [* 12])
    else $error("correction word of port %0d changed within 12 cycles", p);
  end

endmodule

bind isl_time_base isl_time_base_checker u_time_base_checker (.*);

// =============================================================================
// Port time counter
// =============================================================================
module isl_port_time_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire [       `ISL_NS_W-1:0] time_ns,
    input wire [     `ISL_FRAC_W-1:0] time_frac,
    input wire                        time_locked,
    input wire                        srv_mark,
    input wire [`ISL_SRV_STAMP_W-1:0] srv_stamp,
    input wire                        corr_arrive,
    input wire                        corr_pending_reg,
    input wire [ `ISL_SRV_CORR_W-1:0] srv_corr_data,
    input wire                        mark_now
);

  localparam PERIOD = 1 << `ISL_SRV_PERIOD_LOG2;

  // The servo registers the stamp at most four core cycles after the mark
  // toggles (first flop late by a cycle, two synchronizer flops, detect). One
  // receive cycle more covers the phase between the clocks.
  localparam CORE_SAMPLE = 5;

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {time_ns, time_frac, time_locked, srv_mark}
  ))
  else $error("port time output unknown");

  a_no_backwards_when_locked :
  assert property (@(posedge clk) disable iff (!rst_n) time_locked && $past(
      time_locked
  ) |-> {time_ns, time_frac} >= $past(
      {time_ns, time_frac}
  ))
  else $error("locked port time ran backwards");

  a_stamp_is_time :
  assert property (@(posedge clk) disable iff (!rst_n) srv_mark != $past(
      srv_mark
  ) |-> srv_stamp == {time_ns, time_frac})
  else $error("stamp differs from the time of its mark");

  a_stamp_held :
  assert property (@(posedge clk) disable iff (!rst_n) srv_mark == $past(
      srv_mark
  ) |-> $stable(
      srv_stamp
  ))
  else $error("stamp changed without a mark");

  // held data beside the synchronized mark
  a_stamp_settled_before_mark :
  assert property (@(posedge clk) disable iff (!rst_n) srv_mark != $past(
      srv_mark
  ) |-> $past(
      srv_stamp, 1
  ) == $past(
      srv_stamp, 2
  ) && $past(
      srv_stamp, 2
  ) == $past(
      srv_stamp, 3
  ))
  else $error("stamp changed within two cycles before its mark");

  a_stamp_held_for_core :
  assert property (@(posedge clk) disable iff (!rst_n) srv_mark != $past(
      srv_mark
  ) |=> $stable(
      srv_stamp
  ) [* CORE_SAMPLE])
  else $error("stamp changed before the core side can have sampled it");

  a_mark_period :
  assert property (@(posedge clk) disable iff (!rst_n) srv_mark != $past(
      srv_mark
  ) |=> (srv_mark == $past(
      srv_mark
  )) [* (PERIOD - 1)])
  else $error("marks closer than the sample period");

  // -------------------------------------------------------------------------
  // Correction timing
  // -------------------------------------------------------------------------
  // The servo computes each correction from one sample and expects it to be
  // applied at the port's next sample instant. A correction must therefore
  // arrive after the mark of the sample it answers and before the next
  // sample instant, and at most one may arrive in that window. A restarted
  // servo clears its toggle over the null word, which is allowed at any time.
  bit window_reg = 1'b0;
  int slack_reg = 0;
  int slack_min = PERIOD;
  int corrections = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg <= 1'b0;
    end else if (mark_now) begin
      window_reg <= 1'b0;
    end else if (srv_mark != $past(srv_mark)) begin
      window_reg <= 1'b1;
    end
  end

  a_corr_before_next_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
        corr_arrive && srv_corr_data != '0 |-> window_reg && !mark_now)
  else
    $error(
        "servo correction arrived after the next sample instant (word %h, %0d cycles after the last one)",
        srv_corr_data,
        slack_reg
    );

  a_one_corr_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
        corr_arrive |-> !corr_pending_reg || srv_corr_data == '0)
  else $error("second servo correction before the first was applied");

  // Receive cycles left between a correction and the sample that applies it
  always @(posedge clk) begin
    if (rst_n && corr_arrive) begin
      slack_reg <= 0;
      corrections <= corrections + 1;
    end else begin
      slack_reg <= slack_reg + 1;
    end
    if (rst_n && mark_now && corr_pending_reg && slack_reg < slack_min) slack_min <= slack_reg;
  end

  final
    if (corrections > 0)
      $display("MEASURE servo: %m: %0d corrections, each applied at the next sample, least margin %0d receive cycles",
               corrections, slack_min);

endmodule

bind isl_port_time isl_port_time_checker u_port_time_checker (.*);
