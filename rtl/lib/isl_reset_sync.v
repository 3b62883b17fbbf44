// =============================================================================
// isl_reset_sync.v : reset synchronizer, asynchronous assert
// =============================================================================

module isl_reset_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  localparam STAGES = 3;

  reg [STAGES-1:0] chain_reg;

  // The only asynchronous reset in the design
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      chain_reg <= {STAGES{1'b0}};
    end else begin
      chain_reg <= {chain_reg[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = chain_reg[STAGES-1];

endmodule
