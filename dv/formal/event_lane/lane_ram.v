// =============================================================================
// lane_ram.v : two-port RAM stand-in with the wrapper's contract
// =============================================================================

// The wrapper maps the lane's banks to macros behind a write buffer. The proof
// takes the contract the wrapper gives at its pins instead: a registered read,
// and the old word when a read and a write meet on one address.
module isl_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem_reg    [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem_reg[rd_addr];
    end
    if (wr_en) begin
      mem_reg[wr_addr] <= wr_data;
    end
  end

  assign rd_data = rd_data_reg;

endmodule
