// =============================================================================
// isl_frer.v : IEEE 802.1CB FRER analyzer beside the event lane
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module isl_frer (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ISL_TIME_W-1:0] core_time,

    // Register bus
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Stream table responses and parser results of the ports
    input wire [`ISL_PORTS-1:0] s_sid_valid,
    input wire [`ISL_PORTS-1:0] s_sid_hit,
    input wire [`ISL_PORTS*`ISL_FRER_AW-1:0] s_sid_handle,
    input wire [`ISL_PORTS-1:0] s_ph_valid,
    input wire [`ISL_PORTS*`ISL_PH_W-1:0] s_ph_data,

    // Lane arrivals and releases
    input  wire [                  `ISL_FRER_SOURCES-1:0] s_arr_valid,
    input  wire [`ISL_FRER_SOURCES*`ISL_FRER_LANE_AW-1:0] s_arr_index,
    input  wire [                  `ISL_FRER_SOURCES-1:0] s_arr_row,
    input  wire [     `ISL_FRER_SOURCES*`ISL_FRER_AW-1:0] s_arr_handle,
    input  wire [                    `ISL_FRER_SLOTS-1:0] s_rel_valid,
    input  wire [                  `ISL_FRER_SLOTS*3-1:0] s_rel_source,
    input  wire [  `ISL_FRER_SLOTS*`ISL_FRER_LANE_AW-1:0] s_rel_index,
    output wire [ `ISL_FRER_SOURCES*`ISL_FRER_LANE_Q-1:0] m_row_ok,

    // Lane batch and its verdicts
    input  wire [          `ISL_FRER_SLOTS-1:0] s_ev_valid,
    input  wire [`ISL_FRER_SLOTS*`ISL_EV_W-1:0] s_ev_data,
    output wire [          `ISL_FRER_SLOTS-1:0] m_vd_valid,
    output wire [`ISL_FRER_SLOTS*`ISL_FK_W-1:0] m_vd_kinds,

    // Snapshot key from the statistics unit
    input wire                 snap_valid,
    input wire [`ISL_NS_W-1:0] snap_key
);

  localparam S = `ISL_FRER_SLOTS;
  localparam P = `ISL_PORTS;
  localparam K = `ISL_FRER_SOURCES;
  localparam NR = `ISL_FRER_LOOKUPS;
  localparam C = `ISL_FRER_LK_CMD;
  localparam E = `ISL_FRER_RT;
  localparam EW = `ISL_FRER_RT_AW;
  localparam AW = `ISL_FRER_AW;
  localparam STW = `ISL_FRER_ST_W;
  localparam TW = `ISL_FRER_TMO_W;
  localparam EVW = `ISL_EV_W;
  localparam NW = `ISL_NS_W;
  localparam CQW = `ISL_FRER_CQ_W;
  localparam CLW = `ISL_FRER_CQ_CLAIM_W;
  localparam RMW = `ISL_FRER_CQ_ROOM_W;
  localparam SLW = `ISL_FRER_SLOT_W;
  localparam LW = `ISL_FRER_LOST_W;
  localparam CW = `ISL_FRER_SIDE_W;

  // Core time is not needed: every decision uses the event's own time.
  wire                 unused_time = &{1'b0, core_time};

  wire                 walk;

  // =========================================================================
  // Hints
  // =========================================================================
  reg     [   2*P-1:0] hint_valid_reg;
  reg     [2*P*AW-1:0] hint_handle_reg;
  wire    [     P-1:0] ph_hint;
  wire    [  P*AW-1:0] ph_handle;
  integer              p;

  genvar gp;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_port
      wire [`ISL_PH_W-1:0] ph = s_ph_data[gp*`ISL_PH_W+:`ISL_PH_W];
      wire [`ISL_CKEY_W-1:0] ckey = ph[`ISL_PH_CKEY];
      wire unused_ph = &{1'b0, ph, ckey};
      assign ph_hint[gp] = s_ph_valid[gp] && ph[`ISL_PH_HIT] && ckey[`ISL_CKEY_RTAG];
      assign ph_handle[gp*AW+:AW] = ph[`ISL_PH_HANDLE];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      hint_valid_reg <= {2 * P{1'b0}};
    end else begin
      for (p = 0; p < P; p = p + 1) begin
        hint_valid_reg[2*p]   <= s_sid_valid[p] && s_sid_hit[p] && !walk;
        hint_valid_reg[2*p+1] <= ph_hint[p] && !walk;
      end
    end
    for (p = 0; p < P; p = p + 1) begin
      hint_handle_reg[2*p*AW+:AW]     <= s_sid_handle[p*AW+:AW];
      hint_handle_reg[(2*p+1)*AW+:AW] <= ph_handle[p*AW+:AW];
    end
  end

  // =========================================================================
  // Command register
  // =========================================================================
  localparam [1:0] CMD_IDLE = 2'd0;
  localparam [1:0] CMD_FETCH = 2'd1;
  localparam [1:0] CMD_WAIT = 2'd2;
  localparam [1:0] CMD_RUN = 2'd3;

  reg  [            2-1:0] cmd_state_reg;
  reg                      cmd_in_v1_reg;
  reg  [            2-1:0] cmd_code_reg;
  reg  [           AW-1:0] cmd_handle_reg;
  reg  [           TW-1:0] cmd_arg_reg;
  reg                      cmd_snap_reg;
  reg  [           EW-1:0] cmd_entry_reg;
  wire                     cmd_accept;
  wire [            2-1:0] accept_code;
  wire [           AW-1:0] accept_handle;
  wire                     accept_snap;
  wire [           TW-1:0] timeout_arg;
  wire [           TW-1:0] global_tmo;

  // =========================================================================
  // Row table
  // =========================================================================
  wire [           NR-1:0] req_valid;
  wire [        NR*AW-1:0] req_handle;
  wire [           NR-1:0] req_hint;
  wire [           NR-1:0] req_found;
  wire [        NR*EW-1:0] req_entry;
  wire [           NR-1:0] req_issued;
  wire                     issue_valid;
  wire [           EW-1:0] issue_entry;
  wire [            E-1:0] pin;
  wire [            E-1:0] table_ready;
  wire [        E*STW-1:0] table_rows;
  wire [         E*AW-1:0] table_handles;
  wire [            E-1:0] table_tmo_zero;
  wire [            6-1:0] v2_write;
  reg  [         6*EW-1:0] v2_entry_reg;
  reg  [         6*EW-1:0] v3_entry_reg;
  wire [            6-1:0] wr_valid;
  wire [         6*AW-1:0] wr_handle;
  wire [        6*STW-1:0] wr_row;
  wire [         6*TW-1:0] wr_tmo;
  wire [             EW:0] table_used;
  wire [`ISL_FRER_WB_AW:0] state_wb_used;

  assign req_valid = {
    cmd_state_reg == CMD_FETCH, hint_valid_reg, s_arr_valid & s_arr_row & {K{!walk}}
  };
  assign req_handle = {cmd_handle_reg, hint_handle_reg, s_arr_handle};
  assign req_hint = {1'b0, {2 * P{1'b1}}, {K{1'b0}}};

  isl_frer_rows u_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (req_valid),
      .s_req_handle (req_handle),
      .s_req_hint   (req_hint),
      .m_req_found  (req_found),
      .m_req_entry  (req_entry),
      .m_req_issued (req_issued),
      .m_issue_valid(issue_valid),
      .m_issue_entry(issue_entry),
      .s_pin        (pin),
      .m_ready      (table_ready),
      .m_rows       (table_rows),
      .m_handles    (table_handles),
      .m_tmo_zero   (table_tmo_zero),
      .s_wr_valid   (wr_valid),
      .s_wr_entry   (v3_entry_reg),
      .s_wr_row     (wr_row),
      .m_walk       (walk),
      .m_used       (table_used),
      .m_wb_used    (state_wb_used)
  );

  // =========================================================================
  // Side array
  // =========================================================================
  wire [S*CW-1:0] rel_code;
  wire [S*EW-1:0] rel_entry;
  wire [   E-1:0] lane_refs;

  isl_frer_lanes u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk         (walk),
      .s_arr_valid  (s_arr_valid),
      .s_arr_index  (s_arr_index),
      .s_arr_row    (s_arr_row),
      .s_arr_found  (req_found[K-1:0]),
      .s_arr_entry  (req_entry[K*EW-1:0]),
      .s_arr_issued (req_issued[K-1:0]),
      .s_issue_valid(issue_valid),
      .s_issue_entry(issue_entry),
      .s_rel_valid  (s_rel_valid),
      .s_rel_source (s_rel_source),
      .s_rel_index  (s_rel_index),
      .m_rel_code   (rel_code),
      .m_rel_entry  (rel_entry),
      .m_row_ok     (m_row_ok),
      .m_refs       (lane_refs)
  );

  // =========================================================================
  // Stage G
  // =========================================================================
  wire cmd_go = (cmd_state_reg == CMD_WAIT) && !cmd_in_v1_reg && table_ready[cmd_entry_reg];
  wire [S-1:0] g_valid;
  wire [S*CW-1:0] g_code;
  wire [S*EW-1:0] g_entry;
  wire [S*STW-1:0] g_row;
  wire [S*TW-1:0] g_tmo;
  wire g_cmd_valid;
  wire [2-1:0] g_cmd_code;
  wire [AW-1:0] g_cmd_handle;
  wire [TW-1:0] g_cmd_arg;
  wire [EW-1:0] g_cmd_entry;
  wire [STW-1:0] g_cmd_row;
  wire [TW-1:0] g_cmd_tmo;
  wire [TW-1:0] g_tmo_cmd_ahead;
  wire [(S+1)*6-1:0] g_forward;

  isl_frer_take u_take (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_code         (rel_code),
      .s_entry        (rel_entry),
      .s_cmd_valid    (cmd_go),
      .s_cmd_code     (cmd_code_reg),
      .s_cmd_handle   (cmd_handle_reg),
      .s_cmd_arg      (cmd_arg_reg),
      .s_cmd_entry    (cmd_entry_reg),
      .s_rows         (table_rows),
      .s_tmo_zero     (table_tmo_zero),
      .s_fw_valid     (wr_valid),
      .s_fw_entry     (v3_entry_reg),
      .s_fw_row       (wr_row),
      .s_v2_write     (v2_write),
      .s_v2_entry     (v2_entry_reg),
      .global_tmo     (global_tmo),
      .m_valid        (g_valid),
      .m_code         (g_code),
      .m_entry        (g_entry),
      .m_row          (g_row),
      .m_tmo          (g_tmo),
      .m_cmd_valid    (g_cmd_valid),
      .m_cmd_code     (g_cmd_code),
      .m_cmd_handle   (g_cmd_handle),
      .m_cmd_arg      (g_cmd_arg),
      .m_cmd_entry    (g_cmd_entry),
      .m_cmd_row      (g_cmd_row),
      .m_cmd_tmo      (g_cmd_tmo),
      .m_tmo_cmd_ahead(g_tmo_cmd_ahead),
      .m_forward      (g_forward)
  );


  // =========================================================================
  // Stage V1 intake and room
  // =========================================================================
  // A batch is admitted whole when its events and command fit the counter
  // queue's room, counting every valid event so that the check starts from
  // flops. A batch that does not fit changes no stream.
  wire [RMW-1:0] room;
  wire [S-1:0] frame_end;
  wire [S-1:0] has_handle;
  wire [S-1:0] has_tag;
  wire [S-1:0] check_good;
  wire [S*AW-1:0] ev_handle;
  wire [S*`ISL_FRER_SEQ_W-1:0] ev_seq;
  wire [S*NW-1:0] ev_time;
  wire [S*CQW-1:0] v1_data;
  reg [RMW-1:0] need;
  integer j;

  genvar gs;
  generate
    for (gs = 0; gs < S; gs = gs + 1) begin : g_slot
      wire [EVW-1:0] ev = s_ev_data[gs*EVW+:EVW];
      wire [`ISL_PH_W-1:0] ph = ev[`ISL_EV_PH];
      wire [`ISL_CKEY_W-1:0] ckey = ph[`ISL_PH_CKEY];
      reg [CQW-1:0] request;
      wire unused_fields = &{1'b0, ev, ph, ckey};

      assign frame_end[gs] = s_ev_valid[gs] && ev[`ISL_EV_END] && ev[`ISL_EV_FRAME_END];
      assign has_handle[gs] = ph[`ISL_PH_HIT];
      assign has_tag[gs] = ph[`ISL_PH_HIT] && ckey[`ISL_CKEY_RTAG];
      assign check_good[gs] = (ev[`ISL_EV_CHECK] == `ISL_CHK_FCS);
      assign ev_handle[gs*AW+:AW] = ph[`ISL_PH_HANDLE];
      assign ev_seq[gs*`ISL_FRER_SEQ_W+:`ISL_FRER_SEQ_W] = ph[`ISL_PH_RSEQ];
      assign ev_time[gs*NW+:NW] = ev[`ISL_TIME_W-1:`ISL_FRAC_W];

      always @* begin
        request                      = {CQW{1'b0}};
        request[`ISL_FRER_CQ_OP]     = `ISL_FRER_CQ_OP_COUNT;
        request[`ISL_FRER_CQ_HANDLE] = ph[`ISL_PH_HANDLE];
        request[`ISL_FRER_CQ_TIME]   = ev[`ISL_TIME_W-1:`ISL_FRAC_W];
        request[`ISL_FRER_CQ_LEN]    = ev[`ISL_EV_WIRELEN];
      end

      assign v1_data[gs*CQW+:CQW] = request;
    end
  endgenerate

  always @* begin
    need = {{(RMW - 1) {1'b0}}, g_cmd_valid};
    for (j = 0; j < S; j = j + 1) begin
      need = need + {{(RMW - 1) {1'b0}}, s_ev_valid[j]};
    end
  end

  wire           admit = (need <= room);
  wire [  S-1:0] counted = frame_end & has_handle;
  wire [  S-1:0] skipped = g_code_is(g_code, `ISL_FRER_SIDE_SKIP);
  wire [  S-1:0] overflowed = g_code_is(g_code, `ISL_FRER_SIDE_OVER);
  wire [  S-1:0] v1_valid = g_valid & {S{admit}};
  wire           v1_cmd_valid = g_cmd_valid && admit;
  wire [  S-1:0] v1_count = counted & ~skipped & ~overflowed & {S{admit}};
  reg  [CLW-1:0] claim;

  function [S-1:0] g_code_is;
    input [S*CW-1:0] codes;
    input [CW-1:0] value;
    integer m;
    begin
      g_code_is = {S{1'b0}};
      for (m = 0; m < S; m = m + 1) begin
        g_code_is[m] = (codes[m*CW+:CW] == value);
      end
    end
  endfunction

  always @* begin
    claim = {{(CLW - 1) {1'b0}}, v1_cmd_valid};
    for (j = 0; j < S; j = j + 1) begin
      claim = claim + {{(CLW - 1) {1'b0}}, v1_count[j]};
    end
  end

  // Rows of the batch two ahead, from V2's row register
  reg [(S+1)*STW-1:0] v1_row;
  reg [(S+1)*TW-1:0] v1_tmo;
  integer w;

  always @* begin
    v1_row = {g_cmd_row, g_row};
    v1_tmo = {g_cmd_tmo, g_tmo};
    for (j = 0; j <= S; j = j + 1) begin
      if (|g_forward[j*6+:6]) begin
        v1_row[j*STW+:STW] = {STW{1'b0}};
        v1_tmo[j*TW+:TW]   = {TW{1'b0}};
        for (w = 0; w < 6; w = w + 1) begin
          if (g_forward[j*6+w]) begin
            v1_row[j*STW+:STW] = v1_row[j*STW+:STW] | wr_row[w*STW+:STW];
            v1_tmo[j*TW+:TW]   = v1_tmo[j*TW+:TW] | wr_tmo[w*TW+:TW];
          end
        end
      end
    end
  end

  // =========================================================================
  // Stages V1 and V2
  // =========================================================================
  wire [   S-1:0] vd_passed;
  wire [   S-1:0] vd_reset;
  wire [S*LW-1:0] vd_lost;

  isl_frer_verdict u_verdict (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (v1_valid),
      .s_handle       (ev_handle),
      .s_seq          (ev_seq),
      .s_time         (ev_time),
      .s_row          (v1_row[S*STW-1:0]),
      .s_tmo          (v1_tmo[S*TW-1:0]),
      .s_cmd_valid    (v1_cmd_valid),
      .s_cmd_code     (g_cmd_code),
      .s_cmd_handle   (g_cmd_handle),
      .s_cmd_arg      (g_cmd_arg),
      .s_cmd_row      (v1_row[S*STW+:STW]),
      .s_cmd_tmo      (v1_tmo[S*TW+:TW]),
      .s_tmo_cmd_ahead(g_tmo_cmd_ahead),
      .global_tmo     (global_tmo),
      .m_vd_valid     (m_vd_valid),
      .m_vd_kinds     (m_vd_kinds),
      .m_passed       (vd_passed),
      .m_reset        (vd_reset),
      .m_lost         (vd_lost),
      .m_wr_valid     (wr_valid),
      .m_wr_handle    (wr_handle),
      .m_wr_row       (wr_row),
      .m_wr_tmo       (wr_tmo),
      .m_v2_write     (v2_write)
  );

  // Entries of the batch in V2, to write its rows back
  reg [S-1:0] v2_valid_reg;
  reg         v2_cmd_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      v2_valid_reg     <= {S{1'b0}};
      v2_cmd_valid_reg <= 1'b0;
    end else begin
      v2_valid_reg     <= v1_valid;
      v2_cmd_valid_reg <= v1_cmd_valid;
    end
    v2_entry_reg <= {g_cmd_entry, g_entry};
    v3_entry_reg <= v2_entry_reg;
  end

  // =========================================================================
  // Entries held by the stages and the command
  // =========================================================================
  reg [E-1:0] stage_pin;
  integer e;

  always @* begin
    stage_pin = lane_refs;
    for (e = 0; e < E; e = e + 1) begin
      for (j = 0; j < S; j = j + 1) begin
        if ((g_valid[j] && g_entry[j*EW+:EW] == e[EW-1:0]) ||
            (v2_valid_reg[j] && v2_entry_reg[j*EW+:EW] == e[EW-1:0])) begin
          stage_pin[e] = 1'b1;
        end
      end
      for (j = 0; j < 6; j = j + 1) begin
        if (wr_valid[j] && v3_entry_reg[j*EW+:EW] == e[EW-1:0]) begin
          stage_pin[e] = 1'b1;
        end
      end
      if ((g_cmd_valid && g_cmd_entry == e[EW-1:0]) ||
          (v2_cmd_valid_reg && v2_entry_reg[S*EW+:EW] == e[EW-1:0]) ||
          (cmd_state_reg == CMD_WAIT && cmd_entry_reg == e[EW-1:0])) begin
        stage_pin[e] = 1'b1;
      end
    end
  end

  assign pin = stage_pin;

  // =========================================================================
  // Count requests
  // =========================================================================
  // The fields of each admitted slot follow the batch to C2, where the lost
  // counts are known.
  reg     [    S-1:0] c_count_reg   [0:3];
  reg     [    S-1:0] c_analyzed_reg[0:3];
  reg     [S*CQW-1:0] c_data_reg    [0:3];
  reg                 c_cmd_reg     [0:3];
  reg     [  CQW-1:0] c_cmd_data_reg[0:3];
  reg     [  CQW-1:0] v1_cmd_data;
  reg     [S*CQW-1:0] outcome;
  reg     [6*CQW-1:0] rq_data;
  integer             d;

  always @* begin
    v1_cmd_data                      = {CQW{1'b0}};
    v1_cmd_data[`ISL_FRER_CQ_OP]     = g_cmd_code;
    v1_cmd_data[`ISL_FRER_CQ_HANDLE] = g_cmd_handle;
    v1_cmd_data[`ISL_FRER_CQ_SNAP]   = cmd_snap_reg;
  end

  function [CQW-1:0] with_lost;
    input [CQW-1:0] request;
    input [LW-1:0] lost;
    begin
      with_lost = request;
      with_lost[`ISL_FRER_CQ_LOST] = lost;
    end
  endfunction

  // Verdict outcomes join two cycles after V1, lost counts four
  always @* begin
    outcome = c_data_reg[1];
    for (j = 0; j < S; j = j + 1) begin
      outcome[j*CQW+`ISL_FRER_CQ_PASSED] = vd_passed[j] && c_analyzed_reg[1][j];
      outcome[j*CQW+`ISL_FRER_CQ_DUP] =
          m_vd_kinds[j*`ISL_FK_W+`ISL_FK_DUPLICATE] && c_analyzed_reg[1][j];
      outcome[j*CQW+`ISL_FRER_CQ_OOO] =
          m_vd_kinds[j*`ISL_FK_W+`ISL_FK_OUT_OF_ORDER] && c_analyzed_reg[1][j];
      outcome[j*CQW+`ISL_FRER_CQ_ROGUE] = m_vd_kinds[j*`ISL_FK_W+`ISL_FK_ROGUE] && c_analyzed_reg[1][j];
      outcome[j*CQW+`ISL_FRER_CQ_RESET] = vd_reset[j] && c_analyzed_reg[1][j];
    end
    rq_data = {c_cmd_data_reg[3], c_data_reg[3]};
    for (j = 0; j < S; j = j + 1) begin
      rq_data[j*CQW+:CQW] = with_lost(c_data_reg[3][j*CQW+:CQW],
                                      c_analyzed_reg[3][j] ? vd_lost[j*LW+:LW] : {LW{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (d = 0; d < 4; d = d + 1) begin
        c_count_reg[d] <= {S{1'b0}};
        c_cmd_reg[d]   <= 1'b0;
      end
    end else begin
      c_count_reg[0] <= v1_count;
      c_cmd_reg[0]   <= v1_cmd_valid;
      for (d = 1; d < 4; d = d + 1) begin
        c_count_reg[d] <= c_count_reg[d-1];
        c_cmd_reg[d]   <= c_cmd_reg[d-1];
      end
    end
    c_analyzed_reg[0] <= v1_valid;
    c_data_reg[0]     <= v1_data;
    c_cmd_data_reg[0] <= v1_cmd_data;
    for (d = 1; d < 4; d = d + 1) begin
      c_analyzed_reg[d] <= c_analyzed_reg[d-1];
      c_cmd_data_reg[d] <= c_cmd_data_reg[d-1];
    end
    c_data_reg[1] <= c_data_reg[0];
    c_data_reg[2] <= outcome;
    c_data_reg[3] <= c_data_reg[2];
  end

  // =========================================================================
  // Counter pipeline
  // =========================================================================
  wire                                       cnt_done;
  wire                                       cnt_read;
  wire [                             NW-1:0] cnt_updated;
  wire [`ISL_FRER_CNT_N*`ISL_FRER_CNT_W-1:0] cnt_counters;
  wire                                       cnt_init;
  wire [             `ISL_FRER_CQ_CNT_W-1:0] cnt_queue_used;
  wire [            `ISL_FRER_CWB_CNT_W-1:0] cnt_wb_used;
  wire                                       key_valid;
  wire [                             NW-1:0] key;

  isl_frer_counts u_counts (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rq_valid     ({c_cmd_reg[3], c_count_reg[3]}),
      .s_rq_data      (rq_data),
      .s_claim        (claim),
      .m_room         (room),
      .snap_valid     (snap_valid),
      .snap_key       (snap_key),
      .m_key_valid    (key_valid),
      .m_key          (key),
      .m_done         (cnt_done),
      .m_read_valid   (cnt_read),
      .m_read_updated (cnt_updated),
      .m_read_counters(cnt_counters),
      .m_init         (cnt_init),
      .m_queue_used   (cnt_queue_used),
      .m_wb_used      (cnt_wb_used)
  );

  // =========================================================================
  // Command sequence
  // =========================================================================
  reg [STW-1:0] res_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_state_reg <= CMD_IDLE;
      cmd_in_v1_reg <= 1'b0;
    end else begin
      cmd_in_v1_reg <= cmd_go;
      case (cmd_state_reg)
        CMD_IDLE: begin
          if (cmd_accept) begin
            cmd_state_reg <= CMD_FETCH;
          end
        end
        CMD_FETCH: begin
          if (req_found[C]) begin
            cmd_state_reg <= CMD_WAIT;
          end
        end
        CMD_WAIT: begin
          if (cmd_in_v1_reg && admit) begin
            cmd_state_reg <= CMD_RUN;
          end
        end
        default: begin
          if (cnt_done) begin
            cmd_state_reg <= CMD_IDLE;
          end
        end
      endcase
    end
    if (cmd_accept) begin
      cmd_code_reg   <= accept_code;
      cmd_handle_reg <= accept_handle;
      cmd_snap_reg   <= accept_snap;
      cmd_arg_reg    <= timeout_arg;
    end
    if (cmd_state_reg == CMD_FETCH) begin
      cmd_entry_reg <= req_entry[C*EW+:EW];
    end
    // READ takes the state after its own batch from V2's row register
    if (wr_valid[S]) begin
      res_state_reg <= wr_row[S*STW+:STW];
    end
  end

  // =========================================================================
  // Registers
  // =========================================================================
  function [SLW-1:0] ones;
    input [S-1:0] bits;
    integer m;
    begin
      ones = {SLW{1'b0}};
      for (m = 0; m < S; m = m + 1) begin
        ones = ones + {{(SLW - 1) {1'b0}}, bits[m]};
      end
    end
  endfunction

  wire [S-1:0] untagged = frame_end & ~has_tag;
  wire [S-1:0] bad_check = frame_end & has_tag & ~check_good;
  wire [S-1:0] lost_slot = admit ? (counted & overflowed) : counted;
  wire unused_wr = &{
    1'b0,
    req_found[C-1:K],
    req_entry[C*EW-1:K*EW],
    req_issued[NR-1:K], wr_handle, table_handles};

  isl_frer_csr u_csr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rb_valid            (rb_valid),
      .rb_write            (rb_write),
      .rb_addr             (rb_addr),
      .rb_wdata            (rb_wdata),
      .rb_ack              (rb_ack),
      .rb_rdata            (rb_rdata),
      .cmd_accept          (cmd_accept),
      .cmd_code            (accept_code),
      .cmd_handle          (accept_handle),
      .cmd_snap            (accept_snap),
      .cmd_idle            (cmd_state_reg == CMD_IDLE),
      .res_done            (cnt_done),
      .res_handle          (cmd_handle_reg),
      .res_state           (res_state_reg),
      .res_read            (cnt_read),
      .res_updated         (cnt_updated),
      .res_view            (cnt_counters),
      .global_timeout      (global_tmo),
      .timeout_arg         (timeout_arg),
      .key_valid           (key_valid),
      .key                 (key),
      .init_busy           (walk || cnt_init),
      .count_events        (ones(s_ev_valid)),
      .count_frames        (ones(v1_valid)),
      .count_untagged      (ones(untagged)),
      .count_bad_check     (ones(bad_check)),
      .count_skipped       (ones(counted & skipped)),
      .count_overflow      (ones(lost_slot)),
      .table_occupancy     ({{(7 - EW) {1'b0}}, table_used}),
      .request_occupancy   ({{(8 - `ISL_FRER_CQ_CNT_W) {1'b0}}, cnt_queue_used}),
      .state_wb_occupancy  ({{(7 - `ISL_FRER_WB_AW) {1'b0}}, state_wb_used}),
      .counter_wb_occupancy({{(8 - `ISL_FRER_CWB_CNT_W) {1'b0}}, cnt_wb_used})
  );

endmodule
