// =============================================================================
// isl_trg_regs.v : trigger sequencer register window
// =============================================================================

`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module isl_trg_regs (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // register bus
    input  wire                                    rb_valid,
    input  wire                                    rb_write,
    input  wire [             `ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [             `ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                                    rb_ack,
    output wire [             `ISL_REG_DATA_W-1:0] rb_rdata,
    input  wire                                    write_hold,
    // shadow configuration and commands
    output wire [`ISL_TRG_SEQS*`ISL_TRG_CFG_W-1:0] shadow,
    output wire [               `ISL_TRG_SEQS-1:0] arm_cmd,
    output wire [               `ISL_TRG_SEQS-1:0] disarm_cmd,
    output wire [                            31:0] post_count,
    output wire                                    lat_clear,
    // status
    input  wire [               `ISL_TRG_SEQS-1:0] armed,
    input  wire [               `ISL_TRG_SEQS-1:0] busy,
    input  wire [             `ISL_TRG_SEQS*3-1:0] stage,
    input  wire [   `ISL_TRG_SEQS*`ISL_TIME_W-1:0] event_time,
    input  wire [   `ISL_TRG_SEQS*`ISL_TIME_W-1:0] fire_time,
    input  wire [               `ISL_TRG_SEQS-1:0] fire_late,
    input  wire [                            31:0] fires,
    input  wire [                            31:0] lates,
    input  wire [                            31:0] lat_max
);

  localparam Q = `ISL_TRG_SEQS;
  localparam S = `ISL_TRG_STAGES;
  localparam CW = `ISL_TRG_CFG_W;
  localparam SCW = `ISL_TRG_SC_W;
  localparam QCL = `ISL_TRG_CFG_QC_LSB;
  localparam TW = `ISL_TIME_W;

  localparam [CW-1:0] CFG_RESET = `ISL_TRG_CFG_RESET;

  integer            q;
  integer            s;

  // =========================================================================
  // Access decode
  // =========================================================================
  // Offsets below 0x100 belong to the event lane and get no answer here.
  wire    [    11:0] offset = rb_addr[11:0];
  wire               mine = rb_valid && (offset[11:8] != 4'd0);
  reg                ack_reg;
  reg     [    31:0] rdata_reg;
  wire               access = mine && !ack_reg && !(rb_write && write_hold);
  wire               wr = access && rb_write;
  wire               in_seq = (offset[11:8] >= 4'd2) && (offset[11:8] <= 4'd5);
  wire    [     1:0] seq_index = offset[9:8] - 2'd2;
  wire    [     7:0] seq_offset = offset[7:0];
  wire               in_stage = in_seq && (seq_offset >= `ISL_TRG_QR_STAGE) && (seq_offset < 8'hC0);
  wire    [     2:0] stage_index = seq_offset[6:4] - 3'd4;
  wire    [     1:0] stage_word = seq_offset[3:2];

  reg     [Q*CW-1:0] shadow_reg;
  reg     [   Q-1:0] arm_reg;
  reg     [   Q-1:0] disarm_reg;
  reg     [    31:0] post_reg;
  reg                lat_clear_reg;

  // =========================================================================
  // Writes
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg       <= 1'b0;
      shadow_reg    <= {Q{CFG_RESET}};
      arm_reg       <= {Q{1'b0}};
      disarm_reg    <= {Q{1'b0}};
      post_reg      <= 32'd0;
      lat_clear_reg <= 1'b0;
    end else begin
      ack_reg       <= access;
      arm_reg       <= {Q{1'b0}};
      disarm_reg    <= {Q{1'b0}};
      lat_clear_reg <= 1'b0;
      if (wr) begin
        case (offset)
          `ISL_TRG_REG_ARM:     arm_reg <= rb_wdata[Q-1:0];
          `ISL_TRG_REG_DISARM:  disarm_reg <= rb_wdata[Q-1:0];
          `ISL_TRG_REG_LAT_MAX: lat_clear_reg <= 1'b1;
          `ISL_TRG_REG_POST:    post_reg <= rb_wdata;
          default: begin
          end
        endcase
        for (q = 0; q < Q; q = q + 1) begin
          if (in_seq && seq_index == q[1:0]) begin
            case (seq_offset)
              `ISL_TRG_QR_CTRL: begin
                shadow_reg[q*CW+QCL+0+:3] <= rb_wdata[2:0];
                shadow_reg[q*CW+QCL+3]    <= rb_wdata[8];
              end
              `ISL_TRG_QR_DELAY: shadow_reg[q*CW+QCL+4+:32] <= rb_wdata;
              `ISL_TRG_QR_WIDTH: shadow_reg[q*CW+QCL+36+:16] <= rb_wdata[15:0];
              default: begin
              end
            endcase
            for (s = 0; s < S; s = s + 1) begin
              if (in_stage && stage_index == s[2:0]) begin
                case (stage_word)
                  2'd0: begin
                    shadow_reg[q*CW+s*SCW+0+:3]  <= rb_wdata[2:0];
                    shadow_reg[q*CW+s*SCW+3+:4]  <= rb_wdata[7:4];
                    shadow_reg[q*CW+s*SCW+7+:16] <= rb_wdata[31:16];
                  end
                  2'd1: shadow_reg[q*CW+s*SCW+23+:16] <= rb_wdata[15:0];
                  2'd2: shadow_reg[q*CW+s*SCW+39+:32] <= rb_wdata;
                  default: begin
                    shadow_reg[q*CW+s*SCW+71+:2] <= rb_wdata[1:0];
                    shadow_reg[q*CW+s*SCW+73+:3] <= rb_wdata[6:4];
                  end
                endcase
              end
            end
          end
        end
      end
    end
  end

  // =========================================================================
  // Reads
  // =========================================================================
  reg [31:0] read_value;
  reg [CW-1:0] seq_cfg;
  reg [SCW-1:0] stage_cfg;
  reg [TW-1:0] seq_event;
  reg [TW-1:0] seq_fire;

  always @* begin
    read_value = 32'd0;
    seq_cfg    = shadow_reg[seq_index*CW+:CW];
    stage_cfg  = seq_cfg[stage_index*SCW+:SCW];
    seq_event  = event_time[seq_index*TW+:TW];
    seq_fire   = fire_time[seq_index*TW+:TW];
    case (offset)
      `ISL_TRG_REG_STATUS:  read_value = {24'd0, busy, armed};
      `ISL_TRG_REG_FIRES:   read_value = fires;
      `ISL_TRG_REG_LATE:    read_value = lates;
      `ISL_TRG_REG_LAT_MAX: read_value = lat_max;
      `ISL_TRG_REG_POST:    read_value = post_reg;
      default: begin
      end
    endcase
    if (in_stage) begin
      case (stage_word)
        2'd0: read_value = {stage_cfg[22:7], 8'd0, stage_cfg[6:3], 1'b0, stage_cfg[2:0]};
        2'd1: read_value = {16'd0, stage_cfg[38:23]};
        2'd2: read_value = stage_cfg[70:39];
        default: read_value = {25'd0, stage_cfg[75:73], 2'd0, stage_cfg[72:71]};
      endcase
    end else if (in_seq) begin
      case (seq_offset)
        `ISL_TRG_QR_CTRL: read_value = {23'd0, seq_cfg[QCL+3], 5'd0, seq_cfg[QCL+:3]};
        `ISL_TRG_QR_DELAY: read_value = seq_cfg[QCL+4+:32];
        `ISL_TRG_QR_WIDTH: read_value = {16'd0, seq_cfg[QCL+36+:16]};
        `ISL_TRG_QR_STATE:
        read_value = {26'd0, busy[seq_index], armed[seq_index], 1'b0, stage[seq_index*3+:3]};
        `ISL_TRG_QR_EV_LO: read_value = seq_event[47:16];
        `ISL_TRG_QR_EV_HI: read_value = seq_event[79:48];
        `ISL_TRG_QR_FIRE_LO: read_value = seq_fire[47:16];
        `ISL_TRG_QR_FIRE_HI: read_value = seq_fire[79:48];
        `ISL_TRG_QR_FRAC: read_value = {15'd0, fire_late[seq_index], seq_event[15:0]};
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
    end else if (access && !rb_write) begin
      rdata_reg <= read_value;
    end else begin
      rdata_reg <= 32'd0;
    end
  end

  assign rb_ack     = ack_reg;
  assign rb_rdata   = rdata_reg;
  assign shadow     = shadow_reg;
  assign arm_cmd    = arm_reg;
  assign disarm_cmd = disarm_reg;
  assign post_count = post_reg;
  assign lat_clear  = lat_clear_reg;

  wire unused_bits = &{1'b0, rb_addr[`ISL_REG_ADDR_W-1:12], seq_fire[15:0]};

endmodule
