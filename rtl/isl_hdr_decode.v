// =============================================================================
// isl_hdr_decode.v : header parser layer 3, layer 4 and PTP decode
// =============================================================================

`include "isl_defs.vh"
`include "isl_hdr_parser.vh"

module isl_hdr_decode (
    input wire                      clk,
    input wire                      rst_n,
    input wire [  `ISL_HP_G3_W-1:0] cfg_g3,
    input wire                      s2_valid,
    input wire                      s2_data,
    input wire                      s2_start,
    input wire                      s2_last,
    input wire                      s2_ctx,
    input wire [ `ISL_HP_POS_W-1:0] s2_rel,
    input wire [2*`ISL_HP_HB_W-1:0] hb,
    input wire [2*`ISL_HP_D1_W-1:0] d1,

    // Decode state of both contexts
    output wire [2*`ISL_HP_D2_W-1:0] d2,
    output wire [2*`ISL_HP_D3_W-1:0] d3,
    output wire [2*`ISL_HP_D4_W-1:0] d4,

    // Later stages
    output reg                     s3_valid,
    output reg                     s3_last,
    output reg                     s3_ctx,
    output reg [`ISL_HP_POS_W-1:0] s3_rel,
    output reg                     s4_valid,
    output reg                     s4_last,
    output reg                     s4_ctx,
    output reg                     s5_valid,
    output reg                     s5_last,
    output reg                     s5_ctx
);

  localparam HBW = `ISL_HP_HB_W;
  localparam PW = `ISL_HP_POS_W;
  localparam D1W = `ISL_HP_D1_W;
  localparam D2W = `ISL_HP_D2_W;
  localparam D3W = `ISL_HP_D3_W;
  localparam D4W = `ISL_HP_D4_W;

  function [7:0] octet(input [HBW-1:0] buffer, input [6:0] position);
    octet = buffer[8*position+:8];
  endfunction

  function avail(input [PW-1:0] count, input [6:0] position);
    avail = count > {{(PW - 7) {1'b0}}, position};
  endfunction

  // ===========================================================================
  // Stage 2: layer 3
  // ===========================================================================
  wire [HBW-1:0] hb2 = s2_ctx ? hb[HBW+:HBW] : hb[0+:HBW];
  wire [D1W-1:0] d1s = s2_ctx ? d1[D1W+:D1W] : d1[0+:D1W];

  wire [6:0] l3 = {2'b00, d1s[`ISL_HP_D1_L3POS]};
  wire [7:0] first = octet(hb2, l3);
  wire v4 = d1s[`ISL_HP_D1_IPV4E] && avail(s2_rel, l3) && first[7:4] == 4'd4 && first[3:0] >= 4'd5;
  wire v6 = d1s[`ISL_HP_D1_IPV6E] && avail(s2_rel, l3) && first[7:4] == 4'd6;
  wire [6:0] l4 = v4 ? l3 + {1'b0, first[3:0], 2'b00} : l3 + 7'd40;
  wire l3_done = (v4 || v6) && avail(s2_rel, l4 - 7'd1);
  wire [7:0] flags = octet(hb2, l3 + 7'd6);
  wire udp4 = avail(
      s2_rel, l3 + 7'd9
  ) && octet(
      hb2, l3 + 7'd9
  ) == `ISL_HP_PROTO_UDP && {flags[4:0], octet(
      hb2, l3 + 7'd7
  )} == 13'd0;
  wire udp6 = avail(s2_rel, l3 + 7'd6) && flags == `ISL_HP_PROTO_UDP;

  reg [D2W-1:0] d2_now;

  always @* begin
    d2_now = {D2W{1'b0}};
    d2_now[`ISL_HP_D2_V4] = v4;
    d2_now[`ISL_HP_D2_V6] = v6;
    d2_now[`ISL_HP_D2_L3DONE] = l3_done;
    d2_now[`ISL_HP_D2_UDPC] = (v4 && udp4) || (v6 && udp6);
    d2_now[`ISL_HP_D2_L4POS] = (v4 || v6) ? l4 : 7'd0;
    d2_now[`ISL_HP_D2_L3KIND] = !l3_done ? `ISL_L3_NONE : (v4 ? `ISL_L3_IPV4 : `ISL_L3_IPV6);
    d2_now[`ISL_HP_D2_PTPE] = d1s[`ISL_HP_D1_PTPE];
    d2_now[`ISL_HP_D2_L3POS] = d1s[`ISL_HP_D1_L3POS];
  end

  reg [D2W-1:0] d2_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      d2_reg[0] <= {D2W{1'b0}};
      d2_reg[1] <= {D2W{1'b0}};
    end else if (s2_data || s2_start) begin
      d2_reg[s2_ctx] <= d2_now;
    end
  end

  // ===========================================================================
  // Stage 3: UDP and PTP location
  // ===========================================================================
  reg s3_data;
  reg s3_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_data  <= 1'b0;
      s3_start <= 1'b0;
      s3_last  <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_data  <= s2_data;
      s3_start <= s2_start;
      s3_last  <= s2_last;
    end
  end

  always @(posedge clk) begin
    s3_ctx <= s2_ctx;
    s3_rel <= s2_rel;
  end

  wire [HBW-1:0] hb3 = s3_ctx ? hb[HBW+:HBW] : hb[0+:HBW];
  wire [D2W-1:0] d2s = d2_reg[s3_ctx];

  wire [6:0] l4_3 = d2s[`ISL_HP_D2_L4POS];
  wire udp_done = d2s[`ISL_HP_D2_UDPC] && d2s[`ISL_HP_D2_L3DONE] && avail(s3_rel, l4_3 + 7'd7);
  wire [15:0] dport = {octet(hb3, l4_3 + 7'd2), octet(hb3, l4_3 + 7'd3)};
  wire ptp_udp = udp_done && (dport == cfg_g3[15:0] || dport == cfg_g3[31:16]);
  wire ptp_eth = d2s[`ISL_HP_D2_PTPE];

  reg [D3W-1:0] d3_now;

  always @* begin
    d3_now = {D3W{1'b0}};
    d3_now[`ISL_HP_D3_UDP] = udp_done;
    d3_now[`ISL_HP_D3_PTPC] = ptp_eth || ptp_udp;
    d3_now[`ISL_HP_D3_PTPB] = ptp_eth ? {2'b00, d2s[`ISL_HP_D2_L3POS]} : (ptp_udp ? l4_3 + 7'd8 : 7'd0);
  end

  reg [D3W-1:0] d3_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      d3_reg[0] <= {D3W{1'b0}};
      d3_reg[1] <= {D3W{1'b0}};
    end else if (s3_data || s3_start) begin
      d3_reg[s3_ctx] <= d3_now;
    end
  end

  // ===========================================================================
  // Stage 4: PTP header
  // ===========================================================================
  reg          s4_data;
  reg          s4_start;
  reg [PW-1:0] s4_rel;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_data  <= 1'b0;
      s4_start <= 1'b0;
      s4_last  <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s4_data  <= s3_data;
      s4_start <= s3_start;
      s4_last  <= s3_last;
    end
  end

  always @(posedge clk) begin
    s4_ctx <= s3_ctx;
    s4_rel <= s3_rel;
  end

  wire [HBW-1:0] hb4 = s4_ctx ? hb[HBW+:HBW] : hb[0+:HBW];
  wire [D3W-1:0] d3s = d3_reg[s4_ctx];
  wire [    6:0] base = d3s[`ISL_HP_D3_PTPB];
  wire [    7:0] ptp_end = {1'b0, base} + 8'd`ISL_HP_PTP_HDR;
  wire           ptp_done = d3s[`ISL_HP_D3_PTPC] && (s4_rel > {{(PW - 8) {1'b0}}, ptp_end} - 1'b1);

  wire [    7:0] type_octet = octet(hb4, base);

  reg  [D4W-1:0] d4_now;

  always @* begin
    d4_now = {D4W{1'b0}};
    if (ptp_done) begin
      d4_now[`ISL_HP_D4_PTP] = 1'b1;
      d4_now[`ISL_HP_D4_TYPE] = type_octet[3:0];
      d4_now[`ISL_HP_D4_DOMAIN] = octet(hb4, base + 7'd4);
      d4_now[`ISL_HP_D4_SEQ] = {octet(hb4, base + 7'd30), octet(hb4, base + 7'd31)};
    end
  end

  reg [D4W-1:0] d4_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      d4_reg[0] <= {D4W{1'b0}};
      d4_reg[1] <= {D4W{1'b0}};
    end else if (s4_data || s4_start) begin
      d4_reg[s4_ctx] <= d4_now;
    end
  end

  // ===========================================================================
  // Stage 5 marker
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s5_last  <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s5_last  <= s4_last;
    end
  end

  always @(posedge clk) begin
    s5_ctx <= s4_ctx;
  end

  wire unused_decode = &{1'b0, d1s[`ISL_HP_D1_CLASS], d1s[`ISL_HP_D1_RSEQ], d1s[`ISL_HP_D1_RTAG],
                         d1s[`ISL_HP_D1_TAGS], d1s[`ISL_HP_D1_TAG1], d1s[`ISL_HP_D1_L2], d2s[`ISL_HP_D2_L3KIND],
                         d2s[`ISL_HP_D2_V6:`ISL_HP_D2_V4], d3s[`ISL_HP_D3_UDP], type_octet[7:4]};

  assign d2 = {d2_reg[1], d2_reg[0]};
  assign d3 = {d3_reg[1], d3_reg[0]};
  assign d4 = {d4_reg[1], d4_reg[0]};

endmodule
