// =============================================================================
// isl_frer_verdict.v : FRER verdict stages V1 and V2 of a batch
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_verdict (
    input wire clk,
    input wire rst_n,

    // Batch with the rows taken in stage G
    input wire [                `ISL_FRER_SLOTS-1:0] s_valid,
    input wire [   `ISL_FRER_SLOTS*`ISL_FRER_AW-1:0] s_handle,
    input wire [`ISL_FRER_SLOTS*`ISL_FRER_SEQ_W-1:0] s_seq,
    input wire [      `ISL_FRER_SLOTS*`ISL_NS_W-1:0] s_time,
    input wire [ `ISL_FRER_SLOTS*`ISL_FRER_ST_W-1:0] s_row,
    input wire [`ISL_FRER_SLOTS*`ISL_FRER_TMO_W-1:0] s_tmo,
    input wire                                       s_cmd_valid,
    input wire [                              2-1:0] s_cmd_code,
    input wire [                   `ISL_FRER_AW-1:0] s_cmd_handle,
    input wire [                `ISL_FRER_TMO_W-1:0] s_cmd_arg,
    input wire [                 `ISL_FRER_ST_W-1:0] s_cmd_row,
    input wire [                `ISL_FRER_TMO_W-1:0] s_cmd_tmo,
    input wire [                `ISL_FRER_TMO_W-1:0] s_tmo_cmd_ahead,

    // GLOBAL_TMO, for the rows written
    input wire [`ISL_FRER_TMO_W-1:0] global_tmo,

    // Verdicts and outcomes of the frames, one cycle after V2
    output reg [`ISL_FRER_SLOTS-1:0] m_vd_valid,
    output reg [`ISL_FRER_SLOTS*`ISL_FK_W-1:0] m_vd_kinds,
    output reg [`ISL_FRER_SLOTS-1:0] m_passed,
    output reg [`ISL_FRER_SLOTS-1:0] m_reset,

    // Lost counts, two cycles after the verdicts
    output wire [`ISL_FRER_SLOTS*`ISL_FRER_LOST_W-1:0] m_lost,

    // Rows after the batch, one per stream, slot 5 for the command
    output reg [`ISL_FRER_VD_OWN-1:0] m_wr_valid,
    output reg [`ISL_FRER_VD_OWN*`ISL_FRER_AW-1:0] m_wr_handle,
    output reg [`ISL_FRER_VD_OWN*`ISL_FRER_ST_W-1:0] m_wr_row,

    // Effective timeouts of those rows for a batch whose stage G is the
    // cycle of V2, and the streams that V2 writes in this cycle
    output reg [`ISL_FRER_VD_OWN*`ISL_FRER_TMO_W-1:0] m_wr_tmo,
    output wire [`ISL_FRER_VD_OWN-1:0] m_v2_write
);

  localparam P = `ISL_FRER_VD_POS;
  localparam SLOTS = `ISL_FRER_SLOTS;
  localparam NB = `ISL_FRER_VD_NB;
  localparam RB = `ISL_FRER_VD_ROW;
  localparam OWN = `ISL_FRER_VD_OWN;
  localparam AW = `ISL_FRER_AW;
  localparam SW = `ISL_FRER_SEQ_W;
  localparam NW = `ISL_NS_W;
  localparam TW = `ISL_FRER_TMO_W;
  localparam STW = `ISL_FRER_ST_W;
  localparam FW = `ISL_FRER_FILL_W;
  localparam CW = `ISL_FRER_CLS_W;
  localparam QW = `ISL_FRER_CNT_SAT_W;
  localparam XW = `ISL_FRER_TSEL_W;

  // -------------------------------------------------------------------------
  // V1
  // -------------------------------------------------------------------------
  wire [                     P-1:0] valid;
  wire [                     P-1:0] frame;
  wire [                   2*P-1:0] code;
  wire [                    TW-1:0] arg_ahead;
  wire [                    TW-1:0] arg_own;
  wire [                  P*SW-1:0] seq;
  wire [                  P*NW-1:0] time_ns;
  wire [                     P-1:0] row_take_any;
  wire [                OWN*AW-1:0] own_handle;
  wire [               OWN*STW-1:0] own_row;
  wire [                   P*P-1:0] same;
  wire [                   P*P-1:0] prev;
  wire [                     P-1:0] first;
  wire [                     P-1:0] last_of_handle;
  wire [               P*NB*CW-1:0] class_of;
  wire [                   P*P-1:0] equal;
  wire [                     P-1:0] history_bit;
  wire [                P*NB*2-1:0] expired;
  wire [                  P*NB-1:0] lost_any;
  wire [                   P*P-1:0] behind_128;
  wire [SLOTS*`ISL_FRER_HIST_W-1:0] open_hole;
  wire [                   P*P-1:0] above_row;
  wire [                   P*P-1:0] above;
  wire [                   P*P-1:0] near_row;
  wire [                   P*P-1:0] near;
  wire [               P*NB*QW-1:0] range_origin;
  wire [               P*NB*QW-1:0] range_base;
  wire [                P*P*FW-1:0] advance;
  wire [                P*P*FW-1:0] fill_from;
  wire [                P*P*FW-1:0] offset;
  wire [                P*P*FW-1:0] offset_row;

  isl_frer_terms u_terms (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (s_valid),
      .s_handle        (s_handle),
      .s_seq           (s_seq),
      .s_time          (s_time),
      .s_row           (s_row),
      .s_tmo           (s_tmo),
      .s_cmd_valid     (s_cmd_valid),
      .s_cmd_code      (s_cmd_code),
      .s_cmd_handle    (s_cmd_handle),
      .s_cmd_arg       (s_cmd_arg),
      .s_cmd_row       (s_cmd_row),
      .s_cmd_tmo       (s_cmd_tmo),
      .s_tmo_cmd_ahead (s_tmo_cmd_ahead),
      .m_valid         (valid),
      .m_frame         (frame),
      .m_code          (code),
      .m_arg_ahead     (arg_ahead),
      .m_arg_own       (arg_own),
      .m_seq           (seq),
      .m_time          (time_ns),
      .m_row_take_any  (row_take_any),
      .m_own_handle    (own_handle),
      .m_own_row       (own_row),
      .m_same          (same),
      .m_prev          (prev),
      .m_first         (first),
      .m_last_of_handle(last_of_handle),
      .m_class         (class_of),
      .m_equal         (equal),
      .m_history_bit   (history_bit),
      .m_expired       (expired),
      .m_lost_any      (lost_any),
      .m_open_hole     (open_hole),
      .m_behind_128    (behind_128),
      .m_above_row     (above_row),
      .m_above         (above),
      .m_near_row      (near_row),
      .m_near          (near),
      .m_range_origin  (range_origin),
      .m_range_base    (range_base),
      .m_advance       (advance),
      .m_fill_from     (fill_from),
      .m_offset        (offset),
      .m_offset_row    (offset_row)
  );

  // -------------------------------------------------------------------------
  // V2 chain
  // -------------------------------------------------------------------------
  wire [     P-1:0] out_take_any;
  wire [     P-1:0] out_cleared;
  wire [  P*NB-1:0] out_base;
  wire [  P*NB-1:0] out_origin;
  wire [  P*NB-1:0] out_last;
  wire [  P*XW-1:0] out_timeout;
  wire [     P-1:0] passed;
  wire [     P-1:0] reset;
  wire [     P-1:0] duplicate;
  wire [     P-1:0] out_of_order;
  wire [     P-1:0] rogue;
  wire [     P-1:0] lost;
  wire [  P*NB-1:0] in_base_of;
  wire [     P-1:0] origin_row;
  wire [     P-1:0] advanced;
  wire [  P*QW-1:0] beyond;

  reg  [   OWN-1:0] ahead_take_any_reg;
  reg  [   OWN-1:0] ahead_cleared_reg;
  reg  [OWN*NB-1:0] ahead_base_reg;
  reg  [OWN*NB-1:0] ahead_origin_reg;
  reg  [OWN*NB-1:0] ahead_last_reg;
  reg  [OWN*XW-1:0] ahead_timeout_reg;
  reg  [   OWN-1:0] ahead_passed_reg;

  isl_frer_chain u_chain (
      .valid         (valid),
      .frame         (frame),
      .code          (code),
      .row_take_any  (row_take_any),
      .same          (same),
      .prev          (prev),
      .first         (first),
      .class_of      (class_of),
      .equal         (equal),
      .history_bit   (history_bit),
      .expired       (expired),
      .lost_any      (lost_any),
      .behind_128    (behind_128),
      .above_row     (above_row),
      .above         (above),
      .near_row      (near_row),
      .near          (near),
      .range_origin  (range_origin),
      .range_base    (range_base),
      .ahead_take_any(ahead_take_any_reg),
      .ahead_cleared (ahead_cleared_reg),
      .ahead_base    (ahead_base_reg),
      .ahead_origin  (ahead_origin_reg),
      .ahead_last    (ahead_last_reg),
      .ahead_timeout (ahead_timeout_reg),
      .ahead_passed  (ahead_passed_reg),
      .out_take_any  (out_take_any),
      .out_cleared   (out_cleared),
      .out_base      (out_base),
      .out_origin    (out_origin),
      .out_last      (out_last),
      .out_timeout   (out_timeout),
      .passed        (passed),
      .in_base_of    (in_base_of),
      .origin_row    (origin_row),
      .advanced      (advanced),
      .beyond        (beyond),
      .reset         (reset),
      .duplicate     (duplicate),
      .out_of_order  (out_of_order),
      .rogue         (rogue),
      .lost          (lost)
  );

  // -------------------------------------------------------------------------
  // V2 state for the next batch
  // -------------------------------------------------------------------------
  // Position OWN + n of this batch is position n of the next one. A pointer
  // to the row or to the batch ahead becomes a pointer to the row, because
  // the next batch's row already holds the rows of the batch ahead.
  function [NB-1:0] next_view;
    input [NB-1:0] pointer;
    begin
      next_view          = {NB{1'b0}};
      next_view[OWN-1:0] = pointer[P-1:OWN];
      next_view[RB]      = pointer[RB] | (|pointer[OWN-1:0]);
    end
  endfunction

  // A SET_TIMEOUT of this batch is the command ahead of the next one, and
  // the argument of the command ahead is in the next batch's row.
  function [XW-1:0] next_timeout;
    input [XW-1:0] choice;
    begin
      next_timeout = {1'b0, choice[2], choice[1] | choice[0]};
    end
  endfunction

  integer a;

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_take_any_reg <= {OWN{1'b0}};
      ahead_cleared_reg  <= {OWN{1'b0}};
      ahead_base_reg     <= {(OWN * NB) {1'b0}};
      ahead_origin_reg   <= {(OWN * NB) {1'b0}};
      ahead_last_reg     <= {(OWN * NB) {1'b0}};
      ahead_timeout_reg  <= {(OWN * XW) {1'b0}};
      ahead_passed_reg   <= {OWN{1'b0}};
    end else begin
      for (a = 0; a < OWN; a = a + 1) begin
        ahead_take_any_reg[a]       <= out_take_any[OWN+a];
        ahead_cleared_reg[a]        <= out_cleared[OWN+a];
        ahead_base_reg[a*NB+:NB]    <= next_view(out_base[(OWN+a)*NB+:NB]);
        ahead_origin_reg[a*NB+:NB]  <= next_view(out_origin[(OWN+a)*NB+:NB]);
        ahead_last_reg[a*NB+:NB]    <= next_view(out_last[(OWN+a)*NB+:NB]);
        ahead_timeout_reg[a*XW+:XW] <= next_timeout(out_timeout[(OWN+a)*XW+:XW]);
        ahead_passed_reg[a]         <= passed[OWN+a];
      end
    end
  end

  // -------------------------------------------------------------------------
  // V2 rows
  // -------------------------------------------------------------------------
  wire [OWN*STW-1:0] new_row;

  genvar f;
  generate
    for (f = OWN; f < P; f = f + 1) begin : g_row
      isl_frer_rowbuild #(
          .POS(f)
      ) u_rowbuild (
          .take_any  (out_take_any[f]),
          .cleared   (out_cleared[f]),
          .base      (out_base[f*NB+:NB]),
          .origin    (out_origin[f*NB+:NB]),
          .last      (out_last[f*NB+:NB]),
          .timeout   (out_timeout[f*XW+:XW]),
          .passed    (passed),
          .same      (same[f*P+:P]),
          .seq       (seq),
          .time_ns   (time_ns),
          .row       (own_row[(f-OWN)*STW+:STW]),
          .advance   (advance[f*P*FW+:P*FW]),
          .fill_from (fill_from),
          .offset    (offset),
          .offset_row(offset_row[f*P*FW+:P*FW]),
          .arg_ahead (arg_ahead),
          .arg_own   (arg_own),
          .new_row   (new_row[(f-OWN)*STW+:STW])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // C1 and C2
  // -------------------------------------------------------------------------
  reg [SLOTS*FW-1:0] advance_sel;
  reg [SLOTS*SW-1:0] rec;
  integer i, b;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      advance_sel[i*FW+:FW] = {FW{1'b0}};
      for (b = 0; b < P; b = b + 1) begin
        if (in_base_of[(OWN+i)*NB+b]) begin
          advance_sel[i*FW+:FW] = advance_sel[i*FW+:FW] | advance[((OWN+i)*P+b)*FW+:FW];
        end
      end
      rec[i*SW+:SW] = own_row[i*STW+:SW];
    end
  end

  isl_frer_loss u_loss (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_advanced  (advanced[OWN+:SLOTS]),
      .s_origin_row(origin_row[OWN+:SLOTS]),
      .s_open_hole (open_hole),
      .s_advance   (advance_sel),
      .s_rec       (rec),
      .s_passed    (passed),
      .s_same      (same[OWN*P+:SLOTS*P]),
      .s_seq       (seq),
      .s_beyond    (beyond[OWN*QW+:SLOTS*QW]),
      .m_lost      (m_lost)
  );

  // -------------------------------------------------------------------------
  // Verdict and row register
  // -------------------------------------------------------------------------
  wire [OWN-1:0] own_frame = valid[OWN+:OWN] & frame[OWN+:OWN];
  wire [OWN-1:0] own_write = valid[OWN+:OWN] & last_of_handle[OWN+:OWN];
  reg [SLOTS*`ISL_FK_W-1:0] kinds;
  integer j;

  always @* begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      kinds[j*`ISL_FK_W+`ISL_FK_DUPLICATE]    = duplicate[OWN+j];
      kinds[j*`ISL_FK_W+`ISL_FK_LOST]         = lost[OWN+j];
      kinds[j*`ISL_FK_W+`ISL_FK_OUT_OF_ORDER] = out_of_order[OWN+j];
      kinds[j*`ISL_FK_W+`ISL_FK_ROGUE]        = rogue[OWN+j];
    end
  end

  assign m_v2_write = own_write;

  // The effective timeout of a row after the batch is chosen among the
  // effective values of its candidates with the selects that build the row,
  // so that no zero test follows the chain.
  function [TW-1:0] effective;
    input [TW-1:0] value;
    input [TW-1:0] fallback;
    begin
      effective = (value != {TW{1'b0}}) ? value : fallback;
    end
  endfunction

  reg     [OWN*TW-1:0] wr_tmo;
  reg     [    XW-1:0] select;
  reg     [    TW-1:0] row_tmo;
  integer              n;

  always @* begin
    for (n = 0; n < OWN; n = n + 1) begin
      select = out_timeout[(OWN+n)*XW+:XW];
      row_tmo = own_row[n*STW+`ISL_FRER_ST_TMO_LSB+:TW];
      wr_tmo[n*TW+:TW] = select[2] ? effective(arg_own, global_tmo) :
          select[1] ? effective(arg_ahead, global_tmo) : effective(row_tmo, global_tmo);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_vd_valid <= {SLOTS{1'b0}};
      m_wr_valid <= {OWN{1'b0}};
    end else begin
      m_vd_valid <= own_frame[SLOTS-1:0];
      m_wr_valid <= own_write;
    end
  end

  always @(posedge clk) begin
    m_vd_kinds  <= kinds;
    m_passed    <= passed[OWN+:SLOTS];
    m_reset     <= reset[OWN+:SLOTS];
    m_wr_handle <= own_handle;
    m_wr_row    <= new_row;
    m_wr_tmo    <= wr_tmo;
  end

  wire unused = &{
    1'b0,
    own_frame[OWN-1],
    passed[OWN-1:0],
    reset[OWN-1:0],
    reset[P-1],
    passed[P-1],
    duplicate[OWN-1:0],
    duplicate[P-1],
    out_of_order[OWN-1:0],
    out_of_order[P-1],
    rogue[OWN-1:0],
    rogue[P-1],
    lost[OWN-1:0],
    lost[P-1],
    last_of_handle[OWN-1:0],
    offset_row[OWN*P*FW-1:0],
    out_take_any[OWN-1:0],
    out_cleared[OWN-1:0],
    out_base[OWN*NB-1:0],
    out_origin[OWN*NB-1:0],
    out_last[OWN*NB-1:0],
    out_timeout[OWN*XW-1:0],
    select[0],
    origin_row[OWN-1:0],
    origin_row[P-1],
    advanced[OWN-1:0],
    advanced[P-1],
    beyond[OWN*QW-1:0],
    beyond[P*QW-1:(P-1)*QW]
  };

endmodule
