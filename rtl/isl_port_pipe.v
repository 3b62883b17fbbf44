// =============================================================================
// isl_port_pipe.v : per-port core-clock analysis and record pipeline
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_lane.vh"

module isl_port_pipe #(
    parameter PORT = 0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ISL_TIME_W-1:0] core_time,

    // Pending step
    input wire                    step_pending,
    input wire [ `ISL_TIME_W-1:0] step_time,
    input wire [`ISL_EPOCH_W-1:0] step_epoch,
    input wire [ `ISL_TIME_W-1:0] step_offset,

    // Configuration
    input wire                      cfg_apply,
    input wire [     `ISL_NS_W-1:0] cfg_key,
    input wire [    `ISL_TAG_W-1:0] cfg_tag,
    input wire [`ISL_LATCOMP_W-1:0] cfg_latcomp,
    input wire [    `ISL_LEN_W-1:0] cfg_snap_len,
    input wire                      cfg_filter_en,
    input wire [   `ISL_FILT_W-1:0] cfg_filter_mask,
    input wire [     `ISL_CMPS-1:0] cfg_filter_cmp,
    input wire                      cfg_preempt,

    // Register bus, one valid per window
    input  wire                       rb_valid_parse,
    input  wire                       rb_valid_pt,
    input  wire                       rb_valid_gate,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Receive entries
    input  wire                  s_rx_valid,
    output wire                  s_rx_ready,
    input  wire [`ISL_RXE_W-1:0] s_rx_entry,
    input  wire                  s_rx_src_reset,

    // Stream lookups
    output wire                     m_sid_valid,
    output wire [  `ISL_SKEY_W-1:0] m_sid_key,
    input  wire                     s_sid_valid,
    input  wire                     s_sid_hit,
    input  wire [`ISL_HANDLE_W-1:0] s_sid_handle,

    // Parser result, for the FRER prefetch
    output wire                 m_ph_valid,
    output wire [`ISL_PH_W-1:0] m_ph_data,

    // Descriptors and watermark
    output wire                       m_desc_valid,
    input  wire                       m_desc_ready,
    output wire [    `ISL_TIME_W-1:0] m_desc_time,
    output wire [`ISL_RB_WORD_AW-1:0] m_desc_addr,
    output wire [ `ISL_REC_LEN_W-1:0] m_desc_len,
    output wire                       wm_busy,
    output wire [    `ISL_TIME_W-1:0] wm_time,

    // Packer reads and releases
    input  wire                       s_rd_valid,
    output wire                       s_rd_ready,
    input  wire [`ISL_RB_LINE_AW-1:0] s_rd_addr,
    output wire                       m_rd_valid,
    output wire [ `ISL_RB_LINE_W-1:0] m_rd_data,
    input  wire                       s_rel_valid,
    input  wire [ `ISL_REC_LEN_W-1:0] s_rel_len,

    // Events
    output wire                            m_ev_valid,
    output wire [           `ISL_EV_W-1:0] m_ev_data,
    output wire [          `ISL_CNT_W-1:0] ev_drop_count,
    output wire [`ISL_EVB_QUEUE_CNT_W-1:0] ev_queue_peak,

    // Status
    output wire [`ISL_BLD_CNT_N*`ISL_CNT_W-1:0] counters
);

  // Entries as the builder takes them; its ready is high outside reset
  wire                       rx_take;
  wire                       builder_ready;

  wire [      `ISL_CMPS-1:0] pw_cmp;
  wire [                2:0] pw_oct;
  wire                       pe_valid;
  wire [      `ISL_TC_W-1:0] pe_class;
  wire                       pc_valid;
  wire [      `ISL_TC_W-1:0] pc_class;
  wire                       ph_valid;
  wire [      `ISL_PH_W-1:0] ph_data;

  wire [       `ISL_TCS-1:0] gw_open;
  wire [       `ISL_TCS-1:0] gw_gap;
  wire [      `ISL_GK_W-1:0] gw_kind;
  wire [                2:0] gw_oct;
  wire                       pg_valid;
  wire [      `ISL_PG_W-1:0] pg_data;

  wire [      `ISL_PK_W-1:0] tw_kind;
  wire [                2:0] tw_oct;
  wire                       pt_valid;
  wire [      `ISL_PT_W-1:0] pt_data;

  wire                       parse_ack;
  wire [`ISL_REG_DATA_W-1:0] parse_rdata;
  wire                       pt_ack;
  wire [`ISL_REG_DATA_W-1:0] pt_rdata;
  wire                       gate_ack;
  wire [`ISL_REG_DATA_W-1:0] gate_rdata;

  assign m_ph_valid = ph_valid;
  assign m_ph_data = ph_data;

  assign rx_take = s_rx_valid && builder_ready;
  assign s_rx_ready = builder_ready;

  // ===========================================================================
  // Apply tag to bank
  // ===========================================================================
  wire [`ISL_RXE_W-1:0] rx_entry;

  isl_cfg_tag_gate u_tag_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_apply (cfg_apply),
      .cfg_tag   (cfg_tag),
      .s_rx_entry(s_rx_entry),
      .m_rx_entry(rx_entry)
  );

  // Each unit acknowledges only its own slice. Read data is taken only with
  // its acknowledge, because a unit may hold stale data between accesses.
  assign rb_ack = parse_ack || pt_ack || gate_ack;
  assign rb_rdata = ({`ISL_REG_DATA_W{parse_ack}} & parse_rdata) |
                    ({`ISL_REG_DATA_W{pt_ack}} & pt_rdata) |
                    ({`ISL_REG_DATA_W{gate_ack}} & gate_rdata);

  // ===========================================================================
  // Header parser
  // ===========================================================================
  isl_hdr_parser #(
      .PORT(PORT)
  ) u_hdr_parser (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_apply   (cfg_apply),
      .rb_valid    (rb_valid_parse),
      .rb_write    (rb_write),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (parse_ack),
      .rb_rdata    (parse_rdata),
      .s_rx_valid  (rx_take),
      .s_rx_entry  (rx_entry),
      .pw_cmp      (pw_cmp),
      .pw_oct      (pw_oct),
      .pe_valid    (pe_valid),
      .pe_class    (pe_class),
      .pc_valid    (pc_valid),
      .pc_class    (pc_class),
      .ph_valid    (ph_valid),
      .ph_data     (ph_data),
      .m_sid_valid (m_sid_valid),
      .m_sid_key   (m_sid_key),
      .s_sid_valid (s_sid_valid),
      .s_sid_hit   (s_sid_hit),
      .s_sid_handle(s_sid_handle)
  );

  // ===========================================================================
  // Gate mirror
  // ===========================================================================
  isl_gate_mirror #(
      .PORT(PORT)
  ) u_gate_mirror (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_time   (core_time),
      .step_pending(step_pending),
      .step_time   (step_time),
      .step_epoch  (step_epoch),
      .step_offset (step_offset),
      .cfg_apply   (cfg_apply),
      .cfg_key     (cfg_key),
      .rb_valid    (rb_valid_gate),
      .rb_write    (rb_write),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (gate_ack),
      .rb_rdata    (gate_rdata),
      .s_rx_valid  (rx_take),
      .s_rx_entry  (rx_entry),
      .pe_valid    (pe_valid),
      .pe_class    (pe_class),
      .gw_open     (gw_open),
      .gw_gap      (gw_gap),
      .gw_kind     (gw_kind),
      .gw_oct      (gw_oct),
      .pg_valid    (pg_valid),
      .pg_data     (pg_data)
  );

  // ===========================================================================
  // Preemption tracker
  // ===========================================================================
  isl_preempt_tracker #(
      .PORT(PORT)
  ) u_preempt_tracker (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_preempt   (cfg_preempt),
      .cfg_apply     (cfg_apply),
      .rb_valid      (rb_valid_pt),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_ack        (pt_ack),
      .rb_rdata      (pt_rdata),
      .s_rx_valid    (rx_take),
      .s_rx_entry    (rx_entry),
      .s_rx_src_reset(s_rx_src_reset),
      .pc_valid      (pc_valid),
      .pc_class      (pc_class),
      .gw_open       (gw_open),
      .gw_gap        (gw_gap),
      .pg_valid      (pg_valid),
      .pg_data       (pg_data),
      .tw_kind       (tw_kind),
      .tw_oct        (tw_oct),
      .pt_valid      (pt_valid),
      .pt_data       (pt_data)
  );

  // ===========================================================================
  // Event builder
  // ===========================================================================
  isl_event_builder #(
      .PORT(PORT)
  ) u_event_builder (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_rx_valid    (rx_take),
      .s_rx_entry    (rx_entry),
      .s_rx_src_reset(s_rx_src_reset),
      .pw_cmp        (pw_cmp),
      .pw_oct        (pw_oct),
      .gw_kind       (gw_kind),
      .gw_oct        (gw_oct),
      .tw_kind       (tw_kind),
      .tw_oct        (tw_oct),
      .ph_valid      (ph_valid),
      .ph_data       (ph_data),
      .pg_valid      (pg_valid),
      .pg_data       (pg_data),
      .pt_valid      (pt_valid),
      .pt_data       (pt_data),
      .m_ev_valid    (m_ev_valid),
      .m_ev_data     (m_ev_data),
      .drop_count    (ev_drop_count),
      .queue_peak    (ev_queue_peak)
  );

  // ===========================================================================
  // Record builder and record buffer
  // ===========================================================================
  isl_record_builder #(
      .PORT(PORT)
  ) u_record_builder (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_time      (core_time),
      .cfg_latcomp    (cfg_latcomp),
      .cfg_apply      (cfg_apply),
      .cfg_snap_len   (cfg_snap_len),
      .cfg_filter_en  (cfg_filter_en),
      .cfg_filter_mask(cfg_filter_mask),
      .cfg_filter_cmp (cfg_filter_cmp),
      .s_rx_valid     (s_rx_valid),
      .s_rx_ready     (builder_ready),
      .s_rx_entry     (rx_entry),
      .s_rx_src_reset (s_rx_src_reset),
      .ph_valid       (ph_valid),
      .ph_data        (ph_data),
      .pg_valid       (pg_valid),
      .pg_data        (pg_data),
      .pt_valid       (pt_valid),
      .pt_data        (pt_data),
      .m_desc_valid   (m_desc_valid),
      .m_desc_ready   (m_desc_ready),
      .m_desc_time    (m_desc_time),
      .m_desc_addr    (m_desc_addr),
      .m_desc_len     (m_desc_len),
      .wm_busy        (wm_busy),
      .wm_time        (wm_time),
      .s_rd_valid     (s_rd_valid),
      .s_rd_ready     (s_rd_ready),
      .s_rd_addr      (s_rd_addr),
      .m_rd_valid     (m_rd_valid),
      .m_rd_data      (m_rd_data),
      .s_rel_valid    (s_rel_valid),
      .s_rel_len      (s_rel_len),
      .counters       (counters)
  );

endmodule
