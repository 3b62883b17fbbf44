// =============================================================================
// fakeram7_256x256.v : behavioral model of the ASAP7 256x256 macro
// =============================================================================

module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  localparam DEPTH = 256;

  reg [255:0] mem[0:DEPTH-1];

  // Read data is registered and holds until the next read.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
