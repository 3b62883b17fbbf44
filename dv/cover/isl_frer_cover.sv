// =============================================================================
// isl_frer_cover.sv : FRER verdict cover points
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_cover (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [          `ISL_FRER_SLOTS-1:0] m_vd_valid,
    input wire [`ISL_FRER_SLOTS*`ISL_FK_W-1:0] m_vd_kinds
);

  // ===========================================================================
  // Verdicts
  // ===========================================================================
  covergroup cg_frer_verdict with function sample (bit [`ISL_FK_W-1:0] kinds);
    cp_kinds: coverpoint kinds {
      bins in_order = {4'b0000};
      bins duplicate = {4'b0001};
      bins lost = {4'b0010};
      bins out_of_order = {4'b0100};
      bins rogue = {4'b1000};
    }
  endgroup

  cg_frer_verdict u_cg_verdict = new();

  always @(posedge clk) begin
    for (int k = 0; k < `ISL_FRER_SLOTS; k++) begin
      if (rst_n && m_vd_valid[k]) begin
        u_cg_verdict.sample(m_vd_kinds[k*`ISL_FK_W+:`ISL_FK_W]);
      end
    end
  end

endmodule

bind isl_frer isl_frer_cover u_frer_cover (.*);
