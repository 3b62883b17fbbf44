// =============================================================================
// isl_hdr_key.v : stream key of the port's identification method
// =============================================================================

`include "isl_defs.vh"
`include "isl_hdr_parser.vh"

module isl_hdr_key (
    input  wire [ `ISL_HP_HB_W-1:0] hb_next,
    input  wire [`ISL_HP_POS_W-1:0] rel,
    input  wire [ `ISL_HP_D1_W-1:0] d1_now,
    input  wire [ `ISL_HP_D1_W-1:0] d1_prev,
    input  wire [ `ISL_HP_G1_W-1:0] cfg_g1,
    output reg                      complete,
    output reg  [  `ISL_SKEY_W-1:0] key
);

  localparam HBW = `ISL_HP_HB_W;
  localparam PW = `ISL_HP_POS_W;

  function [7:0] octet(input [HBW-1:0] buffer, input [6:0] position);
    octet = buffer[8*position+:8];
  endfunction

  function avail(input [PW-1:0] count, input [6:0] position);
    avail = count > {{(PW - 7) {1'b0}}, position};
  endfunction

  wire    [                 15:0] tpid0 = cfg_g1[`ISL_HP_G1_TPID0];
  wire    [                 15:0] tpid1 = cfg_g1[`ISL_HP_G1_TPID1];
  wire    [    `ISL_HP_SID_W-1:0] sid = cfg_g1[`ISL_HP_G1_SID];
  wire    [`ISL_SID_METHOD_W-1:0] method = sid[`ISL_HP_SID_METHOD];

  // ===========================================================================
  // Layer 2 keys
  // ===========================================================================
  wire    [                 15:0] type0 = {octet(hb_next, 7'd12), octet(hb_next, 7'd13)};
  wire                            no_tag = avail(rel, 7'd13) && type0 != tpid0 && type0 != tpid1;
  wire                            has_tag = d1_now[`ISL_HP_D1_TAG1];
  wire    [                  7:0] tci_high = octet(hb_next, 7'd14);
  wire    [                 11:0] vid = has_tag ? {tci_high[3:0], octet(hb_next, 7'd15)} : 12'd0;

  reg     [                 47:0] dmac;
  reg     [                 47:0] smac;
  integer                         i;

  always @* begin
    for (i = 0; i < 6; i = i + 1) begin
      dmac[8*(5-i)+:8] = octet(hb_next, i[6:0]);
      smac[8*(5-i)+:8] = octet(hb_next, i[6:0] + 7'd6);
    end
  end

  // ===========================================================================
  // IP key, from the layer 3 position of earlier windows
  // ===========================================================================
  wire [6:0] l3 = {2'b00, d1_prev[`ISL_HP_D1_L3POS]};
  wire [7:0] first = octet(hb_next, l3);
  wire v4 = d1_prev[`ISL_HP_D1_IPV4E] && avail(rel, l3) && first[7:4] == 4'd4 && first[3:0] >= 4'd5;
  wire v6 = d1_prev[`ISL_HP_D1_IPV6E] && avail(rel, l3) && first[7:4] == 4'd6;
  wire [6:0] l4 = v4 ? l3 + {1'b0, first[3:0], 2'b00} : l3 + 7'd40;
  wire [7:0] proto = v4 ? octet(hb_next, l3 + 7'd9) : octet(hb_next, l3 + 7'd6);
  wire [7:0] flags = octet(hb_next, l3 + 7'd6);
  wire first_frag = !v4 || ({flags[4:0], octet(hb_next, l3 + 7'd7)} == 13'd0);
  wire udp = proto == `ISL_HP_PROTO_UDP && first_frag;
  wire use_port = sid[`ISL_HP_SID_PORT] && udp;
  wire ip_done = (v4 || v6) && avail(rel, l4 - 7'd1) && (!use_port || avail(rel, l4 + 7'd7));
  wire [7:0] second = octet(hb_next, l3 + 7'd1);
  wire [5:0] dscp = v4 ? second[7:2] : {first[3:0], second[7:6]};
  wire [15:0] port = {octet(hb_next, l4 + 7'd2), octet(hb_next, l4 + 7'd3)};

  reg [63:0] address;
  reg [6:0] address_pos;
  integer k;

  always @* begin
    if (v4) begin
      address_pos = sid[`ISL_HP_SID_SRC] ? l3 + 7'd12 : l3 + 7'd16;
    end else begin
      address_pos = sid[`ISL_HP_SID_SRC] ? l3 + 7'd16 : l3 + 7'd32;
    end
    address = 64'd0;
    for (k = 0; k < 8; k = k + 1) begin
      if (!v4 || k >= 4) begin
        address[8*(7-k)+:8] = octet(hb_next, address_pos + k[6:0] - (v4 ? 7'd4 : 7'd0));
      end
    end
  end

  // ===========================================================================
  // Method select
  // ===========================================================================
  always @* begin
    complete                          = 1'b0;
    key                               = {`ISL_SKEY_W{1'b0}};
    key[`ISL_SKEY_W-1:`ISL_SKEY_BITS] = method;
    case (method)
      `ISL_SID_VID: begin
        complete  = has_tag;
        key[11:0] = vid;
      end
      `ISL_SID_DMAC_VID: begin
        complete   = has_tag || no_tag;
        key[47:0]  = dmac;
        key[59:48] = vid;
        key[60]    = has_tag;
      end
      `ISL_SID_SMAC_VID: begin
        complete   = has_tag || no_tag;
        key[47:0]  = smac;
        key[59:48] = vid;
        key[60]    = has_tag;
      end
      default: begin
        complete   = ip_done;
        key[63:0]  = address;
        key[79:64] = use_port ? port : 16'd0;
        key[87:80] = proto;
        key[93:88] = sid[`ISL_HP_SID_DSCP] ? dscp : 6'd0;
        key[95:94] = v4 ? 2'b01 : 2'b10;
      end
    endcase
  end

  wire unused_key = &{1'b0, d1_now, d1_prev, sid[3:2], cfg_g1, flags[7:5], second[1:0], tci_high[7:4]};

endmodule
