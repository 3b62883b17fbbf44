// =============================================================================
// staging_ram.v : staging RAM stand-in with free read data
// =============================================================================

// The proofs follow records and markers into the copier, not the data that
// the DMA reads back, so the staging rows are not modelled.
module isl_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  (* anyseq *) reg [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
