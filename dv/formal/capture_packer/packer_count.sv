// =============================================================================
// packer_count.sv : capture packer exactly-once accounting harness
// =============================================================================

`default_nettype none
`include "isl_defs.vh"
`include "isl_capture_packer.vh"

module packer_count #(
    parameter COUNT_W = 4
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [              `ISL_TIME_W-1:0] core_time,
    input wire                                 cfg_capture_en,
    input wire [                          1:0] cfg_mode,
    input wire [                         31:0] cfg_close_timeout,
    input wire [             `ISL_BUFSZ_W-1:0] cfg_buf_size,
    input wire                                 s_item_valid,
    input wire [              `ISL_ITEM_W-1:0] s_item_kind,
    input wire [              `ISL_PORT_W-1:0] s_item_port,
    input wire [                          7:0] item_key,
    input wire [          `ISL_RB_WORD_AW-1:0] s_item_addr,
    input wire [           `ISL_REC_LEN_W-1:0] s_item_len,
    input wire                                 s_item_late,
    input wire [               `ISL_PORTS-1:0] m_rd_ready,
    input wire [               `ISL_PORTS-1:0] s_rd_valid,
    input wire [             `ISL_EPOCH_W-1:0] step_epoch,
    input wire [                          7:0] step_key,
    input wire                                 s_trig_valid,
    input wire [                          1:0] s_trig_seq,
    input wire [                          7:0] trig_event_key,
    input wire [                          7:0] trig_fire_key,
    input wire                                 s_trig_late,
    input wire                                 s_trig_stop,
    input wire [                         31:0] cfg_post_count,
    input wire                                 notice_passed,
    input wire                                 m_buf_ready,
    input wire                                 dma_running,
    input wire                                 dma_buf_done,
    input wire                                 free_advance,
    input wire [                         63:0] rd_word
);

  localparam P = `ISL_PORTS;
  localparam AW = `ISL_RB_WORD_AW;
  localparam LW = `ISL_REC_LEN_W;
  localparam PW = `ISL_STG_PTR_W;
  localparam CW = `ISL_CNT_W;
  localparam OW = `ISL_PKOP_W;
  localparam DL = `ISL_PKOP_DATA_LSB;
  localparam [COUNT_W-1:0] COUNT_TOP = {COUNT_W{1'b1}};

  // -------------------------------------------------------------------------
  // Narrow times and record words
  // -------------------------------------------------------------------------
  // Times carry eight free bits at a grain of 1 ns. Only the order of record
  // and trigger times enters the planner's decisions.
  function [`ISL_TIME_W-1:0] widen;
    input [7:0] key;
    begin
      widen = {{(`ISL_TIME_W - 24) {1'b0}}, key, 16'd0};
    end
  endfunction

  wire [              `ISL_TIME_W-1:0] s_item_time = widen(item_key);
  wire [              `ISL_TIME_W-1:0] step_offset = widen(step_key);
  wire [              `ISL_TIME_W-1:0] s_trig_event_time = widen(trig_event_key);
  wire [              `ISL_TIME_W-1:0] s_trig_fire_time = widen(trig_fire_key);
  wire [`ISL_PORTS*`ISL_RB_LINE_W-1:0] s_rd_data = {(P * `ISL_RB_LINE_W / 64) {rd_word}};

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire                              s_item_ready;
  wire [                     P-1:0] m_rd_valid;
  wire [  P*`ISL_RB_LINE_AW-1:0] m_rd_addr;
  wire [                     P-1:0] m_rel_valid;
  wire [                  P*LW-1:0] m_rel_len;
  wire                              step_ack;
  wire                              s_stg_rd_ready;
  wire                              m_stg_rd_valid;
  wire [       `ISL_STG_LINE_W-1:0] m_stg_rd_data;
  wire [                    PW-1:0] stg_commit_ptr;
  reg  [                    PW-1:0] free_ptr_reg;
  wire                              m_buf_valid;
  wire [                    PW-1:0] m_buf_lines;
  wire [      `ISL_BUF_BYTES_W-1:0] m_buf_bytes;
  wire [                    CW-1:0] m_buf_records;
  wire [             `ISL_NS_W-1:0] m_buf_first;
  wire [             `ISL_NS_W-1:0] m_buf_last;
  wire [                       3:0] m_buf_flags;
  wire [   `ISL_PK_CNT_N*CW-1:0]    counters;
  wire                              buf_open;

  // The DMA error path is outside this proof: an error response turns
  // records already written into counted ones, which the DMA tests check.
  isl_capture_packer dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_time        (core_time),
      .cfg_capture_en   (cfg_capture_en),
      .cfg_mode         (cfg_mode),
      .cfg_close_timeout(cfg_close_timeout),
      .cfg_buf_size     (cfg_buf_size),
      .s_item_valid     (s_item_valid),
      .s_item_ready     (s_item_ready),
      .s_item_kind      (s_item_kind),
      .s_item_port      (s_item_port),
      .s_item_time      (s_item_time),
      .s_item_addr      (s_item_addr),
      .s_item_len       (s_item_len),
      .s_item_late      (s_item_late),
      .m_rd_valid       (m_rd_valid),
      .m_rd_ready       (m_rd_ready),
      .m_rd_addr        (m_rd_addr),
      .s_rd_valid       (s_rd_valid),
      .s_rd_data        (s_rd_data),
      .m_rel_valid      (m_rel_valid),
      .m_rel_len        (m_rel_len),
      .step_epoch       (step_epoch),
      .step_offset      (step_offset),
      .step_ack         (step_ack),
      .s_trig_valid     (s_trig_valid),
      .s_trig_seq       (s_trig_seq),
      .s_trig_event_time(s_trig_event_time),
      .s_trig_fire_time (s_trig_fire_time),
      .s_trig_late      (s_trig_late),
      .s_trig_stop      (s_trig_stop),
      .cfg_post_count   (cfg_post_count),
      .notice_valid     (),
      .notice_time      (),
      .notice_passed    (notice_passed),
      .s_stg_rd_valid   (1'b0),
      .s_stg_rd_ready   (s_stg_rd_ready),
      .s_stg_rd_line    ({(PW - 1) {1'b0}}),
      .m_stg_rd_valid   (m_stg_rd_valid),
      .m_stg_rd_data    (m_stg_rd_data),
      .stg_commit_ptr   (stg_commit_ptr),
      .stg_free_ptr     (free_ptr_reg),
      .m_buf_valid      (m_buf_valid),
      .m_buf_ready      (m_buf_ready),
      .m_buf_lines      (m_buf_lines),
      .m_buf_bytes      (m_buf_bytes),
      .m_buf_records    (m_buf_records),
      .m_buf_first      (m_buf_first),
      .m_buf_last       (m_buf_last),
      .m_buf_flags      (m_buf_flags),
      .dma_running      (dma_running),
      .dma_buf_done     (dma_buf_done),
      .dma_error        (1'b0),
      .buf_open         (buf_open),
      .counters         (counters)
  );

  // -------------------------------------------------------------------------
  // Reset at the start only
  // -------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @* begin
    assume (rst_n == started_reg);
  end

  // -------------------------------------------------------------------------
  // Neighbours: record lane, record buffers and DMA
  // -------------------------------------------------------------------------
  // The lane gives RECORD and STEP items only. A record buffer returns one
  // line for every read it took, after any delay. The DMA frees committed
  // lines in order and reports a buffer done only after taking its close.
  // Every word of a returned line is one free word with bits 27:20 clear and
  // bits 15:0 not all zero, so a builder's drop marker read back counts from
  // 1 to 2^18 records, as every marker the builder writes does.
  reg [2:0] rd_out_reg[0:P-1];
  reg [3:0] close_out_reg;
  integer   port;

  always @* begin
    assume (rd_word[27:20] == 8'd0 && rd_word[15:0] != 16'd0);
  end

  always @* begin
    if (s_item_valid && s_item_kind == `ISL_ITEM_RECORD) begin
      assume (s_item_len != {LW{1'b0}});
    end
    if (s_item_valid) begin
      assume (s_item_kind == `ISL_ITEM_RECORD || s_item_kind == `ISL_ITEM_STEP);
    end
    for (port = 0; port < P; port = port + 1) begin
      if (s_rd_valid[port]) begin
        assume (rd_out_reg[port] != 3'd0);
      end
    end
    if (dma_buf_done) begin
      assume (close_out_reg != 4'd0);
    end
  end

  always @(posedge clk) begin
    for (port = 0; port < P; port = port + 1) begin
      if (!rst_n) begin
        rd_out_reg[port] <= 3'd0;
      end else begin
        rd_out_reg[port] <= rd_out_reg[port] + {2'd0, m_rd_valid[port] && m_rd_ready[port]} -
            {2'd0, s_rd_valid[port]};
      end
    end
    if (!rst_n) begin
      free_ptr_reg  <= {PW{1'b0}};
      close_out_reg <= 4'd0;
    end else begin
      if (free_advance && free_ptr_reg != stg_commit_ptr) begin
        free_ptr_reg <= free_ptr_reg + 1'b1;
      end
      close_out_reg <= close_out_reg + {3'd0, m_buf_valid && m_buf_ready} - {3'd0, dma_buf_done};
    end
  end

  // -------------------------------------------------------------------------
  // Items taken by the planner and operations given to the copier
  // -------------------------------------------------------------------------
  wire          lane_take = rst_n && s_item_valid && s_item_ready;
  wire          lane_record = lane_take && s_item_kind == `ISL_ITEM_RECORD;
  wire          plan_take = rst_n && dut.c_take;
  wire          plan_record = plan_take && dut.c_kind == `ISL_ITEM_RECORD;
  wire          plan_place = plan_take && dut.action == 3'd4;
  wire          plan_drop = plan_take && dut.action == 3'd5;
  wire          op_push = rst_n && dut.op_push;
  wire [OW-1:0] op_data = dut.op_data;
  wire [   1:0] op_kind = op_data[`ISL_PKOP_KIND];
  wire [  63:0] op_word0 = op_data[DL+:64];
  wire [  63:0] op_word2 = op_data[DL+128+:64];
  wire          op_marker = op_push && op_kind == `ISL_PKOP_SYNTH &&
      op_word0[`ISL_H0_TYPE] == `ISL_REC_DROP;
  wire          probe_valid = rst_n && dut.probe_valid;

  always @* begin
    if (plan_take) begin
      a_take_decided : assert (plan_place != plan_drop);
    end
    if (plan_place && dut.c_kind == `ISL_ITEM_RECORD) begin
      a_place_copies : assert (op_push && op_kind == `ISL_PKOP_COPY);
    end
  end

  // -------------------------------------------------------------------------
  // One tagged record: any place in the lane's sequence of records
  // -------------------------------------------------------------------------
  // The tag index starts free and never changes.
  reg [COUNT_W-1:0] tag_index;

  always @(posedge clk) tag_index <= tag_index;

  reg  [COUNT_W-1:0] in_count_reg = {COUNT_W{1'b0}};
  reg  [COUNT_W-1:0] out_count_reg = {COUNT_W{1'b0}};
  reg  [        1:0] tag_port_reg;
  reg  [     AW-1:0] tag_addr_reg;
  reg  [     LW-1:0] tag_len_reg;
  reg                tag_in_reg = 1'b0;
  reg                tag_placed_reg = 1'b0;
  reg                tag_dropped_reg = 1'b0;
  reg                tag_marked_reg = 1'b0;
  wire               tag_take = plan_record && out_count_reg == tag_index;

  always @* begin
    assume (tag_index != COUNT_TOP);
  end

  always @(posedge clk) begin
    if (lane_record && in_count_reg != COUNT_TOP) begin
      in_count_reg <= in_count_reg + 1'b1;
    end
    if (lane_record && in_count_reg == tag_index) begin
      tag_in_reg   <= 1'b1;
      tag_port_reg <= s_item_port;
      tag_addr_reg <= s_item_addr;
      tag_len_reg  <= s_item_len;
    end
    if (plan_record && out_count_reg != COUNT_TOP) begin
      out_count_reg <= out_count_reg + 1'b1;
    end
    if (tag_take && plan_place) begin
      tag_placed_reg <= 1'b1;
    end
    if (tag_take && plan_drop) begin
      tag_dropped_reg <= 1'b1;
    end
    if (op_marker && tag_dropped_reg) begin
      tag_marked_reg <= 1'b1;
    end
  end

  always @* begin
    if (plan_record && in_count_reg != COUNT_TOP) begin
      a_no_extra : assert (out_count_reg < in_count_reg);
    end
    if (tag_take) begin
      a_tag_taken : assert (tag_in_reg && dut.c_port == tag_port_reg && dut.c_addr == tag_addr_reg &&
                            dut.c_len == tag_len_reg);
    end
    if (tag_take && plan_place) begin
      a_tag_copied : assert (op_data[`ISL_PKOP_PORT] == tag_port_reg &&
                             op_data[`ISL_PKOP_ADDR] == tag_addr_reg &&
                             op_data[`ISL_PKOP_LEN] == tag_len_reg);
    end
  end

  // -------------------------------------------------------------------------
  // Drop ledger: every marker counts exactly the drops since the previous one
  // -------------------------------------------------------------------------
  // A dropped item counts one record of its own size. A dropped record of
  // marker length that was a record builder's drop marker adds what it
  // counted, less the one record already counted for it, once it is read.
  reg  [CW-1:0] owed_records_reg;
  reg  [CW-1:0] owed_octets_reg;
  wire [CW-1:0] drop_records = plan_drop ? {{(CW - 1) {1'b0}}, 1'b1} : {CW{1'b0}};
  wire [CW-1:0] drop_octets = !plan_drop ? {CW{1'b0}} :
      (dut.c_kind == `ISL_ITEM_RECORD) ? {{(CW - LW - 3) {1'b0}}, dut.c_len, 3'd0} :
      `ISL_PK_MARKER_OCTETS;
  wire [CW-1:0] probe_records = probe_valid ? dut.probe_records : {CW{1'b0}};
  wire [CW-1:0] probe_octets = probe_valid ? dut.probe_octets : {CW{1'b0}};
  wire [CW-1:0] owed_records = op_marker ? {CW{1'b0}} : owed_records_reg;
  wire [CW-1:0] owed_octets = op_marker ? {CW{1'b0}} : owed_octets_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_records_reg <= {CW{1'b0}};
      owed_octets_reg  <= {CW{1'b0}};
    end else begin
      owed_records_reg <= owed_records + drop_records + probe_records;
      owed_octets_reg  <= owed_octets + drop_octets + probe_octets;
    end
  end

  always @* begin
    if (op_marker) begin
      a_marker_records : assert (op_word2[31:0] == owed_records_reg);
      a_marker_octets : assert (op_word2[63:32] == owed_octets_reg);
      a_marker_not_empty : assert (owed_records_reg != {CW{1'b0}});
    end
  end

  // -------------------------------------------------------------------------
  // Open buffer flag: the next state of the open buffer and the owed close
  // -------------------------------------------------------------------------
  always @* begin
    if (rst_n) begin
      a_buf_open : assert (buf_open == (dut.used_reg != 18'd0 || dut.close_owed_reg));
    end
    if (rst_n && m_buf_valid) begin
      a_buf_open_close : assert (buf_open);
    end
  end

  // -------------------------------------------------------------------------
  // Reach
  // -------------------------------------------------------------------------
  always @* begin
    if (rst_n) begin
      c_tag_placed : cover (tag_take && plan_place && tag_index == 1);
      c_tag_marked : cover (op_marker && tag_dropped_reg && op_word2[31:0] == 32'd2);
      c_close : cover (m_buf_valid && m_buf_ready && m_buf_records == 32'd2);
    end
  end

endmodule
