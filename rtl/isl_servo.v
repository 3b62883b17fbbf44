// =============================================================================
// isl_servo.v : core half of one port time servo
// =============================================================================

`include "isl_defs.vh"
`include "isl_time_base.vh"

module isl_servo (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [     `ISL_TIME_W-1:0] core_time,
    input  wire [      `ISL_INC_W-1:0] core_inc,
    input  wire                        port_up,
    input  wire                        srv_mark,
    input  wire [`ISL_SRV_STAMP_W-1:0] srv_stamp,
    output wire                        srv_corr_toggle,
    output wire [ `ISL_SRV_CORR_W-1:0] srv_corr_data,
    output wire                        locked,
    output wire [                31:0] status,
    output wire [                31:0] phase,
    output wire [                31:0] rate,
    output wire [                31:0] error
);

  localparam TW = `ISL_TIME_W;
  localparam EW = 48;
  localparam INC_W = `ISL_INC_W;
  localparam signed [EW-1:0] REACQ = `ISL_SRV_REACQ;

  // States
  localparam [1:0] ST_DOWN = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_TRACK = 2'd2;

  // =========================================================================
  // Sample detection on both clock edges
  // =========================================================================
  wire clk_inv;
  wire mark_rise_sync;
  wire mark_fall_sync;
  reg  mark_fall_reg;
  reg  mark_seen_reg;
  reg  up_reg;
  wire detect;
  wire fall_first;

  // The falling-edge chain runs on the inverted core clock.
  isl_clock_inv u_clock_inv (
      .clk_in (clk),
      .clk_out(clk_inv)
  );

  isl_sync2 #(
      .WIDTH(1)
  ) u_mark_rise_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (srv_mark),
      .q    (mark_rise_sync)
  );

  isl_sync2 #(
      .WIDTH(1)
  ) u_mark_fall_sync (
      .clk  (clk_inv),
      .rst_n(rst_n),
      .d    (srv_mark),
      .q    (mark_fall_sync)
  );

  // The falling-edge chain shows a new mark in the same cycle as the rising
  // chain exactly when the falling edge half a cycle before caught it first.
  assign detect     = up_reg && (mark_rise_sync != mark_seen_reg);
  assign fall_first = (mark_fall_reg == mark_rise_sync);

  reg [TW-1:0] core_time_d1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_fall_reg    <= 1'b0;
      mark_seen_reg    <= 1'b0;
      up_reg           <= 1'b0;
      core_time_d1_reg <= {TW{1'b0}};
    end else begin
      mark_fall_reg    <= mark_fall_sync;
      mark_seen_reg    <= mark_rise_sync;
      up_reg           <= port_up;
      core_time_d1_reg <= core_time;
    end
  end

  // =========================================================================
  // Error, stamp minus core time of the capturing edge
  // =========================================================================
  wire [23:0] half;
  wire [23:0] quarter;

  assign half    = {1'b0, core_inc[39:17]};
  assign quarter = {2'b00, core_inc[39:18]};

  reg  [   4:0] pipe_reg;
  reg  [  39:0] stamp_high_reg;
  reg  [  39:0] time_high_reg;
  reg           fall_first_reg;
  reg  [  39:0] error_low_reg;
  reg  [   1:0] error_carry_reg;
  reg  [TW-1:0] error_reg;
  reg           edge_type_reg;

  wire [  41:0] error_low_sum;

  // The falling edge is half a cycle earlier, so it adds half an increment.
  assign error_low_sum = {2'b00, srv_stamp[39:0]} + {2'b00, ~core_time_d1_reg[39:0]}
                         + {18'd0, (fall_first ? half : 24'd0)} + 42'd1;

  always @(posedge clk) begin
    if (detect) begin
      stamp_high_reg  <= srv_stamp[79:40];
      time_high_reg   <= core_time_d1_reg[79:40];
      fall_first_reg  <= fall_first;
      error_low_reg   <= error_low_sum[39:0];
      error_carry_reg <= error_low_sum[41:40];
    end
    if (pipe_reg[0]) begin
      error_reg     <= {stamp_high_reg + ~time_high_reg + {38'd0, error_carry_reg}, error_low_reg};
      edge_type_reg <= fall_first_reg;
    end
  end

  // =========================================================================
  // Decision, one wide add per step
  // =========================================================================
  reg  [   1:0] state_reg;
  reg  [  15:0] samples_reg;
  reg  [  15:0] since_flip_reg;
  reg  [   7:0] flips_reg;
  reg           acquired_reg;
  reg           locked_reg;
  reg           rate_valid_reg;
  reg  [EW-1:0] prev_error_reg;
  reg           prev_type_reg;
  reg           prev_valid_reg;
  reg  [EW-1:0] target_reg;

  reg  [  EW:0] estimate_low_reg;
  reg  [TW-1:0] estimate_reg;
  reg  [EW-1:0] pair_sum_reg;
  reg           rising_reg;
  reg           flip_reg;
  reg           overflow_reg;
  reg  [EW-1:0] phase_reg;
  reg  [EW-1:0] delta_reg;
  reg  [EW-1:0] drift_reg;
  reg  [TW-1:0] corr_delta_reg;
  reg           coarse_reg;
  reg           first_flip_reg;
  reg           rate_flip_reg;
  reg  [EW-1:0] last_phase_reg;

  wire [EW-1:0] error_small;
  wire [EW-1:0] estimate_small;
  wire          overflow;
  wire          far;
  wire [EW-1:0] phase_next;
  wire [EW-1:0] quarter_ext;
  wire [EW-1:0] flip_target;
  wire          sample_step0;
  wire          sample_step1;
  wire          sample_step2;
  wire          sample_step3;

  assign sample_step0 = pipe_reg[1];
  assign sample_step1 = pipe_reg[2];
  assign sample_step2 = pipe_reg[3];
  assign sample_step3 = pipe_reg[4];

  assign error_small = error_reg[EW-1:0];
  assign estimate_small = estimate_low_reg[EW-1:0];
  assign overflow = !((&error_reg[TW-1:EW-1]) || !(|error_reg[TW-1:EW-1]));
  assign far = overflow_reg || ($signed(
      estimate_small
  ) > REACQ) || ($signed(
      estimate_small
  ) < -REACQ);
  assign quarter_ext = {24'd0, quarter};
  assign phase_next = pair_sum_reg + {24'd0, half};

  // The first flip leaves the phase a quarter period behind the way it
  // drifts, which halves the worst error until the rate is known.
  assign flip_target = rising_reg ? (~quarter_ext + 1'b1) : quarter_ext;

  // The estimate is read as SRV_ERROR, so it is reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      estimate_low_reg <= {(EW + 1) {1'b0}};
    end else if (sample_step0) begin
      estimate_low_reg <= {1'b0, error_small} + {25'd0, quarter};
    end
  end

  // Pair sum in halves, the upper one formed for both carries, so the add
  // is no longer than 24 bits and a select
  localparam HW = EW / 2;

  wire [  HW:0] pair_low = {1'b0, error_small[HW-1:0]} + {1'b0, prev_error_reg[HW-1:0]};
  wire [HW-1:0] pair_high = error_small[EW-1:HW] + prev_error_reg[EW-1:HW];
  wire [HW-1:0] pair_high_carry = error_small[EW-1:HW] + prev_error_reg[EW-1:HW] + 1'b1;

  always @(posedge clk) begin
    if (sample_step0) begin
      pair_sum_reg <= {pair_low[HW] ? pair_high_carry : pair_high, pair_low[HW-1:0]};
      rising_reg   <= $signed(error_small) > $signed(prev_error_reg);
      flip_reg     <= prev_valid_reg && (edge_type_reg != prev_type_reg);
      overflow_reg <= overflow;
    end
    if (sample_step1) begin
      estimate_reg <= {
        error_reg[TW-1:EW] + {31'd0, estimate_low_reg[EW]}, estimate_low_reg[EW-1:0]
      };
      phase_reg <= {phase_next[EW-1], phase_next[EW-1:1]};
    end
    if (sample_step2) begin
      delta_reg      <= (first_flip_reg ? flip_target : {EW{1'b0}}) - phase_reg;
      drift_reg      <= phase_reg - target_reg;
      // One's complement stands in for the negation, and the extra
      // 2^-16 ns is far below the servo's resolution.
      corr_delta_reg <= ~estimate_reg;
    end
  end

  // =========================================================================
  // Rate measurement between flips
  // =========================================================================
  localparam DIV_N_W = 48;
  localparam DIV_D_W = 16;

  reg                div_sign_reg;
  reg                div_start_reg;
  reg  [DIV_N_W-1:0] div_dividend_reg;
  reg  [DIV_D_W-1:0] div_divisor_reg;
  reg  [       31:0] rate_trim_reg;
  wire               div_done;
  wire [DIV_N_W-1:0] div_quotient;
  wire [DIV_D_W-1:0] div_remainder;
  wire               div_busy;
  wire [       35:0] drift_abs;
  wire [       23:0] trim_step;
  wire               drift_small;

  assign drift_abs   = drift_reg[EW-1] ? (~drift_reg[35:0] + 1'b1) : drift_reg[35:0];
  assign drift_small = (&drift_reg[EW-1:35]) || !(|drift_reg[EW-1:35]);
  assign trim_step   = (|div_quotient[DIV_N_W-1:24]) ? 24'hFFFFFF : div_quotient[23:0];

  // The trim per receive cycle is the drift over the cycles between two
  // flips: drift * 2^16 / (n * 2^5) in units of 2^-32 ns.
  isl_seq_div #(
      .N_W(DIV_N_W),
      .D_W(DIV_D_W)
  ) u_rate_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start_reg),
      .dividend (div_dividend_reg),
      .divisor  (div_divisor_reg),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // =========================================================================
  // Servo state and corrections
  // =========================================================================
  reg                        toggle_reg;
  reg  [`ISL_SRV_CORR_W-1:0] corr_reg;
  reg  [          INC_W-1:0] port_inc_reg;
  wire                       up_now;
  wire                       flip_now;

  assign up_now   = up_reg && port_up;
  assign flip_now = first_flip_reg || rate_flip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_inc_reg <= {INC_W{1'b0}};
    end else begin
      port_inc_reg <= core_inc + {{(INC_W - 32) {rate_trim_reg[31]}}, rate_trim_reg};
    end
  end

  always @(posedge clk) begin
    if (sample_step3) begin
      div_dividend_reg <= {1'b0, drift_abs, 11'd0};
      div_divisor_reg  <= since_flip_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_reg       <= 5'd0;
      state_reg      <= ST_DOWN;
      samples_reg    <= 16'd0;
      since_flip_reg <= 16'd0;
      flips_reg      <= 8'd0;
      acquired_reg   <= 1'b0;
      locked_reg     <= 1'b0;
      rate_valid_reg <= 1'b0;
      prev_error_reg <= {EW{1'b0}};
      prev_type_reg  <= 1'b0;
      prev_valid_reg <= 1'b0;
      target_reg     <= {EW{1'b0}};
      coarse_reg     <= 1'b0;
      first_flip_reg <= 1'b0;
      rate_flip_reg  <= 1'b0;
      last_phase_reg <= {EW{1'b0}};
      div_sign_reg   <= 1'b0;
      div_start_reg  <= 1'b0;
      rate_trim_reg  <= 32'd0;
      toggle_reg     <= 1'b0;
      corr_reg       <= {`ISL_SRV_CORR_W{1'b0}};
    end else begin
      pipe_reg      <= {pipe_reg[3:0], detect};
      div_start_reg <= 1'b0;

      // Classify the sample. Jitter can make the catching edge chatter for a
      // few samples around a flip, so a flip soon after the last one is
      // ignored.
      if (sample_step1) begin
        coarse_reg     <= (state_reg == ST_WAIT && samples_reg != 16'd0)
                                || (state_reg == ST_TRACK && far);
        first_flip_reg <= (state_reg == ST_TRACK) && !far && flip_reg && (flips_reg == 8'd0);
        rate_flip_reg <= (state_reg == ST_TRACK) && !far && flip_reg && (flips_reg != 8'd0)
                         && (since_flip_reg >= `ISL_SRV_FLIP_GAP);
      end

      // Act on it and send the correction. The word reaches the port about
      // 15 cycles after its sample, before the next one 32 cycles later, so
      // the next sample is the first to show it.
      if (sample_step3) begin
        samples_reg    <= (samples_reg == 16'hFFFF) ? samples_reg : samples_reg + 1'b1;
        since_flip_reg <= (since_flip_reg == 16'hFFFF) ? since_flip_reg
                                                               : since_flip_reg + 1'b1;
        prev_type_reg  <= edge_type_reg;
        prev_valid_reg <= 1'b1;
        prev_error_reg <= error_small;

        if (coarse_reg) begin
          state_reg      <= ST_TRACK;
          samples_reg    <= 16'd0;
          since_flip_reg <= 16'd0;
          flips_reg      <= 8'd0;
          acquired_reg   <= 1'b1;
          locked_reg     <= 1'b0;
          rate_valid_reg <= 1'b0;
          rate_trim_reg  <= 32'd0;
          target_reg     <= {EW{1'b0}};
          prev_error_reg <= error_small + corr_delta_reg[EW-1:0];
          corr_reg       <= {corr_delta_reg, 6'd0, 1'b0, 1'b1, core_inc};
          toggle_reg     <= !toggle_reg;
        end else if (state_reg == ST_TRACK) begin
          if (flip_now) begin
            flips_reg      <= (flips_reg == 8'hFF) ? flips_reg : flips_reg + 1'b1;
            since_flip_reg <= 16'd0;
            last_phase_reg <= phase_reg;
            prev_error_reg <= error_small + delta_reg;
            target_reg     <= first_flip_reg ? flip_target : {EW{1'b0}};
          end
          if (rate_flip_reg) begin
            locked_reg    <= 1'b1;
            div_sign_reg  <= drift_reg[EW-1];
            div_start_reg <= drift_small && (since_flip_reg != 16'hFFFF) && !div_busy;
          end
          if (samples_reg == `ISL_SRV_LOCK_WAIT) begin
            locked_reg <= 1'b1;
          end
          corr_reg <= {
            {(TW - EW) {flip_now && delta_reg[EW-1]}},
            (flip_now ? delta_reg : {EW{1'b0}}),
            6'd0,
            locked_reg,
            1'b1,
            port_inc_reg
          };
          toggle_reg <= !toggle_reg;
        end
      end

      // Rate update
      if (div_done) begin
        rate_valid_reg <= 1'b1;
        rate_trim_reg  <= div_sign_reg ? (rate_trim_reg + {8'd0, trim_step})
                                               : (rate_trim_reg - {8'd0, trim_step});
      end

      // A port in reset restarts its servo
      if (!up_now) begin
        pipe_reg       <= 5'd0;
        state_reg      <= ST_DOWN;
        samples_reg    <= 16'd0;
        flips_reg      <= 8'd0;
        acquired_reg   <= 1'b0;
        locked_reg     <= 1'b0;
        rate_valid_reg <= 1'b0;
        rate_trim_reg  <= 32'd0;
        prev_valid_reg <= 1'b0;
        toggle_reg     <= 1'b0;
      end else if (state_reg == ST_DOWN) begin
        state_reg <= ST_WAIT;
      end
    end
  end

  // Status
  function [31:0] saturate;
    input [EW-1:0] value;
    begin
      if (!value[EW-1] && (|value[EW-2:31])) begin
        saturate = 32'h7FFFFFFF;
      end else if (value[EW-1] && !(&value[EW-2:31])) begin
        saturate = 32'h80000000;
      end else begin
        saturate = value[31:0];
      end
    end
  endfunction

  wire unused_bits = ^div_remainder;

  assign srv_corr_toggle = toggle_reg;
  assign srv_corr_data   = corr_reg;
  assign locked          = locked_reg;
  assign status          = {16'd0, flips_reg, 5'd0, rate_valid_reg, acquired_reg, locked_reg};
  assign phase           = saturate(last_phase_reg);
  assign rate            = rate_trim_reg;
  assign error           = saturate(estimate_small);

endmodule
