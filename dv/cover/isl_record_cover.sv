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

  // Header fields as the record formats give them
  wire [ 1:0] check = word2[15:14];
  wire [ 2:0] kind = word2[18:16];
  wire [ 1:0] line_kind = word2[1:0];

  // Covergroups are sampled with arguments from each instance. A covergroup
  // that reads module signals counted one instance's signals in every copy
  // under Verilator, once the cover module was bound into several
  // parameterized copies of a unit.

  // ===========================================================================
  // Record types and mPacket kinds
  // ===========================================================================
  covergroup cg_builder_record with function sample (
      bit [3:0] rec_type, bit [3:0] source, bit [2:0] kind, bit [1:0] check, bit [1:0] line_kind
  );
    cp_type: coverpoint rec_type {
      bins frame = {`ISL_REC_FRAME};
      bins line = {`ISL_REC_LINE};
      bins drop = {`ISL_REC_DROP};
    }
    cp_drop_source: coverpoint source iff (rec_type == `ISL_REC_DROP) {bins recbuf = {4'd0};}
    cp_kind: coverpoint kind iff (rec_type == `ISL_REC_FRAME) {
      bins express = {`ISL_KIND_EXPRESS};
      bins start = {`ISL_KIND_START};
      bins continuation = {`ISL_KIND_CONT};
      bins verify = {`ISL_KIND_VERIFY};
      bins respond = {`ISL_KIND_RESPOND};
      bins bad_smd = {`ISL_KIND_BAD_SMD};
    }
    cp_check: coverpoint check iff (rec_type == `ISL_REC_FRAME) {
      bins bad = {`ISL_CHK_BAD};
      bins fcs = {`ISL_CHK_FCS};
      bins mcrc = {`ISL_CHK_MCRC};
      bins none = {`ISL_CHK_NONE};
    }
    cp_line_kind: coverpoint line_kind iff (rec_type == `ISL_REC_LINE) {
      bins error_run = {`ISL_LINE_ERROR};
      bins local_fault = {`ISL_LINE_LOCAL_FAULT};
      bins remote_fault = {`ISL_LINE_REMOTE_FAULT};
      bins other_os = {`ISL_LINE_OTHER_OS};
    }
  endgroup

  // ===========================================================================
  // Error flags and gate fields of frame records
  // ===========================================================================
  covergroup cg_builder_flags with function sample (
      bit code_err, bit giant, bit runt, bit frag_break, bit bad_pre, bit trunc, bit pt_seq,
      bit pt_short, bit frame_end, bit gate_closed, bit guard, bit pt_gate
  );
    cp_code_err: coverpoint code_err {bins set = {1'b1};}
    cp_giant: coverpoint giant {bins set = {1'b1};}
    cp_runt: coverpoint runt {bins set = {1'b1};}
    cp_frag_break: coverpoint frag_break {bins set = {1'b1};}
    cp_bad_pre: coverpoint bad_pre {bins set = {1'b1};}
    cp_trunc: coverpoint trunc {bins set = {1'b1};}
    cp_pt_seq: coverpoint pt_seq {bins set = {1'b1};}
    cp_pt_short: coverpoint pt_short {bins set = {1'b1};}
    cp_frame_end: coverpoint frame_end {bins set = {1'b1};}
    cp_gate_closed: coverpoint gate_closed iff (!trunc) {bins set = {1'b1};}
    cp_guard: coverpoint guard iff (!trunc) {bins set = {1'b1};}
    cp_pt_gate: coverpoint pt_gate iff (!trunc) {bins set = {1'b1};}
  endgroup

  cg_builder_record u_cg_record = new();
  cg_builder_flags  u_cg_flags = new();

  always @(posedge clk) begin
    if (written) begin
      u_cg_record.sample(rec_type, source, kind, check, line_kind);
    end
    if (frame) begin
      u_cg_flags.sample(word2[23], word2[24], word2[25], word2[26], word2[27], word2[28], word2[29],
                        word2[30], word2[31], word3[61], word3[62], word3[63]);
    end
  end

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

  covergroup cg_packer_record with function sample (bit [3:0] rec_type, bit [3:0] source);
    cp_type: coverpoint rec_type {
      bins drop = {`ISL_REC_DROP};
      bins step = {`ISL_REC_STEP};
      bins trigger = {`ISL_REC_TRIGGER};
      bins stopped = {`ISL_REC_STOPPED};
      bins pad = {`ISL_REC_PAD};
    }
    cp_drop_source: coverpoint source iff (rec_type == `ISL_REC_DROP) {
      bins staging = {4'd1};
      bins dma_error = {4'd2};
      bins stopped = {4'd3};
    }
  endgroup

  // A lane item placed or dropped under each capture mode
  covergroup cg_capture_mode with function sample (bit [1:0] mode);
    cp_mode: coverpoint mode {
      bins continuous = {2'd0};
      bins triggered_stop = {2'd1};
      bins filtered = {2'd2};
    }
  endgroup

  cg_packer_record u_cg_record = new();
  cg_capture_mode  u_cg_mode = new();

  always @(posedge clk) begin
    if (written) begin
      u_cg_record.sample(rec_type, source);
    end
    if (rst_n && c_take) begin
      u_cg_mode.sample(cfg_mode);
    end
  end

endmodule

bind isl_record_builder isl_record_builder_cover u_record_cover (.*);
bind isl_capture_packer isl_capture_packer_cover u_packer_cover (.*);
