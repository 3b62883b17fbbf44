// =============================================================================
// isl_frer_terms.v : FRER verdict stage V1, terms of a batch
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_terms (
    input wire clk,
    input wire rst_n,

    // Batch with the rows taken in stage G
    input wire [                `ISL_FRER_SLOTS-1:0] s_valid,
    input wire [   `ISL_FRER_SLOTS*`ISL_FRER_AW-1:0] s_handle,
    input wire [`ISL_FRER_SLOTS*`ISL_FRER_SEQ_W-1:0] s_seq,
    input wire [      `ISL_FRER_SLOTS*`ISL_NS_W-1:0] s_time,
    input wire [ `ISL_FRER_SLOTS*`ISL_FRER_ST_W-1:0] s_row,
    input wire [`ISL_FRER_SLOTS*`ISL_FRER_TMO_W-1:0] s_tmo,
    input wire                                       s_cmd_valid,
    input wire [                              2-1:0] s_cmd_code,
    input wire [                   `ISL_FRER_AW-1:0] s_cmd_handle,
    input wire [                `ISL_FRER_TMO_W-1:0] s_cmd_arg,
    input wire [                 `ISL_FRER_ST_W-1:0] s_cmd_row,
    input wire [                `ISL_FRER_TMO_W-1:0] s_cmd_tmo,
    input wire [                `ISL_FRER_TMO_W-1:0] s_tmo_cmd_ahead,

    // Terms for stage V2
    output reg [                                    `ISL_FRER_VD_POS-1:0] m_valid,
    output reg [                                    `ISL_FRER_VD_POS-1:0] m_frame,
    output reg [                                  2*`ISL_FRER_VD_POS-1:0] m_code,
    output reg [                                     `ISL_FRER_TMO_W-1:0] m_arg_ahead,
    output reg [                                     `ISL_FRER_TMO_W-1:0] m_arg_own,
    output reg [                    `ISL_FRER_VD_POS*`ISL_FRER_SEQ_W-1:0] m_seq,
    output reg [                          `ISL_FRER_VD_POS*`ISL_NS_W-1:0] m_time,
    output reg [                                    `ISL_FRER_VD_POS-1:0] m_row_take_any,
    output reg [                       `ISL_FRER_VD_OWN*`ISL_FRER_AW-1:0] m_own_handle,
    output reg [                     `ISL_FRER_VD_OWN*`ISL_FRER_ST_W-1:0] m_own_row,
    output reg [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] m_same,
    output reg [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] m_prev,
    output reg [                                    `ISL_FRER_VD_POS-1:0] m_first,
    output reg [                                    `ISL_FRER_VD_POS-1:0] m_last_of_handle,
    output reg [    `ISL_FRER_VD_POS*`ISL_FRER_VD_NB*`ISL_FRER_CLS_W-1:0] m_class,
    output reg [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] m_equal,
    output reg [                                    `ISL_FRER_VD_POS-1:0] m_history_bit,
    output reg [                  `ISL_FRER_VD_POS*`ISL_FRER_VD_NB*2-1:0] m_expired,
    output reg [                    `ISL_FRER_VD_POS*`ISL_FRER_VD_NB-1:0] m_lost_any,
    output reg [                    `ISL_FRER_SLOTS*`ISL_FRER_HIST_W-1:0] m_open_hole,
    output reg [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] m_behind_128,
    output reg [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] m_above_row,
    output reg [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] m_above,
    output reg [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] m_near_row,
    output reg [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] m_near,
    output reg [`ISL_FRER_VD_POS*`ISL_FRER_VD_NB*`ISL_FRER_CNT_SAT_W-1:0] m_range_origin,
    output reg [`ISL_FRER_VD_POS*`ISL_FRER_VD_NB*`ISL_FRER_CNT_SAT_W-1:0] m_range_base,
    output reg [  `ISL_FRER_VD_POS*`ISL_FRER_VD_POS*`ISL_FRER_FILL_W-1:0] m_advance,
    output reg [  `ISL_FRER_VD_POS*`ISL_FRER_VD_POS*`ISL_FRER_FILL_W-1:0] m_fill_from,
    output reg [  `ISL_FRER_VD_POS*`ISL_FRER_VD_POS*`ISL_FRER_FILL_W-1:0] m_offset,
    output reg [  `ISL_FRER_VD_POS*`ISL_FRER_VD_POS*`ISL_FRER_FILL_W-1:0] m_offset_row
);

  localparam P = `ISL_FRER_VD_POS;
  localparam SLOTS = `ISL_FRER_SLOTS;
  localparam NB = `ISL_FRER_VD_NB;
  localparam RB = `ISL_FRER_VD_ROW;
  localparam OWN = `ISL_FRER_VD_OWN;
  localparam CA = `ISL_FRER_VD_CMD_AHEAD;
  localparam CO = `ISL_FRER_VD_CMD_OWN;
  localparam AW = `ISL_FRER_AW;
  localparam SW = `ISL_FRER_SEQ_W;
  localparam NW = `ISL_NS_W;
  localparam TW = `ISL_FRER_TMO_W;
  localparam STW = `ISL_FRER_ST_W;
  localparam HW = `ISL_FRER_HIST_W;
  localparam FW = `ISL_FRER_FILL_W;
  localparam CW = `ISL_FRER_CLS_W;
  localparam QW = `ISL_FRER_CNT_SAT_W;
  localparam TS = `ISL_FRER_TMO_SHIFT;

  // -------------------------------------------------------------------------
  // Saturations
  // -------------------------------------------------------------------------
  function [QW-1:0] sat_count;
    input [SW-1:0] value;
    begin
      if ($signed(value) <= 0) sat_count = {QW{1'b0}};
      else if ($signed(value) >= (1 << QW) - 1) sat_count = {QW{1'b1}};
      else sat_count = value[QW-1:0];
    end
  endfunction

  function [FW-1:0] clip_window;
    input [SW-1:0] value;
    begin
      if ($signed(value) <= 0) clip_window = {FW{1'b0}};
      else if ($signed(value) >= HW) clip_window = `ISL_FRER_FILL_FULL;
      else clip_window = value[FW-1:0];
    end
  endfunction

  function [FW-1:0] offset_code;
    input [SW-1:0] value;
    begin
      offset_code = {value < HW, value[FW-2:0]};
    end
  endfunction

  // -------------------------------------------------------------------------
  // Positions: the batch ahead from the V2 register, then this batch
  // -------------------------------------------------------------------------
  wire [      P-1:0] pos_valid;
  wire [      P-1:0] pos_frame;
  wire [    P*2-1:0] pos_code;
  wire [   P*AW-1:0] pos_handle;
  wire [   P*SW-1:0] pos_seq;
  wire [   P*NW-1:0] pos_time;
  wire [  P*STW-1:0] pos_row;
  wire [OWN*STW-1:0] own_row = {s_cmd_row, s_row};
  wire [ OWN*TW-1:0] own_tmo = {s_cmd_tmo, s_tmo};
  wire [   P*TW-1:0] pos_tmo;

  assign pos_valid  = {s_cmd_valid, s_valid, m_valid[OWN+:OWN]};
  assign pos_frame  = {1'b0, s_valid, 1'b0, m_frame[OWN+:CA]};
  assign pos_code   = {s_cmd_code, 10'd0, m_code[2*OWN+:2*OWN]};
  assign pos_handle = {s_cmd_handle, s_handle, m_own_handle};
  assign pos_seq    = {{SW{1'b0}}, s_seq, m_seq[SW*OWN+:SW*OWN]};
  assign pos_time   = {{NW{1'b0}}, s_time, m_time[NW*OWN+:NW*OWN]};

  // -------------------------------------------------------------------------
  // Handles
  // -------------------------------------------------------------------------
  wire [P*P-1:0] same;
  wire [P*P-1:0] prev;
  wire [  P-1:0] first;
  wire [  P-1:0] last_of_handle;
  wire [P*P-1:0] same_any;

  genvar y, z, k;
  generate
    for (y = 0; y < P; y = y + 1) begin : g_same
      for (z = 0; z < P; z = z + 1) begin : g_pair
        assign same_any[y*P+z] = pos_valid[y] && pos_valid[z] &&
                                 (pos_handle[y*AW+:AW] == pos_handle[z*AW+:AW]);
        if (z < y) begin : g_before
          assign same[y*P+z] = same_any[y*P+z];
        end else begin : g_after
          assign same[y*P+z] = 1'b0;
        end
      end
    end

    // Last earlier position of the same stream, one-hot
    for (y = 0; y < P; y = y + 1) begin : g_prev
      for (z = 0; z < P; z = z + 1) begin : g_pair
        if (z < y) begin : g_before
          wire [P-1:0] between = same[y*P+:P] >> (z + 1);
          assign prev[y*P+z] = same[y*P+z] && !(|between);
        end else begin : g_after
          assign prev[y*P+z] = 1'b0;
        end
      end
      assign first[y] = !(|same[y*P+:P]);
      if (y >= OWN) begin : g_own
        wire [P:0] later = {1'b0, same_any[y*P+:P]} >> (y + 1);
        assign last_of_handle[y] = pos_valid[y] && !(|later);
      end else begin : g_ahead
        assign last_of_handle[y] = 1'b0;
      end
    end

    // Rows: a position of the batch ahead takes the row of the first
    // position of this batch with its stream. The chain carries the state of
    // the batch ahead from its own V2 cycle, so no timeout is formed for it.
    for (y = 0; y < P; y = y + 1) begin : g_row
      if (y >= OWN) begin : g_own
        assign pos_row[y*STW+:STW] = own_row[(y-OWN)*STW+:STW];
        assign pos_tmo[y*TW+:TW]   = own_tmo[(y-OWN)*TW+:TW];
      end else begin : g_ahead
        reg [STW-1:0] pick;
        integer j;
        always @* begin
          pick = {STW{1'b0}};
          for (j = OWN + OWN - 1; j >= OWN; j = j - 1) begin
            if (same_any[j*P+y]) pick = own_row[(j-OWN)*STW+:STW];
          end
        end
        assign pos_row[y*STW+:STW] = pick;
        assign pos_tmo[y*TW+:TW]   = {TW{1'b0}};
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Per-position terms
  // -------------------------------------------------------------------------
  wire [ P*NB*CW-1:0] cls;
  wire [     P*P-1:0] equal;
  wire [       P-1:0] history_bit;
  wire [  P*NB*2-1:0] expired;
  wire [    P*NB-1:0] lost_any;
  wire [     P*P-1:0] behind_128;
  wire [SLOTS*HW-1:0] open_hole_of;
  wire [     P*P-1:0] above_row;
  wire [     P*P-1:0] above;
  wire [     P*P-1:0] near_row;
  wire [     P*P-1:0] near;
  wire [ P*NB*QW-1:0] range_origin;
  wire [ P*NB*QW-1:0] range_base;
  wire [  P*P*FW-1:0] advance;
  wire [  P*P*FW-1:0] fill_from;
  wire [  P*P*FW-1:0] offset;
  wire [  P*P*FW-1:0] offset_row;

  wire [      TW-1:0] arg_ahead = m_valid[CO] ? m_arg_own : {TW{1'b0}};

  // Effective argument of the command of the batch ahead, formed in stage G
  wire [      TW-1:0] tmo_ahead = s_tmo_cmd_ahead;
  wire                tmo_ahead_on = (s_tmo_cmd_ahead != 0);

  generate
    for (y = 0; y < P; y = y + 1) begin : g_pos
      wire [STW-1:0] row = pos_row[y*STW+:STW];
      wire [ SW-1:0] seq_y = pos_seq[y*SW+:SW];
      wire [ NW-1:0] time_y = pos_time[y*NW+:NW];
      wire [ SW-1:0] rec = row[`ISL_FRER_ST_SEQ];
      wire [ HW-1:0] hist = row[`ISL_FRER_ST_HIST];
      wire [ FW-1:0] fill = row[`ISL_FRER_ST_FILL];
      wire [ NW-1:0] last = row[`ISL_FRER_ST_LAST];
      wire [ TW-1:0] tmo_row = pos_tmo[y*TW+:TW];
      wire [ SW-1:0] to_row = seq_y - rec;
      wire [ SW-1:0] row_back = rec - seq_y;
      localparam IS_FRAME = (y != CA) && (y != CO);
      localparam IS_OWN = (y >= OWN) && (y != CO);

      wire unused_row = &{
        1'b0, row[`ISL_FRER_ST_TAKE_ANY], row[`ISL_FRER_ST_TMO], fill, to_row, time_y, last, tmo_row
      };

      // Class against the row and every earlier frame
      for (k = 0; k < NB; k = k + 1) begin : g_base
        if (k == RB || (k < y && k != CA)) begin : g_used
          localparam KI = (k == RB) ? 0 : k;
          wire [SW-1:0] base = (k == RB) ? rec : pos_seq[KI*SW+:SW];
          wire [SW-1:0] delta = seq_y - base;
          assign cls[(y*NB+k)*CW+`ISL_FRER_CLS_ROGUE] = ($signed(
              delta
          ) >= HW) || ($signed(
              delta
          ) <= -HW);
          assign cls[(y*NB+k)*CW+`ISL_FRER_CLS_ZERO] = (delta == 0);
          assign cls[(y*NB+k)*CW+`ISL_FRER_CLS_BEHIND] = ($signed(
              delta
          ) < 0) && ($signed(
              delta
          ) > -HW);
          assign cls[(y*NB+k)*CW+`ISL_FRER_CLS_AHEAD] = ($signed(
              delta
          ) > 0) && ($signed(
              delta
          ) < HW);
        end else begin : g_unused
          assign cls[(y*NB+k)*CW+:CW] = {CW{1'b0}};
        end
      end

      // Timeout compares with only the carry formed
      for (k = 0; k < NB; k = k + 1) begin : g_last
        if (IS_OWN && (k == RB || (k < y && k != CA))) begin : g_used
          localparam KI = (k == RB) ? 0 : k;
          wire [NW-1:0] since = (k == RB) ? last : pos_time[KI*NW+:NW];
          wire [NW:0] limit_row = {1'b0, since} + {{(NW + 1 - TW - TS) {1'b0}}, tmo_row, {TS{1'b0}}};
          wire [NW:0] limit_cmd = {1'b0, since} + {{(NW + 1 - TW - TS) {1'b0}}, tmo_ahead, {TS{1'b0}}};
          assign expired[(y*NB+k)*2]   = (tmo_row != 0) && ({1'b0, time_y} >= limit_row);
          assign expired[(y*NB+k)*2+1] = (y > CA) && tmo_ahead_on && ({1'b0, time_y} >= limit_cmd);
        end else begin : g_unused
          assign expired[(y*NB+k)*2+:2] = 2'b00;
        end
      end

      assign history_bit[y] = IS_FRAME && (row_back < HW) && hist[row_back[`ISL_FRER_POS_W-1:0]];

      // Pair terms between frames
      for (z = 0; z < P; z = z + 1) begin : g_pair
        wire [SW-1:0] seq_z = pos_seq[z*SW+:SW];
        wire [SW-1:0] y_to_z = seq_y - seq_z;
        wire [SW-1:0] row_to_z = rec - seq_z;
        wire [SW-1:0] z_to_row = seq_z - rec;
        localparam Z_FRAME = (z != CA) && (z != CO);
        wire unused_pair = &{1'b0, y_to_z, row_to_z, z_to_row};

        if (IS_FRAME && Z_FRAME) begin : g_frames
          assign equal[y*P+z]              = (z < y) && (y_to_z == 0);
          assign behind_128[y*P+z]         = ($signed(y_to_z) >= HW);
          assign above_row[y*P+z]          = ($signed(z_to_row) > 0);
          assign above[y*P+z]              = ($signed(y_to_z) > 0);
          assign near_row[y*P+z]           = ($signed(row_to_z) < HW);
          assign near[y*P+z]               = ($signed(y_to_z) < HW);
          assign fill_from[(y*P+z)*FW+:FW] = clip_window(y_to_z + 1'b1);
          assign offset[(y*P+z)*FW+:FW]    = offset_code(y_to_z);
        end else begin : g_other
          assign equal[y*P+z]              = 1'b0;
          assign behind_128[y*P+z]         = 1'b0;
          assign above_row[y*P+z]          = 1'b0;
          assign above[y*P+z]              = 1'b0;
          assign near_row[y*P+z]           = 1'b0;
          assign near[y*P+z]               = 1'b0;
          assign fill_from[(y*P+z)*FW+:FW] = {FW{1'b0}};
          assign offset[(y*P+z)*FW+:FW]    = {FW{1'b0}};
        end
        if (y >= OWN && Z_FRAME) begin : g_row_terms
          assign advance[(y*P+z)*FW+:FW] = clip_window(z_to_row);
          assign offset_row[(y*P+z)*FW+:FW] = offset_code(row_to_z);
        end else begin : g_no_row_terms
          assign advance[(y*P+z)*FW+:FW] = {FW{1'b0}};
          assign offset_row[(y*P+z)*FW+:FW] = {FW{1'b0}};
        end
      end

      // Ranges beyond an origin and behind a base
      for (k = 0; k < NB; k = k + 1) begin : g_range
        if (IS_OWN && (k == RB || (k < y && k != CA))) begin : g_used
          localparam KI = (k == RB) ? 0 : k;
          wire [SW-1:0] base = (k == RB) ? rec : pos_seq[KI*SW+:SW];
          wire [SW-1:0] delta = seq_y - base;
          assign range_origin[(y*NB+k)*QW+:QW] = sat_count(delta - HW);
          assign range_base[(y*NB+k)*QW+:QW]   = sat_count(delta);
        end else begin : g_unused
          assign range_origin[(y*NB+k)*QW+:QW] = {QW{1'b0}};
          assign range_base[(y*NB+k)*QW+:QW]   = {QW{1'b0}};
        end
      end

      // Lost terms inside the row's window
      if (IS_OWN) begin : g_lost
        wire [FW-1:0] leave = clip_window(to_row);
        wire [HW-1:0] leaving = ~({HW{1'b1}} >> leave);
        wire [HW-1:0] counted = ~({HW{1'b1}} << fill);
        reg [HW-1:0] masked;
        reg [SW-1:0] back;
        integer w;
        always @* begin
          masked = {HW{1'b0}};
          for (w = 0; w < P; w = w + 1) begin
            back = rec - pos_seq[w*SW+:SW];
            if (same[y*P+w] && w != CA && back < HW) begin
              masked = masked | ({{(HW - 1) {1'b0}}, 1'b1} << back[`ISL_FRER_POS_W-1:0]);
            end
          end
        end
        wire [HW-1:0] open_hole = ~hist & counted & leaving;
        assign open_hole_of[(y-OWN)*HW+:HW] = open_hole;

        for (k = 0; k < NB; k = k + 1) begin : g_lost_base
          if (k == RB || (k < y && k != CA)) begin : g_used
            localparam KI = (k == RB) ? 0 : k;
            wire [FW-1:0] ahead_of_row = (k == RB) ? {FW{1'b0}} : clip_window(
                pos_seq[KI*SW+:SW] - rec
            );
            wire [HW-1:0] in_reach = {HW{1'b1}} >> ahead_of_row;
            assign lost_any[y*NB+k] = |(open_hole & in_reach & ~masked);
          end else begin : g_unused
            assign lost_any[y*NB+k] = 1'b0;
          end
        end
      end else begin : g_no_lost
        assign lost_any[y*NB+:NB] = {NB{1'b0}};
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // V2 register
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= {P{1'b0}};
      m_frame <= {P{1'b0}};
    end else begin
      m_valid <= pos_valid;
      m_frame <= pos_frame;
    end
  end

  always @(posedge clk) begin
    m_code           <= pos_code;
    m_arg_ahead      <= arg_ahead;
    m_arg_own        <= s_cmd_arg;
    m_seq            <= pos_seq;
    m_time           <= pos_time;
    m_own_handle     <= pos_handle[AW*OWN+:AW*OWN];
    m_own_row        <= own_row;
    m_same           <= same;
    m_prev           <= prev;
    m_first          <= first;
    m_last_of_handle <= last_of_handle;
    m_class          <= cls;
    m_equal          <= equal;
    m_history_bit    <= history_bit;
    m_expired        <= expired;
    m_lost_any       <= lost_any;
    m_behind_128     <= behind_128;
    m_open_hole      <= open_hole_of;
    m_above_row      <= above_row;
    m_above          <= above;
    m_near_row       <= near_row;
    m_near           <= near;
    m_range_origin   <= range_origin;
    m_range_base     <= range_base;
    m_advance        <= advance;
    m_fill_from      <= fill_from;
    m_offset         <= offset;
    m_offset_row     <= offset_row;
  end

  // Take-any bit of every position's row
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < P; i = i + 1) begin
      m_row_take_any[i] <= pos_row[i*STW+`ISL_FRER_ST_TAKE_ANY];
    end
  end

endmodule
