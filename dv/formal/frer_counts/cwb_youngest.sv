// =============================================================================
// cwb_youngest.sv : FRER counter write-back buffer lookup and drain harness
// =============================================================================

`default_nettype none
`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module cwb_youngest #(
    parameter ROW_W = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    want_issue,
    input wire                    want_write,
    input wire [`ISL_FRER_AW-1:0] ins_handle,
    input wire [       ROW_W-1:0] ins_row,
    input wire [`ISL_FRER_AW-1:0] look_handle
);

  localparam AW = `ISL_FRER_AW;
  localparam CNW = `ISL_FRER_CWB_CNT_W;
  localparam [CNW+1:0] DEPTH = `ISL_FRER_CWB_DEPTH;

  // -------------------------------------------------------------------------
  // Reset at the start only
  // -------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @* begin
    assume (rst_n == started_reg);
  end

  // -------------------------------------------------------------------------
  // Issue rule of the counter pipeline
  // -------------------------------------------------------------------------
  // A writing request issued in cycle t is inserted at the end of cycle
  // t + 3, and a drain takes every cycle with no issue, as in the unit.
  wire [CNW-1:0] used;
  wire           head_valid;
  reg  [    2:0] writes_reg;

  wire [CNW+1:0] claim = {2'b00, used} + {{(CNW + 1) {1'b0}}, writes_reg[0]} +
                         {{(CNW + 1) {1'b0}}, writes_reg[1]} + {{(CNW + 1) {1'b0}}, writes_reg[2]};
  wire           issue = want_issue && (claim < DEPTH);
  wire           drain = !issue && head_valid;
  wire           ins_valid = writes_reg[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_reg <= 3'd0;
    end else begin
      writes_reg <= {writes_reg[1:0], issue && want_write};
    end
  end

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire [   AW-1:0] head_handle;
  wire [ROW_W-1:0] head_row;
  wire             look_hit;
  wire [ROW_W-1:0] look_row;
  wire             overflow;

  isl_frer_cnt_wb #(
      .ROW_W(ROW_W)
  ) u_wb (
      .clk        (clk),
      .rst_n      (rst_n),
      .ins_valid  (ins_valid),
      .ins_handle (ins_handle),
      .ins_row    (ins_row),
      .drain      (drain),
      .head_valid (head_valid),
      .head_handle(head_handle),
      .head_row   (head_row),
      .look_handle(look_handle),
      .look_hit   (look_hit),
      .look_row   (look_row),
      .used       (used),
      .overflow   (overflow)
  );

  // -------------------------------------------------------------------------
  // Last row inserted for one stream
  // -------------------------------------------------------------------------
  (* anyconst *) reg [AW-1:0] watch;

  // Eight streams are enough to fill the buffer with rows that do not merge,
  // because the issue rule keeps it below eight rows, and keep the search
  // small.
  always @* begin
    assume (ins_handle[AW-1:3] == 0);
    assume (look_handle[AW-1:3] == 0);
    assume (watch[AW-1:3] == 0);
  end

  reg             held_reg = 1'b0;
  reg [ROW_W-1:0] last_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 1'b0;
    end else if (ins_valid && ins_handle == watch) begin
      held_reg     <= 1'b1;
      last_row_reg <= ins_row;
    end else if (drain && head_handle == watch) begin
      held_reg <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------
  always @* begin
    if (started_reg && rst_n) begin
      a_no_overflow : assert (!overflow);
      a_bound : assert (used <= DEPTH[CNW-1:0] - 1'b1);
      if (look_handle == watch) begin
        a_hit : assert (look_hit == held_reg);
        if (held_reg) begin
          a_youngest : assert (look_row == last_row_reg);
        end
      end
      if (drain && head_handle == watch) begin
        a_drain_latest : assert (held_reg && head_row == last_row_reg);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Reach
  // -------------------------------------------------------------------------
  always @* begin
    if (started_reg && rst_n) begin
      c_seven_rows : cover (used == 3'd7);
      c_insert_at_drained_head : cover (drain && ins_valid && ins_handle == head_handle);
      c_watch_merged : cover (ins_valid && ins_handle == watch && held_reg && !drain);
    end
  end

endmodule
