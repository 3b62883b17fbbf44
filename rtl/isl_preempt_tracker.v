// =============================================================================
// isl_preempt_tracker.v : per-port IEEE 802.3br preemption tracker
// =============================================================================

`include "isl_defs.vh"
`include "isl_preempt_tracker.vh"

module isl_preempt_tracker #(
    parameter PORT = 0
) (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire cfg_preempt,
    input wire cfg_apply,

    // Register bus
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Receive entries
    input wire                  s_rx_valid,
    input wire [`ISL_RXE_W-1:0] s_rx_entry,
    input wire                  s_rx_src_reset,

    // Parser class, END + ISL_PARSE_LAT
    input wire                 pc_valid,
    input wire [`ISL_TC_W-1:0] pc_class,

    // Gate mirror, per entry and END + ISL_GATE_LAT
    input wire [ `ISL_TCS-1:0] gw_open,
    input wire [ `ISL_TCS-1:0] gw_gap,
    input wire                 pg_valid,
    input wire [`ISL_PG_W-1:0] pg_data,

    // Decisions
    output wire [`ISL_PK_W-1:0] tw_kind,
    output wire [          2:0] tw_oct,
    output wire                 pt_valid,
    output wire [`ISL_PT_W-1:0] pt_data
);

  localparam TW = `ISL_TIME_W;
  localparam LW = `ISL_LEN_W;
  localparam KW = `ISL_PK_W;
  localparam CN = `ISL_PT_CNT_N;
  localparam CFG_W = 1 + 2 * LW;
  localparam [CFG_W-1:0] CFG_RESET = {1'b0, `ISL_PT_MIN_FINAL_RESET, `ISL_PT_MIN_FRAG_RESET};

  // Entries reach the decision stage in cycle ISL_GATE_LAT, next to the gate
  // mirror's outputs, after the input register and DELAY_STAGES more
  localparam DELAY_STAGES = `ISL_GATE_LAT - 1;
  localparam CLASS_STAGES = `ISL_GATE_LAT - `ISL_PARSE_LAT;

  // Decision stage record
  localparam R_KIND_LSB = 0;
  localparam R_FRAME_LSB = R_KIND_LSB + `ISL_KIND_W;
  localparam R_FRAG_LSB = R_FRAME_LSB + 2;
  localparam R_TIME_LSB = R_FRAG_LSB + 2;
  localparam R_MODE = R_TIME_LSB + TW;
  localparam R_CHK_LSB = R_MODE + 1;
  localparam R_OCT_LSB = R_CHK_LSB + `ISL_CHK_W;
  localparam R_SHORT = R_OCT_LSB + 3;
  localparam R_SHORT_FINAL = R_SHORT + 1;
  localparam R_VR_GOOD = R_SHORT_FINAL + 1;
  localparam REC_W = R_VR_GOOD + 1;

  localparam F_VALID = 0;
  localparam F_START = 1;
  localparam F_END = 2;
  localparam F_SRC_RESET = 3;
  localparam FLAG_W = 4;

  // =========================================================================
  // Input stage
  // =========================================================================
  reg                  in_valid_reg;
  reg [`ISL_RXE_W-1:0] in_entry_reg;
  reg                  in_src_reset_reg;

  always @(posedge clk) begin
    in_entry_reg <= s_rx_entry;
    if (!rst_n) begin
      in_valid_reg     <= 1'b0;
      in_src_reset_reg <= 1'b0;
    end else begin
      in_valid_reg     <= s_rx_valid;
      in_src_reset_reg <= s_rx_src_reset;
    end
  end

  wire [      1:0] in_type = in_entry_reg[`ISL_RXE_TYPE];
  wire [     63:0] in_payload = in_entry_reg[`ISL_RXE_PAYLOAD];
  wire [     41:0] in_ctrl = in_entry_reg[`ISL_RXE_CTRL];
  wire             is_start = in_valid_reg && in_type == `ISL_RXT_START;
  wire             is_data = in_valid_reg && in_type == `ISL_RXT_DATA;
  wire             is_end = is_data && in_ctrl[`ISL_RXD_LAST];
  wire [      3:0] in_nbytes = in_ctrl[`ISL_RXD_NBYTES];
  wire [   LW-1:0] in_len = in_ctrl[`ISL_RXD_LEN];

  // -------------------------------------------------------------------------
  // Mode and minimum lengths in effect
  // -------------------------------------------------------------------------
  // Each START selects the bank of its own apply, and the rest of its
  // mPacket keeps it.
  wire [   LW-1:0] min_frag_shadow;
  wire [   LW-1:0] min_final_shadow;
  wire [CFG_W-1:0] cfg_applied;
  wire [CFG_W-1:0] cfg_active;
  reg              held_bank_reg;
  wire             select_bank = is_start ? in_entry_reg[`ISL_RXE_BANK] : held_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_bank_reg <= 1'b0;
    end else begin
      held_bank_reg <= select_bank;
    end
  end

  isl_cfg_bank #(
      .WIDTH(CFG_W),
      .RESET(CFG_RESET)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .shadow   ({cfg_preempt, min_final_shadow, min_frag_shadow}),
      .cfg_apply(cfg_apply),
      .select   (select_bank),
      .active   (cfg_active),
      .applied  (cfg_applied)
  );

  // An END entry never starts an mPacket, so its lengths are compared with
  // last cycle's values, which keeps the bank select off that path.
  reg [2*LW-1:0] min_active_reg;

  always @(posedge clk) begin
    min_active_reg <= cfg_active[2*LW-1:0];
  end

  wire             mode_active = cfg_active[CFG_W-1];
  wire    [LW-1:0] min_final_active = min_active_reg[2*LW-1:LW];
  wire    [LW-1:0] min_frag_active = min_active_reg[LW-1:0];

  // -------------------------------------------------------------------------
  // Verify and respond content: 60 zero octets and no code error
  // -------------------------------------------------------------------------
  reg              vr_bad_reg;
  reg     [   7:0] lane_body;
  reg     [   7:0] lane_nonzero;
  integer          lane;

  always @* begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      lane_nonzero[lane] = |in_payload[8*lane+:8];
      lane_body[lane] = lane < in_nbytes && !(in_ctrl[`ISL_RXD_LAST] && lane >= 4);
    end
  end

  wire entry_vr_bad = |(lane_nonzero & lane_body);
  wire mpkt_vr_bad = vr_bad_reg || entry_vr_bad || in_ctrl[`ISL_RXD_CODE_ERR];

  always @(posedge clk) begin
    if (!rst_n) begin
      vr_bad_reg <= 1'b0;
    end else if (is_start) begin
      vr_bad_reg <= in_ctrl[`ISL_RXS_CODE_ERR];
    end else if (is_data) begin
      vr_bad_reg <= vr_bad_reg || entry_vr_bad;
    end
  end

  // -------------------------------------------------------------------------
  // Decision stage record
  // -------------------------------------------------------------------------
  wire [ REC_W-1:0] rec_in;
  wire [FLAG_W-1:0] flag_in;
  wire [       2:0] end_oct = (in_nbytes == 4'd0) ? 3'd0 : in_nbytes[2:0] - 3'd1;

  assign flag_in = {in_src_reset_reg, is_end, is_start, in_valid_reg};
  assign rec_in = {
    in_len == `ISL_PT_VR_LEN && !mpkt_vr_bad,
    in_len < min_final_active,
    in_len < min_frag_active,
    end_oct,
    in_ctrl[`ISL_RXD_CHK],
    mode_active,
    in_payload,
    in_ctrl[`ISL_RXS_FRAC],
    in_ctrl[`ISL_RXS_FRAG],
    in_ctrl[`ISL_RXS_FRAME],
    in_ctrl[`ISL_RXS_KIND]
  };

  reg     [FLAG_W-1:0] flag_reg[0:DELAY_STAGES-1];
  reg     [ REC_W-1:0] rec_reg [0:DELAY_STAGES-1];
  integer              stage;

  always @(posedge clk) begin
    rec_reg[0] <= rec_in;
    for (stage = 1; stage < DELAY_STAGES; stage = stage + 1) begin
      rec_reg[stage] <= rec_reg[stage-1];
    end
    if (!rst_n) begin
      for (stage = 0; stage < DELAY_STAGES; stage = stage + 1) begin
        flag_reg[stage] <= {FLAG_W{1'b0}};
      end
    end else begin
      flag_reg[0] <= flag_in;
      for (stage = 1; stage < DELAY_STAGES; stage = stage + 1) begin
        flag_reg[stage] <= flag_reg[stage-1];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Parser class, delayed to the END entry's decision cycle
  // -------------------------------------------------------------------------
  reg [          CLASS_STAGES-1:0] pc_valid_reg;
  reg [`ISL_TC_W*CLASS_STAGES-1:0] pc_class_reg;

  always @(posedge clk) begin
    pc_class_reg <= {pc_class_reg[`ISL_TC_W*(CLASS_STAGES-1)-1:0], pc_class};
    if (!rst_n) begin
      pc_valid_reg <= {CLASS_STAGES{1'b0}};
    end else begin
      pc_valid_reg <= {pc_valid_reg[CLASS_STAGES-2:0], pc_valid};
    end
  end

  // =========================================================================
  // Decisions
  // =========================================================================
  wire [   FLAG_W-1:0] dflag = flag_reg[DELAY_STAGES-1];
  wire [    REC_W-1:0] drec = rec_reg[DELAY_STAGES-1];

  wire [       KW-1:0] dec_kind;
  wire [          2:0] dec_oct;
  wire                 res_valid;
  wire [       KW-1:0] res_kinds;
  wire                 res_frame_end;
  wire [       TW-1:0] res_first_time;
  wire [       CN-1:0] cnt_event;
  wire                 ctx_open;
  wire [          1:0] ctx_frame;
  wire [          1:0] ctx_expect;
  wire [`ISL_TC_W-1:0] ctx_class;

  isl_pt_context u_context (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (dflag[F_VALID]),
      .in_start      (dflag[F_START]),
      .in_end        (dflag[F_END]),
      .in_src_reset  (dflag[F_SRC_RESET]),
      .in_kind       (drec[R_KIND_LSB+:`ISL_KIND_W]),
      .in_frame      (drec[R_FRAME_LSB+:2]),
      .in_frag       (drec[R_FRAG_LSB+:2]),
      .in_time       (drec[R_TIME_LSB+:TW]),
      .in_mode       (drec[R_MODE]),
      .in_chk        (drec[R_CHK_LSB+:`ISL_CHK_W]),
      .in_oct        (drec[R_OCT_LSB+:3]),
      .in_short      (drec[R_SHORT]),
      .in_short_final(drec[R_SHORT_FINAL]),
      .in_vr_good    (drec[R_VR_GOOD]),
      .gw_open       (gw_open),
      .gw_gap        (gw_gap),
      .pg_valid      (pg_valid),
      .pg_closed_in  (pg_data[`ISL_PG_CLOSED_IN]),
      .pc_valid      (pc_valid_reg[CLASS_STAGES-1]),
      .pc_class      (pc_class_reg[`ISL_TC_W*(CLASS_STAGES-1)+:`ISL_TC_W]),
      .dec_kind      (dec_kind),
      .dec_oct       (dec_oct),
      .res_valid     (res_valid),
      .res_kinds     (res_kinds),
      .res_frame_end (res_frame_end),
      .res_first_time(res_first_time),
      .cnt_event     (cnt_event),
      .ctx_open      (ctx_open),
      .ctx_frame     (ctx_frame),
      .ctx_expect    (ctx_expect),
      .ctx_class     (ctx_class)
  );

  // =========================================================================
  // Output stage
  // =========================================================================
  reg [KW-1:0] tw_kind_reg;
  reg [   2:0] tw_oct_reg;
  reg          pt_valid_reg;
  reg [KW-1:0] pt_kinds_reg;
  reg          pt_frame_end_reg;
  reg [TW-1:0] pt_first_reg;

  always @(posedge clk) begin
    pt_first_reg <= res_first_time;
    if (!rst_n) begin
      tw_kind_reg      <= {KW{1'b0}};
      tw_oct_reg       <= 3'd0;
      pt_valid_reg     <= 1'b0;
      pt_kinds_reg     <= {KW{1'b0}};
      pt_frame_end_reg <= 1'b0;
    end else begin
      tw_kind_reg      <= dec_kind;
      tw_oct_reg       <= dec_oct;
      pt_valid_reg     <= res_valid;
      pt_kinds_reg     <= res_kinds;
      pt_frame_end_reg <= res_frame_end;
    end
  end

  assign tw_kind  = tw_kind_reg;
  assign tw_oct   = tw_oct_reg;
  assign pt_valid = pt_valid_reg;
  assign pt_data  = {pt_first_reg, 7'd0, pt_frame_end_reg, pt_kinds_reg};

  // =========================================================================
  // Registers
  // =========================================================================
  wire unused_pg = &{1'b0, pg_data[`ISL_PG_CLOSED_GAP], pg_data[`ISL_PG_OPEN_LAST],
                     pg_data[`ISL_PG_OPEN_FIRST], pg_data[`ISL_PG_LEFT], pg_data[7:0]};
  wire unused_entry = &{
    1'b0, in_ctrl[41:28], in_ctrl[26:24], cfg_applied[CFG_W-1], in_entry_reg[`ISL_RXE_STALE]
  };

  isl_pt_regs #(
      .PORT(PORT)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_ack           (rb_ack),
      .rb_rdata         (rb_rdata),
      .min_frag         (min_frag_shadow),
      .min_final        (min_final_shadow),
      .min_frag_applied (cfg_applied[LW-1:0]),
      .min_final_applied(cfg_applied[2*LW-1:LW]),
      .st_preempt       (cfg_active[CFG_W-1]),
      .st_open          (ctx_open),
      .st_frame         (ctx_frame),
      .st_expect        (ctx_expect),
      .st_class         (ctx_class),
      .cnt_event        (cnt_event)
  );

endmodule
