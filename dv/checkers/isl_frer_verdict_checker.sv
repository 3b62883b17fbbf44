// =============================================================================
// isl_frer_verdict_checker.sv : FRER verdict and row-write assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_verdict_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic [                 5-1:0] m_vd_valid,
    input logic [      5*`ISL_FK_W-1:0] m_vd_kinds,
    input logic [                 5-1:0] m_passed,
    input logic [                 5-1:0] m_reset,
    input logic [5*`ISL_FRER_LOST_W-1:0] m_lost,
    input logic [                 6-1:0] m_wr_valid,
    input logic [   6*`ISL_FRER_AW-1:0] m_wr_handle
);

  localparam int FK = `ISL_FK_W;
  localparam int AW = `ISL_FRER_AW;
  localparam int LW = `ISL_FRER_LOST_W;

  logic [4:0] lost_flag_d1;
  logic [4:0] lost_flag_d2;

  always_ff @(posedge clk) begin
    for (int j = 0; j < 5; j++) begin
      lost_flag_d1[j] <= m_vd_valid[j] && m_vd_kinds[j*FK+`ISL_FK_LOST];
    end
    lost_flag_d2 <= lost_flag_d1;
  end

  for (genvar j = 0; j < 5; j++) begin : g_slot
    wire [FK-1:0] kinds = m_vd_kinds[j*FK+:FK];

    // At most one of DUPLICATE, OUT_OF_ORDER and ROGUE, and LOST only alone
    a_one_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_vd_valid[j] |-> $onehot0(kinds) );

    // A passed frame is never a duplicate or rogue, a reset frame always passes
    a_passed_kinds :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_vd_valid[j] && m_passed[j] |->
        !kinds[`ISL_FK_DUPLICATE] && !kinds[`ISL_FK_ROGUE]);

    a_reset_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_vd_valid[j] && m_reset[j] |-> m_passed[j]);

    // The lost count two cycles later is not 0 exactly when LOST was set
    a_lost_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        lost_flag_d2[j] == (m_lost[j*LW+:LW] != 0));

    a_no_verdict_in_reset :
    assert property (@(posedge clk) !rst_n |=> m_vd_valid == '0);
  end

  // One row write per stream and batch
  for (genvar a = 0; a < 6; a++) begin : g_write
    for (genvar b = a + 1; b < 6; b++) begin : g_other
      a_one_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_wr_valid[a] && m_wr_valid[b] |-> m_wr_handle[a*AW+:AW] != m_wr_handle[b*AW+:AW]);
    end
  end

endmodule

bind isl_frer_verdict isl_frer_verdict_checker u_checker (.*);
