// =============================================================================
// isl_hdr_parser.v : per-port header parser
// =============================================================================

`include "isl_defs.vh"
`include "isl_hdr_parser.vh"

module isl_hdr_parser #(
    parameter PORT = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   cfg_apply,
    input  wire                   rb_valid,
    input  wire                   rb_write,
    input  wire [           19:0] rb_addr,
    input  wire [           31:0] rb_wdata,
    output wire                   rb_ack,
    output wire [           31:0] rb_rdata,
    input  wire                   s_rx_valid,
    input  wire [ `ISL_RXE_W-1:0] s_rx_entry,
    output wire [           15:0] pw_cmp,
    output wire [            2:0] pw_oct,
    output wire                   pe_valid,
    output wire [            2:0] pe_class,
    output wire                   pc_valid,
    output wire [            2:0] pc_class,
    output wire                   ph_valid,
    output wire [  `ISL_PH_W-1:0] ph_data,
    output wire                   m_sid_valid,
    output wire [`ISL_SKEY_W-1:0] m_sid_key,
    input  wire                   s_sid_valid,
    input  wire                   s_sid_hit,
    input  wire [           11:0] s_sid_handle
);

  localparam N = `ISL_CMPS;

  // ===========================================================================
  // Registers
  // ===========================================================================
  wire [`ISL_HP_G1_W-1:0] cfg_g1;
  wire [`ISL_HP_G2_W-1:0] cfg_g2;
  wire [`ISL_HP_G3_W-1:0] cfg_g3;
  wire                    s0_start;
  wire                    s1_start;
  wire                    s2_start;

  isl_hdr_regs #(
      .PORT(PORT)
  ) u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_apply(cfg_apply),
      .rb_valid (rb_valid),
      .rb_write (rb_write),
      .rb_addr  (rb_addr),
      .rb_wdata (rb_wdata),
      .rb_ack   (rb_ack),
      .rb_rdata (rb_rdata),
      .s0_start (s0_start),
      .s0_bank  (s_rx_entry[`ISL_RXE_BANK]),
      .cfg_g1   (cfg_g1),
      .cfg_g2   (cfg_g2),
      .cfg_g3   (cfg_g3)
  );

  // ===========================================================================
  // Windows, header buffers and layer 2
  // ===========================================================================
  wire [      `ISL_HP_HB_W-1:0] s1_hb_next;
  wire [     `ISL_HP_POS_W-1:0] s1_rel;
  wire [      `ISL_HP_D1_W-1:0] s1_d1_now;
  wire [      `ISL_HP_D1_W-1:0] s1_d1_prev;
  wire                          s1_data;
  wire                          s1_restart;
  wire                          s1_ctx;
  wire                          s1_last;
  wire                          s1_orphan;
  wire                          s1_class_done;
  wire                          s2_valid;
  wire                          s2_data;
  wire                          s2_last;
  wire                          s2_ctx;
  wire                          s2_restart;
  wire [     `ISL_HP_WIN_W-1:0] s2_window;
  wire [     `ISL_HP_CNT_W-1:0] s2_cnt;
  wire                          s2_tail;
  wire [     `ISL_HP_POS_W-1:0] s2_rel;
  wire [  N*`ISL_HP_DIST_W-1:0] s2_dist;
  wire [N*`ISL_HP_ANCHOR_W-1:0] s2_anchor;
  wire [    2*`ISL_HP_HB_W-1:0] hb;
  wire [    2*`ISL_HP_D1_W-1:0] d1;

  isl_hdr_front u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rx_valid   (s_rx_valid),
      .s_rx_entry   (s_rx_entry),
      .cfg_g1       (cfg_g1),
      .s0_start     (s0_start),
      .s1_start     (s1_start),
      .s1_hb_next   (s1_hb_next),
      .s1_rel       (s1_rel),
      .s1_d1_now    (s1_d1_now),
      .s1_d1_prev   (s1_d1_prev),
      .s1_data      (s1_data),
      .s1_restart   (s1_restart),
      .s1_ctx       (s1_ctx),
      .s1_last      (s1_last),
      .s1_orphan    (s1_orphan),
      .s1_class_done(s1_class_done),
      .s2_valid     (s2_valid),
      .s2_data      (s2_data),
      .s2_start     (s2_start),
      .s2_last      (s2_last),
      .s2_ctx       (s2_ctx),
      .s2_restart   (s2_restart),
      .s2_window    (s2_window),
      .s2_cnt       (s2_cnt),
      .s2_tail      (s2_tail),
      .s2_rel       (s2_rel),
      .s2_dist      (s2_dist),
      .s2_anchor    (s2_anchor),
      .hb           (hb),
      .d1           (d1)
  );

  // ===========================================================================
  // Stream key and lookup
  // ===========================================================================
  wire                     key_complete;
  wire [  `ISL_SKEY_W-1:0] key;
  wire [         2*19-1:0] ctx_state;
  wire                     rsp_valid;
  wire [`ISL_HP_SEQ_W-1:0] rsp_seq;
  wire                     rsp_hit;
  wire [`ISL_HANDLE_W-1:0] rsp_handle;
  wire                     drop_valid;
  wire [`ISL_HP_SEQ_W-1:0] drop_seq;

  isl_hdr_key u_key (
      .hb_next (s1_hb_next),
      .rel     (s1_rel),
      .d1_now  (s1_d1_now),
      .d1_prev (s1_d1_prev),
      .cfg_g1  (cfg_g1),
      .complete(key_complete),
      .key     (key)
  );

  isl_hdr_lookup u_lookup (
      .clk         (clk),
      .rst_n       (rst_n),
      .s1_data     (s1_data),
      .s1_restart  (s1_restart),
      .s1_ctx      (s1_ctx),
      .key_complete(key_complete),
      .key         (key),
      .m_sid_valid (m_sid_valid),
      .m_sid_key   (m_sid_key),
      .s_sid_valid (s_sid_valid),
      .s_sid_hit   (s_sid_hit),
      .s_sid_handle(s_sid_handle),
      .ctx_state   (ctx_state),
      .rsp_valid   (rsp_valid),
      .rsp_seq     (rsp_seq),
      .rsp_hit     (rsp_hit),
      .rsp_handle  (rsp_handle),
      .drop_valid  (drop_valid),
      .drop_seq    (drop_seq)
  );

  // ===========================================================================
  // Comparators
  // ===========================================================================
  wire [             N-1:0] s3_matched;
  wire [2*`ISL_HP_D2_W-1:0] d2;

  isl_hdr_cmp u_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_g2    (cfg_g2),
      .s2_data   (s2_data),
      .s2_start  (s2_start),
      .s2_restart(s2_restart),
      .s2_ctx    (s2_ctx),
      .s2_window (s2_window),
      .s2_cnt    (s2_cnt),
      .s2_tail   (s2_tail),
      .s2_dist   (s2_dist),
      .s2_anchor (s2_anchor),
      .d1        (d1),
      .d2        (d2),
      .pw_cmp    (pw_cmp),
      .pw_oct    (pw_oct),
      .s3_matched(s3_matched)
  );

  // ===========================================================================
  // Layer 3, layer 4 and PTP
  // ===========================================================================
  wire [2*`ISL_HP_D3_W-1:0] d3;
  wire [2*`ISL_HP_D4_W-1:0] d4;
  wire                      s3_valid;
  wire                      s3_last;
  wire                      s3_ctx;
  wire [ `ISL_HP_POS_W-1:0] s3_rel;
  wire                      s4_valid;
  wire                      s4_last;
  wire                      s4_ctx;
  wire                      s5_valid;
  wire                      s5_last;
  wire                      s5_ctx;

  isl_hdr_decode u_decode (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_g3  (cfg_g3),
      .s2_valid(s2_valid),
      .s2_data (s2_data),
      .s2_start(s2_start),
      .s2_last (s2_last),
      .s2_ctx  (s2_ctx),
      .s2_rel  (s2_rel),
      .hb      (hb),
      .d1      (d1),
      .d2      (d2),
      .d3      (d3),
      .d4      (d4),
      .s3_valid(s3_valid),
      .s3_last (s3_last),
      .s3_ctx  (s3_ctx),
      .s3_rel  (s3_rel),
      .s4_valid(s4_valid),
      .s4_last (s4_last),
      .s4_ctx  (s4_ctx),
      .s5_valid(s5_valid),
      .s5_last (s5_last),
      .s5_ctx  (s5_ctx)
  );

  // ===========================================================================
  // Frame class
  // ===========================================================================
  // The early class goes out once per mPacket, in the first entry in which the
  // class is settled. An orphan never releases octets, so it is settled at its
  // START, and an mPacket that ends unsettled goes out at its END.
  reg early_sent_reg;
  reg early_s2_valid_reg;
  reg [2:0] early_s2_class_reg;
  reg pe_valid_reg;
  reg [2:0] pe_class_reg;
  reg pc_valid_reg;
  reg [2:0] pc_class_reg;

  wire early_open = s1_start || !early_sent_reg;
  wire early_fire = early_open && (s1_start || s1_data) && (s1_class_done || s1_orphan || s1_last);

  wire [`ISL_HP_D1_W-1:0] d1_s2 = s2_ctx ? d1[`ISL_HP_D1_W+:`ISL_HP_D1_W] : d1[0+:`ISL_HP_D1_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      early_sent_reg     <= 1'b0;
      early_s2_valid_reg <= 1'b0;
      early_s2_class_reg <= 3'd0;
      pe_valid_reg       <= 1'b0;
      pe_class_reg       <= 3'd0;
      pc_valid_reg       <= 1'b0;
      pc_class_reg       <= 3'd0;
    end else begin
      if (s1_start || s1_data) begin
        early_sent_reg <= early_fire || !early_open;
      end
      early_s2_valid_reg <= early_fire;
      early_s2_class_reg <= early_fire ? s1_d1_now[`ISL_HP_D1_CLASS] : 3'd0;
      pe_valid_reg       <= early_s2_valid_reg;
      pe_class_reg       <= early_s2_class_reg;
      pc_valid_reg       <= s2_last;
      pc_class_reg       <= s2_last ? d1_s2[`ISL_HP_D1_CLASS] : 3'd0;
    end
  end

  assign pe_valid = pe_valid_reg;
  assign pe_class = pe_class_reg;
  assign pc_valid = pc_valid_reg;
  assign pc_class = pc_class_reg;

  // ===========================================================================
  // Result
  // ===========================================================================
  isl_hdr_result u_result (
      .clk       (clk),
      .rst_n     (rst_n),
      .s2_last   (s2_last),
      .s2_ctx    (s2_ctx),
      .d1        (d1),
      .ctx_state (ctx_state),
      .s3_last   (s3_last),
      .s3_ctx    (s3_ctx),
      .s3_rel    (s3_rel),
      .s3_matched(s3_matched),
      .d2        (d2),
      .hb        (hb),
      .s4_ctx    (s4_ctx),
      .d3        (d3),
      .s5_ctx    (s5_ctx),
      .d4        (d4),
      .rsp_valid (rsp_valid),
      .rsp_seq   (rsp_seq),
      .rsp_hit   (rsp_hit),
      .rsp_handle(rsp_handle),
      .drop_valid(drop_valid),
      .drop_seq  (drop_seq),
      .ph_valid  (ph_valid),
      .ph_data   (ph_data)
  );

  wire unused_stages = &{1'b0, s3_valid, s4_valid, s4_last, s5_valid, s5_last, d1_s2};

endmodule
