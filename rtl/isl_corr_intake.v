// =============================================================================
// isl_corr_intake.v : frame ends to table operations, settings banks
// =============================================================================

`include "isl_defs.vh"
`include "isl_lat_corr.vh"

module isl_corr_intake (
    input wire clk,
    input wire rst_n,

    // Event stream
    input wire [          `ISL_CORR_SLOTS-1:0] s_ev_valid,
    input wire [`ISL_CORR_SLOTS*`ISL_EV_W-1:0] s_ev_data,
    input wire                                 s_wm_valid,
    input wire [              `ISL_TIME_W-1:0] s_wm_time,

    // Port roles and apply
    input wire [   2*`ISL_PORTS-1:0] cfg_role,
    input wire [     `ISL_PORTS-1:0] cfg_pair,
    input wire [`ISL_CORR_PAIRS-1:0] cfg_pair_valid,
    input wire                       cfg_apply,

    // Shadow settings of both pairs
    input wire [`ISL_CORR_PAIRS-1:0] sh_enable,
    input wire [`ISL_CORR_PAIRS-1:0] sh_method,
    input wire [`ISL_CORR_PAIRS*`ISL_CORR_SET_W-1:0] sh_set,

    // Applied view
    output wire [`ISL_CORR_PAIRS-1:0] ap_enable,
    output wire [`ISL_CORR_PAIRS-1:0] ap_method,
    output wire [`ISL_CORR_PAIRS*`ISL_CORR_SET_W-1:0] ap_set,

    // Settings by bank, {bank 1 pair 1, bank 1 pair 0, bank 0 pair 1, bank 0 pair 0}
    output wire                                         cur_gen,
    output wire [2*`ISL_CORR_PAIRS*`ISL_CORR_SET_W-1:0] gen_set,

    // Operations to the lane queues, and stream time
    output reg [`ISL_CORR_LANES*`ISL_CORR_SLOTS-1:0] m_op_valid,
    output reg [ `ISL_CORR_SLOTS*`ISL_CORR_OP_W-1:0] m_op_data,
    output reg [                      `ISL_NS_W-1:0] stream_ns,

    // Frame ends of a pair without a usable key, per pair
    output reg [`ISL_CORR_PAIRS*3-1:0] skipped
);

  localparam S = `ISL_CORR_SLOTS;
  localparam EW = `ISL_EV_W;
  localparam NW = `ISL_NS_W;
  localparam OW = `ISL_CORR_OP_W;
  localparam SW = `ISL_CORR_SET_W;
  localparam LW = `ISL_CORR_LAT_W;
  localparam AW = `ISL_CORR_ROW_AW;
  localparam CFG_W = 2 * `ISL_PORTS + `ISL_PORTS + 2 + 2 + 2 + 2 * SW;
  localparam [SW-1:0] SET_RESET = {`ISL_CORR_SHIFT_RESET, {LW{1'b0}}, `ISL_CORR_TMO_RESET};
  localparam [CFG_W-1:0] CFG_RESET = {SET_RESET, SET_RESET, 2'b00, 2'b11, 2'b00, 4'h0, 8'h00};

  // =========================================================================
  // Applied banks
  // =========================================================================
  // Each apply fills the bank that the one before it did not, as in every
  // port unit, and each event is judged wholly under the bank that its
  // mPacket's START named. The scrubber uses the bank of the last apply.
  reg [CFG_W-1:0] bank_cfg_reg[0:1];
  reg last_bank_reg;

  wire [CFG_W-1:0] shadow = {sh_set, sh_method, sh_enable, cfg_pair_valid, cfg_pair, cfg_role};

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_cfg_reg[0] <= CFG_RESET;
      bank_cfg_reg[1] <= CFG_RESET;
      last_bank_reg   <= 1'b0;
    end else if (cfg_apply) begin
      bank_cfg_reg[~last_bank_reg] <= shadow;
      last_bank_reg                <= ~last_bank_reg;
    end
  end

  // =========================================================================
  // Stage A: frame ends and times
  // =========================================================================
  reg [S-1:0] a_op_reg;
  reg [S-1:0] a_any_reg;
  reg [NW-1:0] a_time_reg[0:S-1];
  reg [LW-1:0] a_first_reg[0:S-1];
  reg [1:0] a_port_reg[0:S-1];
  reg [S-1:0] a_seq_ok_reg;
  reg [S-1:0] a_sig_ok_reg;
  reg [63:0] a_sig_reg[0:S-1];
  reg [27:0] a_seqkey_reg[0:S-1];
  reg a_wm_reg;
  reg [NW-1:0] a_wm_time_reg;

  integer s;
  reg [S-1:0] a_bank_reg;

  // Slot fields
  wire [EW-1:0] ev[0:S-1];
  wire [`ISL_PH_W-1:0] ev_ph[0:S-1];
  wire [`ISL_TIME_W-1:0] ev_first[0:S-1];
  wire [NW-1:0] ev_ns[0:S-1];
  wire [S-1:0] ev_frame;

  genvar g;
  generate
    for (g = 0; g < S; g = g + 1) begin : g_slot
      assign ev[g] = s_ev_data[g*EW+:EW];
      assign ev_ph[g] = ev[g][`ISL_EV_PH];
      assign ev_first[g] = ev[g][`ISL_EV_FIRST_TIME];
      assign ev_ns[g] = ev[g][`ISL_TIME_W-1:`ISL_FRAC_W];
      assign ev_frame[g] = s_ev_valid[g] && ev[g][`ISL_EV_END] && ev[g][`ISL_EV_FRAME_END] &&
          !ev[g][`ISL_EV_WM] && ev[g][`ISL_EV_CHECK] == `ISL_CHK_FCS;
    end
  endgenerate

  always @(posedge clk) begin
    for (s = 0; s < S; s = s + 1) begin
      a_time_reg[s]   <= ev_ns[s];
      a_first_reg[s]  <= ev_first[s][LW+7:8];
      a_port_reg[s]   <= ev[s][`ISL_EV_PORT];
      a_sig_reg[s]    <= ev_ph[s][`ISL_PH_SIG];
      a_seqkey_reg[s] <= {ev_ph[s][`ISL_PH_HANDLE], ev_ph[s][`ISL_PH_RSEQ]};
      a_bank_reg[s]   <= ev[s][`ISL_EV_BANK];
    end
    a_wm_time_reg <= s_wm_time[`ISL_TIME_W-1:`ISL_FRAC_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_op_reg     <= {S{1'b0}};
      a_any_reg    <= {S{1'b0}};
      a_seq_ok_reg <= {S{1'b0}};
      a_sig_ok_reg <= {S{1'b0}};
      a_wm_reg     <= 1'b0;
    end else begin
      for (s = 0; s < S; s = s + 1) begin
        a_any_reg[s] <= s_ev_valid[s];
        a_op_reg[s] <= ev_frame[s];
        a_seq_ok_reg[s] <= ev_ph[s][`ISL_PH_HIT] && ev_ph[s][`ISL_CKEY_RTAG];
        a_sig_ok_reg[s] <= ev_ph[s][`ISL_PH_SIG_VALID];
      end
      a_wm_reg <= s_wm_valid;
    end
  end

  // =========================================================================
  // Stage B: settings per slot, roles and keys
  // =========================================================================
  reg [    S-1:0] b_op;
  reg [    S-1:0] b_skip;
  reg [    S-1:0] b_pair;
  reg [    S-1:0] b_method;
  reg [    S-1:0] b_gen;
  reg [    S-1:0] b_two;
  reg [     63:0] b_key     [0:S-1];
  reg [      1:0] b_kind    [0:S-1];
  reg [CFG_W-1:0] b_cfg;
  reg [      1:0] b_role;
  reg             b_pair_id;
  reg             b_usable;

  always @* begin
    for (s = 0; s < S; s = s + 1) begin
      b_cfg = bank_cfg_reg[a_bank_reg[s]];
      b_role = b_cfg[2*a_port_reg[s]+:2];
      b_pair_id = b_cfg[{6'd2, a_port_reg[s]}];
      b_usable  = a_op_reg[s] && b_cfg[12+b_pair_id] && b_cfg[14+b_pair_id] &&
          (b_role == `ISL_CORR_ROLE_INGRESS || b_role == `ISL_CORR_ROLE_EGRESS);
      b_method[s] = b_cfg[16+b_pair_id];
      b_pair[s] = b_pair_id;
      b_gen[s] = a_bank_reg[s];
      b_two[s] = &b_cfg[13:12];
      b_kind[s] = (b_role == `ISL_CORR_ROLE_INGRESS) ? `ISL_CORR_KIND_INSERT : `ISL_CORR_KIND_LOOKUP;
      b_op[s] = b_usable && (b_method[s] ? a_sig_ok_reg[s] : a_seq_ok_reg[s]);
      b_skip[s] = b_usable && !b_op[s];
      b_key[s] = b_method[s] ? a_sig_reg[s] : {36'd0, a_seqkey_reg[s]};
    end
  end

  // =========================================================================
  // Stage C: operations and stream time
  // =========================================================================
  reg [ S-1:0] c_op_reg;
  reg [ S-1:0] c_two_reg;
  reg [OW-1:0] c_data_reg       [0:S-1];
  reg [ S-1:0] c_any_reg;
  reg          c_wm_reg;
  reg [NW-1:0] c_wm_time_reg;
  reg [ S-1:0] c_high_gt_reg;
  reg [ S-1:0] c_high_eq_reg;
  reg [ S-1:0] c_low_gt_reg;
  reg          d_last_valid_reg;
  reg [NW-1:0] d_last_reg;
  reg [NW-1:0] stream_reg;

  always @(posedge clk) begin
    for (s = 0; s < S; s = s + 1) begin
      c_data_reg[s] <= {
        {(2 * AW) {1'b0}},
        a_time_reg[s],
        a_first_reg[s],
        b_key[s],
        b_gen[s],
        b_method[s],
        b_pair[s],
        b_kind[s]
      };
    end
    c_wm_time_reg <= a_wm_time_reg;
  end

  // Compare the watermark with each event time in two halves here and join
  // them in the next cycle, to keep the 64-bit compares and the slot priority
  // apart. The stream time trails by one more cycle, which is safe because it
  // must never run ahead of the operations.
  always @(posedge clk) begin
    for (s = 0; s < S; s = s + 1) begin
      c_high_gt_reg[s] <= a_wm_time_reg[NW-1:NW/2] > a_time_reg[s][NW-1:NW/2];
      c_high_eq_reg[s] <= a_wm_time_reg[NW-1:NW/2] == a_time_reg[s][NW-1:NW/2];
      c_low_gt_reg[s]  <= a_wm_time_reg[NW/2-1:0] > a_time_reg[s][NW/2-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c_op_reg  <= {S{1'b0}};
      c_two_reg <= {S{1'b0}};
      c_any_reg <= {S{1'b0}};
      c_wm_reg  <= 1'b0;
      skipped   <= 6'd0;
    end else begin
      c_op_reg <= b_op;
      c_two_reg <= b_two;
      c_any_reg <= a_any_reg;
      c_wm_reg <= a_wm_reg;
      skipped[2:0] <= {2'b00, b_skip[0] && !b_pair[0]} + {2'b00, b_skip[1] && !b_pair[1]} +
          {2'b00, b_skip[2] && !b_pair[2]} + {2'b00, b_skip[3] && !b_pair[3]} +
          {2'b00, b_skip[4] && !b_pair[4]};
      skipped[5:3] <= {2'b00, b_skip[0] && b_pair[0]} + {2'b00, b_skip[1] && b_pair[1]} +
          {2'b00, b_skip[2] && b_pair[2]} + {2'b00, b_skip[3] && b_pair[3]} +
          {2'b00, b_skip[4] && b_pair[4]};
    end
  end

  // -------------------------------------------------------------------------
  // Latest time of the cycle
  // -------------------------------------------------------------------------
  wire [ S-1:0] c_wm_later = c_high_gt_reg | (c_high_eq_reg & c_low_gt_reg);
  reg  [NW-1:0] c_last;
  reg           c_last_valid;

  always @* begin
    c_last       = c_wm_time_reg;
    c_last_valid = c_wm_reg;
    for (s = 0; s < S; s = s + 1) begin
      if (c_any_reg[s] && !(c_wm_reg && c_wm_later[s])) begin
        c_last       = c_data_reg[s][`ISL_CORR_OP_NOW];
        c_last_valid = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d_last_valid_reg <= 1'b0;
    end else begin
      d_last_valid_reg <= c_last_valid;
    end
  end

  always @(posedge clk) begin
    d_last_reg <= c_last;
  end

  // =========================================================================
  // Stage D: hash, lane and the lane queues' inputs
  // =========================================================================
  wire [AW-1:0] h_row0[0:S-1];
  wire [AW-1:0] h_row1[0:S-1];
  wire [S-1:0] h_lane;
  wire [`ISL_CORR_HKEY_W-1:0] h_key[0:S-1];

  generate
    for (g = 0; g < S; g = g + 1) begin : g_hash
      assign h_key[g] = {
        c_data_reg[g][`ISL_CORR_OP_PAIR],
        c_data_reg[g][`ISL_CORR_OP_METHOD],
        c_data_reg[g][`ISL_CORR_OP_KEY]
      };

      isl_corr_hash u_hash (
          .key (h_key[g]),
          .row0(h_row0[g]),
          .row1(h_row1[g]),
          .lane(h_lane[g])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      m_op_valid <= {(`ISL_CORR_LANES * S) {1'b0}};
      stream_reg <= {NW{1'b0}};
    end else begin
      for (s = 0; s < S; s = s + 1) begin
        m_op_valid[s]   <= c_op_reg[s] && !(c_two_reg[s] ? c_data_reg[s][`ISL_CORR_OP_PAIR] : h_lane[s]);
        m_op_valid[S+s] <= c_op_reg[s] && (c_two_reg[s] ? c_data_reg[s][`ISL_CORR_OP_PAIR] : h_lane[s]);
      end
      if (d_last_valid_reg && d_last_reg > stream_reg) begin
        stream_reg <= d_last_reg;
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < S; s = s + 1) begin
      m_op_data[s*OW+:OW] <= {h_row1[s], h_row0[s], c_data_reg[s][OW-2*AW-1:0]};
    end
    stream_ns <= stream_reg;
  end

  wire unused_frac = &{1'b0, s_wm_time[`ISL_FRAC_W-1:0]};

  // =========================================================================
  // Outputs
  // =========================================================================
  wire [CFG_W-1:0] applied = bank_cfg_reg[last_bank_reg];
  wire unused_applied = &{1'b0, applied[13:0]};

  assign ap_set    = applied[CFG_W-1:CFG_W-2*SW];
  assign ap_method = applied[17:16];
  assign ap_enable = applied[15:14];
  assign cur_gen   = last_bank_reg;
  assign gen_set   = {bank_cfg_reg[1][CFG_W-1:CFG_W-2*SW], bank_cfg_reg[0][CFG_W-1:CFG_W-2*SW]};

endmodule
