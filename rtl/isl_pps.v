// =============================================================================
// isl_pps.v : 1PPS output generator and input capture
// =============================================================================

`include "isl_defs.vh"
`include "isl_time_base.vh"

module isl_pps (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`ISL_TIME_W-1:0] core_time,
    input  wire [  `ISL_NS_W-1:0] time_ahead,
    input  wire [           23:0] increment,
    input  wire [  `ISL_NS_W-1:0] offset,
    input  wire                   out_enable,
    input  wire                   in_enable,
    input  wire [           29:0] pps_offset,
    input  wire [           29:0] pps_width,
    input  wire                   resync,
    input  wire                   step_resync,
    input  wire [  `ISL_NS_W-1:0] step_mono,
    input  wire                   pps_in,
    output wire                   pps_out,
    output wire                   sync_busy,
    output wire                   capture_valid,
    output wire [`ISL_TIME_W-1:0] capture_time,
    output wire [  `ISL_NS_W-1:0] capture_offset
);

  localparam W = `ISL_NS_W;
  localparam TW = `ISL_TIME_W;
  localparam [29:0] SECOND = `ISL_NS_PER_SEC;

  // Sync steps
  localparam [2:0] SY_IDLE = 3'd0;
  localparam [2:0] SY_LOW = 3'd1;
  localparam [2:0] SY_HIGH = 3'd2;
  localparam [2:0] SY_DIVIDE = 3'd3;
  localparam [2:0] SY_WAIT = 3'd4;
  localparam [2:0] SY_TLOW = 3'd5;
  localparam [2:0] SY_THIGH = 3'd6;

  // =========================================================================
  // Next second from the current time
  // =========================================================================
  reg  [  2:0] sync_state_reg;
  reg  [W-1:0] now_reg;
  reg  [W-1:0] shifted_reg;
  reg  [  1:0] shift_carry_reg;
  reg  [ 29:0] wait_reg;
  reg  [ 32:0] target_low_reg;
  reg          out_enable_d1_reg;
  wire         sync_start;
  wire         div_done;
  wire         div_busy;
  wire [W-1:0] div_quotient;
  wire [ 29:0] div_remainder;
  wire [ 33:0] shift_low_sum;

  assign sync_start = resync || step_resync || (out_enable && !out_enable_d1_reg);

  // Linear time plus one second minus the phase, so the remainder is the
  // time since the last pulse instant and never negative.
  assign shift_low_sum = {2'b00, now_reg[31:0]} + {2'b00, offset[31:0]}
                         + {4'd0, SECOND - pps_offset};

  isl_seq_div #(
      .N_W(W),
      .D_W(30)
  ) u_second_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (sync_state_reg == SY_DIVIDE),
      .dividend (shifted_reg),
      .divisor  (SECOND),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // =========================================================================
  // Rise and fall instants, in monotonic ns
  // =========================================================================
  reg [W-1:0] rise_target_reg;
  reg [W-1:0] fall_target_reg;
  reg [  1:0] rise_valid_reg;
  reg [  1:0] fall_valid_reg;
  reg         pps_out_reg;
  reg [  1:0] advance_reg;
  reg [ 32:0] rise_low_reg;
  reg [ 32:0] fall_low_reg;

  // The compare runs on the time two cycles ahead, and its second half
  // judges the value core_time takes at the next edge.
  reg         rise_high_gt_reg;
  reg         rise_high_eq_reg;
  reg         rise_low_ge_reg;
  reg         fall_high_gt_reg;
  reg         fall_high_eq_reg;
  reg         fall_low_ge_reg;

  always @(posedge clk) begin
    rise_high_gt_reg <= time_ahead[63:32] > rise_target_reg[63:32];
    rise_high_eq_reg <= time_ahead[63:32] == rise_target_reg[63:32];
    rise_low_ge_reg  <= time_ahead[31:0] >= rise_target_reg[31:0];
    fall_high_gt_reg <= time_ahead[63:32] > fall_target_reg[63:32];
    fall_high_eq_reg <= time_ahead[63:32] == fall_target_reg[63:32];
    fall_low_ge_reg  <= time_ahead[31:0] >= fall_target_reg[31:0];
  end

  wire rise_now;
  wire fall_now;

  assign rise_now = out_enable && !pps_out_reg && rise_valid_reg[1]
                    && (rise_high_gt_reg || (rise_high_eq_reg && rise_low_ge_reg));
  assign fall_now = pps_out_reg && fall_valid_reg[1]
                    && (fall_high_gt_reg || (fall_high_eq_reg && fall_low_ge_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_state_reg    <= SY_IDLE;
      out_enable_d1_reg <= 1'b0;
      rise_valid_reg    <= 2'd0;
      fall_valid_reg    <= 2'd0;
      pps_out_reg       <= 1'b0;
      advance_reg       <= 2'd0;
      rise_target_reg   <= {W{1'b0}};
      fall_target_reg   <= {W{1'b0}};
    end else begin
      out_enable_d1_reg <= out_enable;

      // Search
      case (sync_state_reg)
        SY_LOW: begin
          shifted_reg[31:0] <= shift_low_sum[31:0];
          shift_carry_reg   <= shift_low_sum[33:32];
          sync_state_reg    <= SY_HIGH;
        end
        SY_HIGH: begin
          shifted_reg[63:32] <= now_reg[63:32] + offset[63:32] + {30'd0, shift_carry_reg};
          sync_state_reg     <= SY_DIVIDE;
        end
        SY_DIVIDE: begin
          sync_state_reg <= SY_WAIT;
        end
        SY_WAIT: begin
          if (div_done) begin
            wait_reg       <= (div_remainder == 30'd0) ? 30'd0 : SECOND - div_remainder;
            sync_state_reg <= SY_TLOW;
          end
        end
        SY_TLOW: begin
          target_low_reg <= {1'b0, now_reg[31:0]} + {3'd0, wait_reg};
          sync_state_reg <= SY_THIGH;
        end
        SY_THIGH: begin
          rise_target_reg <= {now_reg[63:32] + {31'd0, target_low_reg[32]}, target_low_reg[31:0]};
          rise_valid_reg  <= 2'd1;
          sync_state_reg  <= SY_IDLE;
        end
        default: begin
          sync_state_reg <= SY_IDLE;
        end
      endcase
      // A step searches from its own instant, so a second that starts
      // exactly there is pulsed
      if (sync_start) begin
        now_reg        <= step_resync ? step_mono : core_time[TW-1:16];
        sync_state_reg <= SY_LOW;
        rise_valid_reg <= 2'd0;
      end else if (sync_state_reg != SY_THIGH) begin
        rise_valid_reg <= {rise_valid_reg[0], rise_valid_reg[0]};
      end

      // Pulse
      if (!out_enable) begin
        pps_out_reg    <= 1'b0;
        fall_valid_reg <= 2'd0;
      end else if (rise_now) begin
        pps_out_reg    <= 1'b1;
        advance_reg    <= 2'd1;
        fall_valid_reg <= 2'd0;
      end else if (fall_now) begin
        pps_out_reg <= 1'b0;
      end

      // Next fall and rise, one 32-bit half per cycle
      if (advance_reg == 2'd1) begin
        rise_low_reg   <= {1'b0, rise_target_reg[31:0]} + {3'd0, SECOND};
        fall_low_reg   <= {1'b0, rise_target_reg[31:0]} + {3'd0, pps_width};
        advance_reg    <= 2'd2;
        rise_valid_reg <= 2'd0;
      end else if (advance_reg == 2'd2) begin
        fall_target_reg <= {rise_target_reg[63:32] + {31'd0, fall_low_reg[32]}, fall_low_reg[31:0]};
        fall_valid_reg <= 2'd1;
        advance_reg <= 2'd0;
        if (!sync_start && sync_state_reg == SY_IDLE) begin
          rise_target_reg <= {
            rise_target_reg[63:32] + {31'd0, rise_low_reg[32]}, rise_low_reg[31:0]
          };
          rise_valid_reg <= 2'd1;
        end
      end else if (!(rise_now && out_enable)) begin
        fall_valid_reg <= {fall_valid_reg[0], fall_valid_reg[0]};
      end
    end
  end

  // The quotient is not needed, only the remainder
  wire unused_bits = ^{div_busy, div_quotient};

  assign pps_out   = pps_out_reg;
  assign sync_busy = (sync_state_reg != SY_IDLE);

  // =========================================================================
  // Input capture
  // =========================================================================
  // The rising edge fell in the cycle before the first flop caught it, so
  // the capture is core_time minus one and a half increments, within half
  // an increment.
  wire          in_sync;
  reg           in_d1_reg;
  reg           capture_step_reg;
  reg           capture_valid_reg;
  reg  [TW-1:0] capture_time_reg;
  reg  [ W-1:0] capture_offset_reg;
  reg  [  40:0] capture_low_reg;
  reg  [  39:0] capture_high_reg;
  wire [  24:0] latency;

  assign latency = {1'b0, increment} + {2'b00, increment[23:1]};

  isl_sync2 #(
      .WIDTH(1)
  ) u_pps_in_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pps_in),
      .q    (in_sync)
  );

  // The capture is reset, since software may read it before the first edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_d1_reg          <= 1'b0;
      capture_step_reg   <= 1'b0;
      capture_valid_reg  <= 1'b0;
      capture_high_reg   <= 40'd0;
      capture_offset_reg <= {W{1'b0}};
      capture_low_reg    <= 41'd0;
      capture_time_reg   <= {TW{1'b0}};
    end else begin
      if (in_sync && !in_d1_reg && in_enable) begin
        capture_high_reg   <= core_time[79:40];
        capture_offset_reg <= offset;
        capture_low_reg    <= {1'b0, core_time[39:0]} - {16'd0, latency};
      end
      if (capture_step_reg) begin
        capture_time_reg <= {
          capture_high_reg - {39'd0, capture_low_reg[40]}, capture_low_reg[39:0]
        };
      end
      in_d1_reg         <= in_sync;
      capture_step_reg  <= in_sync && !in_d1_reg && in_enable;
      capture_valid_reg <= capture_step_reg;
    end
  end

  assign capture_valid  = capture_valid_reg;
  assign capture_time   = capture_time_reg;
  assign capture_offset = capture_offset_reg;

endmodule
