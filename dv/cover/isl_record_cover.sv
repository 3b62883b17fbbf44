// =============================================================================
// isl_record_cover.sv : record, mPacket and capture mode cover points
// =============================================================================

`include "isl_defs.vh"
`include "isl_capture_packer.vh"

// =============================================================================
// Records of one record builder
// =============================================================================
module isl_record_builder_cover (
    input wire         clk,
    input wire         rst_n,
    input wire         p2_valid_reg,
    input wire [255:0] p2_header_reg,
    input wire         close_now,
    input wire         keep_reg,
    input wire         close_filtered
);

  wire        written = rst_n && p2_valid_reg;
  wire [ 3:0] rec_type = p2_header_reg[`ISL_H0_TYPE];
  wire [ 3:0] source = p2_header_reg[`ISL_H0_SOURCE];
  wire [63:0] word2 = p2_header_reg[191:128];
  wire [63:0] word3 = p2_header_reg[255:192];
  wire        frame = written && rec_type == `ISL_REC_FRAME;
  wire        line = written && rec_type == `ISL_REC_LINE;

  // Header fields as the record formats give them
  wire [ 1:0] check = word2[15:14];
  wire [ 2:0] kind = word2[18:16];
  wire [ 1:0] line_kind = word2[1:0];
  wire        trunc = word2[28];

  // ===========================================================================
  // Record types and mPacket kinds
  // ===========================================================================
  covergroup cg_builder_record @(posedge clk);
    cp_type: coverpoint rec_type iff (written) {
      bins frame = {`ISL_REC_FRAME};
      bins line = {`ISL_REC_LINE};
      bins drop = {`ISL_REC_DROP};
    }
    cp_drop_source: coverpoint source iff (written && rec_type == `ISL_REC_DROP) {
      bins recbuf = {4'd0};
    }
    cp_kind: coverpoint kind iff (frame) {
      bins express = {`ISL_KIND_EXPRESS};
      bins start = {`ISL_KIND_START};
      bins continuation = {`ISL_KIND_CONT};
      bins verify = {`ISL_KIND_VERIFY};
      bins respond = {`ISL_KIND_RESPOND};
      bins bad_smd = {`ISL_KIND_BAD_SMD};
    }
    cp_check: coverpoint check iff (frame) {
      bins bad = {`ISL_CHK_BAD};
      bins fcs = {`ISL_CHK_FCS};
      bins mcrc = {`ISL_CHK_MCRC};
      bins none = {`ISL_CHK_NONE};
    }
    cp_line_kind: coverpoint line_kind iff (line) {
      bins error_run = {`ISL_LINE_ERROR};
      bins local_fault = {`ISL_LINE_LOCAL_FAULT};
      bins remote_fault = {`ISL_LINE_REMOTE_FAULT};
      bins other_os = {`ISL_LINE_OTHER_OS};
    }
  endgroup

  // ===========================================================================
  // Error flags and gate fields of frame records
  // ===========================================================================
  covergroup cg_builder_flags @(posedge clk);
    cp_code_err: coverpoint word2[23] iff (frame) {bins set = {1'b1};}
    cp_giant: coverpoint word2[24] iff (frame) {bins set = {1'b1};}
    cp_runt: coverpoint word2[25] iff (frame) {bins set = {1'b1};}
    cp_frag_break: coverpoint word2[26] iff (frame) {bins set = {1'b1};}
    cp_bad_pre: coverpoint word2[27] iff (frame) {bins set = {1'b1};}
    cp_trunc: coverpoint word2[28] iff (frame) {bins set = {1'b1};}
    cp_pt_seq: coverpoint word2[29] iff (frame) {bins set = {1'b1};}
    cp_pt_short: coverpoint word2[30] iff (frame) {bins set = {1'b1};}
    cp_frame_end: coverpoint word2[31] iff (frame) {bins set = {1'b1};}
    cp_gate_closed: coverpoint word3[61] iff (frame && !trunc) {bins set = {1'b1};}
    cp_guard: coverpoint word3[62] iff (frame && !trunc) {bins set = {1'b1};}
    cp_pt_gate: coverpoint word3[63] iff (frame && !trunc) {bins set = {1'b1};}
  endgroup

  cg_builder_record u_cg_record = new();
  cg_builder_flags  u_cg_flags = new();

  // Filtered capture removes an mPacket
  c_rec_filtered :
  cover property (@(posedge clk) disable iff (!rst_n) close_now && keep_reg && close_filtered);

endmodule

// =============================================================================
// Records of the capture packer and the capture modes
// =============================================================================
module isl_capture_packer_cover (
    input wire        clk,
    input wire        rst_n,
    input wire        op_push,
    input wire [ 1:0] op_kind,
    input wire [63:0] word0,
    input wire        c_take,
    input wire [ 1:0] cfg_mode
);

  wire       written = rst_n && op_push && op_kind == `ISL_PKOP_SYNTH;
  wire [3:0] rec_type = word0[`ISL_H0_TYPE];
  wire [3:0] source = word0[`ISL_H0_SOURCE];

  covergroup cg_packer_record @(posedge clk);
    cp_type: coverpoint rec_type iff (written) {
      bins drop = {`ISL_REC_DROP};
      bins step = {`ISL_REC_STEP};
      bins trigger = {`ISL_REC_TRIGGER};
      bins stopped = {`ISL_REC_STOPPED};
      bins pad = {`ISL_REC_PAD};
    }
    cp_drop_source: coverpoint source iff (written && rec_type == `ISL_REC_DROP) {
      bins staging = {4'd1};
      bins dma_error = {4'd2};
      bins stopped = {4'd3};
    }
  endgroup

  // A lane item placed or dropped under each capture mode
  covergroup cg_capture_mode @(posedge clk);
    cp_mode: coverpoint cfg_mode iff (rst_n && c_take) {
      bins continuous = {2'd0};
      bins triggered_stop = {2'd1};
      bins filtered = {2'd2};
    }
  endgroup

  cg_packer_record u_cg_record = new();
  cg_capture_mode  u_cg_mode = new();

endmodule

bind isl_record_builder isl_record_builder_cover u_record_cover (.*);
bind isl_capture_packer isl_capture_packer_cover u_packer_cover (.*);
