// =============================================================================
// isl_port_time.v : per-port time counter, receive half of the servo
// =============================================================================

`include "isl_defs.vh"
`include "isl_time_base.vh"

module isl_port_time (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        core_rst_n,
    output wire [       `ISL_NS_W-1:0] time_ns,
    output wire [     `ISL_FRAC_W-1:0] time_frac,
    output wire                        time_locked,
    output wire                        srv_mark,
    output wire [`ISL_SRV_STAMP_W-1:0] srv_stamp,
    input  wire                        srv_corr_toggle,
    input  wire [ `ISL_SRV_CORR_W-1:0] srv_corr_data
);

  localparam PERIOD_W = `ISL_SRV_PERIOD_LOG2;
  localparam INC_W = `ISL_INC_W;
  localparam CHUNK_W = 32;
  localparam SETTLE = 3'd4;
  localparam [INC_W-1:0] INC_NOMINAL = {`ISL_TB_INC_NS_RESET, `ISL_TB_INC_FRAC_RESET};

  // =========================================================================
  // Correction intake
  // =========================================================================
  wire                       toggle_sync;
  reg                        toggle_seen_reg;
  reg  [                2:0] settle_reg;
  reg                        corr_pending_reg;
  reg  [`ISL_SRV_CORR_W-1:0] corr_reg;
  wire                       corr_arrive;
  wire                       intake_rst_n;

  // A core reset restarts the servo with its toggle low, so the intake
  // clears with it and drops a pending correction. The core reset's copy is
  // low from before the first edge after a stopped clock returns, so a
  // correction sent before that reset is neither taken nor applied.
  assign intake_rst_n = rst_n && core_rst_n;

  isl_sync2 #(
      .WIDTH(1)
  ) u_corr_sync (
      .clk  (clk),
      .rst_n(intake_rst_n),
      .d    (srv_corr_toggle),
      .q    (toggle_sync)
  );

  // Toggles that were in flight across the reset are absorbed while settling.
  assign corr_arrive = core_rst_n && (settle_reg == SETTLE) && (toggle_sync != toggle_seen_reg);

  // Sample schedule
  reg  [PERIOD_W-1:0] phase_reg;
  wire                mark_now;

  assign mark_now = &phase_reg;

  always @(posedge clk) begin
    if (corr_arrive) begin
      corr_reg <= srv_corr_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg <= 3'd0;
      phase_reg  <= {PERIOD_W{1'b0}};
    end else begin
      phase_reg <= phase_reg + 1'b1;

      if (settle_reg != SETTLE) begin
        settle_reg <= settle_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!intake_rst_n) begin
      toggle_seen_reg  <= 1'b0;
      corr_pending_reg <= 1'b0;
    end else begin
      toggle_seen_reg <= toggle_sync;

      if (corr_arrive) begin
        corr_pending_reg <= 1'b1;
      end else if (mark_now) begin
        corr_pending_reg <= 1'b0;
      end
    end
  end

  // =========================================================================
  // Increment and delta, applied at a sample instant
  // =========================================================================
  wire             apply;
  reg  [INC_W-1:0] inc_reg;
  wire [INC_W-1:0] inc_now;
  wire [     79:0] delta;
  reg              locked_reg;

  assign apply   = mark_now && corr_pending_reg && core_rst_n;
  assign inc_now = (apply && corr_reg[`ISL_CORR_LOAD_INC]) ? corr_reg[`ISL_CORR_INC] : inc_reg;
  assign delta   = apply ? corr_reg[`ISL_CORR_DELTA] : 80'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      inc_reg    <= INC_NOMINAL;
      locked_reg <= 1'b0;
    end else begin
      inc_reg <= inc_now;
      if (apply) begin
        locked_reg <= corr_reg[`ISL_CORR_LOCKED];
      end
    end
  end

  // =========================================================================
  // Counter, three skewed 32-bit chunks
  // =========================================================================
  // Each chunk adds its carry one cycle after the chunk below, so no add is
  // wider than 32 bits. The aligned time is rebuilt from delayed copies.
  reg  [CHUNK_W-1:0] frac_reg;
  reg  [       15:0] frac_d1_reg;
  reg  [       15:0] frac_d2_reg;
  reg  [        1:0] carry0_reg;
  reg  [CHUNK_W-1:0] low_reg;
  reg  [CHUNK_W-1:0] low_d1_reg;
  reg  [        1:0] carry1_reg;
  reg  [CHUNK_W-1:0] high_reg;

  reg  [        7:0] inc_ns_d1_reg;
  reg  [CHUNK_W-1:0] delta_low_d1_reg;
  reg  [CHUNK_W-1:0] delta_high_d1_reg;
  reg  [CHUNK_W-1:0] delta_high_d2_reg;

  wire [CHUNK_W+1:0] frac_sum;
  wire [CHUNK_W+1:0] low_sum;
  wire [CHUNK_W-1:0] high_sum;

  assign frac_sum = {2'b00, frac_reg} + {2'b00, inc_now[31:0]} + {2'b00, delta[15:0], 16'd0};
  assign low_sum  = {2'b00, low_reg} + {26'd0, inc_ns_d1_reg} + {2'b00, delta_low_d1_reg}
                    + {32'd0, carry0_reg};
  assign high_sum = high_reg + delta_high_d2_reg + {30'd0, carry1_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      frac_reg          <= {CHUNK_W{1'b0}};
      frac_d1_reg       <= 16'd0;
      frac_d2_reg       <= 16'd0;
      carry0_reg        <= 2'd0;
      low_reg           <= {CHUNK_W{1'b0}};
      low_d1_reg        <= {CHUNK_W{1'b0}};
      carry1_reg        <= 2'd0;
      high_reg          <= {CHUNK_W{1'b0}};
      inc_ns_d1_reg     <= 8'd0;
      delta_low_d1_reg  <= {CHUNK_W{1'b0}};
      delta_high_d1_reg <= {CHUNK_W{1'b0}};
      delta_high_d2_reg <= {CHUNK_W{1'b0}};
    end else begin
      frac_reg          <= frac_sum[CHUNK_W-1:0];
      carry0_reg        <= frac_sum[CHUNK_W+1:CHUNK_W];
      frac_d1_reg       <= frac_reg[31:16];
      frac_d2_reg       <= frac_d1_reg;
      inc_ns_d1_reg     <= inc_now[39:32];
      delta_low_d1_reg  <= delta[47:16];
      delta_high_d1_reg <= delta[79:48];

      low_reg           <= low_sum[CHUNK_W-1:0];
      carry1_reg        <= low_sum[CHUNK_W+1:CHUNK_W];
      low_d1_reg        <= low_reg;
      delta_high_d2_reg <= delta_high_d1_reg;

      high_reg          <= high_sum;
    end
  end

  // =========================================================================
  // Sample stamp
  // =========================================================================
  reg                        mark_d1_reg;
  reg                        mark_d2_reg;
  reg                        mark_reg;
  reg [`ISL_SRV_STAMP_W-1:0] stamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_d1_reg <= 1'b0;
      mark_d2_reg <= 1'b0;
      mark_reg    <= 1'b0;
      stamp_reg   <= {`ISL_SRV_STAMP_W{1'b0}};
    end else begin
      mark_d1_reg <= mark_now;
      mark_d2_reg <= mark_d1_reg;
      if (mark_d2_reg) begin
        mark_reg  <= !mark_reg;
        stamp_reg <= {high_sum, low_reg, frac_d1_reg};
      end
    end
  end

  // Reserved bits of the correction word
  wire unused_bits = ^corr_reg[47:42];

  assign time_ns     = {high_reg, low_d1_reg};
  assign time_frac   = frac_d2_reg;
  assign time_locked = locked_reg;
  assign srv_mark    = mark_reg;
  assign srv_stamp   = stamp_reg;

endmodule
