// =============================================================================
// isl_frer_cover.sv : FRER verdict and window cover points
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_pipe_cover (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      r_valid_reg,
    input wire [`ISL_FRER_OP_W-1:0] r_op_reg,
    input wire [   `ISL_RSEQ_W-1:0] r_seq_reg,
    input wire [`ISL_FRER_ST_W-1:0] s_state_in,
    input wire                      s_expired,
    input wire                      s_ahead,
    input wire                      s_passed,
    input wire                      verdict_valid,
    input wire [     `ISL_FK_W-1:0] verdict_kinds
);

  localparam SW = `ISL_RSEQ_W;

  // ===========================================================================
  // Recovery step of an analyzed frame
  // ===========================================================================
  wire          frame = rst_n && r_valid_reg && r_op_reg == `ISL_FRER_OP_FRAME;
  wire          take_any = s_state_in[`ISL_FRER_ST_TAKE_ANY];
  wire [SW-1:0] recovered = s_state_in[`ISL_FRER_ST_SEQ];
  wire [SW-1:0] back = recovered - r_seq_reg;
  wire          judged = frame && !take_any && !s_expired;

  // A window that straddles the wrap of the sequence number
  wire          wrap_ahead = judged && s_ahead && r_seq_reg < recovered;
  wire          wrap_behind = judged && back != {SW{1'b0}} && back < 16'd128 && r_seq_reg > recovered;

  c_frer_take_any :
  cover property (@(posedge clk) disable iff (!rst_n) frame && take_any);
  c_frer_reset_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) frame && s_expired);
  c_frer_wrap_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_ahead);
  c_frer_wrap_behind :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_behind && s_passed);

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
    if (rst_n && verdict_valid) begin
      u_cg_verdict.sample(verdict_kinds);
    end
  end

endmodule

bind isl_frer_pipe isl_frer_pipe_cover u_frer_cover (.*);
