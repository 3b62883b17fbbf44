// =============================================================================
// isl_corr_cover.sv : latency correlator and port role cover points
// =============================================================================

`include "isl_defs.vh"
`include "isl_lat_corr.vh"

// =============================================================================
// Table operations of one lane
// =============================================================================
module isl_corr_lane_cover (
    input wire       clk,
    input wire       rst_n,
    input wire       s2_valid_reg,
    input wire [1:0] kind,
    input wire       is_lookup,
    input wire       inserted,
    input wire       refuse_full,
    input wire       refuse_limit,
    input wire       hit,
    input wire [7:0] expired,
    input wire [7:0] same,
    input wire       x_hit_reg,
    input wire       negative
);

  wire scrub = s2_valid_reg && kind == `ISL_CORR_KIND_SCRUB;

  c_corr_insert :
  cover property (@(posedge clk) disable iff (!rst_n) inserted);
  c_corr_match :
  cover property (@(posedge clk) disable iff (!rst_n) hit);
  c_corr_miss :
  cover property (@(posedge clk) disable iff (!rst_n) is_lookup && !hit);
  c_corr_late :
  cover property (@(posedge clk) disable iff (!rst_n) is_lookup && (expired & same) != 8'd0);
  c_corr_timeout_operation :
  cover property (@(posedge clk) disable iff (!rst_n) !scrub && expired != 8'd0);
  c_corr_timeout_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) scrub && expired != 8'd0);
  c_corr_negative :
  cover property (@(posedge clk) disable iff (!rst_n) x_hit_reg && negative);
  c_corr_refuse_full :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_full);
  c_corr_refuse_limit :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_limit);

endmodule

// =============================================================================
// Frame ends on ports of each role
// =============================================================================
module isl_corr_role_cover (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [          `ISL_CORR_SLOTS-1:0] s_ev_valid,
    input wire [`ISL_CORR_SLOTS*`ISL_EV_W-1:0] s_ev_data,
    input wire [           2*`ISL_PORTS-1:0] roles0,
    input wire [           2*`ISL_PORTS-1:0] roles1
);

  localparam S = `ISL_CORR_SLOTS;
  localparam EW = `ISL_EV_W;

  reg [2:0] seen;
  reg [`ISL_EV_W-1:0] event_data;
  reg [1:0] role;
  integer s;

  always @* begin
    seen = 3'd0;
    for (s = 0; s < S; s = s + 1) begin
      event_data = s_ev_data[s*EW+:EW];
      role = event_data[`ISL_EV_BANK] ? roles1[2*event_data[`ISL_EV_PORT]+:2] :
          roles0[2*event_data[`ISL_EV_PORT]+:2];
      if (s_ev_valid[s] && event_data[`ISL_EV_END] && event_data[`ISL_EV_FRAME_END] &&
          !event_data[`ISL_EV_WM] && role != 2'd3) begin
        seen[role] = 1'b1;
      end
    end
  end

  covergroup cg_port_role with function sample (bit independent, bit ingress, bit egress);
    cp_independent: coverpoint independent {bins seen = {1'b1};}
    cp_ingress: coverpoint ingress {bins seen = {1'b1};}
    cp_egress: coverpoint egress {bins seen = {1'b1};}
  endgroup

  cg_port_role u_cg_role = new();

  always @(posedge clk) begin
    if (rst_n && seen != 3'd0) begin
      u_cg_role.sample(seen[0], seen[`ISL_CORR_ROLE_INGRESS], seen[`ISL_CORR_ROLE_EGRESS]);
    end
  end

endmodule

bind isl_corr_lane isl_corr_lane_cover u_corr_cover (.*);
bind isl_corr_intake isl_corr_role_cover u_role_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_ev_valid(s_ev_valid),
    .s_ev_data (s_ev_data),
    .roles0    (bank_cfg_reg[0][2*`ISL_PORTS-1:0]),
    .roles1    (bank_cfg_reg[1][2*`ISL_PORTS-1:0])
);
