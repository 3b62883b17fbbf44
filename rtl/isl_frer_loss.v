// =============================================================================
// isl_frer_loss.v : FRER lost counts, stages C1 and C2
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_loss (
    input wire clk,
    input wire rst_n,

    // Chain results of the batch in V2
    input wire [                    `ISL_FRER_SLOTS-1:0] s_advanced,
    input wire [                    `ISL_FRER_SLOTS-1:0] s_origin_row,
    input wire [   `ISL_FRER_SLOTS*`ISL_FRER_HIST_W-1:0] s_open_hole,
    input wire [   `ISL_FRER_SLOTS*`ISL_FRER_FILL_W-1:0] s_advance,
    input wire [    `ISL_FRER_SLOTS*`ISL_FRER_SEQ_W-1:0] s_rec,
    input wire [                   `ISL_FRER_VD_POS-1:0] s_passed,
    input wire [   `ISL_FRER_SLOTS*`ISL_FRER_VD_POS-1:0] s_same,
    input wire [   `ISL_FRER_VD_POS*`ISL_FRER_SEQ_W-1:0] s_seq,
    input wire [`ISL_FRER_SLOTS*`ISL_FRER_CNT_SAT_W-1:0] s_beyond,

    // Lost count of every frame, two cycles later
    output reg [`ISL_FRER_SLOTS*`ISL_FRER_LOST_W-1:0] m_lost
);

  localparam P = `ISL_FRER_VD_POS;
  localparam SLOTS = `ISL_FRER_SLOTS;
  localparam SW = `ISL_FRER_SEQ_W;
  localparam HW = `ISL_FRER_HIST_W;
  localparam FW = `ISL_FRER_FILL_W;
  localparam QW = `ISL_FRER_CNT_SAT_W;
  localparam LW = `ISL_FRER_LOST_W;
  localparam PW = `ISL_FRER_POS_W;

  // -------------------------------------------------------------------------
  // C1: unreceived numbers that leave the row's window
  // -------------------------------------------------------------------------
  reg [SLOTS-1:0] c1_inside;
  reg [SLOTS*HW-1:0] c1_open;
  reg [SLOTS*FW-1:0] c1_advance;
  reg [SLOTS*SW-1:0] c1_rec;
  reg [   P-1:0] c1_passed;
  reg [SLOTS*P-1:0] c1_same;
  reg [P*SW-1:0] c1_seq;
  reg [SLOTS*QW-1:0] c1_beyond;

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_inside <= {SLOTS{1'b0}};
    end else begin
      c1_inside <= s_advanced & s_origin_row;
    end
  end

  always @(posedge clk) begin
    c1_open    <= s_open_hole;
    c1_advance <= s_advance;
    c1_rec     <= s_rec;
    c1_passed  <= s_passed;
    c1_same    <= s_same;
    c1_seq     <= s_seq;
    c1_beyond  <= s_beyond;
  end

  reg [SLOTS*HW-1:0] mask;
  reg [SW-1:0] back;
  reg [HW-1:0] received;
  integer j, z;

  always @* begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      received = {HW{1'b0}};
      for (z = 0; z < P; z = z + 1) begin
        back = c1_rec[j*SW+:SW] - c1_seq[z*SW+:SW];
        if (c1_passed[z] && (c1_same[j*P+z] || z == j + `ISL_FRER_VD_OWN) && back < HW) begin
          received = received | ({{(HW - 1) {1'b0}}, 1'b1} << back[PW-1:0]);
        end
      end
      mask[j*HW+:HW] = c1_inside[j] ? (c1_open[j*HW+:HW] & ({HW{1'b1}} >> c1_advance[j*FW+:FW]) &
                                       ~received) : {HW{1'b0}};
    end
  end

  // -------------------------------------------------------------------------
  // C2: population counts
  // -------------------------------------------------------------------------
  reg [SLOTS*HW-1:0] c2_mask;
  reg [SLOTS*QW-1:0] c2_beyond;

  always @(posedge clk) begin
    c2_mask   <= mask;
    c2_beyond <= c1_beyond;
  end

  reg [SLOTS*LW-1:0] total;
  integer k;

  always @* begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      total[j*LW+:LW] = c2_beyond[j*QW+:QW];
      for (k = 0; k < HW; k = k + 1) begin
        total[j*LW+:LW] = total[j*LW+:LW] + {{(LW - 1) {1'b0}}, c2_mask[j*HW+k]};
      end
    end
  end

  always @(posedge clk) begin
    m_lost <= total;
  end

endmodule
