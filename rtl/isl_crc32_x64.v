// =============================================================================
// isl_crc32_x64.v : CRC-32 step over zero to eight octets
// =============================================================================

`include "isl_defs.vh"

module isl_crc32_x64 (
    input  wire [          31:0] crc_in,
    input  wire [`ISL_RXD_W-1:0] data,
    input  wire [           3:0] count,
    output reg  [          31:0] crc_out
);

  localparam [31:0] POLY = 32'hEDB88320;
  localparam STEPS = `ISL_LANES + 1;

  // Reflected CRC register over the first octets of a word
  function automatic [31:0] crc_octets(input [31:0] crc, input [`ISL_RXD_W-1:0] octets,
                                       input integer length);
    integer i;
    integer j;
    reg [31:0] value;
    begin
      value = crc;
      for (i = 0; i < length; i = i + 1) begin
        value = value ^ {24'd0, octets[8*i+:8]};
        for (j = 0; j < 8; j = j + 1) begin
          value = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
        end
      end
      crc_octets = value;
    end
  endfunction

  // One network per length, so each is a plain XOR tree
  wire [31:0] step_out[0:STEPS-1];

  genvar n;
  generate
    for (n = 0; n < STEPS; n = n + 1) begin : g_length
      assign step_out[n] = crc_octets(crc_in, data, n);
    end
  endgenerate

  always @* begin
    crc_out = crc_in;
    case (count)
      4'd1: crc_out = step_out[1];
      4'd2: crc_out = step_out[2];
      4'd3: crc_out = step_out[3];
      4'd4: crc_out = step_out[4];
      4'd5: crc_out = step_out[5];
      4'd6: crc_out = step_out[6];
      4'd7: crc_out = step_out[7];
      4'd8: crc_out = step_out[8];
      default: crc_out = step_out[0];
    endcase
  end

endmodule
