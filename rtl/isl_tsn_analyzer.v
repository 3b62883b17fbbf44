// =============================================================================
// isl_tsn_analyzer.v : four-port TSN analyzer top level
// =============================================================================

`include "isl_defs.vh"
`include "isl_regs.vh"
`include "isl_event_lane.vh"
`include "isl_trigger_seq.vh"

module isl_tsn_analyzer (
    input wire                  core_clk,
    input wire                  core_rst_n,
    input wire [`ISL_PORTS-1:0] rx_clk,
    input wire [`ISL_PORTS-1:0] rx_rst_n,

    // Receive, per port
    input wire [`ISL_PORTS*`ISL_RXD_W-1:0] rx_data,
    input wire [`ISL_PORTS*`ISL_RXC_W-1:0] rx_ctrl,

    // AXI4 write master
    output wire [  `ISL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`ISL_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`ISL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ISL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `ISL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,

    // AXI4-Lite register slave
    input  wire [  `ISL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                   2:0] s_axil_awprot,
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    input  wire [  `ISL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`ISL_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    output wire [                   1:0] s_axil_bresp,
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    input  wire [  `ISL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                   2:0] s_axil_arprot,
    input  wire                          s_axil_arvalid,
    output wire                          s_axil_arready,
    output wire [  `ISL_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                   1:0] s_axil_rresp,
    output wire                          s_axil_rvalid,
    input  wire                          s_axil_rready,

    // Time
    input  wire pps_in,
    output wire pps_out,

    // Triggers
    input  wire [3:0] trig_in,
    output wire [3:0] trig_out,

    // Interrupt
    output wire irq
);

  localparam P = `ISL_PORTS;
  localparam TW = `ISL_TIME_W;

  // =========================================================================
  // Resets
  // =========================================================================
  wire         core_rst_sync_n;
  wire [P-1:0] port_up;

  isl_reset_sync u_core_rst_sync (
      .clk      (core_clk),
      .rst_in_n (core_rst_n),
      .rst_out_n(core_rst_sync_n)
  );

  // =========================================================================
  // Time base
  // =========================================================================
  wire [                TW-1:0] core_time;
  wire [                TW-1:0] core_time_next;
  wire [                 P-1:0] srv_mark;
  wire [P*`ISL_SRV_STAMP_W-1:0] srv_stamp;
  wire [                 P-1:0] srv_corr_toggle;
  wire [ P*`ISL_SRV_CORR_W-1:0] srv_corr_data;
  wire [                 P-1:0] port_locked;

  wire                          sched_valid;
  wire                          sched_now;
  wire [        `ISL_SEC_W-1:0] sched_sec;
  wire [      `ISL_PTPNS_W-1:0] sched_ns;
  wire                          act_valid;
  wire [                TW-1:0] act_key;

  wire                          step_pending;
  wire [                TW-1:0] step_time;
  wire [      `ISL_EPOCH_W-1:0] step_epoch;
  wire [                TW-1:0] step_offset;
  wire                          step_ack;

  wire                          tb_rb_valid;
  wire                          tb_rb_ack;
  wire [   `ISL_REG_DATA_W-1:0] tb_rb_rdata;
  wire                          tb_irq;

  wire                          rb_write;
  wire [   `ISL_REG_ADDR_W-1:0] rb_addr;
  wire [   `ISL_REG_DATA_W-1:0] rb_wdata;

  isl_time_base u_time_base (
      .clk            (core_clk),
      .rst_n          (core_rst_sync_n),
      .rb_valid       (tb_rb_valid),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_ack         (tb_rb_ack),
      .rb_rdata       (tb_rb_rdata),
      .core_time      (core_time),
      .core_time_next (core_time_next),
      .pps_in         (pps_in),
      .pps_out        (pps_out),
      .port_up        (port_up),
      .srv_mark       (srv_mark),
      .srv_stamp      (srv_stamp),
      .srv_corr_toggle(srv_corr_toggle),
      .srv_corr_data  (srv_corr_data),
      .port_locked    (port_locked),
      .sched_valid    (sched_valid),
      .sched_now      (sched_now),
      .sched_sec      (sched_sec),
      .sched_ns       (sched_ns),
      .act_valid      (act_valid),
      .act_key        (act_key),
      .step_pending   (step_pending),
      .step_time      (step_time),
      .step_epoch     (step_epoch),
      .step_offset    (step_offset),
      .step_ack       (step_ack),
      .irq            (tb_irq)
  );

  // =========================================================================
  // Registers
  // =========================================================================
  wire                                   dma_rb_valid;
  wire                                   dma_rb_ack;
  wire [            `ISL_REG_DATA_W-1:0] dma_rb_rdata;
  wire                                   dma_irq;

  wire                                   pcfg_apply;
  wire [              P*`ISL_PCFG_W-1:0] pcfg_data;
  wire                                   cfg_apply;
  wire [                  `ISL_NS_W-1:0] cfg_key;
  wire [                 `ISL_TAG_W-1:0] cfg_tag;
  wire [               P*`ISL_LEN_W-1:0] cfg_snap_len;
  wire [                          P-1:0] cfg_filter_en;
  wire [              P*`ISL_FILT_W-1:0] cfg_filter_mask;
  wire [           P*`ISL_LATCOMP_W-1:0] cfg_latcomp;
  wire                                   cfg_capture_en;
  wire [                            1:0] cfg_mode;
  wire [                           31:0] cfg_close_timeout;

  wire [P*`ISL_BLD_CNT_N*`ISL_CNT_W-1:0] bld_counters;
  wire [                 `ISL_CNT_W-1:0] merge_late_count;
  wire [   `ISL_PK_CNT_N*`ISL_CNT_W-1:0] pk_counters;
  wire [                          P-1:0] fifo_overflow;

  wire [                 `ISL_UNITS-1:0] unit_rb_valid;
  wire [                          P-1:0] cfg_preempt;
  wire [                P*`ISL_CMPS-1:0] cfg_filter_cmp;
  wire [                        P*2-1:0] cfg_role;
  wire [                          P-1:0] cfg_pair;
  wire [                            1:0] cfg_pair_valid;

  wire                                   unit_rb_ack;
  wire [            `ISL_REG_DATA_W-1:0] unit_rb_rdata;

  // Register windows of the analysis units in this build
  localparam [`ISL_UNITS-1:0] UNITS_BUILT = `ISL_UNIT_PRESENT;


  isl_regs #(
      .UNIT_PRESENT(UNITS_BUILT)
  ) u_regs (
      .clk              (core_clk),
      .rst_n            (core_rst_sync_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .tb_rb_valid      (tb_rb_valid),
      .tb_rb_ack        (tb_rb_ack),
      .tb_rb_rdata      (tb_rb_rdata),
      .dma_rb_valid     (dma_rb_valid),
      .dma_rb_ack       (dma_rb_ack),
      .dma_rb_rdata     (dma_rb_rdata),
      .unit_rb_valid    (unit_rb_valid),
      .unit_rb_ack      (unit_rb_ack),
      .unit_rb_rdata    (unit_rb_rdata),
      .core_time        (core_time),
      .sched_valid      (sched_valid),
      .sched_now        (sched_now),
      .sched_sec        (sched_sec),
      .sched_ns         (sched_ns),
      .act_valid        (act_valid),
      .act_key          (act_key),
      .pcfg_apply       (pcfg_apply),
      .pcfg_data        (pcfg_data),
      .cfg_apply        (cfg_apply),
      .cfg_key          (cfg_key),
      .cfg_tag          (cfg_tag),
      .cfg_snap_len     (cfg_snap_len),
      .cfg_filter_en    (cfg_filter_en),
      .cfg_filter_mask  (cfg_filter_mask),
      .cfg_latcomp      (cfg_latcomp),
      .cfg_capture_en   (cfg_capture_en),
      .cfg_mode         (cfg_mode),
      .cfg_close_timeout(cfg_close_timeout),
      .cfg_preempt      (cfg_preempt),
      .cfg_filter_cmp   (cfg_filter_cmp),
      .cfg_role         (cfg_role),
      .cfg_pair         (cfg_pair),
      .cfg_pair_valid   (cfg_pair_valid),
      .port_up          (port_up),
      .port_locked      (port_locked),
      .fifo_overflow    (fifo_overflow),
      .bld_counters     (bld_counters),
      .merge_late_count (merge_late_count),
      .pk_counters      (pk_counters),
      .tb_irq           (tb_irq),
      .dma_irq          (dma_irq),
      .irq              (irq)
  );

  // =========================================================================
  // Per-port receive pipelines
  // =========================================================================
  wire [                     P-1:0] desc_valid;
  wire [                     P-1:0] desc_ready;
  wire [                  P*TW-1:0] desc_time;
  wire [     P*`ISL_RB_WORD_AW-1:0] desc_addr;
  wire [      P*`ISL_REC_LEN_W-1:0] desc_len;
  wire [                     P-1:0] wm_busy;
  wire [                  P*TW-1:0] wm_time;

  wire [                     P-1:0] rbuf_rd_valid;
  wire [                     P-1:0] rbuf_rd_ready;
  wire [     P*`ISL_RB_LINE_AW-1:0] rbuf_rd_addr;
  wire [                     P-1:0] rbuf_rdata_valid;
  wire [      P*`ISL_RB_LINE_W-1:0] rbuf_rdata;
  wire [                     P-1:0] rbuf_rel_valid;
  wire [      P*`ISL_REC_LEN_W-1:0] rbuf_rel_len;
  wire [                     P-1:0] pipe_rb_ack;
  wire [     P*`ISL_REG_DATA_W-1:0] pipe_rb_rdata;
  wire [                     P-1:0] sid_req_valid;
  wire [         P*`ISL_SKEY_W-1:0] sid_req_key;
  wire [                     P-1:0] sid_rsp_valid;
  wire [                     P-1:0] sid_rsp_hit;
  wire [       P*`ISL_HANDLE_W-1:0] sid_rsp_handle;
  wire [                     P-1:0] evb_valid;
  wire [           P*`ISL_EV_W-1:0] evb_data;
  wire [          P*`ISL_CNT_W-1:0] evb_drop_count;
  wire [P*`ISL_EVB_QUEUE_CNT_W-1:0] evb_queue_peak;
  wire [                     P-1:0] ph_valid;
  wire [           P*`ISL_PH_W-1:0] ph_data;
  wire                              fire_valid;
  wire [                       1:0] fire_seq;
  wire [                    TW-1:0] fire_event_time;
  wire [                    TW-1:0] fire_time;
  wire                              fire_late;
  wire                              fire_stop;
  wire [                      31:0] post_count;

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      wire                   rx_rst_local_n;
      wire                   core_rst_local_n;
      wire [  `ISL_NS_W-1:0] port_time_ns;
      wire [`ISL_FRAC_W-1:0] port_time_frac;
      wire                   port_time_locked;
      wire                   port_cfg_valid;
      wire [`ISL_PCFG_W-1:0] port_cfg_data;
      wire                   fifo_open;
      wire                   rx_valid;
      wire [ `ISL_RXE_W-1:0] rx_entry;
      wire                   core_rx_valid;
      wire                   core_rx_ready;
      wire [ `ISL_RXE_W-1:0] core_rx_entry;
      wire                   core_rx_src_reset;
      wire                   rx_overflow;

      isl_reset_sync u_rx_rst_sync (
          .clk      (rx_clk[p]),
          .rst_in_n (rx_rst_n[p]),
          .rst_out_n(rx_rst_local_n)
      );

      isl_sync2 #(
          .WIDTH(1)
      ) u_port_up_sync (
          .clk  (core_clk),
          .rst_n(core_rst_sync_n),
          .d    (rx_rst_local_n),
          .q    (port_up[p])
      );

      // Core reset seen by the port time counter
      isl_reset_sync u_core_rst_to_rx (
          .clk      (rx_clk[p]),
          .rst_in_n (core_rst_sync_n),
          .rst_out_n(core_rst_local_n)
      );

      // Port time
      isl_port_time u_port_time (
          .clk            (rx_clk[p]),
          .rst_n          (rx_rst_local_n),
          .core_rst_n     (core_rst_local_n),
          .time_ns        (port_time_ns),
          .time_frac      (port_time_frac),
          .time_locked    (port_time_locked),
          .srv_mark       (srv_mark[p]),
          .srv_stamp      (srv_stamp[p*`ISL_SRV_STAMP_W+:`ISL_SRV_STAMP_W]),
          .srv_corr_toggle(srv_corr_toggle[p]),
          .srv_corr_data  (srv_corr_data[p*`ISL_SRV_CORR_W+:`ISL_SRV_CORR_W])
      );

      // Port configuration crossing
      isl_bus_sync #(
          .WIDTH(`ISL_PCFG_W)
      ) u_cfg_sync (
          .src_clk  (core_clk),
          .src_rst_n(core_rst_sync_n),
          .src_valid(pcfg_apply),
          .src_data (pcfg_data[p*`ISL_PCFG_W+:`ISL_PCFG_W]),
          .dst_clk  (rx_clk[p]),
          .dst_rst_n(rx_rst_local_n),
          .dst_valid(port_cfg_valid),
          .dst_data (port_cfg_data)
      );

      // Receiver
      isl_rx_port u_rx_port (
          .clk        (rx_clk[p]),
          .rst_n      (rx_rst_local_n),
          .rx_data    (rx_data[p*`ISL_RXD_W+:`ISL_RXD_W]),
          .rx_ctrl    (rx_ctrl[p*`ISL_RXC_W+:`ISL_RXC_W]),
          .time_ns    (port_time_ns),
          .time_frac  (port_time_frac),
          .time_locked(port_time_locked),
          .cfg_valid  (port_cfg_valid),
          .cfg_data   (port_cfg_data),
          .fifo_open  (fifo_open),
          .m_valid    (rx_valid),
          .m_entry    (rx_entry)
      );

      // Receive crossing
      isl_async_fifo #(
          .WIDTH (`ISL_RXE_W),
          .ADDR_W(4)
      ) u_rx_fifo (
          .wr_clk     (rx_clk[p]),
          .wr_rst_n   (rx_rst_local_n),
          .s_valid    (rx_valid),
          .s_data     (rx_entry),
          .wr_open    (fifo_open),
          .wr_overflow(rx_overflow),
          .rd_clk     (core_clk),
          .rd_rst_n   (core_rst_sync_n),
          .m_valid    (core_rx_valid),
          .m_ready    (core_rx_ready),
          .m_data     (core_rx_entry),
          .m_src_reset(core_rx_src_reset)
      );

      isl_pulse_sync u_overflow_sync (
          .src_clk  (rx_clk[p]),
          .src_rst_n(rx_rst_local_n),
          .src_pulse(rx_overflow),
          .dst_clk  (core_clk),
          .dst_rst_n(core_rst_sync_n),
          .dst_pulse(fifo_overflow[p])
      );

      // Register bus slice of this port's units
      wire [                2:0] pipe_rb_valid;
      wire                       pipe_rb_write;
      wire [`ISL_REG_ADDR_W-1:0] pipe_rb_addr;
      wire [`ISL_REG_DATA_W-1:0] pipe_rb_wdata;
      wire                       pipe_unit_ack;
      wire [`ISL_REG_DATA_W-1:0] pipe_unit_rdata;

      isl_rb_slice #(
          .VALIDS(3)
      ) u_rb_slice (
          .clk(core_clk),
          .rst_n(core_rst_sync_n),
          .s_rb_valid({
            unit_rb_valid[`ISL_UNIT_GATE0+p],
            unit_rb_valid[`ISL_UNIT_PT],
            unit_rb_valid[`ISL_UNIT_PARSE]
          }),
          .s_rb_write(rb_write),
          .s_rb_addr(rb_addr),
          .s_rb_wdata(rb_wdata),
          .s_rb_ack(pipe_rb_ack[p]),
          .s_rb_rdata(pipe_rb_rdata[p*`ISL_REG_DATA_W+:`ISL_REG_DATA_W]),
          .m_rb_valid(pipe_rb_valid),
          .m_rb_write(pipe_rb_write),
          .m_rb_addr(pipe_rb_addr),
          .m_rb_wdata(pipe_rb_wdata),
          .m_rb_ack(pipe_unit_ack),
          .m_rb_rdata(pipe_unit_rdata)
      );

      // Analysis units, record builder and record buffer
      isl_port_pipe #(
          .PORT(p)
      ) u_port_pipe (
          .clk            (core_clk),
          .rst_n          (core_rst_sync_n),
          .core_time      (core_time),
          .step_pending   (step_pending),
          .step_time      (step_time),
          .step_epoch     (step_epoch),
          .step_offset    (step_offset),
          .cfg_apply      (cfg_apply),
          .cfg_key        (cfg_key),
          .cfg_tag        (cfg_tag),
          .cfg_latcomp    (cfg_latcomp[p*`ISL_LATCOMP_W+:`ISL_LATCOMP_W]),
          .cfg_snap_len   (cfg_snap_len[p*`ISL_LEN_W+:`ISL_LEN_W]),
          .cfg_filter_en  (cfg_filter_en[p]),
          .cfg_filter_mask(cfg_filter_mask[p*`ISL_FILT_W+:`ISL_FILT_W]),
          .cfg_filter_cmp (cfg_filter_cmp[p*`ISL_CMPS+:`ISL_CMPS]),
          .cfg_preempt    (cfg_preempt[p]),
          .rb_valid_parse (pipe_rb_valid[0]),
          .rb_valid_pt    (pipe_rb_valid[1]),
          .rb_valid_gate  (pipe_rb_valid[2]),
          .rb_write       (pipe_rb_write),
          .rb_addr        (pipe_rb_addr),
          .rb_wdata       (pipe_rb_wdata),
          .rb_ack         (pipe_unit_ack),
          .rb_rdata       (pipe_unit_rdata),
          .s_rx_valid     (core_rx_valid),
          .s_rx_ready     (core_rx_ready),
          .s_rx_entry     (core_rx_entry),
          .s_rx_src_reset (core_rx_src_reset),
          .m_sid_valid    (sid_req_valid[p]),
          .m_sid_key      (sid_req_key[p*`ISL_SKEY_W+:`ISL_SKEY_W]),
          .s_sid_valid    (sid_rsp_valid[p]),
          .s_sid_hit      (sid_rsp_hit[p]),
          .s_sid_handle   (sid_rsp_handle[p*`ISL_HANDLE_W+:`ISL_HANDLE_W]),
          .m_ph_valid     (ph_valid[p]),
          .m_ph_data      (ph_data[p*`ISL_PH_W+:`ISL_PH_W]),
          .m_desc_valid   (desc_valid[p]),
          .m_desc_ready   (desc_ready[p]),
          .m_desc_time    (desc_time[p*TW+:TW]),
          .m_desc_addr    (desc_addr[p*`ISL_RB_WORD_AW+:`ISL_RB_WORD_AW]),
          .m_desc_len     (desc_len[p*`ISL_REC_LEN_W+:`ISL_REC_LEN_W]),
          .wm_busy        (wm_busy[p]),
          .wm_time        (wm_time[p*TW+:TW]),
          .s_rd_valid     (rbuf_rd_valid[p]),
          .s_rd_ready     (rbuf_rd_ready[p]),
          .s_rd_addr      (rbuf_rd_addr[p*`ISL_RB_LINE_AW+:`ISL_RB_LINE_AW]),
          .m_rd_valid     (rbuf_rdata_valid[p]),
          .m_rd_data      (rbuf_rdata[p*`ISL_RB_LINE_W+:`ISL_RB_LINE_W]),
          .s_rel_valid    (rbuf_rel_valid[p]),
          .s_rel_len      (rbuf_rel_len[p*`ISL_REC_LEN_W+:`ISL_REC_LEN_W]),
          .m_ev_valid     (evb_valid[p]),
          .m_ev_data      (evb_data[p*`ISL_EV_W+:`ISL_EV_W]),
          .ev_drop_count  (evb_drop_count[p*`ISL_CNT_W+:`ISL_CNT_W]),
          .ev_queue_peak  (evb_queue_peak[p*`ISL_EVB_QUEUE_CNT_W+:`ISL_EVB_QUEUE_CNT_W]),
          .counters       (bld_counters[p*`ISL_BLD_CNT_N*`ISL_CNT_W+:`ISL_BLD_CNT_N*`ISL_CNT_W])
      );
    end
  endgenerate

  // =========================================================================
  // Record lane
  // =========================================================================
  wire                       item_valid;
  wire                       item_ready;
  wire [    `ISL_ITEM_W-1:0] item_kind;
  wire [    `ISL_PORT_W-1:0] item_port;
  wire [             TW-1:0] item_time;
  wire [`ISL_RB_WORD_AW-1:0] item_addr;
  wire [ `ISL_REC_LEN_W-1:0] item_len;
  wire                       item_late;
  wire [             TW-1:0] rec_release_point;
  wire                       notice_valid;
  wire [             TW-1:0] notice_time;
  wire                       notice_passed;

  isl_event_merger u_event_merger (
      .clk          (core_clk),
      .rst_n        (core_rst_sync_n),
      .core_time    (core_time),
      .cfg_latcomp  (cfg_latcomp),
      .s_desc_valid (desc_valid),
      .s_desc_ready (desc_ready),
      .s_desc_time  (desc_time),
      .s_desc_addr  (desc_addr),
      .s_desc_len   (desc_len),
      .wm_busy      (wm_busy),
      .wm_time      (wm_time),
      .step_pending (step_pending),
      .step_time    (step_time),
      .notice_valid (notice_valid),
      .notice_time  (notice_time),
      .notice_passed(notice_passed),
      .m_item_valid (item_valid),
      .m_item_ready (item_ready),
      .m_item_kind  (item_kind),
      .m_item_port  (item_port),
      .m_item_time  (item_time),
      .m_item_addr  (item_addr),
      .m_item_len   (item_len),
      .m_item_late  (item_late),
      .late_count   (merge_late_count),
      .release_point(rec_release_point)
  );

  // =========================================================================
  // Capture packer and staging
  // =========================================================================
  wire                        stg_rd_valid;
  wire                        stg_rd_ready;
  wire [  `ISL_STG_PTR_W-2:0] stg_rd_line;
  wire                        stg_rdata_valid;
  wire [ `ISL_STG_LINE_W-1:0] stg_rdata;
  wire [  `ISL_STG_PTR_W-1:0] stg_commit_ptr;
  wire [  `ISL_STG_PTR_W-1:0] stg_free_ptr;

  wire                        buf_valid;
  wire                        buf_ready;
  wire [  `ISL_STG_PTR_W-1:0] buf_lines;
  wire [`ISL_BUF_BYTES_W-1:0] buf_bytes;
  wire [      `ISL_CNT_W-1:0] buf_records;
  wire [       `ISL_NS_W-1:0] buf_first;
  wire [       `ISL_NS_W-1:0] buf_last;
  wire [                 3:0] buf_flags;
  wire                        buf_open;

  wire                        dma_running;
  wire                        dma_buf_done;
  wire                        dma_error;
  wire [    `ISL_BUFSZ_W-1:0] cfg_buf_size;

  isl_capture_packer u_capture_packer (
      .clk              (core_clk),
      .rst_n            (core_rst_sync_n),
      .core_time        (core_time),
      .cfg_capture_en   (cfg_capture_en),
      .cfg_mode         (cfg_mode),
      .cfg_close_timeout(cfg_close_timeout),
      .cfg_buf_size     (cfg_buf_size),
      .s_trig_valid     (fire_valid),
      .s_trig_seq       (fire_seq),
      .s_trig_event_time(fire_event_time),
      .s_trig_fire_time (fire_time),
      .s_trig_late      (fire_late),
      .s_trig_stop      (fire_stop),
      .cfg_post_count   (post_count),
      .notice_valid     (notice_valid),
      .notice_time      (notice_time),
      .notice_passed    (notice_passed),
      .s_item_valid     (item_valid),
      .s_item_ready     (item_ready),
      .s_item_kind      (item_kind),
      .s_item_port      (item_port),
      .s_item_time      (item_time),
      .s_item_addr      (item_addr),
      .s_item_len       (item_len),
      .s_item_late      (item_late),
      .m_rd_valid       (rbuf_rd_valid),
      .m_rd_ready       (rbuf_rd_ready),
      .m_rd_addr        (rbuf_rd_addr),
      .s_rd_valid       (rbuf_rdata_valid),
      .s_rd_data        (rbuf_rdata),
      .m_rel_valid      (rbuf_rel_valid),
      .m_rel_len        (rbuf_rel_len),
      .step_epoch       (step_epoch),
      .step_offset      (step_offset),
      .step_ack         (step_ack),
      .s_stg_rd_valid   (stg_rd_valid),
      .s_stg_rd_ready   (stg_rd_ready),
      .s_stg_rd_line    (stg_rd_line),
      .m_stg_rd_valid   (stg_rdata_valid),
      .m_stg_rd_data    (stg_rdata),
      .stg_commit_ptr   (stg_commit_ptr),
      .stg_free_ptr     (stg_free_ptr),
      .m_buf_valid      (buf_valid),
      .m_buf_ready      (buf_ready),
      .m_buf_lines      (buf_lines),
      .m_buf_bytes      (buf_bytes),
      .m_buf_records    (buf_records),
      .m_buf_first      (buf_first),
      .m_buf_last       (buf_last),
      .m_buf_flags      (buf_flags),
      .dma_running      (dma_running),
      .dma_buf_done     (dma_buf_done),
      .dma_error        (dma_error),
      .buf_open         (buf_open),
      .counters         (pk_counters)
  );

  // =========================================================================
  // DMA
  // =========================================================================
  isl_dma u_dma (
      .clk           (core_clk),
      .rst_n         (core_rst_sync_n),
      .core_time     (core_time),
      .rb_valid      (dma_rb_valid),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_ack        (dma_rb_ack),
      .rb_rdata      (dma_rb_rdata),
      .cfg_buf_size  (cfg_buf_size),
      .m_stg_rd_valid(stg_rd_valid),
      .m_stg_rd_ready(stg_rd_ready),
      .m_stg_rd_line (stg_rd_line),
      .s_stg_rd_valid(stg_rdata_valid),
      .s_stg_rd_data (stg_rdata),
      .stg_commit_ptr(stg_commit_ptr),
      .stg_free_ptr  (stg_free_ptr),
      .s_buf_valid   (buf_valid),
      .s_buf_ready   (buf_ready),
      .s_buf_lines   (buf_lines),
      .s_buf_bytes   (buf_bytes),
      .s_buf_records (buf_records),
      .s_buf_first   (buf_first),
      .s_buf_last    (buf_last),
      .s_buf_flags   (buf_flags),
      .buf_open      (buf_open),
      .dma_running   (dma_running),
      .dma_buf_done  (dma_buf_done),
      .dma_error     (dma_error),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .irq           (dma_irq)
  );

  // =========================================================================
  // Stream identification
  // =========================================================================
  wire                       sid_rb_ack;
  wire [`ISL_REG_DATA_W-1:0] sid_rb_rdata;
  wire                       sid_unit_valid;
  wire                       sid_unit_write;
  wire [`ISL_REG_ADDR_W-1:0] sid_unit_addr;
  wire [`ISL_REG_DATA_W-1:0] sid_unit_wdata;
  wire                       sid_unit_ack;
  wire [`ISL_REG_DATA_W-1:0] sid_unit_rdata;

  isl_rb_slice #(
      .VALIDS(1)
  ) u_sid_rb_slice (
      .clk       (core_clk),
      .rst_n     (core_rst_sync_n),
      .s_rb_valid(unit_rb_valid[`ISL_UNIT_SID]),
      .s_rb_write(rb_write),
      .s_rb_addr (rb_addr),
      .s_rb_wdata(rb_wdata),
      .s_rb_ack  (sid_rb_ack),
      .s_rb_rdata(sid_rb_rdata),
      .m_rb_valid(sid_unit_valid),
      .m_rb_write(sid_unit_write),
      .m_rb_addr (sid_unit_addr),
      .m_rb_wdata(sid_unit_wdata),
      .m_rb_ack  (sid_unit_ack),
      .m_rb_rdata(sid_unit_rdata)
  );

  isl_stream_id u_stream_id (
      .clk         (core_clk),
      .rst_n       (core_rst_sync_n),
      .rb_valid    (sid_unit_valid),
      .rb_write    (sid_unit_write),
      .rb_addr     (sid_unit_addr),
      .rb_wdata    (sid_unit_wdata),
      .rb_ack      (sid_unit_ack),
      .rb_rdata    (sid_unit_rdata),
      .s_req_valid (sid_req_valid),
      .s_req_key   (sid_req_key),
      .m_rsp_valid (sid_rsp_valid),
      .m_rsp_hit   (sid_rsp_hit),
      .m_rsp_handle(sid_rsp_handle)
  );

  // =========================================================================
  // Event path: trigger inputs, event lane, FRER, statistics, correlator and
  // trigger sequencers
  // =========================================================================
  wire                       ana_rb_ack;
  wire [`ISL_REG_DATA_W-1:0] ana_rb_rdata;
  wire [                3:0] ana_unit_valid;
  wire                       ana_unit_write;
  wire [`ISL_REG_ADDR_W-1:0] ana_unit_addr;
  wire [`ISL_REG_DATA_W-1:0] ana_unit_wdata;
  wire                       ana_unit_ack;
  wire [`ISL_REG_DATA_W-1:0] ana_unit_rdata;

  isl_rb_slice #(
      .VALIDS(4)
  ) u_ana_rb_slice (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .s_rb_valid({
        unit_rb_valid[`ISL_UNIT_CORR],
        unit_rb_valid[`ISL_UNIT_STATS],
        unit_rb_valid[`ISL_UNIT_FRER],
        unit_rb_valid[`ISL_UNIT_TRIG]
      }),
      .s_rb_write(rb_write),
      .s_rb_addr(rb_addr),
      .s_rb_wdata(rb_wdata),
      .s_rb_ack(ana_rb_ack),
      .s_rb_rdata(ana_rb_rdata),
      .m_rb_valid(ana_unit_valid),
      .m_rb_write(ana_unit_write),
      .m_rb_addr(ana_unit_addr),
      .m_rb_wdata(ana_unit_wdata),
      .m_rb_ack(ana_unit_ack),
      .m_rb_rdata(ana_unit_rdata)
  );

  isl_analysis u_analysis (
      .clk             (core_clk),
      .rst_n           (core_rst_sync_n),
      .core_time       (core_time),
      .core_time_next  (core_time_next),
      .cfg_apply       (cfg_apply),
      .cfg_key         (cfg_key),
      .cfg_latcomp     (cfg_latcomp),
      .cfg_role        (cfg_role),
      .cfg_pair        (cfg_pair),
      .cfg_pair_valid  (cfg_pair_valid),
      .step_pending    (step_pending),
      .step_time       (step_time),
      .step_epoch      (step_epoch),
      .step_offset     (step_offset),
      .rb_valid_trig   (ana_unit_valid[0]),
      .rb_valid_frer   (ana_unit_valid[1]),
      .rb_valid_stats  (ana_unit_valid[2]),
      .rb_valid_corr   (ana_unit_valid[3]),
      .rb_write        (ana_unit_write),
      .rb_addr         (ana_unit_addr),
      .rb_wdata        (ana_unit_wdata),
      .rb_ack          (ana_unit_ack),
      .rb_rdata        (ana_unit_rdata),
      .evb_valid       (evb_valid),
      .evb_data        (evb_data),
      .evb_drop_count  (evb_drop_count),
      .evb_queue_peak  (evb_queue_peak),
      .sid_valid       (sid_rsp_valid),
      .sid_hit         (sid_rsp_hit),
      .sid_handle      (sid_rsp_handle),
      .ph_valid        (ph_valid),
      .ph_data         (ph_data),
      .rec_release_time(rec_release_point),
      .bld_counters    (bld_counters),
      .pk_counters     (pk_counters),
      .merge_late_count(merge_late_count),
      .trig_in         (trig_in),
      .trig_out        (trig_out),
      .fire_valid      (fire_valid),
      .fire_seq        (fire_seq),
      .fire_event_time (fire_event_time),
      .fire_time       (fire_time),
      .fire_late       (fire_late),
      .fire_stop       (fire_stop),
      .post_count      (post_count)
  );

  // =========================================================================
  // Register bus return
  // =========================================================================
  // Read data is taken only with its unit's acknowledge, because a unit may
  // hold stale data between accesses.
  assign unit_rb_ack = (|pipe_rb_ack) || sid_rb_ack || ana_rb_ack;
  assign unit_rb_rdata = ({`ISL_REG_DATA_W{sid_rb_ack}} & sid_rb_rdata) |
                         ({`ISL_REG_DATA_W{ana_rb_ack}} & ana_rb_rdata) |
                         ({`ISL_REG_DATA_W{pipe_rb_ack[0]}} & pipe_rb_rdata[0*`ISL_REG_DATA_W+:`ISL_REG_DATA_W]) |
                         ({`ISL_REG_DATA_W{pipe_rb_ack[1]}} & pipe_rb_rdata[1*`ISL_REG_DATA_W+:`ISL_REG_DATA_W]) |
                         ({`ISL_REG_DATA_W{pipe_rb_ack[2]}} & pipe_rb_rdata[2*`ISL_REG_DATA_W+:`ISL_REG_DATA_W]) |
                         ({`ISL_REG_DATA_W{pipe_rb_ack[3]}} & pipe_rb_rdata[3*`ISL_REG_DATA_W+:`ISL_REG_DATA_W]);

endmodule
