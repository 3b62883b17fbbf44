// =============================================================================
// isl_lat_corr.v : latency correlator of the tap pairs
// =============================================================================

`include "isl_defs.vh"
`include "isl_lat_corr.vh"

module isl_lat_corr (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ISL_TIME_W-1:0] core_time,

    // Register bus
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Event stream after FRER, observed only
    input wire [          `ISL_CORR_SLOTS-1:0] s_ev_valid,
    input wire [`ISL_CORR_SLOTS*`ISL_EV_W-1:0] s_ev_data,
    input wire                                 s_wm_valid,
    input wire [              `ISL_TIME_W-1:0] s_wm_time,

    // Port roles and apply
    input wire [   2*`ISL_PORTS-1:0] cfg_role,
    input wire [     `ISL_PORTS-1:0] cfg_pair,
    input wire [`ISL_CORR_PAIRS-1:0] cfg_pair_valid,
    input wire                       cfg_apply,

    // Statistics snapshot
    input wire                 snap_valid,
    input wire [`ISL_NS_W-1:0] snap_key
);

  localparam S = `ISL_CORR_SLOTS;
  localparam L = `ISL_CORR_LANES;
  localparam P = `ISL_CORR_PAIRS;
  localparam OW = `ISL_CORR_OP_W;
  localparam SW = `ISL_CORR_SET_W;
  localparam MW = `ISL_CORR_SMP_W;
  localparam EVW = `ISL_CORR_EVC_W;
  localparam STW = `ISL_CORR_STAT_W;

  // =========================================================================
  // Intake and settings
  // =========================================================================
  wire [        P-1:0] sh_enable;
  wire [        P-1:0] sh_method;
  wire [     P*SW-1:0] sh_set;
  wire [        P-1:0] ap_enable;
  wire [        P-1:0] ap_method;
  wire [     P*SW-1:0] ap_set;
  wire                 cur_gen;
  wire [   2*P*SW-1:0] gen_set;
  wire [      L*S-1:0] op_valid;
  wire [     S*OW-1:0] op_data;
  wire [`ISL_NS_W-1:0] stream_ns;
  wire [      P*3-1:0] skipped;

  isl_corr_intake u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_ev_valid    (s_ev_valid),
      .s_ev_data     (s_ev_data),
      .s_wm_valid    (s_wm_valid),
      .s_wm_time     (s_wm_time),
      .cfg_role      (cfg_role),
      .cfg_pair      (cfg_pair),
      .cfg_pair_valid(cfg_pair_valid),
      .cfg_apply     (cfg_apply),
      .sh_enable     (sh_enable),
      .sh_method     (sh_method),
      .sh_set        (sh_set),
      .ap_enable     (ap_enable),
      .ap_method     (ap_method),
      .ap_set        (ap_set),
      .cur_gen       (cur_gen),
      .gen_set       (gen_set),
      .m_op_valid    (op_valid),
      .m_op_data     (op_data),
      .stream_ns     (stream_ns),
      .skipped       (skipped)
  );

  // =========================================================================
  // Lanes
  // =========================================================================
  wire [      L-1:0] lane_init;
  wire [    L*S-1:0] q_drop;
  wire [L*P*EVW-1:0] evc;
  wire [      L-1:0] smp_valid;
  wire [   L*MW-1:0] smp_data;

  genvar g;
  generate
    for (g = 0; g < L; g = g + 1) begin : g_lane
      wire                             head_valid;
      wire [                   OW-1:0] head_data;
      wire                             head_pop;
      wire [`ISL_CORR_QUEUE_PTR_W-1:0] used;
      wire [      `ISL_CORR_CNT_W-1:0] live_count;

      isl_corr_queue #(
          .SLOTS(S),
          .WIDTH(OW),
          .DEPTH(`ISL_CORR_QUEUE),
          .AW   (`ISL_CORR_QUEUE_AW),
          .PW   (`ISL_CORR_QUEUE_PTR_W)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .s_valid  (op_valid[g*S+:S]),
          .s_data   (op_data),
          .s_drop   (q_drop[g*S+:S]),
          .m_valid  (head_valid),
          .m_data   (head_data),
          .m_pop    (head_pop),
          .occupancy(used)
      );

      isl_corr_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_valid   (head_valid),
          .s_data    (head_data),
          .s_pop     (head_pop),
          .stream_ns (stream_ns),
          .cur_gen   (cur_gen),
          .gen_set   (gen_set),
          .evc       (evc[g*P*EVW+:P*EVW]),
          .smp_valid (smp_valid[g]),
          .smp_data  (smp_data[g*MW+:MW]),
          .init_busy (lane_init[g]),
          .live_count(live_count)
      );

      wire unused_status = &{1'b0, used, live_count};
    end
  endgenerate

  // Queue drops by pair
  reg [P*3-1:0] queue_drops;
  integer s;
  integer l;

  always @* begin
    queue_drops = {(P * 3) {1'b0}};
    for (l = 0; l < L; l = l + 1) begin
      for (s = 0; s < S; s = s + 1) begin
        if (q_drop[l*S+s]) begin
          if (op_data[s*OW+`ISL_CORR_OP_PAIR]) begin
            queue_drops[5:3] = queue_drops[5:3] + 1'b1;
          end else begin
            queue_drops[2:0] = queue_drops[2:0] + 1'b1;
          end
        end
      end
    end
  end

  // =========================================================================
  // Histograms
  // =========================================================================
  wire [               P-1:0] clear;
  wire [               P-1:0] clear_refused;
  wire [               P-1:0] walk_busy;
  wire [               P-1:0] rd_req;
  wire [`ISL_CORR_BIN_AW-1:0] rd_bin;
  wire                        rd_view;
  wire [               P-1:0] rd_done;
  wire [            P*32-1:0] rd_data;
  wire [           P*STW-1:0] live_view;
  wire [           P*STW-1:0] snap_view;
  wire [             P*2-1:0] hist_drops;

  generate
    for (g = 0; g < P; g = g + 1) begin : g_pair
      wire [L-1:0] pair_valid;
      genvar m;
      for (m = 0; m < L; m = m + 1) begin : g_from
        assign pair_valid[m] = smp_valid[m] && smp_data[m*MW+`ISL_CORR_SMP_PAIR] == g;
      end

      isl_corr_hist u_hist (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_valid      (pair_valid),
          .s_data       (smp_data),
          .set_gen0     (gen_set[g*SW+:SW]),
          .set_gen1     (gen_set[(P+g)*SW+:SW]),
          .snap_valid   (snap_valid),
          .snap_key     (snap_key),
          .clear        (clear[g]),
          .clear_refused(clear_refused[g]),
          .walk_busy    (walk_busy[g]),
          .rd_req       (rd_req[g]),
          .rd_bin       (rd_bin),
          .rd_view      (rd_view),
          .rd_done      (rd_done[g]),
          .rd_data      (rd_data[g*32+:32]),
          .live_view    (live_view[g*STW+:STW]),
          .snap_view    (snap_view[g*STW+:STW]),
          .drops        (hist_drops[g*2+:2])
      );
    end
  endgenerate

  // =========================================================================
  // Registers
  // =========================================================================
  isl_corr_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .rb_valid     (rb_valid),
      .rb_write     (rb_write),
      .rb_addr      (rb_addr),
      .rb_wdata     (rb_wdata),
      .rb_ack       (rb_ack),
      .rb_rdata     (rb_rdata),
      .sh_enable    (sh_enable),
      .sh_method    (sh_method),
      .sh_set       (sh_set),
      .ap_enable    (ap_enable),
      .ap_method    (ap_method),
      .ap_set       (ap_set),
      .evc          (evc),
      .skipped      (skipped),
      .queue_drops  (queue_drops),
      .hist_drops   (hist_drops),
      .clear        (clear),
      .clear_refused(clear_refused),
      .walk_busy    (walk_busy),
      .init_busy    (|lane_init),
      .rd_req       (rd_req),
      .rd_bin       (rd_bin),
      .rd_view      (rd_view),
      .rd_done      (rd_done),
      .rd_data      (rd_data),
      .live_view    (live_view),
      .snap_view    (snap_view),
      .snap_valid   (snap_valid),
      .snap_key     (snap_key)
  );

  wire unused_time = &{1'b0, core_time};

endmodule
