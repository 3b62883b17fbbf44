// =============================================================================
// isl_regs_checker.sv : register block protocol assertions
// =============================================================================

`include "isl_defs.vh"

module isl_regs_checker (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [         `ISL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                                 s_axil_awvalid,
    input wire                                 s_axil_awready,
    input wire [         `ISL_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [       `ISL_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input wire                                 s_axil_wvalid,
    input wire                                 s_axil_wready,
    input wire [                          1:0] s_axil_bresp,
    input wire                                 s_axil_bvalid,
    input wire                                 s_axil_bready,
    input wire [         `ISL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire                                 s_axil_arvalid,
    input wire                                 s_axil_arready,
    input wire [         `ISL_AXIL_DATA_W-1:0] s_axil_rdata,
    input wire [                          1:0] s_axil_rresp,
    input wire                                 s_axil_rvalid,
    input wire                                 s_axil_rready,
    input wire                                 rb_write,
    input wire [          `ISL_REG_ADDR_W-1:0] rb_addr,
    input wire [          `ISL_REG_DATA_W-1:0] rb_wdata,
    input wire                                 tb_rb_valid,
    input wire                                 tb_rb_ack,
    input wire                                 dma_rb_valid,
    input wire                                 dma_rb_ack,
    input wire                                 sched_valid,
    input wire                                 sched_now,
    input wire [               `ISL_SEC_W-1:0] sched_sec,
    input wire [             `ISL_PTPNS_W-1:0] sched_ns,
    input wire                                 act_valid,
    input wire                                 pcfg_apply,
    input wire [   `ISL_PORTS*`ISL_PCFG_W-1:0] pcfg_data,
    input wire                                 cfg_apply,
    input wire [                `ISL_NS_W-1:0] cfg_key,
    input wire [               `ISL_TAG_W-1:0] cfg_tag,
    input wire [    `ISL_PORTS*`ISL_LEN_W-1:0] cfg_snap_len,
    input wire [               `ISL_PORTS-1:0] cfg_filter_en,
    input wire [   `ISL_PORTS*`ISL_FILT_W-1:0] cfg_filter_mask,
    input wire [`ISL_PORTS*`ISL_LATCOMP_W-1:0] cfg_latcomp,
    input wire                                 irq
);

    // =========================================================================
    // Outstanding transfers
    // =========================================================================
    reg aw_open;
    reg w_open;
    reg ar_open;
    reg sched_open;

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_open    <= 1'b0;
            w_open     <= 1'b0;
            ar_open    <= 1'b0;
            sched_open <= 1'b0;
        end else begin
            if (s_axil_bvalid && s_axil_bready) begin
                aw_open <= 1'b0;
                w_open  <= 1'b0;
            end else begin
                if (s_axil_awvalid && s_axil_awready) aw_open <= 1'b1;
                if (s_axil_wvalid && s_axil_wready) w_open <= 1'b1;
            end
            if (s_axil_rvalid && s_axil_rready) ar_open <= 1'b0;
            else if (s_axil_arvalid && s_axil_arready) ar_open <= 1'b1;
            if (sched_valid) sched_open <= 1'b1;
            else if (act_valid) sched_open <= 1'b0;
        end
    end

    // =========================================================================
    // Reset
    // =========================================================================
    a_quiet_in_reset :
    assert property (@(posedge clk)
        !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
                   && !s_axil_bvalid && !s_axil_rvalid);

    a_no_x_control :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {
            s_axil_awready,
            s_axil_wready,
            s_axil_arready,
            s_axil_bvalid,
            s_axil_rvalid,
            tb_rb_valid,
            dma_rb_valid,
            sched_valid,
            cfg_apply,
            pcfg_apply,
            irq
        }
    ));

    // =========================================================================
    // AXI4-Lite, master side
    // =========================================================================
    a_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
        s_axil_awaddr
    ));

    a_w_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
        {s_axil_wdata, s_axil_wstrb}
    ));

    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
        s_axil_araddr
    ));

    // =========================================================================
    // AXI4-Lite, slave side
    // =========================================================================
    a_b_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
        s_axil_bresp
    ));

    a_r_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
        {s_axil_rdata, s_axil_rresp}
    ));

    a_b_after_aw_and_w :
    assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);

    a_r_after_ar :
    assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open);

    a_one_write :
    assert property (@(posedge clk) disable iff (!rst_n) aw_open |-> !s_axil_awready);

    a_one_write_data :
    assert property (@(posedge clk) disable iff (!rst_n) w_open |-> !s_axil_wready);

    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) ar_open |-> !s_axil_arready);

    a_resp_codes :
    assert property (@(posedge clk) disable iff (!rst_n)
        (s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10)
        and (s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10));

    a_rdata_known :
    assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !$isunknown(
        {s_axil_rdata, s_axil_rresp}
    ));

    // =========================================================================
    // Internal register bus
    // =========================================================================
    a_rb_one_slave :
    assert property (@(posedge clk) disable iff (!rst_n) !(tb_rb_valid && dma_rb_valid));

    a_rb_tb_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        tb_rb_valid && !tb_rb_ack |=> tb_rb_valid && $stable(
        {rb_write, rb_addr, rb_wdata}
    ));

    a_rb_dma_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_rb_valid && !dma_rb_ack |=> dma_rb_valid && $stable(
        {rb_write, rb_addr, rb_wdata}
    ));

    a_rb_tb_end :
    assert property (@(posedge clk) disable iff (!rst_n) tb_rb_valid && tb_rb_ack |=> !tb_rb_valid);

    a_rb_dma_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_rb_valid && dma_rb_ack |=> !dma_rb_valid);

    a_rb_tb_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        tb_rb_valid |-> rb_addr[19:12] == 8'h01 && rb_addr[1:0] == 2'b00);

    a_rb_dma_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_rb_valid |-> rb_addr[19:12] == 8'h02 && rb_addr[1:0] == 2'b00);

    a_rb_tb_ack_valid :
    assert property (@(posedge clk) disable iff (!rst_n) tb_rb_ack |-> tb_rb_valid);

    a_rb_dma_ack_valid :
    assert property (@(posedge clk) disable iff (!rst_n) dma_rb_ack |-> dma_rb_valid);

    a_rb_no_response_clash :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tb_rb_valid || dma_rb_valid) |-> !(rb_write ? s_axil_bvalid : s_axil_rvalid));

    // =========================================================================
    // Apply
    // =========================================================================
    a_sched_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) sched_valid |=> !sched_valid);

    a_sched_one_open :
    assert property (@(posedge clk) disable iff (!rst_n) sched_valid |-> !sched_open);

    a_sched_known :
    assert property (@(posedge clk) disable iff (!rst_n) sched_valid |-> !$isunknown(
        {sched_now, sched_sec, sched_ns}
    ));

    a_apply_together :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_apply == pcfg_apply);

    a_apply_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_apply |=> !cfg_apply);

    // Every apply, the one after reset included, carries the next tag
    a_tag_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_apply |-> cfg_tag == $past(cfg_tag) + 2'd1);

    a_tag_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !cfg_apply |-> $stable(cfg_tag));

    a_cfg_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !cfg_apply |=> cfg_apply || $stable(
        {cfg_key, cfg_snap_len, cfg_filter_en, cfg_filter_mask, pcfg_data}
    ));

    // lane lag against the applied LATCOMP
    genvar p;
    generate
        for (p = 0; p < 4; p = p + 1) begin : g_lag
            wire [`ISL_PCFG_W-1:0] word = pcfg_data[p*`ISL_PCFG_W+:`ISL_PCFG_W];
            wire [31:0] lag = cfg_latcomp[p*32+:32];
            wire [31:0] applied = word[`ISL_PCFG_LATCOMP];

            // Last cycle's lag is held in flops here rather than read through
            // $past, because Verilator gives $past of a wire declared in a
            // generate loop the history of the first iteration's wire.
            reg  [31:0] lag_last;
            reg         quiet_last;

            always @(posedge clk) begin
                lag_last   <= lag;
                quiet_last <= rst_n && !cfg_apply;
            end

            a_lag_covers_applied :
            assert property (@(posedge clk) disable iff (!rst_n) lag >= applied);
            a_lag_settles_to_applied :
            assert property (@(posedge clk) disable iff (!rst_n)
                quiet_last |-> cfg_apply || lag == lag_last || lag == applied);
            a_lag_never_rises :
            assert property (@(posedge clk) disable iff (!rst_n)
                quiet_last |-> cfg_apply || lag <= lag_last);
        end
    endgenerate

    a_cfg_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {cfg_key, cfg_snap_len, cfg_filter_en, cfg_filter_mask, cfg_latcomp, pcfg_data}
    ));

endmodule

bind isl_regs isl_regs_checker u_regs_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .rb_write       (rb_write),
    .rb_addr        (rb_addr),
    .rb_wdata       (rb_wdata),
    .tb_rb_valid    (tb_rb_valid),
    .tb_rb_ack      (tb_rb_ack),
    .dma_rb_valid   (dma_rb_valid),
    .dma_rb_ack     (dma_rb_ack),
    .sched_valid    (sched_valid),
    .sched_now      (sched_now),
    .sched_sec      (sched_sec),
    .sched_ns       (sched_ns),
    .act_valid      (act_valid),
    .pcfg_apply     (pcfg_apply),
    .pcfg_data      (pcfg_data),
    .cfg_apply      (cfg_apply),
    .cfg_key        (cfg_key),
    .cfg_tag        (cfg_tag),
    .cfg_snap_len   (cfg_snap_len),
    .cfg_filter_en  (cfg_filter_en),
    .cfg_filter_mask(cfg_filter_mask),
    .cfg_latcomp    (cfg_latcomp),
    .irq            (irq)
);
