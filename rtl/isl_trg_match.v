// =============================================================================
// isl_trg_match.v : per-slot stage matches and window compares
// =============================================================================

`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module isl_trg_match (
    input  wire                                                     clk,
    // event slots
    input  wire [                               `ISL_TRG_SLOTS-1:0] slot_valid,
    input  wire [                             `ISL_TRG_SLOTS*2-1:0] slot_port,
    input  wire [                               `ISL_TRG_SLOTS-1:0] slot_wm,
    input  wire [             `ISL_TRG_SLOTS*`ISL_TRG_FIELDS_W-1:0] slot_fields,
    input  wire [                               `ISL_TRG_SLOTS-1:0] slot_view,
    input  wire [               `ISL_TRG_PAIRS*`ISL_TRG_DIFF_W-1:0] in_diff,
    input  wire [               `ISL_TRG_SLOTS*`ISL_TRG_DIFF_W-1:0] in_wm_diff,
    // configuration views, active and applied
    input  wire [                               `ISL_TRG_CFG_W-1:0] cfg_active,
    input  wire [                               `ISL_TRG_CFG_W-1:0] cfg_applied,
    // precomputed terms, one cycle later
    output reg  [               `ISL_TRG_SLOTS*`ISL_TRG_STAGES-1:0] m_match,
    output reg  [             `ISL_TRG_SLOTS*`ISL_TRG_STAGES*3-1:0] m_jump,
    output reg  [                             `ISL_TRG_SLOTS*3-1:0] m_last,
    output reg  [               `ISL_TRG_STAGES*`ISL_TRG_SLOTS-1:0] m_thr_active,
    output reg  [`ISL_TRG_SLOTS*`ISL_TRG_STAGES*`ISL_TRG_SLOTS-1:0] m_thr_view,
    output reg  [               `ISL_TRG_PAIRS*`ISL_TRG_STAGES-1:0] m_expire,
    output reg  [               `ISL_TRG_PAIRS*`ISL_TRG_STAGES-1:0] m_block,
    output reg  [               `ISL_TRG_SLOTS*`ISL_TRG_STAGES-1:0] m_wm_expire
);

  localparam N = `ISL_TRG_SLOTS;
  localparam S = `ISL_TRG_STAGES;
  localparam FLW = `ISL_TRG_FIELDS_W;
  localparam DW = `ISL_TRG_DIFF_W;
  localparam SCW = `ISL_TRG_SC_W;
  localparam QCL = `ISL_TRG_CFG_QC_LSB;

  localparam THR_LSB = 23;

  integer j;
  integer k;
  integer s;

  `include "isl_trg_order.vh"
  `include "isl_trg_span.vh"

  function stage_match;
    input [2:0] class_code;
    input [3:0] port_mask;
    input [15:0] kind_mask;
    input [1:0] port;
    input wm;
    input [43:0] fields;
    reg [15:0] field;
    reg        port_ok;
    begin
      case (class_code)
        `ISL_TRG_CLASS_CMP:  field = fields[15:0];
        `ISL_TRG_CLASS_PRE:  field = {8'd0, fields[35:28]};
        `ISL_TRG_CLASS_GATE: field = {12'd0, fields[27:24]};
        `ISL_TRG_CLASS_FRER: field = {12'd0, fields[39:36]};
        `ISL_TRG_CLASS_ERR:  field = {8'd0, fields[23:16]};
        `ISL_TRG_CLASS_TIN:  field = {12'd0, fields[43:40]};
        default:             field = 16'd0;
      endcase
      // trigger inputs have no receive port
      port_ok = (class_code == `ISL_TRG_CLASS_TIN) || port_mask[port];
      stage_match = !wm && port_ok && ((field & kind_mask) != 16'd0);
    end
  endfunction

  // Threshold 0 counts as 1
  function [N-1:0] thr_flags;
    input [15:0] thr;
    reg     [15:0] eff;
    integer        f;
    begin
      thr_flags = {N{1'b0}};
      eff = (thr == 16'd0) ? 16'd1 : thr;
      for (f = 0; f < N; f = f + 1) begin
        thr_flags[f] = (eff <= f[15:0] + 16'd1);
      end
    end
  endfunction

  reg [           N*S-1:0] match;
  reg [         N*S*3-1:0] jump;
  reg [           N*3-1:0] last;
  reg [           S*N-1:0] thr_active;
  reg [           S*N-1:0] thr_applied;
  reg [         N*S*N-1:0] thr_view;
  reg [         N*N*S-1:0] expire;
  reg [         N*N*S-1:0] block;
  reg [           N*S-1:0] wm_expire;

  reg [`ISL_TRG_CFG_W-1:0] view_cfg;
  reg [           SCW-1:0] stage_cfg;
  reg [              31:0] limit;
  reg [               1:0] mode;
  reg [            DW-1:0] diff;

  always @* begin
    match     = {(N * S) {1'b0}};
    jump      = {(N * S * 3) {1'b0}};
    last      = {(N * 3) {1'b0}};
    expire    = {(N * N * S) {1'b0}};
    block     = {(N * N * S) {1'b0}};
    wm_expire = {(N * S) {1'b0}};
    diff      = {DW{1'b0}};

    // stage matches under the slot's own view
    for (k = 0; k < N; k = k + 1) begin
      view_cfg = slot_view[k] ? cfg_applied : cfg_active;
      last[k*3+:3] = view_cfg[QCL+0+:3];
      for (s = 0; s < S; s = s + 1) begin
        stage_cfg = view_cfg[s*SCW+:SCW];
        match[k*S+s] = slot_valid[k] && stage_match(
          stage_cfg[`ISL_TRG_SC_CLASS],
          stage_cfg[`ISL_TRG_SC_PMASK],
          stage_cfg[`ISL_TRG_SC_MASK],
          slot_port[k*2+:2],
          slot_wm[k],
          slot_fields[k*FLW+:FLW]
        );
        jump[(k*S+s)*3+:3] = stage_cfg[`ISL_TRG_SC_JUMP];
      end
    end

    // thresholds of both views
    for (s = 0; s < S; s = s + 1) begin
      thr_active[s*N+:N]  = thr_flags(cfg_active[s*SCW+THR_LSB+:16]);
      thr_applied[s*N+:N] = thr_flags(cfg_applied[s*SCW+THR_LSB+:16]);
    end

    // thresholds of a stage entered at slot j, under slot j's view
    for (j = 0; j < N; j = j + 1) begin
      for (s = 0; s < S; s = s + 1) begin
        thr_view[(j*S+s)*N+:N] = slot_view[j] ? thr_applied[s*N+:N] : thr_active[s*N+:N];
      end
    end

    // window and timer of a stage entered at slot j, seen by slot k
    for (j = 0; j < N; j = j + 1) begin
      view_cfg = slot_view[j] ? cfg_applied : cfg_active;
      for (s = 0; s < S; s = s + 1) begin
        stage_cfg = view_cfg[s*SCW+:SCW];
        limit = stage_cfg[`ISL_TRG_SC_TIME];
        mode = stage_cfg[`ISL_TRG_SC_MODE];
        for (k = 0; k < N; k = k + 1) begin
          if (k > j) begin
            diff = in_diff[(j*N+k)*DW+:DW];
            expire[(j*N+k)*S+s] = (mode == `ISL_TRG_MODE_WINDOW) && diff_gt(diff, limit);
            block[(j*N+k)*S+s] = (mode == `ISL_TRG_MODE_TIMER) && !diff_ge(diff[DW-1:16], limit);
          end
        end
        wm_expire[j*S+s] = (mode == `ISL_TRG_MODE_WINDOW) && diff_gt(in_wm_diff[j*DW+:DW], limit);
      end
    end
  end

  wire unused_thr = &{1'b0, stage_cfg[`ISL_TRG_SC_THR]};

  always @(posedge clk) begin
    m_match      <= match;
    m_jump       <= jump;
    m_last       <= last;
    m_thr_active <= thr_active;
    m_thr_view   <= thr_view;
    m_expire     <= expire;
    m_block      <= block;
    m_wm_expire  <= wm_expire;
  end

endmodule
