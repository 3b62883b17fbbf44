// =============================================================================
// isl_clock_inv.v : clock inverter cell
// =============================================================================

module isl_clock_inv (
    input  wire clk_in,
    output wire clk_out
);

  assign clk_out = ~clk_in;

endmodule
