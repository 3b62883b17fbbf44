// =============================================================================
// isl_frer_cover.sv : FRER verdict and window cover points
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_cover (
    input wire                                 clk,
    input wire                                 rst_n,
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

// -----------------------------------------------------------------------------
// Window of the frames judged in V2
// -----------------------------------------------------------------------------
module isl_frer_window_cover (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire [                 `ISL_FRER_VD_POS-1:0] valid,
    input wire [                 `ISL_FRER_VD_POS-1:0] frame,
    input wire [ `ISL_FRER_VD_POS*`ISL_FRER_SEQ_W-1:0] seq,
    input wire [  `ISL_FRER_VD_OWN*`ISL_FRER_ST_W-1:0] own_row,
    input wire [                 `ISL_FRER_VD_POS-1:0] first,
    input wire [`ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] prev,
    input wire [                 `ISL_FRER_VD_POS-1:0] row_take_any,
    input wire [                 `ISL_FRER_VD_POS-1:0] out_take_any,
    input wire [ `ISL_FRER_VD_POS*`ISL_FRER_VD_NB-1:0] in_base_of,
    input wire [                 `ISL_FRER_VD_POS-1:0] advanced,
    input wire [                 `ISL_FRER_VD_POS-1:0] out_of_order,
    input wire [                 `ISL_FRER_VD_POS-1:0] reset
);

  localparam P = `ISL_FRER_VD_POS;
  localparam NB = `ISL_FRER_VD_NB;
  localparam RB = `ISL_FRER_VD_ROW;
  localparam OWN = `ISL_FRER_VD_OWN;
  localparam SW = `ISL_FRER_SEQ_W;
  localparam STW = `ISL_FRER_ST_W;

  // Frames of this batch, one per slot
  logic [    4:0] take_any;
  logic [    4:0] timed_out;
  logic [    4:0] wrap_ahead;
  logic [    4:0] wrap_behind;

  logic [ SW-1:0] seq_y;
  logic [ SW-1:0] recovered;
  logic [STW-1:0] row;
  logic           in_take_any;

  always_comb begin
    for (int i = 0; i < 5; i++) begin
      seq_y       = seq[(OWN+i)*SW+:SW];
      row         = own_row[i*STW+:STW];
      in_take_any = first[OWN+i] ? row_take_any[OWN+i] : |(prev[(OWN+i)*P+:P] & out_take_any);

      // Recovered number before the frame, from the row or an earlier frame
      recovered   = in_base_of[(OWN+i)*NB+RB] ? row[`ISL_FRER_ST_SEQ] : {SW{1'b0}};
      for (int k = 0; k < P; k++) begin
        if (in_base_of[(OWN+i)*NB+k]) recovered = recovered | seq[k*SW+:SW];
      end

      take_any[i]    = valid[OWN+i] && frame[OWN+i] && in_take_any;
      timed_out[i]   = reset[OWN+i];
      wrap_ahead[i]  = advanced[OWN+i] && (seq_y < recovered);
      wrap_behind[i] = out_of_order[OWN+i] && (seq_y > recovered);
    end
  end

  c_frer_take_any :
  cover property (@(posedge clk) disable iff (!rst_n) take_any != 5'd0);
  c_frer_reset_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) timed_out != 5'd0);
  c_frer_wrap_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_ahead != 5'd0);
  c_frer_wrap_behind :
  cover property (@(posedge clk) disable iff (!rst_n) wrap_behind != 5'd0);

endmodule

bind isl_frer_verdict isl_frer_window_cover u_window_cover (.*);
