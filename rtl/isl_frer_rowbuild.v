// =============================================================================
// isl_frer_rowbuild.v : FRER stream row after a batch
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_rowbuild #(
    parameter integer POS = 6
) (
    input  wire                                                          take_any,
    input  wire                                                          cleared,
    input  wire [                                   `ISL_FRER_VD_NB-1:0] base,
    input  wire [                                   `ISL_FRER_VD_NB-1:0] origin,
    input  wire [                                   `ISL_FRER_VD_NB-1:0] last,
    input  wire [                                  `ISL_FRER_TSEL_W-1:0] timeout,
    input  wire [                                  `ISL_FRER_VD_POS-1:0] passed,
    input  wire [                                  `ISL_FRER_VD_POS-1:0] same,
    input  wire [                  `ISL_FRER_VD_POS*`ISL_FRER_SEQ_W-1:0] seq,
    input  wire [                        `ISL_FRER_VD_POS*`ISL_NS_W-1:0] time_ns,
    input  wire [                                    `ISL_FRER_ST_W-1:0] row,
    input  wire [                 `ISL_FRER_VD_POS*`ISL_FRER_FILL_W-1:0] advance,
    input  wire [`ISL_FRER_VD_POS*`ISL_FRER_VD_POS*`ISL_FRER_FILL_W-1:0] fill_from,
    input  wire [`ISL_FRER_VD_POS*`ISL_FRER_VD_POS*`ISL_FRER_FILL_W-1:0] offset,
    input  wire [                 `ISL_FRER_VD_POS*`ISL_FRER_FILL_W-1:0] offset_row,
    input  wire [                                   `ISL_FRER_TMO_W-1:0] arg_ahead,
    input  wire [                                   `ISL_FRER_TMO_W-1:0] arg_own,
    output reg  [                                    `ISL_FRER_ST_W-1:0] new_row
);

  localparam P = `ISL_FRER_VD_POS;
  localparam RB = `ISL_FRER_VD_ROW;
  localparam SW = `ISL_FRER_SEQ_W;
  localparam NW = `ISL_NS_W;
  localparam HW = `ISL_FRER_HIST_W;
  localparam FW = `ISL_FRER_FILL_W;
  localparam TW = `ISL_FRER_TMO_W;
  localparam PW = `ISL_FRER_POS_W;

  // -------------------------------------------------------------------------
  // Choices by base, origin and last passed frame
  // -------------------------------------------------------------------------
  reg [SW-1:0] base_seq;
  reg [NW-1:0] last_time;
  reg [FW-1:0] shift;
  reg [FW-1:0] fill_new;
  reg [HW-1:0] bits;
  reg [ P-1:0] since_origin;
  reg [FW-1:0] code;
  integer k, z;

  always @* begin
    base_seq  = base[RB] ? row[`ISL_FRER_ST_SEQ] : {SW{1'b0}};
    last_time = last[RB] ? row[`ISL_FRER_ST_LAST] : {NW{1'b0}};
    shift     = {FW{1'b0}};
    fill_new  = {FW{1'b0}};
    for (k = 0; k < P; k = k + 1) begin
      if (base[k]) begin
        base_seq = base_seq | seq[k*SW+:SW];
        shift    = shift | advance[k*FW+:FW];
      end
      if (last[k]) last_time = last_time | time_ns[k*NW+:NW];
      since_origin[k] = origin[RB];
      for (z = 0; z <= k; z = z + 1) since_origin[k] = since_origin[k] | origin[z];
    end

    // FILL after a take-any frame in the chain
    for (k = 0; k < P; k = k + 1) begin
      for (z = 0; z < P; z = z + 1) begin
        if (base[k] && origin[z]) fill_new = fill_new | fill_from[(k*P+z)*FW+:FW];
      end
    end

    // Received numbers of the passed frames since the origin
    bits = {HW{1'b0}};
    for (z = 0; z < P; z = z + 1) begin
      code = base[RB] ? offset_row[z*FW+:FW] : {FW{1'b0}};
      for (k = 0; k < P; k = k + 1) begin
        if (base[k]) code = code | offset[(k*P+z)*FW+:FW];
      end
      if (passed[z] && (same[z] || z == POS) && since_origin[z] && code[FW-1]) begin
        bits = bits | ({{(HW - 1) {1'b0}}, 1'b1} << code[PW-1:0]);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Row
  // -------------------------------------------------------------------------
  wire [HW-1:0] hist_row = row[`ISL_FRER_ST_HIST];
  wire [FW-1:0] fill_row = row[`ISL_FRER_ST_FILL];
  wire [  FW:0] fill_sum = {1'b0, fill_row} + {1'b0, shift};
  wire [TW-1:0] tmo = timeout[2] ? arg_own : timeout[1] ? arg_ahead : row[`ISL_FRER_ST_TMO];
  wire [HW-1:0] hist_shifted = shift[FW-1] ? {HW{1'b0}} : (hist_row << shift[PW-1:0]);

  always @* begin
    new_row = row;
    new_row[`ISL_FRER_ST_TMO] = tmo;
    if (cleared) begin
      new_row[`ISL_FRER_ST_SEQ]      = {SW{1'b0}};
      new_row[`ISL_FRER_ST_HIST]     = {HW{1'b0}};
      new_row[`ISL_FRER_ST_TAKE_ANY] = 1'b1;
      new_row[`ISL_FRER_ST_FILL]     = {FW{1'b0}};
      new_row[`ISL_FRER_ST_LAST]     = {NW{1'b0}};
    end else if (!take_any) begin
      new_row[`ISL_FRER_ST_SEQ]      = base_seq;
      new_row[`ISL_FRER_ST_TAKE_ANY] = 1'b0;
      new_row[`ISL_FRER_ST_LAST]     = last_time;
      if (origin[RB]) begin
        new_row[`ISL_FRER_ST_HIST] = hist_shifted | bits;
        new_row[`ISL_FRER_ST_FILL] = fill_sum[FW] || (fill_sum[FW-1:0] > `ISL_FRER_FILL_FULL) ?
                                     `ISL_FRER_FILL_FULL : fill_sum[FW-1:0];
      end else begin
        new_row[`ISL_FRER_ST_HIST] = bits;
        new_row[`ISL_FRER_ST_FILL] = fill_new;
      end
    end
  end

  wire unused = &{1'b0, timeout[0]};

endmodule
