// =============================================================================
// isl_time_base.v : core time base, steps, scheduling and servos
// =============================================================================

`include "isl_defs.vh"
`include "isl_time_base.vh"

module isl_time_base (
    input wire clk,
    input wire rst_n,

    // Register bus
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Time
    output wire [`ISL_TIME_W-1:0] core_time,
    output wire [`ISL_TIME_W-1:0] core_time_next,
    input  wire                   pps_in,
    output wire                   pps_out,

    // Port servos
    input  wire [                 `ISL_PORTS-1:0] port_up,
    input  wire [                 `ISL_PORTS-1:0] srv_mark,
    input  wire [`ISL_PORTS*`ISL_SRV_STAMP_W-1:0] srv_stamp,
    output wire [                 `ISL_PORTS-1:0] srv_corr_toggle,
    output wire [ `ISL_PORTS*`ISL_SRV_CORR_W-1:0] srv_corr_data,
    output wire [                 `ISL_PORTS-1:0] port_locked,

    // Scheduled actions
    input  wire                    sched_valid,
    input  wire                    sched_now,
    input  wire [  `ISL_SEC_W-1:0] sched_sec,
    input  wire [`ISL_PTPNS_W-1:0] sched_ns,
    output wire                    act_valid,
    output wire [ `ISL_TIME_W-1:0] act_key,

    // Step hand-over
    output wire                    step_pending,
    output wire [ `ISL_TIME_W-1:0] step_time,
    output wire [`ISL_EPOCH_W-1:0] step_epoch,
    output wire [ `ISL_TIME_W-1:0] step_offset,
    input  wire                    step_ack,

    output wire irq
);

  localparam P = `ISL_PORTS;
  localparam W = `ISL_NS_W;
  localparam TW = `ISL_TIME_W;
  localparam EPW = `ISL_EPOCH_W;
  localparam INC_W = `ISL_INC_W;
  localparam [29:0] SECOND = `ISL_NS_PER_SEC;

  // =========================================================================
  // Register bus intake
  // =========================================================================
  reg         ack_reg;
  reg  [31:0] rdata_reg;
  reg         read_wait_reg;
  wire        in_window;
  wire [11:0] offset_addr;
  wire        accept;
  wire        write_now;
  wire        read_now;

  assign in_window   = ((rb_addr & `ISL_TB_WIN_MASK) == `ISL_TB_BASE);
  assign offset_addr = {rb_addr[11:2], 2'b00};
  assign accept      = rb_valid && !ack_reg && !read_wait_reg;
  assign write_now   = accept && rb_write && in_window;
  assign read_now    = accept && !rb_write;

  // =========================================================================
  // Configuration registers
  // =========================================================================
  reg  [ 2:0] ctrl_reg;
  reg  [29:0] set_ns_reg;
  reg  [47:0] set_sec_reg;
  reg  [31:0] inc_frac_reg;
  reg  [ 7:0] inc_ns_reg;
  reg  [29:0] step_ns_reg;
  reg  [47:0] step_sec_reg;
  reg  [63:0] step_delta_reg;
  reg  [31:0] slew_delta_reg;
  reg  [31:0] slew_cycles_reg;
  reg  [29:0] pps_offset_reg;
  reg  [29:0] pps_width_reg;
  reg         inc_load_reg;

  wire        cmd_write;
  wire        status_write;
  wire        phase_write;
  wire        cmd_set;
  wire        cmd_step;
  wire        cmd_slew;
  wire        cmd_slew_stop;

  assign cmd_write = write_now && (offset_addr == `ISL_TB_COMMAND);
  assign status_write = write_now && (offset_addr == `ISL_TB_STATUS);
  assign phase_write = write_now && (offset_addr == `ISL_TB_PPS_OFFSET);
  assign cmd_set = cmd_write && rb_wdata[`ISL_TB_CMD_SET];
  assign cmd_step = cmd_write && rb_wdata[`ISL_TB_CMD_STEP] && !rb_wdata[`ISL_TB_CMD_SET];
  assign cmd_slew = cmd_write && rb_wdata[`ISL_TB_CMD_SLEW] && !rb_wdata[`ISL_TB_CMD_SET];
  assign cmd_slew_stop = cmd_write && rb_wdata[`ISL_TB_CMD_SLEW_STOP] && !rb_wdata[`ISL_TB_CMD_SET];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg        <= 3'd0;
      set_ns_reg      <= 30'd0;
      set_sec_reg     <= 48'd0;
      inc_frac_reg    <= `ISL_TB_INC_FRAC_RESET;
      inc_ns_reg      <= `ISL_TB_INC_NS_RESET;
      step_ns_reg     <= 30'd0;
      step_sec_reg    <= 48'd0;
      step_delta_reg  <= 64'd0;
      slew_delta_reg  <= 32'd0;
      slew_cycles_reg <= 32'd0;
      pps_offset_reg  <= 30'd0;
      pps_width_reg   <= `ISL_TB_PPS_WIDTH_RESET;
      inc_load_reg    <= 1'b0;
    end else begin
      inc_load_reg <= write_now && (offset_addr == `ISL_TB_INC_NS);
      if (write_now) begin
        case (offset_addr)
          `ISL_TB_CTRL: ctrl_reg <= rb_wdata[2:0];
          `ISL_TB_SET_NS: set_ns_reg <= rb_wdata[29:0];
          `ISL_TB_SET_SEC_LO: set_sec_reg[31:0] <= rb_wdata;
          `ISL_TB_SET_SEC_HI: set_sec_reg[47:32] <= rb_wdata[15:0];
          `ISL_TB_INC_FRAC: inc_frac_reg <= rb_wdata;
          `ISL_TB_INC_NS: inc_ns_reg <= rb_wdata[7:0];
          `ISL_TB_STEP_NS: step_ns_reg <= rb_wdata[29:0];
          `ISL_TB_STEP_SEC_LO: step_sec_reg[31:0] <= rb_wdata;
          `ISL_TB_STEP_SEC_HI: step_sec_reg[47:32] <= rb_wdata[15:0];
          `ISL_TB_STEP_OFFSET_LO: step_delta_reg[31:0] <= rb_wdata;
          `ISL_TB_STEP_OFFSET_HI: step_delta_reg[63:32] <= rb_wdata;
          `ISL_TB_SLEW_DELTA: slew_delta_reg <= rb_wdata;
          `ISL_TB_SLEW_CYCLES: slew_cycles_reg <= rb_wdata;
          `ISL_TB_PPS_OFFSET: pps_offset_reg <= rb_wdata[29:0];
          `ISL_TB_PPS_WIDTH: pps_width_reg <= rb_wdata[29:0];
          default: begin
          end
        endcase
      end
    end
  end

  // =========================================================================
  // Increment and slew
  // =========================================================================
  reg  [INC_W-1:0] inc_reg;
  reg  [INC_W-1:0] inc_slewed_reg;
  reg  [INC_W-1:0] inc_eff_reg;
  reg  [     31:0] slew_remain_reg;
  wire [  INC_W:0] slewed_sum;

  assign slewed_sum = {1'b0, inc_reg} + {{(INC_W - 31) {slew_delta_reg[31]}}, slew_delta_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      inc_reg         <= {`ISL_TB_INC_NS_RESET, `ISL_TB_INC_FRAC_RESET};
      inc_slewed_reg  <= {`ISL_TB_INC_NS_RESET, `ISL_TB_INC_FRAC_RESET};
      inc_eff_reg     <= {`ISL_TB_INC_NS_RESET, `ISL_TB_INC_FRAC_RESET};
      slew_remain_reg <= 32'd0;
    end else begin
      if (inc_load_reg) begin
        inc_reg <= {inc_ns_reg, inc_frac_reg};
      end

      // A sum below zero would run time backwards, so it stops instead.
      inc_slewed_reg <= slewed_sum[INC_W] ? {INC_W{1'b0}} : slewed_sum[INC_W-1:0];
      inc_eff_reg    <= (slew_remain_reg != 32'd0) ? inc_slewed_reg : inc_reg;

      if (cmd_slew) begin
        slew_remain_reg <= slew_cycles_reg;
      end else if (cmd_slew_stop) begin
        slew_remain_reg <= 32'd0;
      end else if (slew_remain_reg != 32'd0) begin
        slew_remain_reg <= slew_remain_reg - 1'b1;
      end
    end
  end

  // =========================================================================
  // Monotonic counter, three skewed 32-bit chunks
  // =========================================================================
  reg  [  31:0] frac_reg;
  reg  [  15:0] frac_d1_reg;
  reg  [  15:0] frac_d2_reg;
  reg           carry0_reg;
  reg  [   7:0] inc_ns_d1_reg;
  reg  [  31:0] low_reg;
  reg  [  31:0] low_d1_reg;
  reg           carry1_reg;
  reg  [  31:0] high_reg;
  reg  [TW-1:0] ahead_d1_reg;
  reg  [TW-1:0] core_time_reg;
  wire [  32:0] frac_sum;
  wire [  32:0] low_sum;
  wire [TW-1:0] time_ahead;

  assign frac_sum   = {1'b0, frac_reg} + {1'b0, inc_eff_reg[31:0]};
  assign low_sum    = {1'b0, low_reg} + {25'd0, inc_ns_d1_reg} + {32'd0, carry0_reg};
  assign time_ahead = {high_reg, low_d1_reg, frac_d2_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      frac_reg      <= 32'd0;
      frac_d1_reg   <= 16'd0;
      frac_d2_reg   <= 16'd0;
      carry0_reg    <= 1'b0;
      inc_ns_d1_reg <= 8'd0;
      low_reg       <= 32'd0;
      low_d1_reg    <= 32'd0;
      carry1_reg    <= 1'b0;
      high_reg      <= 32'd0;
      ahead_d1_reg  <= {TW{1'b0}};
      core_time_reg <= {TW{1'b0}};
    end else begin
      frac_reg      <= frac_sum[31:0];
      carry0_reg    <= frac_sum[32];
      frac_d1_reg   <= frac_reg[31:16];
      frac_d2_reg   <= frac_d1_reg;
      inc_ns_d1_reg <= inc_eff_reg[39:32];
      low_reg       <= low_sum[31:0];
      carry1_reg    <= low_sum[32];
      low_d1_reg    <= low_reg;
      high_reg      <= high_reg + {31'd0, carry1_reg};
      ahead_d1_reg  <= time_ahead;
      core_time_reg <= ahead_d1_reg;
    end
  end

  wire [W-1:0] now_ns;

  assign now_ns         = core_time_reg[TW-1:16];
  assign core_time      = core_time_reg;
  assign core_time_next = ahead_d1_reg;

  // =========================================================================
  // Steps and scheduled actions
  // =========================================================================
  wire [  W-1:0] offset_now;
  wire [EPW-1:0] epoch_now;
  wire           step_busy;
  wire           step_fire;
  wire           refused;

  isl_time_step u_step (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_set      (cmd_set),
      .cmd_step     (cmd_step),
      .refused_clear(status_write && rb_wdata[`ISL_TB_ST_REFUSED]),
      .set_sec      (set_sec_reg),
      .set_ns       (set_ns_reg),
      .step_sec     (step_sec_reg),
      .step_ns      (step_ns_reg),
      .step_delta   (step_delta_reg),
      .core_time    (core_time_reg),
      .time_ahead   (time_ahead[TW-1:16]),
      .offset       (offset_now),
      .epoch        (epoch_now),
      .step_busy    (step_busy),
      .step_fire    (step_fire),
      .refused      (refused),
      .sched_valid  (sched_valid),
      .sched_now    (sched_now),
      .sched_sec    (sched_sec),
      .sched_ns     (sched_ns),
      .act_valid    (act_valid),
      .act_key      (act_key),
      .step_pending (step_pending),
      .step_time    (step_time),
      .step_epoch   (step_epoch),
      .step_offset  (step_offset),
      .step_ack     (step_ack)
  );

  // =========================================================================
  // 1PPS
  // =========================================================================
  wire          pps_sync_busy;
  wire          capture_valid;
  wire [TW-1:0] capture_time;
  wire [ W-1:0] capture_offset;
  reg           pps_flag_reg;
  reg  [  15:0] pps_count_reg;

  isl_pps u_pps (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time_reg),
      .time_ahead    (time_ahead[TW-1:16]),
      .increment     (inc_eff_reg[39:16]),
      .offset        (offset_now),
      .out_enable    (ctrl_reg[`ISL_TB_CTRL_PPS_OUT_EN]),
      .in_enable     (ctrl_reg[`ISL_TB_CTRL_PPS_IN_EN]),
      .pps_offset    (pps_offset_reg),
      .pps_width     (pps_width_reg),
      .resync        (phase_write),
      .step_resync   (step_fire),
      .step_mono     (step_time[TW-1:16]),
      .pps_in        (pps_in),
      .pps_out       (pps_out),
      .sync_busy     (pps_sync_busy),
      .capture_valid (capture_valid),
      .capture_time  (capture_time),
      .capture_offset(capture_offset)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pps_flag_reg  <= 1'b0;
      pps_count_reg <= 16'd0;
    end else begin
      if (capture_valid) begin
        pps_count_reg <= pps_count_reg + 1'b1;
      end
      if (capture_valid && ctrl_reg[`ISL_TB_CTRL_PPS_IRQ_EN]) begin
        pps_flag_reg <= 1'b1;
      end else if (status_write && rb_wdata[`ISL_TB_ST_PPS_IN]) begin
        pps_flag_reg <= 1'b0;
      end
    end
  end

  assign irq = pps_flag_reg;

  // =========================================================================
  // Port servos
  // =========================================================================
  wire [P*32-1:0] srv_status;
  wire [P*32-1:0] srv_phase;
  wire [P*32-1:0] srv_rate;
  wire [P*32-1:0] srv_error;

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_servo
      isl_servo u_servo (
          .clk            (clk),
          .rst_n          (rst_n),
          .core_time      (core_time_reg),
          .core_inc       (inc_eff_reg),
          .port_up        (port_up[p]),
          .srv_mark       (srv_mark[p]),
          .srv_stamp      (srv_stamp[p*`ISL_SRV_STAMP_W+:`ISL_SRV_STAMP_W]),
          .srv_corr_toggle(srv_corr_toggle[p]),
          .srv_corr_data  (srv_corr_data[p*`ISL_SRV_CORR_W+:`ISL_SRV_CORR_W]),
          .locked         (port_locked[p]),
          .status         (srv_status[p*32+:32]),
          .phase          (srv_phase[p*32+:32]),
          .rate           (srv_rate[p*32+:32]),
          .error          (srv_error[p*32+:32])
      );
    end
  endgenerate

  // =========================================================================
  // Register reads
  // =========================================================================
  // TIME_NS and PPS_IN_NS convert a linear time to PTP form before the
  // acknowledge. Both share one divider because reads come one at a time.
  localparam [2:0] RD_IDLE = 3'd0;
  localparam [2:0] RD_HIGH = 3'd1;
  localparam [2:0] RD_DIVIDE = 3'd2;
  localparam [2:0] RD_WAIT = 3'd3;

  reg  [    2:0] read_state_reg;
  reg            read_pps_reg;
  reg  [   31:0] read_mono_high_reg;
  reg  [   31:0] read_offset_high_reg;
  reg  [   32:0] read_low_reg;
  reg  [  W-1:0] read_linear_reg;
  reg  [ TW-1:0] latch_mono_reg;
  reg  [EPW-1:0] latch_epoch_reg;
  reg  [   47:0] latch_sec_reg;
  reg  [   47:0] pps_sec_reg;
  wire           read_div_done;
  wire           read_div_busy;
  wire [  W-1:0] read_quotient;
  wire [   29:0] read_remainder;
  wire           read_time;
  wire           read_pps;

  assign read_time = read_now && in_window && (offset_addr == `ISL_TB_TIME_NS);
  assign read_pps  = read_now && in_window && (offset_addr == `ISL_TB_PPS_IN_NS);

  isl_seq_div #(
      .N_W(W),
      .D_W(30)
  ) u_read_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (read_state_reg == RD_DIVIDE),
      .dividend (read_linear_reg),
      .divisor  (SECOND),
      .busy     (read_div_busy),
      .done     (read_div_done),
      .quotient (read_quotient),
      .remainder(read_remainder)
  );

  reg  [31:0] read_mux;
  wire [ 3:0] srv_port;

  assign srv_port = offset_addr[7:4];

  always @* begin
    read_mux = 32'd0;
    case (offset_addr)
      `ISL_TB_CTRL: read_mux = {29'd0, ctrl_reg};
      `ISL_TB_STATUS:
      read_mux = {
        12'd0,
        port_locked,
        4'd0,
        epoch_now,
        3'd0,
        pps_sync_busy,
        (slew_remain_reg != 32'd0),
        pps_flag_reg,
        refused,
        step_busy
      };
      `ISL_TB_TIME_SEC_LO: read_mux = latch_sec_reg[31:0];
      `ISL_TB_TIME_SEC_HI: read_mux = {16'd0, latch_sec_reg[47:32]};
      `ISL_TB_TIME_FRAC: read_mux = {16'd0, latch_mono_reg[15:0]};
      `ISL_TB_TIME_MONO_LO: read_mux = latch_mono_reg[47:16];
      `ISL_TB_TIME_MONO_HI: read_mux = latch_mono_reg[79:48];
      `ISL_TB_TIME_EPOCH: read_mux = {28'd0, latch_epoch_reg};
      `ISL_TB_SET_NS: read_mux = {2'd0, set_ns_reg};
      `ISL_TB_SET_SEC_LO: read_mux = set_sec_reg[31:0];
      `ISL_TB_SET_SEC_HI: read_mux = {16'd0, set_sec_reg[47:32]};
      `ISL_TB_INC_FRAC: read_mux = inc_frac_reg;
      `ISL_TB_INC_NS: read_mux = {24'd0, inc_ns_reg};
      `ISL_TB_STEP_NS: read_mux = {2'd0, step_ns_reg};
      `ISL_TB_STEP_SEC_LO: read_mux = step_sec_reg[31:0];
      `ISL_TB_STEP_SEC_HI: read_mux = {16'd0, step_sec_reg[47:32]};
      `ISL_TB_STEP_OFFSET_LO: read_mux = step_delta_reg[31:0];
      `ISL_TB_STEP_OFFSET_HI: read_mux = step_delta_reg[63:32];
      `ISL_TB_SLEW_DELTA: read_mux = slew_delta_reg;
      `ISL_TB_SLEW_CYCLES: read_mux = slew_cycles_reg;
      `ISL_TB_SLEW_REMAIN: read_mux = slew_remain_reg;
      `ISL_TB_PPS_OFFSET: read_mux = {2'd0, pps_offset_reg};
      `ISL_TB_PPS_WIDTH: read_mux = {2'd0, pps_width_reg};
      `ISL_TB_PPS_IN_SEC_LO: read_mux = pps_sec_reg[31:0];
      `ISL_TB_PPS_IN_SEC_HI: read_mux = {16'd0, pps_sec_reg[47:32]};
      `ISL_TB_PPS_IN_COUNT: read_mux = {16'd0, pps_count_reg};
      `ISL_TB_OFFSET_LO: read_mux = offset_now[31:0];
      `ISL_TB_OFFSET_HI: read_mux = offset_now[63:32];
      default: begin
        if (offset_addr[11:8] == 4'h1 && srv_port < P) begin
          case (offset_addr[3:2])
            `ISL_TB_SRV_STATUS: read_mux = srv_status[srv_port[1:0]*32+:32];
            `ISL_TB_SRV_PHASE:  read_mux = srv_phase[srv_port[1:0]*32+:32];
            `ISL_TB_SRV_RATE:   read_mux = srv_rate[srv_port[1:0]*32+:32];
            default:            read_mux = srv_error[srv_port[1:0]*32+:32];
          endcase
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg         <= 1'b0;
      rdata_reg       <= 32'd0;
      read_wait_reg   <= 1'b0;
      read_state_reg  <= RD_IDLE;
      read_pps_reg    <= 1'b0;
      latch_mono_reg  <= {TW{1'b0}};
      latch_epoch_reg <= {EPW{1'b0}};
      latch_sec_reg   <= 48'd0;
      pps_sec_reg     <= 48'd0;
    end else begin
      ack_reg <= 1'b0;

      if (read_time || read_pps) begin
        read_wait_reg <= 1'b1;
        read_pps_reg <= read_pps;
        read_mono_high_reg <= read_pps ? capture_time[TW-1:48] : now_ns[63:32];
        read_offset_high_reg <= read_pps ? capture_offset[63:32] : offset_now[63:32];
        read_low_reg    <= read_pps ? ({1'b0, capture_time[47:16]} + {1'b0, capture_offset[31:0]})
                                            : ({1'b0, now_ns[31:0]} + {1'b0, offset_now[31:0]});
        read_state_reg <= RD_HIGH;
        if (read_time) begin
          latch_mono_reg  <= core_time_reg;
          latch_epoch_reg <= epoch_now;
        end
      end else if (accept) begin
        ack_reg   <= 1'b1;
        rdata_reg <= (rb_write || !in_window) ? 32'd0 : read_mux;
      end

      case (read_state_reg)
        RD_IDLE: begin
        end
        RD_HIGH: begin
          read_linear_reg <= {
            read_mono_high_reg + read_offset_high_reg + {31'd0, read_low_reg[32]},
            read_low_reg[31:0]
          };
          read_state_reg <= RD_DIVIDE;
        end
        RD_DIVIDE: begin
          read_state_reg <= RD_WAIT;
        end
        RD_WAIT: begin
          if (read_div_done) begin
            read_state_reg <= RD_IDLE;
            read_wait_reg  <= 1'b0;
            ack_reg        <= 1'b1;
            rdata_reg      <= {2'd0, read_remainder};
            if (read_pps_reg) begin
              pps_sec_reg <= read_quotient[47:0];
            end else begin
              latch_sec_reg <= read_quotient[47:0];
            end
          end
        end
        default: begin
          read_state_reg <= RD_IDLE;
        end
      endcase
    end
  end

  // Outputs left unread
  wire unused_bits = ^{read_div_busy, read_quotient[W-1:48], capture_time[15:0]};

  assign rb_ack   = ack_reg;
  assign rb_rdata = rdata_reg;

endmodule
