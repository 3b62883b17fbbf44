// =============================================================================
// isl_frer_cnt_wb.v : FRER counter write-back buffer with lookup
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module isl_frer_cnt_wb #(
    parameter ROW_W = `ISL_FRER_CT_W
) (
    input wire clk,
    input wire rst_n,

    // Insert
    input wire                    ins_valid,
    input wire [`ISL_FRER_AW-1:0] ins_handle,
    input wire [       ROW_W-1:0] ins_row,

    // Drain of the oldest row
    input  wire                    drain,
    output wire                    head_valid,
    output wire [`ISL_FRER_AW-1:0] head_handle,
    output wire [       ROW_W-1:0] head_row,

    // Lookup
    input  wire [`ISL_FRER_AW-1:0] look_handle,
    output reg                     look_hit,
    output reg  [       ROW_W-1:0] look_row,

    // Status
    output wire [`ISL_FRER_CWB_CNT_W-1:0] used,
    output wire                           overflow
);

  localparam D = `ISL_FRER_CWB_DEPTH;
  localparam AW = `ISL_FRER_CWB_AW;
  localparam CNW = `ISL_FRER_CWB_CNT_W;
  localparam HW = `ISL_FRER_AW;
  localparam RW = ROW_W;

  reg [HW-1:0] handle_reg[0:D-1];
  // Every row is compared and read in one cycle, so the rows are one vector
  // of flops and never inferred as a memory.
  reg [D*RW-1:0] row_reg;
  reg [AW:0] head_reg;
  reg [AW:0] tail_reg;

  assign used        = tail_reg - head_reg;
  assign head_valid  = (used != {CNW{1'b0}});
  assign head_handle = handle_reg[head_reg[AW-1:0]];
  assign head_row    = row_reg[head_reg[AW-1:0]*RW+:RW];

  // -------------------------------------------------------------------------
  // Lookup, youngest match
  // -------------------------------------------------------------------------
  reg     [AW-1:0] scan;
  integer          e;

  always @* begin
    look_hit = 1'b0;
    look_row = row_reg[RW-1:0];
    for (e = 0; e < D; e = e + 1) begin
      scan = head_reg[AW-1:0] + e[AW-1:0];
      if (({1'b0, e[AW-1:0]} < used) && (handle_reg[scan] == look_handle)) begin
        look_hit = 1'b1;
        look_row = row_reg[scan*RW+:RW];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Insert, merged into a waiting row of the same stream
  // -------------------------------------------------------------------------
  // A head that drains in this cycle takes no merge, so its memory write and
  // the newer row never share one entry.
  wire          pop = drain && head_valid;
  reg           merge;
  reg  [AW-1:0] merge_index;
  reg  [AW-1:0] age;

  always @* begin
    merge       = 1'b0;
    merge_index = {AW{1'b0}};
    for (e = 0; e < D; e = e + 1) begin
      age = e[AW-1:0] - head_reg[AW-1:0];
      if (({1'b0, age} < used) && (handle_reg[e] == ins_handle) &&
          !(pop && (e[AW-1:0] == head_reg[AW-1:0]))) begin
        merge       = 1'b1;
        merge_index = e[AW-1:0];
      end
    end
  end

  wire push = ins_valid && !merge;

  assign overflow = push && !pop && (used == D[CNW-1:0]);

  always @(posedge clk) begin
    if (ins_valid && merge) begin
      row_reg[merge_index*RW+:RW] <= ins_row;
    end else if (push && !overflow) begin
      handle_reg[tail_reg[AW-1:0]]     <= ins_handle;
      row_reg[tail_reg[AW-1:0]*RW+:RW] <= ins_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {(AW + 1) {1'b0}};
      tail_reg <= {(AW + 1) {1'b0}};
    end else begin
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (push && !overflow) begin
        tail_reg <= tail_reg + 1'b1;
      end
    end
  end

endmodule
