// =============================================================================
// isl_hdr_regs.v : header parser registers and applied settings
// =============================================================================

`include "isl_defs.vh"
`include "isl_hdr_parser.vh"

module isl_hdr_regs #(
    parameter PORT = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       cfg_apply,
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,
    input  wire                       s0_start,
    input  wire                       s0_bank,
    output wire [   `ISL_HP_G1_W-1:0] cfg_g1,
    output wire [   `ISL_HP_G2_W-1:0] cfg_g2,
    output wire [   `ISL_HP_G3_W-1:0] cfg_g3
);

  localparam N = `ISL_CMPS;
  localparam OW = `ISL_HP_OFS_W;

  // ===========================================================================
  // Shadow registers
  // ===========================================================================
  reg [31:0] tpid_reg;
  reg [15:0] rtag_reg;
  reg [15:0] ptpe_reg;
  reg [31:0] ports_reg;
  reg [`ISL_HP_CLASS_W-1:0] class_reg;
  reg [`ISL_HP_SID_W-1:0] sid_reg;
  reg [31:0] ip_types_reg;
  reg [N-1:0] enable_reg;
  reg [2*N-1:0] anchor_reg;
  reg [OW*N-1:0] offset_reg;
  reg [32*N-1:0] mask_reg;
  reg [32*N-1:0] value_reg;

  // ===========================================================================
  // Register bus
  // ===========================================================================
  reg apply_d1_reg;
  reg apply_d2_reg;
  reg ack_reg;
  reg [31:0] rdata_reg;
  reg [31:0] read_value;

  // Writes wait while a delayed apply is still to sample the shadow copies, so
  // every group takes the values that were current at cfg_apply.
  wire write_block = cfg_apply || apply_d1_reg;

  wire mine = (rb_addr[19:12] == `ISL_WIN_PARSE) && (rb_addr[11:10] == PORT[1:0]);
  wire access = rb_valid && mine && !ack_reg && !(rb_write && write_block);
  wire wr = access && rb_write;
  wire [`ISL_HP_SLICE_W-1:0] offset = {rb_addr[9:2], 2'b00};
  wire unused_addr = &{1'b0, rb_addr[1:0]};

  wire in_cmp = (offset[9:8] == 2'b01);
  wire [3:0] cmp_index = offset[7:4];
  wire [1:0] cmp_field = offset[3:2];

  integer c;

  always @* begin
    read_value = 32'd0;
    if (in_cmp) begin
      case (cmp_field)
        `ISL_HP_CMP_CTRL: begin
          read_value[`ISL_HP_CMP_OFFSET] = offset_reg[OW*cmp_index+:OW];
          read_value[`ISL_HP_CMP_ANCHOR] = anchor_reg[2*cmp_index+:2];
          read_value[`ISL_HP_CMP_ENABLE] = enable_reg[cmp_index];
        end
        `ISL_HP_CMP_MASK:  read_value = mask_reg[32*cmp_index+:32];
        `ISL_HP_CMP_VALUE: read_value = value_reg[32*cmp_index+:32];
        default:           read_value = 32'd0;
      endcase
    end else begin
      case (offset)
        `ISL_HP_TPID:      read_value = tpid_reg;
        `ISL_HP_RTAG_TYPE: read_value[15:0] = rtag_reg;
        `ISL_HP_PTP_TYPE:  read_value[15:0] = ptpe_reg;
        `ISL_HP_PTP_PORTS: read_value = ports_reg;
        `ISL_HP_CLASS:     read_value[`ISL_HP_CLASS_W-1:0] = class_reg;
        `ISL_HP_SID: begin
          read_value[`ISL_HP_SID_METHOD] = sid_reg[1:0];
          read_value[6:4] = sid_reg[6:4];
        end
        `ISL_HP_IP_TYPES:  read_value = ip_types_reg;
        default:           read_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg    <= 1'b0;
      rdata_reg  <= 32'd0;
      tpid_reg   <= `ISL_HP_TPID_RESET;
      rtag_reg   <= `ISL_HP_RTAG_RESET;
      ptpe_reg   <= `ISL_HP_PTPE_RESET;
      ports_reg  <= `ISL_HP_PORTS_RESET;
      class_reg  <= `ISL_HP_CLASS_RESET;
      sid_reg    <= `ISL_HP_SID_RESET;
      ip_types_reg <= `ISL_HP_IPT_RESET;
      enable_reg <= {N{1'b0}};
      anchor_reg <= {2 * N{1'b0}};
      offset_reg <= {OW * N{1'b0}};
      mask_reg   <= {32 * N{1'b0}};
      value_reg  <= {32 * N{1'b0}};
    end else begin
      ack_reg   <= access;
      rdata_reg <= (access && !rb_write) ? read_value : 32'd0;
      if (wr && in_cmp) begin
        for (c = 0; c < N; c = c + 1) begin
          if (cmp_index == c[3:0]) begin
            case (cmp_field)
              `ISL_HP_CMP_CTRL: begin
                offset_reg[OW*c+:OW] <= rb_wdata[`ISL_HP_CMP_OFFSET];
                anchor_reg[2*c+:2]   <= rb_wdata[`ISL_HP_CMP_ANCHOR];
                enable_reg[c]        <= rb_wdata[`ISL_HP_CMP_ENABLE];
              end
              `ISL_HP_CMP_MASK: mask_reg[32*c+:32] <= rb_wdata;
              `ISL_HP_CMP_VALUE: value_reg[32*c+:32] <= rb_wdata;
              default: ;
            endcase
          end
        end
      end else if (wr) begin
        case (offset)
          `ISL_HP_TPID:      tpid_reg <= rb_wdata;
          `ISL_HP_RTAG_TYPE: rtag_reg <= rb_wdata[15:0];
          `ISL_HP_PTP_TYPE:  ptpe_reg <= rb_wdata[15:0];
          `ISL_HP_PTP_PORTS: ports_reg <= rb_wdata;
          `ISL_HP_CLASS:     class_reg <= rb_wdata[`ISL_HP_CLASS_W-1:0];
          `ISL_HP_SID:       sid_reg <= {rb_wdata[6:4], 2'b00, rb_wdata[`ISL_HP_SID_METHOD]};
          `ISL_HP_IP_TYPES:  ip_types_reg <= rb_wdata;
          default:           ;
        endcase
      end
    end
  end

  assign rb_ack   = ack_reg;
  assign rb_rdata = rdata_reg;

  // ===========================================================================
  // Apply, delayed to the stages of groups 2 and 3
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      apply_d1_reg <= 1'b0;
      apply_d2_reg <= 1'b0;
    end else begin
      apply_d1_reg <= cfg_apply;
      apply_d2_reg <= apply_d1_reg;
    end
  end

  // ===========================================================================
  // Bank of each START, delayed to each stage
  // ===========================================================================
  // A stage keeps the bank of the last START that passed it, so the rest of
  // the mPacket stays under that START's apply.
  reg  start_s1_reg;
  reg  start_s2_reg;
  reg  start_s3_reg;
  reg  bank_s1_reg;
  reg  bank_s2_reg;
  reg  bank_s3_reg;
  reg  held_s1_reg;
  reg  held_s2_reg;
  reg  held_s3_reg;

  wire select_s1 = start_s1_reg ? bank_s1_reg : held_s1_reg;
  wire select_s2 = start_s2_reg ? bank_s2_reg : held_s2_reg;
  wire select_s3 = start_s3_reg ? bank_s3_reg : held_s3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_s1_reg <= 1'b0;
      start_s2_reg <= 1'b0;
      start_s3_reg <= 1'b0;
      bank_s1_reg  <= 1'b0;
      bank_s2_reg  <= 1'b0;
      bank_s3_reg  <= 1'b0;
      held_s1_reg  <= 1'b0;
      held_s2_reg  <= 1'b0;
      held_s3_reg  <= 1'b0;
    end else begin
      start_s1_reg <= s0_start;
      start_s2_reg <= start_s1_reg;
      start_s3_reg <= start_s2_reg;
      bank_s1_reg  <= s0_bank;
      bank_s2_reg  <= bank_s1_reg;
      bank_s3_reg  <= bank_s2_reg;
      held_s1_reg  <= select_s1;
      held_s2_reg  <= select_s2;
      held_s3_reg  <= select_s3;
    end
  end

  // ===========================================================================
  // Applied groups
  // ===========================================================================
  // The comparator anchors are taken with group 1 and carried to stage 2
  // beside the offsets, so that the anchor select starts from flops.
  wire [`ISL_HP_G1_W-1:0] shadow_g1 = {
    ip_types_reg, anchor_reg, offset_reg, sid_reg, class_reg, ptpe_reg, rtag_reg, tpid_reg
  };
  wire [`ISL_HP_G2_W-1:0] shadow_g2 = {value_reg, mask_reg, enable_reg};

  localparam [`ISL_HP_G1_W-1:0] G1_RESET = {
    `ISL_HP_IPT_RESET,
    {2 * N{1'b0}},
    {OW * N{1'b0}},
    `ISL_HP_SID_RESET,
    `ISL_HP_CLASS_RESET,
    `ISL_HP_PTPE_RESET,
    `ISL_HP_RTAG_RESET,
    `ISL_HP_TPID_RESET
  };

  wire [`ISL_HP_G1_W-1:0] applied_g1;
  wire [`ISL_HP_G2_W-1:0] applied_g2;
  wire [`ISL_HP_G3_W-1:0] applied_g3;

  isl_cfg_bank #(
      .WIDTH(`ISL_HP_G1_W),
      .RESET(G1_RESET)
  ) u_bank_g1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .shadow   (shadow_g1),
      .cfg_apply(cfg_apply),
      .select   (select_s1),
      .active   (cfg_g1),
      .applied  (applied_g1)
  );

  isl_cfg_bank #(
      .WIDTH(`ISL_HP_G2_W),
      .RESET({`ISL_HP_G2_W{1'b0}})
  ) u_bank_g2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .shadow   (shadow_g2),
      .cfg_apply(apply_d1_reg),
      .select   (select_s2),
      .active   (cfg_g2),
      .applied  (applied_g2)
  );

  isl_cfg_bank #(
      .WIDTH(`ISL_HP_G3_W),
      .RESET(`ISL_HP_PORTS_RESET)
  ) u_bank_g3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .shadow   (ports_reg),
      .cfg_apply(apply_d2_reg),
      .select   (select_s3),
      .active   (cfg_g3),
      .applied  (applied_g3)
  );

  wire unused_applied = &{1'b0, applied_g1, applied_g2, applied_g3};

endmodule
