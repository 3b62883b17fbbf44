// =============================================================================
// isl_seq_div.v : sequential restoring divider, one bit per cycle
// =============================================================================

module isl_seq_div #(
    parameter N_W = 64,
    parameter D_W = 30
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           start,
    input  wire [N_W-1:0] dividend,
    input  wire [D_W-1:0] divisor,
    output wire           busy,
    output wire           done,
    output wire [N_W-1:0] quotient,
    output wire [D_W-1:0] remainder
);

  localparam COUNT_W = $clog2(N_W + 1);

  reg  [    N_W-1:0] shift_reg;
  reg  [    D_W-1:0] rem_reg;
  reg  [    D_W-1:0] divisor_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                busy_reg;
  reg                done_reg;

  wire [      D_W:0] partial;
  wire [    D_W+1:0] trial;
  wire               fits;

  assign partial = {rem_reg, shift_reg[N_W-1]};
  assign trial   = {1'b0, partial} - {2'b00, divisor_reg};
  assign fits    = !trial[D_W+1];

  // Quotient bits enter the dividend register from the bottom
  always @(posedge clk) begin
    if (start) begin
      shift_reg   <= dividend;
      rem_reg     <= {D_W{1'b0}};
      divisor_reg <= divisor;
    end else if (busy_reg) begin
      shift_reg <= {shift_reg[N_W-2:0], fits};
      rem_reg   <= fits ? trial[D_W-1:0] : partial[D_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        count_reg <= N_W[COUNT_W-1:0];
        busy_reg  <= 1'b1;
      end else if (busy_reg) begin
        count_reg <= count_reg - 1'b1;
        if (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  assign busy      = busy_reg;
  assign done      = done_reg;
  assign quotient  = shift_reg;
  assign remainder = rem_reg;

endmodule
