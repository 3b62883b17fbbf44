// =============================================================================
// isl_cfg_bank.v : applied settings of the last two applies
// =============================================================================

`include "isl_defs.vh"

module isl_cfg_bank #(
    parameter             WIDTH = 1,
    parameter [WIDTH-1:0] RESET = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] shadow,
    input  wire             cfg_apply,
    input  wire             select,
    output wire [WIDTH-1:0] active,
    output wire [WIDTH-1:0] applied
);

  // Each apply fills the bank that the one before it did not
  reg             last_bank_reg;
  reg [WIDTH-1:0] bank0_reg;
  reg [WIDTH-1:0] bank1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_bank_reg <= 1'b0;
      bank0_reg     <= RESET;
      bank1_reg     <= RESET;
    end else if (cfg_apply) begin
      last_bank_reg <= !last_bank_reg;
      if (last_bank_reg) begin
        bank0_reg <= shadow;
      end else begin
        bank1_reg <= shadow;
      end
    end
  end

  assign active  = select ? bank1_reg : bank0_reg;
  assign applied = last_bank_reg ? bank1_reg : bank0_reg;

endmodule
