// =============================================================================
// isl_record_close.v : data word, end status and record headers
// =============================================================================

`include "isl_defs.vh"
`include "isl_record_builder.vh"

module isl_record_close #(
    parameter PORT = 0
) (
    input wire clk,
    input wire rst_n,

    // Entry in the record stage and the open record
    input wire                      in_valid,
    input wire                      in_src_reset,
    input wire [              63:0] in_payload,
    input wire [              41:0] in_ctrl,
    input wire [   `ISL_TIME_W-1:0] in_time,
    input wire                      is_data,
    input wire                      open,
    input wire                      keep,
    input wire                      idle_done,
    input wire [             26:16] rec_ctrl,
    input wire [   `ISL_TIME_W-1:0] rec_time,
    input wire [    `ISL_CNT_W-1:0] rec_seq,
    input wire [    `ISL_LEN_W-1:0] snap_left,
    input wire [    `ISL_LEN_W-1:0] wirelen,
    input wire [    `ISL_LEN_W-1:0] caplen,
    input wire [`ISL_REC_LEN_W-1:0] words,

    // Filter in effect
    input wire                   filter_en,
    input wire [`ISL_FILT_W-1:0] filter_mask,
    input wire [  `ISL_CMPS-1:0] filter_cmp,

    // Analysis results
    input wire                 ph_valid,
    input wire [`ISL_PH_W-1:0] ph_data,
    input wire                 pg_valid,
    input wire [`ISL_PG_W-1:0] pg_data,
    input wire                 pt_valid,
    input wire [`ISL_PT_W-1:0] pt_data,

    // Data word
    output reg  [               3:0] write_octets,
    output reg  [              63:0] masked_data,
    output wire [    `ISL_LEN_W-1:0] wirelen_final,
    output wire [    `ISL_LEN_W-1:0] caplen_final,
    output wire [`ISL_REC_LEN_W-1:0] words_final,

    // End of the record
    output reg  close_now,
    output reg  close_trunc,
    output wire close_filtered,

    // Headers of the frame record that closes and of a line-event record
    output wire [255:0] frame_header,
    output wire [255:0] line_header
);

  localparam TW = `ISL_TIME_W;
  localparam FRAC_W = `ISL_FRAC_W;
  localparam LEN_W = `ISL_LEN_W;
  localparam [1:0] PORT_ID = PORT;
  localparam CMP_W = `ISL_CMPS;

  wire [3:0] data_nbytes;
  wire       data_last;

  assign data_nbytes = in_ctrl[`ISL_RXD_NBYTES];
  assign data_last   = in_ctrl[`ISL_RXD_LAST];

  // =========================================================================
  // Data word
  // =========================================================================
  reg     [LEN_W-1:0] wirelen_sum;
  integer             octet;

  always @* begin
    write_octets = (snap_left < {10'd0, data_nbytes}) ? snap_left[3:0] : data_nbytes;
    if (!keep) begin
      write_octets = 4'd0;
    end
    for (octet = 0; octet < 8; octet = octet + 1) begin
      masked_data[octet*8+:8] = (octet < write_octets) ? in_payload[octet*8+:8] : 8'd0;
    end
    wirelen_sum = wirelen + {10'd0, data_nbytes};
    if (wirelen_sum < wirelen) begin
      wirelen_sum = {LEN_W{1'b1}};
    end
  end

  assign wirelen_final = is_data ? wirelen_sum : wirelen;
  assign caplen_final  = is_data ? caplen + {10'd0, write_octets} : caplen;
  assign words_final   = (is_data && write_octets != 4'd0) ? words + 1'b1 : words;

  // =========================================================================
  // End status
  // =========================================================================
  reg [`ISL_CHK_W-1:0] close_chk;
  reg                  close_code_err;
  reg                  close_giant;
  reg                  close_runt;

  always @* begin
    close_now      = is_data && open && data_last;
    close_trunc    = 1'b0;
    close_chk      = in_ctrl[`ISL_RXD_CHK];
    close_code_err = in_ctrl[`ISL_RXD_CODE_ERR];
    close_giant    = in_ctrl[`ISL_RXD_GIANT];
    close_runt     = in_ctrl[`ISL_RXD_RUNT];
    if (!in_valid && open && (in_src_reset || idle_done)) begin
      close_now      = 1'b1;
      close_trunc    = 1'b1;
      close_chk      = `ISL_CHK_NONE;
      close_code_err = 1'b0;
      close_giant    = 1'b0;
      close_runt     = 1'b0;
    end
  end

  // =========================================================================
  // Analysis results and filter
  // =========================================================================
  wire [                2:0] join_word2;
  wire [               63:0] join_word3;
  wire [          CMP_W-1:0] join_cmp;
  wire [          CMP_W-1:0] close_cmp;
  wire [                2:0] close_word2;
  wire [               63:0] close_word3;
  wire [`ISL_LEFT_EXP_W-1:0] join_left_exp;
  wire [`ISL_LEFT_MAN_W-1:0] join_left_man;
  wire [`ISL_LEFT_EXP_W-1:0] close_left_exp;
  wire [`ISL_LEFT_MAN_W-1:0] close_left_man;
  wire [    `ISL_FILT_W-1:0] close_classes;

  isl_record_join u_join (
      .clk       (clk),
      .rst_n     (rst_n),
      .ph_valid  (ph_valid),
      .ph_data   (ph_data),
      .pg_valid  (pg_valid),
      .pg_data   (pg_data),
      .pt_valid  (pt_valid),
      .pt_data   (pt_data),
      .word2_bits(join_word2),
      .word3     (join_word3),
      .cmp       (join_cmp),
      .left_exp  (join_left_exp),
      .left_man  (join_left_man)
  );

  // A truncated mPacket has no END, so it carries no analysis result
  assign close_word2 = close_trunc ? 3'd0 : join_word2;
  assign close_word3 = close_trunc ? 64'd0 : join_word3;
  assign close_cmp = close_trunc ? {CMP_W{1'b0}} : join_cmp;
  assign close_left_exp = close_trunc ? {`ISL_LEFT_EXP_W{1'b0}} : join_left_exp;
  assign close_left_man = close_trunc ? {`ISL_LEFT_MAN_W{1'b0}} : join_left_man;

  assign close_classes = {
    rec_ctrl[`ISL_RXS_KIND] == `ISL_KIND_BAD_SMD,
    close_trunc,
    rec_ctrl[`ISL_RXS_BAD_PRE],
    rec_ctrl[`ISL_RXS_FRAG_BREAK],
    close_runt,
    close_giant,
    close_code_err,
    close_chk == `ISL_CHK_BAD
  };

  assign close_filtered = filter_en && (close_classes & filter_mask) == {`ISL_FILT_W{1'b0}} &&
      (close_cmp & filter_cmp) == {CMP_W{1'b0}};

  // =========================================================================
  // Headers
  // =========================================================================
  assign frame_header = {
    close_word3,
    rec_seq,
    close_word2,
    close_trunc,
    rec_ctrl[`ISL_RXS_BAD_PRE],
    rec_ctrl[`ISL_RXS_FRAG_BREAK],
    close_runt,
    close_giant,
    close_code_err,
    rec_ctrl[`ISL_RXS_FRAG],
    rec_ctrl[`ISL_RXS_FRAME],
    rec_ctrl[`ISL_RXS_KIND],
    close_chk,
    wirelen_final,
    rec_time[TW-1:FRAC_W],
    rec_time[FRAC_W-1:0],
    close_left_man,
    caplen_final,
    close_left_exp,
    rec_ctrl[`ISL_RXS_UNLOCKED],
    1'b0,
    4'd0,
    PORT_ID,
    `ISL_REC_FRAME,
    2'd0,
    words_final,
    3'd0
  };

  assign line_header = {
    64'd0,
    32'd0,
    in_ctrl[`ISL_RXL_OS_DATA],
    6'd0,
    in_ctrl[`ISL_RXL_KIND],
    in_time[TW-1:FRAC_W],
    in_time[FRAC_W-1:0],
    26'd0,
    PORT_ID,
    `ISL_REC_LINE,
    16'd32
  };

  // Entry fields used elsewhere in the builder
  wire unused_inputs = &{1'b0, in_ctrl[23:10], rec_ctrl[`ISL_RXS_PREEMPT]};

endmodule
