// =============================================================================
// isl_frer_lanes.v : FRER side array and row-ready flags
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_lanes (
    input wire clk,
    input wire rst_n,
    input wire walk,

    // Lane arrivals and their lookups
    input wire [`ISL_FRER_SOURCES-1:0] s_arr_valid,
    input wire [`ISL_FRER_SOURCES*`ISL_FRER_LANE_AW-1:0] s_arr_index,
    input wire [`ISL_FRER_SOURCES-1:0] s_arr_row,
    input wire [`ISL_FRER_SOURCES-1:0] s_arr_found,
    input wire [`ISL_FRER_SOURCES*`ISL_FRER_RT_AW-1:0] s_arr_entry,
    input wire [`ISL_FRER_SOURCES-1:0] s_arr_issued,

    // Read issue of this cycle
    input wire                       s_issue_valid,
    input wire [`ISL_FRER_RT_AW-1:0] s_issue_entry,

    // Lane releases and their codes for stage G
    input wire [`ISL_FRER_SLOTS-1:0] s_rel_valid,
    input wire [`ISL_FRER_SLOTS*3-1:0] s_rel_source,
    input wire [`ISL_FRER_SLOTS*`ISL_FRER_LANE_AW-1:0] s_rel_index,
    output reg [`ISL_FRER_SLOTS*`ISL_FRER_SIDE_W-1:0] m_rel_code,
    output reg [`ISL_FRER_SLOTS*`ISL_FRER_RT_AW-1:0] m_rel_entry,

    // Row-ready flags to the lane and entries held by the lane
    output reg [`ISL_FRER_SOURCES*`ISL_FRER_LANE_Q-1:0] m_row_ok,
    output reg [`ISL_FRER_RT-1:0] m_refs
);

  localparam K = `ISL_FRER_SOURCES;
  localparam Q = `ISL_FRER_LANE_Q;
  localparam QA = `ISL_FRER_LANE_AW;
  localparam N = K * Q;
  localparam S = `ISL_FRER_SLOTS;
  localparam EW = `ISL_FRER_RT_AW;
  localparam CW = `ISL_FRER_SIDE_W;
  localparam E = `ISL_FRER_RT;

  // =========================================================================
  // Side array
  // =========================================================================
  // Sized for every source code, so that a read never passes the end
  localparam NP = 8 * Q;
  reg [  NP-1:0] side_valid_reg;
  reg [  CW-1:0] side_code_reg  [0:NP-1];
  reg [  EW-1:0] side_entry_reg [0:NP-1];

  reg [K*CW-1:0] arr_code;
  reg [  NP-1:0] rel_hit;
  integer k, n, j, e;

  always @* begin
    for (k = 0; k < K; k = k + 1) begin
      if (walk) begin
        arr_code[k*CW+:CW] = `ISL_FRER_SIDE_SKIP;
      end else if (!s_arr_row[k]) begin
        arr_code[k*CW+:CW] = `ISL_FRER_SIDE_NONE;
      end else if (s_arr_found[k]) begin
        arr_code[k*CW+:CW] = `ISL_FRER_SIDE_ROW;
      end else begin
        arr_code[k*CW+:CW] = `ISL_FRER_SIDE_OVER;
      end
    end
    rel_hit = {NP{1'b0}};
    for (j = 0; j < S; j = j + 1) begin
      if (s_rel_valid[j] && s_rel_source[j*3+:3] < K[2:0]) begin
        rel_hit[{s_rel_source[j*3+:3], s_rel_index[j*QA+:QA]}] = 1'b1;
      end
    end
  end

  // Codes of the released events, read in stage G
  reg [3+QA-1:0] rel_at;

  always @* begin
    for (j = 0; j < S; j = j + 1) begin
      rel_at = {s_rel_source[j*3+:3], s_rel_index[j*QA+:QA]};
      m_rel_code[j*CW+:CW] = `ISL_FRER_SIDE_NONE;
      m_rel_entry[j*EW+:EW] = side_entry_reg[rel_at];
      if (s_rel_valid[j] && side_valid_reg[rel_at]) begin
        m_rel_code[j*CW+:CW] = side_code_reg[rel_at];
      end

    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= {NP{1'b0}};
      m_row_ok <= {N{1'b0}};
    end else begin
      for (n = 0; n < N; n = n + 1) begin
        if (rel_hit[n]) begin
          side_valid_reg[n] <= 1'b0;
          m_row_ok[n] <= 1'b0;
        end else if (side_valid_reg[n] && side_code_reg[n] == `ISL_FRER_SIDE_ROW && s_issue_valid &&
                     side_entry_reg[n] == s_issue_entry) begin
          m_row_ok[n] <= 1'b1;
        end
      end

      // An arrival wins over a release of the same entry
      for (k = 0; k < K; k = k + 1) begin
        if (s_arr_valid[k]) begin
          side_valid_reg[{k[2:0], s_arr_index[k*QA+:QA]}] <= 1'b1;
          m_row_ok[{
            k[2:0], s_arr_index[k*QA+:QA]
          }] <= s_arr_row[k] && (walk || !s_arr_found[k] || s_arr_issued[k]);
        end
      end
    end
    for (k = 0; k < K; k = k + 1) begin
      if (s_arr_valid[k]) begin
        side_code_reg[{k[2:0], s_arr_index[k*QA+:QA]}]  <= arr_code[k*CW+:CW];
        side_entry_reg[{k[2:0], s_arr_index[k*QA+:QA]}] <= s_arr_entry[k*EW+:EW];
      end
    end
  end

  // =========================================================================
  // Entries held by waiting frame ends
  // =========================================================================
  always @* begin
    m_refs = {E{1'b0}};
    for (n = 0; n < N; n = n + 1) begin
      for (e = 0; e < E; e = e + 1) begin
        if (side_valid_reg[n] && side_code_reg[n] == `ISL_FRER_SIDE_ROW && side_entry_reg[n] == e[EW-1:0]) begin
          m_refs[e] = 1'b1;
        end
      end
    end
  end

endmodule
