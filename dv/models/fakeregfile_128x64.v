// =============================================================================
// fakeregfile_128x64.v : behavioral model of the ASAP7 128x64 register file
// =============================================================================

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam DEPTH = 128;

  reg [63:0] mem[0:DEPTH-1];

  // A read and a write of one address on the same edge return an unknown
  // word here, because the macro does not define that case.
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && waddr_in == raddr_in) ? 64'bx : mem[raddr_in];
    end
  end

endmodule
