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
    input wire [`ISL_TIME_W-1:0] core_time_next,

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

    // Stream table responses and parser results of the four ports
    input wire [              `ISL_PORTS-1:0] sid_valid,
    input wire [              `ISL_PORTS-1:0] sid_hit,
    input wire [`ISL_PORTS*`ISL_HANDLE_W-1:0] sid_handle,
    input wire [              `ISL_PORTS-1:0] ph_valid,
    input wire [    `ISL_PORTS*`ISL_PH_W-1:0] ph_data,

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

  // =========================================================================
  // Trigger inputs and event lane
  // =========================================================================
  wire                                       tin_valid;
  wire [                      `ISL_EV_W-1:0] tin_data;
  wire [                     `ISL_TIN_N-1:0] tin_rise;
  wire [               `ISL_EVL_SOURCES-1:0] lane_ev_valid;
  wire [     `ISL_EVL_SOURCES*`ISL_EV_W-1:0] lane_ev_data;
  wire                                       lane_wm_valid;
  wire [                     `ISL_EVC_W-1:0] lane_wm_data;
  wire [                     `ISL_CNT_W-1:0] lane_late_count;
  wire                                       lane_rb_ack;
  wire [                `ISL_REG_DATA_W-1:0] lane_rb_rdata;
  wire [               `ISL_EVL_SOURCES-1:0] lane_arr_valid;
  wire [   `ISL_EVL_SOURCES*`ISL_EVL_AW-1:0] lane_arr_index;
  wire [               `ISL_EVL_SOURCES-1:0] lane_arr_row;
  wire [ `ISL_EVL_SOURCES*`ISL_HANDLE_W-1:0] lane_arr_handle;
  wire [               `ISL_EVL_SOURCES-1:0] lane_rel_valid;
  wire [`ISL_EVL_SOURCES*`ISL_EVL_SRC_W-1:0] lane_rel_source;
  wire [   `ISL_EVL_SOURCES*`ISL_EVL_AW-1:0] lane_rel_index;
  wire [`ISL_EVL_SOURCES*`ISL_EVL_DEPTH-1:0] lane_row_ok;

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
      .m_arr_valid   (lane_arr_valid),
      .m_arr_index   (lane_arr_index),
      .m_arr_row     (lane_arr_row),
      .m_arr_handle  (lane_arr_handle),
      .m_rel_valid   (lane_rel_valid),
      .m_rel_source  (lane_rel_source),
      .m_rel_index   (lane_rel_index),
      .s_row_ok      (lane_row_ok),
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
  // FRER analyzer beside the lane
  // =========================================================================
  // FRER prefetches rows from the hints, holds analyzed frame ends in the lane
  // through row_ok, and gives the verdicts of a batch two cycles after the
  // lane presents it, which the sequencers join in their match stage.
  wire [  `ISL_FRER_SLOTS-1:0] frer_vd_valid;
  wire [`ISL_FRER_SLOTS*4-1:0] frer_vd_kinds;
  wire                         frer_rb_ack;
  wire [  `ISL_REG_DATA_W-1:0] frer_rb_rdata;
  wire                         snap_valid;
  wire [        `ISL_NS_W-1:0] snap_key;

  isl_frer u_frer (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_time   (core_time),
      .rb_valid    (rb_valid_frer),
      .rb_write    (rb_write),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (frer_rb_ack),
      .rb_rdata    (frer_rb_rdata),
      .s_sid_valid (sid_valid),
      .s_sid_hit   (sid_hit),
      .s_sid_handle(sid_handle),
      .s_ph_valid  (ph_valid),
      .s_ph_data   (ph_data),
      .s_arr_valid (lane_arr_valid),
      .s_arr_index (lane_arr_index),
      .s_arr_row   (lane_arr_row),
      .s_arr_handle(lane_arr_handle),
      .s_rel_valid (lane_rel_valid),
      .s_rel_source(lane_rel_source),
      .s_rel_index (lane_rel_index),
      .m_row_ok    (lane_row_ok),
      .s_ev_valid  (lane_ev_valid),
      .s_ev_data   (lane_ev_data),
      .m_vd_valid  (frer_vd_valid),
      .m_vd_kinds  (frer_vd_kinds),
      .snap_valid  (snap_valid),
      .snap_key    (snap_key)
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
      .s_ev_valid      (lane_ev_valid),
      .s_ev_data       (lane_ev_data),
      .s_wm_valid      (lane_wm_valid),
      .s_wm_time       (lane_wm_data[`ISL_EV_TIME]),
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
      .s_ev_valid    (lane_ev_valid),
      .s_ev_data     (lane_ev_data),
      .s_wm_valid    (lane_wm_valid),
      .s_wm_time     (lane_wm_data[`ISL_EV_TIME]),
      .cfg_role      (cfg_role),
      .cfg_pair      (cfg_pair),
      .cfg_pair_valid(cfg_pair_valid),
      .cfg_apply     (cfg_apply),
      .snap_valid    (snap_valid),
      .snap_key      (snap_key)
  );

  // =========================================================================
  // Trigger sequencers
  // =========================================================================
  wire                       trig_rb_ack;
  wire [`ISL_REG_DATA_W-1:0] trig_rb_rdata;

  // The trigger-input rise flags are counted in the lane's registers, and
  // the watermark token carries only its time.
  wire                       unused_tin = &{1'b0, tin_rise, lane_wm_data[`ISL_EVC_W-1:`ISL_TIME_W]};

  isl_trigger_seq u_trigger_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_time        (core_time),
      .core_time_next   (core_time_next),
      .cfg_apply        (cfg_apply),
      .cfg_key          (cfg_key),
      .rb_valid         (rb_valid_trig),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_ack           (trig_rb_ack),
      .rb_rdata         (trig_rb_rdata),
      .s_ev_valid       (lane_ev_valid),
      .s_ev_data        (lane_ev_data),
      .s_wm_valid       (lane_wm_valid),
      .s_wm_time        (lane_wm_data[`ISL_EV_TIME]),
      .s_vd_valid       (frer_vd_valid),
      .s_vd_kinds       (frer_vd_kinds),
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
