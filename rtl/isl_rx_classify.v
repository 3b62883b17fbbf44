// =============================================================================
// isl_rx_classify.v : mPacket header classification by code table
// =============================================================================

`include "isl_defs.vh"

module isl_rx_classify (
    input  wire [ `ISL_RXD_W-1:8] header,
    input  wire [  `ISL_CT_W-1:0] codes,
    input  wire                   preempt,
    output reg  [`ISL_KIND_W-1:0] kind,
    output reg  [            1:0] frame,
    output reg  [            1:0] frag,
    output wire                   bad_preamble
);

  wire [7:0] smd = header[63:56];
  wire [7:0] octet6 = header[55:48];

  localparam integer CONT_BASE = {28'd0, `ISL_CT_SMD_C0};
  localparam integer START_BASE = {28'd0, `ISL_CT_SMD_S0};
  localparam integer FRAG_BASE = {28'd0, `ISL_CT_FRAG0};

  reg  [3:0] cont_match;
  reg  [3:0] start_match;
  reg  [3:0] frag_match;
  integer    k;

  // Table matches, one per entry
  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      cont_match[k]  = (octet6 == codes[8*(CONT_BASE+k)+:8]);
      start_match[k] = (smd == codes[8*(START_BASE+k)+:8]);
      frag_match[k]  = (smd == codes[8*(FRAG_BASE+k)+:8]);
    end
  end

  wire express_match = (smd == codes[8*`ISL_CT_SMD_E+:8]);
  wire verify_match = (smd == codes[8*`ISL_CT_SMD_V+:8]);
  wire respond_match = (smd == codes[8*`ISL_CT_SMD_R+:8]);

  function automatic [1:0] lowest(input [3:0] mask);
    begin
      casez (mask)
        4'b???1: lowest = 2'd0;
        4'b??10: lowest = 2'd1;
        4'b?100: lowest = 2'd2;
        default: lowest = 2'd3;
      endcase
    end
  endfunction

  // Continuation first, then the SMD octet in table order
  always @* begin
    kind  = `ISL_KIND_BAD_SMD;
    frame = 2'd0;
    frag  = 2'd0;
    if (!preempt) begin
      if (express_match) kind = `ISL_KIND_EXPRESS;
    end else if (|cont_match) begin
      if (|frag_match) begin
        kind  = `ISL_KIND_CONT;
        frame = lowest(cont_match);
        frag  = lowest(frag_match);
      end
    end else if (express_match) begin
      kind = `ISL_KIND_EXPRESS;
    end else if (|start_match) begin
      kind  = `ISL_KIND_START;
      frame = lowest(start_match);
    end else if (verify_match) begin
      kind = `ISL_KIND_VERIFY;
    end else if (respond_match) begin
      kind = `ISL_KIND_RESPOND;
    end
  end

  // Preamble octets 1 to 5, and 6 unless a continuation
  wire preamble_low_bad = (header[15:8] != `ISL_PREAMBLE) || (header[23:16] != `ISL_PREAMBLE) ||
        (header[31:24] != `ISL_PREAMBLE) || (header[39:32] != `ISL_PREAMBLE) ||
        (header[47:40] != `ISL_PREAMBLE);

  assign bad_preamble = preamble_low_bad || ((kind != `ISL_KIND_CONT) && (octet6 != `ISL_PREAMBLE));

endmodule
