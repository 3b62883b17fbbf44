// =============================================================================
// isl_analysis.v : shared event path after the per-port pipelines
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_lane.vh"
`include "isl_trigger_seq.vh"
`include "isl_frer.vh"
`include "isl_stats.vh"
`include "isl_lat_corr.vh"

module isl_analysis (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ISL_TIME_W-1:0] core_time,

    // Configuration
    input wire                                 cfg_apply,
    input wire [                `ISL_NS_W-1:0] cfg_key,
    input wire [`ISL_PORTS*`ISL_LATCOMP_W-1:0] cfg_latcomp,
    input wire [             `ISL_PORTS*2-1:0] cfg_role,
    input wire [               `ISL_PORTS-1:0] cfg_pair,
    input wire [                          1:0] cfg_pair_valid,

    // Pending step
    input wire                    step_pending,
    input wire [ `ISL_TIME_W-1:0] step_time,
    input wire [`ISL_EPOCH_W-1:0] step_epoch,
    input wire [ `ISL_TIME_W-1:0] step_offset,

    // Register bus, one valid per window
    input  wire                       rb_valid_trig,
    input  wire                       rb_valid_frer,
    input  wire                       rb_valid_stats,
    input  wire                       rb_valid_corr,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Events of the four ports
    input wire [                     `ISL_PORTS-1:0] evb_valid,
    input wire [           `ISL_PORTS*`ISL_EV_W-1:0] evb_data,
    input wire [          `ISL_PORTS*`ISL_CNT_W-1:0] evb_drop_count,
    input wire [`ISL_PORTS*`ISL_EVB_QUEUE_CNT_W-1:0] evb_queue_peak,

    // Counters of the capture path, for the statistics
    input wire [                         `ISL_TIME_W-1:0] rec_release_time,
    input wire [`ISL_PORTS*`ISL_BLD_CNT_N*`ISL_CNT_W-1:0] bld_counters,
    input wire [            `ISL_PK_CNT_N*`ISL_CNT_W-1:0] pk_counters,
    input wire [                          `ISL_CNT_W-1:0] merge_late_count,

    // Triggers
    input  wire [`ISL_TIN_N-1:0] trig_in,
    output wire [           3:0] trig_out,

    // Trigger notices to the capture packer
    output wire                   fire_valid,
    output wire [            1:0] fire_seq,
    output wire [`ISL_TIME_W-1:0] fire_event_time,
    output wire [`ISL_TIME_W-1:0] fire_time,
    output wire                   fire_late,
    output wire                   fire_stop,
    output wire [           31:0] post_count
);

  localparam TW = `ISL_TIME_W;

  // =========================================================================
  // Trigger inputs and event lane
  // =========================================================================
  wire                                  tin_valid;
  wire [                 `ISL_EV_W-1:0] tin_data;
  wire [                `ISL_TIN_N-1:0] tin_rise;
  wire [          `ISL_EVL_SOURCES-1:0] lane_ev_valid;
  wire [`ISL_EVL_SOURCES*`ISL_EV_W-1:0] lane_ev_data;
  wire                                  lane_wm_valid;
  wire [                `ISL_EVC_W-1:0] lane_wm_data;
  wire [                `ISL_CNT_W-1:0] lane_late_count;
  wire                                  lane_rb_ack;
  wire [           `ISL_REG_DATA_W-1:0] lane_rb_rdata;

  isl_trig_in u_trig_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .core_time  (core_time),
      .trig_in    (trig_in),
      .m_tin_valid(tin_valid),
      .m_tin_data (tin_data),
      .tin_rise   (tin_rise)
  );

  isl_event_lane u_event_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time),
      .cfg_latcomp   (cfg_latcomp),
      .s_ev_valid    (evb_valid),
      .s_ev_data     (evb_data),
      .s_tin_valid   (tin_valid),
      .s_tin_data    (tin_data),
      .m_ev_valid    (lane_ev_valid),
      .m_ev_data     (lane_ev_data),
      .m_wm_valid    (lane_wm_valid),
      .m_wm_data     (lane_wm_data),
      .bld_drop_count(evb_drop_count),
      .bld_queue_peak(evb_queue_peak),
      .rb_valid      (rb_valid_trig),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_ack        (lane_rb_ack),
      .rb_rdata      (lane_rb_rdata),
      .late_count    (lane_late_count)
  );

  // =========================================================================
  // FRER analyzer
  // =========================================================================
  wire [          `ISL_FRER_SLOTS-1:0] frer_ev_valid;
  wire [`ISL_FRER_SLOTS*`ISL_EV_W-1:0] frer_ev_data;
  wire                                 frer_wm_valid;
  wire [                       TW-1:0] frer_wm_time;
  wire                                 frer_rb_ack;
  wire [          `ISL_REG_DATA_W-1:0] frer_rb_rdata;
  wire                                 snap_valid;
  wire [                `ISL_NS_W-1:0] snap_key;

  isl_frer u_frer (
      .clk       (clk),
      .rst_n     (rst_n),
      .core_time (core_time),
      .rb_valid  (rb_valid_frer),
      .rb_write  (rb_write),
      .rb_addr   (rb_addr),
      .rb_wdata  (rb_wdata),
      .rb_ack    (frer_rb_ack),
      .rb_rdata  (frer_rb_rdata),
      .s_ev_valid(lane_ev_valid),
      .s_ev_data (lane_ev_data),
      .s_wm_valid(lane_wm_valid),
      .s_wm_time (lane_wm_data[`ISL_EV_TIME]),
      .m_ev_valid(frer_ev_valid),
      .m_ev_data (frer_ev_data),
      .m_wm_valid(frer_wm_valid),
      .m_wm_time (frer_wm_time),
      .snap_valid(snap_valid),
      .snap_key  (snap_key)
  );

  // =========================================================================
  // Statistics
  // =========================================================================
  wire                       stats_rb_ack;
  wire [`ISL_REG_DATA_W-1:0] stats_rb_rdata;

  isl_stats u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_time       (core_time),
      .rb_valid        (rb_valid_stats),
      .rb_write        (rb_write),
      .rb_addr         (rb_addr),
      .rb_wdata        (rb_wdata),
      .rb_ack          (stats_rb_ack),
      .rb_rdata        (stats_rb_rdata),
      .s_ev_valid      (frer_ev_valid),
      .s_ev_data       (frer_ev_data),
      .s_wm_valid      (frer_wm_valid),
      .s_wm_time       (frer_wm_time),
      .rec_release_time(rec_release_time),
      .bld_counters    (bld_counters),
      .pk_counters     (pk_counters),
      .merge_late_count(merge_late_count),
      .event_late_count(lane_late_count),
      .step_pending    (step_pending),
      .step_time       (step_time),
      .step_epoch      (step_epoch),
      .step_offset     (step_offset),
      .snap_valid      (snap_valid),
      .snap_key        (snap_key)
  );

  // =========================================================================
  // Latency correlator
  // =========================================================================
  wire                       corr_rb_ack;
  wire [`ISL_REG_DATA_W-1:0] corr_rb_rdata;

  isl_lat_corr u_lat_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time),
      .rb_valid      (rb_valid_corr),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_ack        (corr_rb_ack),
      .rb_rdata      (corr_rb_rdata),
      .s_ev_valid    (frer_ev_valid),
      .s_ev_data     (frer_ev_data),
      .s_wm_valid    (frer_wm_valid),
      .s_wm_time     (frer_wm_time),
      .cfg_role      (cfg_role),
      .cfg_pair      (cfg_pair),
      .cfg_pair_valid(cfg_pair_valid),
      .cfg_apply     (cfg_apply),
      .cfg_key       (cfg_key),
      .snap_valid    (snap_valid),
      .snap_key      (snap_key)
  );

  // =========================================================================
  // Trigger sequencers
  // =========================================================================
  wire trig_rb_ack;
  wire [`ISL_REG_DATA_W-1:0] trig_rb_rdata;

  // The trigger-input rise flags are counted in the lane's registers, and
  // the watermark token carries only its time.
  wire unused_tin = &{1'b0, tin_rise, lane_wm_data[`ISL_EVC_W-1:`ISL_TIME_W]};

  // FRER verdicts beside the batch. The FRER stage still carries them in its
  // events, so they are given two cycles later, where a verdict register
  // beside the lane will give them.
  reg [`ISL_TRG_SLOTS-1:0] vd_valid_d1_reg;
  reg [`ISL_TRG_SLOTS-1:0] vd_valid_d2_reg;
  reg [`ISL_TRG_SLOTS*4-1:0] vd_kinds_d1_reg;
  reg [`ISL_TRG_SLOTS*4-1:0] vd_kinds_d2_reg;
  integer vd_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      vd_valid_d1_reg <= {`ISL_TRG_SLOTS{1'b0}};
      vd_valid_d2_reg <= {`ISL_TRG_SLOTS{1'b0}};
    end else begin
      vd_valid_d1_reg <= frer_ev_valid;
      vd_valid_d2_reg <= vd_valid_d1_reg;
    end
  end

  always @(posedge clk) begin
    for (vd_slot = 0; vd_slot < `ISL_TRG_SLOTS; vd_slot = vd_slot + 1) begin
      vd_kinds_d1_reg[vd_slot*4+:4] <= frer_ev_data[vd_slot*`ISL_EV_W+`ISL_EV_CMP_LSB+`ISL_TRG_FRER_LSB+:4];
    end
    vd_kinds_d2_reg <= vd_kinds_d1_reg;
  end

  isl_trigger_seq u_trigger_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_time        (core_time),
      .cfg_apply        (cfg_apply),
      .cfg_key          (cfg_key),
      .rb_valid         (rb_valid_trig),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_ack           (trig_rb_ack),
      .rb_rdata         (trig_rb_rdata),
      .s_ev_valid       (frer_ev_valid),
      .s_ev_data        (frer_ev_data),
      .s_wm_valid       (frer_wm_valid),
      .s_wm_time        (frer_wm_time),
      .s_vd_valid       (vd_valid_d2_reg),
      .s_vd_kinds       (vd_kinds_d2_reg),
      .trig_out         (trig_out),
      .m_fire_valid     (fire_valid),
      .m_fire_seq       (fire_seq),
      .m_fire_event_time(fire_event_time),
      .m_fire_time      (fire_time),
      .m_fire_late      (fire_late),
      .m_fire_stop      (fire_stop),
      .cfg_post_count   (post_count)
  );

  // =========================================================================
  // Register bus return
  // =========================================================================
  // Read data is taken only with its unit's acknowledge, because a unit may
  // hold stale data between accesses.
  assign rb_ack = lane_rb_ack || trig_rb_ack || frer_rb_ack || stats_rb_ack || corr_rb_ack;
  assign rb_rdata = ({`ISL_REG_DATA_W{lane_rb_ack}} & lane_rb_rdata) |
                    ({`ISL_REG_DATA_W{trig_rb_ack}} & trig_rb_rdata) |
                    ({`ISL_REG_DATA_W{frer_rb_ack}} & frer_rb_rdata) |
                    ({`ISL_REG_DATA_W{stats_rb_ack}} & stats_rb_rdata) |
                    ({`ISL_REG_DATA_W{corr_rb_ack}} & corr_rb_rdata);

endmodule
