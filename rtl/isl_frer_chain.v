// =============================================================================
// isl_frer_chain.v : FRER verdict stage V2, recovery chain in lane order
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_chain (
    input wire [                                    `ISL_FRER_VD_POS-1:0] valid,
    input wire [                                    `ISL_FRER_VD_POS-1:0] frame,
    input wire [                                  2*`ISL_FRER_VD_POS-1:0] code,
    input wire [                                    `ISL_FRER_VD_POS-1:0] row_take_any,
    input wire [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] same,
    input wire [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] prev,
    input wire [                                    `ISL_FRER_VD_POS-1:0] first,
    input wire [    `ISL_FRER_VD_POS*`ISL_FRER_VD_NB*`ISL_FRER_CLS_W-1:0] class_of,
    input wire [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] equal,
    input wire [                                    `ISL_FRER_VD_POS-1:0] history_bit,
    input wire [                  `ISL_FRER_VD_POS*`ISL_FRER_VD_NB*2-1:0] expired,
    input wire [                    `ISL_FRER_VD_POS*`ISL_FRER_VD_NB-1:0] lost_any,
    input wire [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] behind_128,
    input wire [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] above_row,
    input wire [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] above,
    input wire [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] near_row,
    input wire [                   `ISL_FRER_VD_POS*`ISL_FRER_VD_POS-1:0] near,
    input wire [`ISL_FRER_VD_POS*`ISL_FRER_VD_NB*`ISL_FRER_CNT_SAT_W-1:0] range_origin,
    input wire [`ISL_FRER_VD_POS*`ISL_FRER_VD_NB*`ISL_FRER_CNT_SAT_W-1:0] range_base,

    // State after every position of the batch ahead, from its own V2 cycle
    input wire [                 `ISL_FRER_VD_OWN-1:0] ahead_take_any,
    input wire [                 `ISL_FRER_VD_OWN-1:0] ahead_cleared,
    input wire [ `ISL_FRER_VD_OWN*`ISL_FRER_VD_NB-1:0] ahead_base,
    input wire [ `ISL_FRER_VD_OWN*`ISL_FRER_VD_NB-1:0] ahead_origin,
    input wire [ `ISL_FRER_VD_OWN*`ISL_FRER_VD_NB-1:0] ahead_last,
    input wire [`ISL_FRER_VD_OWN*`ISL_FRER_TSEL_W-1:0] ahead_timeout,
    input wire [                 `ISL_FRER_VD_OWN-1:0] ahead_passed,

    // State after every position
    output wire [                    `ISL_FRER_VD_POS-1:0] out_take_any,
    output wire [                    `ISL_FRER_VD_POS-1:0] out_cleared,
    output wire [    `ISL_FRER_VD_POS*`ISL_FRER_VD_NB-1:0] out_base,
    output wire [    `ISL_FRER_VD_POS*`ISL_FRER_VD_NB-1:0] out_origin,
    output wire [    `ISL_FRER_VD_POS*`ISL_FRER_VD_NB-1:0] out_last,
    output wire [   `ISL_FRER_VD_POS*`ISL_FRER_TSEL_W-1:0] out_timeout,
    output wire [                    `ISL_FRER_VD_POS-1:0] passed,
    output wire [    `ISL_FRER_VD_POS*`ISL_FRER_VD_NB-1:0] in_base_of,
    output wire [                    `ISL_FRER_VD_POS-1:0] origin_row,
    output wire [                    `ISL_FRER_VD_POS-1:0] advanced,
    output wire [`ISL_FRER_VD_POS*`ISL_FRER_CNT_SAT_W-1:0] beyond,

    // Outcome of every frame
    output wire [`ISL_FRER_VD_POS-1:0] reset,
    output wire [`ISL_FRER_VD_POS-1:0] duplicate,
    output wire [`ISL_FRER_VD_POS-1:0] out_of_order,
    output wire [`ISL_FRER_VD_POS-1:0] rogue,
    output wire [`ISL_FRER_VD_POS-1:0] lost
);

  localparam P = `ISL_FRER_VD_POS;
  localparam NB = `ISL_FRER_VD_NB;
  localparam RB = `ISL_FRER_VD_ROW;
  localparam OWN = `ISL_FRER_VD_OWN;
  localparam CO = `ISL_FRER_VD_CMD_OWN;
  localparam CW = `ISL_FRER_CLS_W;
  localparam QW = `ISL_FRER_CNT_SAT_W;
  localparam XW = `ISL_FRER_TSEL_W;
  localparam [NB-1:0] AT_ROW = {1'b1, {(NB - 1) {1'b0}}};
  localparam [XW-1:0] TMO_ROW = 3'b001;
  localparam [XW-1:0] TMO_OWN = 3'b100;

  genvar y, z;
  generate

    // -------------------------------------------------------------------------
    // Batch ahead
    // -------------------------------------------------------------------------
    // The batch ahead ran this chain in its own V2 cycle, from the same rows,
    // so its state after every position is taken from that cycle's register
    // and the serial chain spans this batch alone.
    for (y = 0; y < OWN; y = y + 1) begin : g_ahead
      assign out_take_any[y]       = ahead_take_any[y];
      assign out_cleared[y]        = ahead_cleared[y];
      assign out_base[y*NB+:NB]    = ahead_base[y*NB+:NB];
      assign out_origin[y*NB+:NB]  = ahead_origin[y*NB+:NB];
      assign out_last[y*NB+:NB]    = ahead_last[y*NB+:NB];
      assign out_timeout[y*XW+:XW] = ahead_timeout[y*XW+:XW];
      assign passed[y]             = ahead_passed[y];
      assign in_base_of[y*NB+:NB]  = {NB{1'b0}};
      assign origin_row[y]         = 1'b0;
      assign advanced[y]           = 1'b0;
      assign beyond[y*QW+:QW]      = {QW{1'b0}};
      assign reset[y]              = 1'b0;
      assign duplicate[y]          = 1'b0;
      assign out_of_order[y]       = 1'b0;
      assign rogue[y]              = 1'b0;
      assign lost[y]               = 1'b0;

      wire unused_terms = &{
        1'b0,
        valid[y],
        frame[y],
        code[y*2+:2],
        row_take_any[y],
        same[y*P+:P],
        prev[y*P+:P],
        first[y],
        class_of[y*NB*CW+:NB*CW],
        equal[y*P+:P],
        history_bit[y],
        expired[y*NB*2+:NB*2],
        lost_any[y*NB+:NB],
        behind_128[y*P+:P],
        above_row[y*P+:P],
        near_row[y*P+:P],
        range_origin[y*NB*QW+:NB*QW],
        range_base[y*NB*QW+:NB*QW]
      };
    end

    for (y = OWN; y < P; y = y + 1) begin : g_pos

      // -----------------------------------------------------------------------
      // State before the position
      // -----------------------------------------------------------------------
      reg              in_take_any;
      reg              in_cleared;
      reg     [NB-1:0] in_base;
      reg     [NB-1:0] in_origin;
      reg     [NB-1:0] in_last;
      reg     [XW-1:0] in_timeout;
      integer          w;

      always @* begin
        if (first[y]) begin
          in_take_any = row_take_any[y];
          in_cleared  = 1'b0;
          in_base     = AT_ROW;
          in_origin   = AT_ROW;
          in_last     = AT_ROW;
          in_timeout  = TMO_ROW;
        end else begin
          in_take_any = 1'b0;
          in_cleared  = 1'b0;
          in_base     = {NB{1'b0}};
          in_origin   = {NB{1'b0}};
          in_last     = {NB{1'b0}};
          in_timeout  = {XW{1'b0}};
          for (w = 0; w < y; w = w + 1) begin
            if (prev[y*P+w]) begin
              in_take_any = in_take_any | out_take_any[w];
              in_cleared  = in_cleared | out_cleared[w];
              in_base     = in_base | out_base[w*NB+:NB];
              in_origin   = in_origin | out_origin[w*NB+:NB];
              in_last     = in_last | out_last[w*NB+:NB];
              in_timeout  = in_timeout | out_timeout[w*XW+:XW];
            end
          end
        end
      end

      assign in_base_of[y*NB+:NB] = in_base;
      assign origin_row[y] = in_origin[RB];

      // Frames at or after the origin
      wire [P-1:0] since_origin;
      for (z = 0; z < P; z = z + 1) begin : g_since
        assign since_origin[z] = in_origin[RB] || (|in_origin[z:0]);
      end

      // -----------------------------------------------------------------------
      // Case of a frame
      // -----------------------------------------------------------------------
      reg     [CW-1:0] cls;
      reg              timed_out;
      reg              carried;
      integer          b;

      always @* begin
        cls       = {CW{1'b0}};
        timed_out = 1'b0;
        carried   = in_origin[RB] && history_bit[y];
        for (b = 0; b < NB; b = b + 1) begin
          if (in_base[b]) cls = cls | class_of[(y*NB+b)*CW+:CW];
          if (in_last[b]) begin
            timed_out = timed_out | (in_timeout[1] ? expired[(y*NB+b)*2+1] : expired[(y*NB+b)*2]);
          end
        end
        for (b = 0; b < y; b = b + 1) begin
          if (passed[b] && same[y*P+b] && since_origin[b] && equal[y*P+b]) carried = 1'b1;
        end
      end

      wire is_frame = valid[y] && frame[y];
      wire is_cmd = valid[y] && (y == CO);
      wire [1:0] cmd_code = code[y*2+:2];
      wire taken = is_frame && (in_take_any || timed_out);
      wire judged = is_frame && !taken;
      wire ahead = judged && cls[`ISL_FRER_CLS_AHEAD];
      wire behind = judged && cls[`ISL_FRER_CLS_BEHIND];
      wire clear = is_cmd && (cmd_code == `ISL_FRER_CODE_CLEAR);
      wire set_timeout = is_cmd && (cmd_code == `ISL_FRER_CODE_TMO);
      wire [NB-1:0] here = {{(NB - 1) {1'b0}}, 1'b1} << y;

      assign reset[y] = is_frame && !in_take_any && timed_out;
      assign rogue[y] = judged && cls[`ISL_FRER_CLS_ROGUE];
      assign duplicate[y] = judged && (cls[`ISL_FRER_CLS_ZERO] || (behind && carried));
      assign out_of_order[y] = behind && !carried;
      assign passed[y] = taken || ahead || out_of_order[y];
      assign advanced[y] = ahead;

      // -----------------------------------------------------------------------
      // State after the position
      // -----------------------------------------------------------------------
      assign out_take_any[y] = clear || (in_take_any && !taken);
      assign out_cleared[y] = clear || (in_cleared && !taken);
      assign out_base[y*NB+:NB] = (taken || ahead) ? here : in_base;
      assign out_origin[y*NB+:NB] = taken ? here : in_origin;
      assign out_last[y*NB+:NB] = passed[y] ? here : in_last;
      assign out_timeout[y*XW+:XW] = set_timeout ? TMO_OWN : in_timeout;

      // -----------------------------------------------------------------------
      // Loss of an advancing frame of this batch
      // -----------------------------------------------------------------------
      if (y != CO) begin : g_lost
        reg          inside_lost;
        reg [QW-1:0] count;
        reg [QW-1:0] range;
        reg [QW-1:0] beyond_origin;
        reg [QW-1:0] beyond_base;
        reg [ P-1:0] above_origin;
        reg [ P-1:0] near_base;
        integer m, n;

        always @* begin
          inside_lost   = 1'b0;
          beyond_origin = {QW{1'b0}};
          beyond_base   = {QW{1'b0}};
          for (m = 0; m < NB; m = m + 1) begin
            if (in_base[m]) begin
              inside_lost = inside_lost | lost_any[y*NB+m];
              beyond_base = beyond_base | range_base[(y*NB+m)*QW+:QW];
            end
            if (in_origin[m]) beyond_origin = beyond_origin | range_origin[(y*NB+m)*QW+:QW];
          end

          // Passed frames in the range beyond the origin
          count = {QW{1'b0}};
          for (m = 0; m < P; m = m + 1) begin
            above_origin[m] = in_origin[RB] && above_row[y*P+m];
            near_base[m]    = in_base[RB] && near_row[y*P+m];
            for (n = 0; n < P; n = n + 1) begin
              if (in_origin[n]) above_origin[m] = above_origin[m] | above[m*P+n];
              if (in_base[n]) near_base[m] = near_base[m] | near[n*P+m];
            end
            if (passed[m] && same[y*P+m] && since_origin[m] && above_origin[m] &&
                near_base[m] && behind_128[y*P+m]) begin
              count = count + 1'b1;
            end
          end
        end

        // Numbers beyond the origin that leave unreceived
        always @* begin
          range = (beyond_origin < beyond_base) ? beyond_origin : beyond_base;
        end

        assign lost[y] = ahead && ((in_origin[RB] && inside_lost) || (range > count));
        assign beyond[y*QW+:QW] = (ahead && range > count) ? range - count : {QW{1'b0}};
      end else begin : g_no_lost
        assign lost[y] = 1'b0;
        assign beyond[y*QW+:QW] = {QW{1'b0}};
      end
    end
  endgenerate

endmodule
