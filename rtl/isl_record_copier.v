// =============================================================================
// isl_record_copier.v : record buffer reads and staging line assembly
// =============================================================================

`include "isl_defs.vh"
`include "isl_capture_packer.vh"

module isl_record_copier (
    input  wire                                  clk,
    input  wire                                  rst_n,
    // operations from the planner
    input  wire                                  s_op_valid,
    output wire                                  s_op_ready,
    input  wire [               `ISL_PKOP_W-1:0] s_op_data,
    input  wire                                  close_discard,
    input  wire                                  restart,
    output wire                                  write_idle,
    // record buffer reads
    output wire [                `ISL_PORTS-1:0] m_rd_valid,
    input  wire [                `ISL_PORTS-1:0] m_rd_ready,
    output wire [`ISL_PORTS*`ISL_RB_LINE_AW-1:0] m_rd_addr,
    input  wire [                `ISL_PORTS-1:0] s_rd_valid,
    input  wire [ `ISL_PORTS*`ISL_RB_LINE_W-1:0] s_rd_data,
    output wire [                `ISL_PORTS-1:0] m_rel_valid,
    output wire [ `ISL_PORTS*`ISL_REC_LEN_W-1:0] m_rel_len,
    // counts of builder markers, dropped or placed
    output wire                                  m_probe_done,
    output wire                                  m_probe_valid,
    output wire                                  m_probe_kept,
    output wire [         `ISL_PK_BUF_TAG_W-1:0] m_probe_tag,
    output wire [                `ISL_CNT_W-1:0] m_probe_records,
    output wire [                `ISL_CNT_W-1:0] m_probe_octets,
    // staging lines
    output wire                                  m_line_valid,
    input  wire                                  m_line_ready,
    output wire [           `ISL_STG_LINE_W-1:0] m_line_data,
    output wire                                  m_line_end,
    // buffer close
    output wire                                  m_buf_valid,
    input  wire                                  m_buf_ready,
    output wire [            `ISL_STG_PTR_W-1:0] m_buf_lines,
    output wire [          `ISL_BUF_BYTES_W-1:0] m_buf_bytes,
    output wire [                `ISL_CNT_W-1:0] m_buf_records,
    output wire [                 `ISL_NS_W-1:0] m_buf_first,
    output wire [                 `ISL_NS_W-1:0] m_buf_last,
    output wire [                           3:0] m_buf_flags
);

  // =========================================================================
  // Geometry
  // =========================================================================
  localparam P = `ISL_PORTS;
  localparam OW = `ISL_PKOP_W;
  localparam LW = `ISL_STG_LINE_W;
  localparam RAW = `ISL_RB_LINE_AW;
  localparam LENW = `ISL_REC_LEN_W;
  localparam QD = 4;
  localparam QAW = 2;
  localparam RQW = `ISL_PORT_W + RAW + RAW;
  localparam CREDIT = 3'd4;
  localparam WORD = 64;
  localparam CLW = 179;

  integer i;
  integer t;

  // =========================================================================
  // Operation and request queues
  // =========================================================================
  reg [OW-1:0] op_mem[0:QD-1];
  reg [QAW:0] op_wr_reg;
  reg [QAW:0] op_rd_reg;
  reg [RQW-1:0] rq_mem[0:QD-1];
  reg [QAW:0] rq_wr_reg;
  reg [QAW:0] rq_rd_reg;

  wire op_full = (op_wr_reg[QAW] != op_rd_reg[QAW]) && (op_wr_reg[QAW-1:0] == op_rd_reg[QAW-1:0]);
  wire op_empty = (op_wr_reg == op_rd_reg);
  wire rq_full = (rq_wr_reg[QAW] != rq_rd_reg[QAW]) && (rq_wr_reg[QAW-1:0] == rq_rd_reg[QAW-1:0]);
  wire rq_empty = (rq_wr_reg == rq_rd_reg);

  wire [1:0] in_kind = s_op_data[`ISL_PKOP_KIND];
  wire [11:0] in_addr = s_op_data[`ISL_PKOP_ADDR];
  wire [LENW-1:0] in_len = s_op_data[`ISL_PKOP_LEN];
  wire [3:0] in_tail = {1'b0, in_len[2:0]} + {1'b0, in_addr[2:0]};
  wire [1:0] in_extra = (in_tail == 4'd0) ? 2'd0 : ((in_tail <= 4'd8) ? 2'd1 : 2'd2);
  wire [RAW-1:0] in_lines = {1'b0, in_len[LENW-1:3]} + {{(RAW - 2) {1'b0}}, in_extra};
  wire [RQW-1:0] in_request = {s_op_data[`ISL_PKOP_PORT], in_addr[11:3], in_lines};
  wire in_probe = (in_kind == `ISL_PKOP_DROP) && s_op_data[`ISL_PKOP_DATA_LSB+`ISL_PKDR_PROBE];
  wire op_push = s_op_valid && s_op_ready;
  wire rq_push = op_push && ((in_kind == `ISL_PKOP_COPY) || in_probe);
  wire op_pop;
  wire rq_pop;

  assign s_op_ready = rst_n && !op_full && !rq_full;

  // A restart of staging waits only for the operations that write it. The
  // dropped records queued behind them only free record buffer space, and
  // under steady drops the queue may never run empty.
  reg [QAW:0] writes_reg;
  wire in_writes = (in_kind != `ISL_PKOP_DROP);

  assign write_idle = (writes_reg == {(QAW + 1) {1'b0}});

  always @(posedge clk) begin
    if (op_push) begin
      op_mem[op_wr_reg[QAW-1:0]] <= s_op_data;
    end
    if (rq_push) begin
      rq_mem[rq_wr_reg[QAW-1:0]] <= in_request;
    end
  end

  // =========================================================================
  // Line requests
  // =========================================================================
  wire [        RQW-1:0] rq_head = rq_mem[rq_rd_reg[QAW-1:0]];
  wire [`ISL_PORT_W-1:0] rq_port = rq_head[RQW-1-:`ISL_PORT_W];
  wire [        RAW-1:0] rq_line = rq_head[RAW+RAW-1:RAW];
  wire [        RAW-1:0] rq_count = rq_head[RAW-1:0];
  reg  [        RAW-1:0] rq_issued_reg;
  reg  [            2:0] credit_reg                                        [0:P-1];
  reg  [          P-1:0] rd_valid;
  wire [          P-1:0] rd_take = rd_valid & m_rd_ready;
  wire [          P-1:0] fifo_pop;

  wire [          P-1:0] rq_port_hot = {{(P - 1) {1'b0}}, 1'b1} << rq_port;

  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      rd_valid[i] = !rq_empty && rq_port_hot[i] && (credit_reg[i] != CREDIT);
    end
  end

  assign m_rd_valid = rd_valid;
  assign m_rd_addr  = {P{rq_line + rq_issued_reg}};
  assign rq_pop     = (|rd_take) && (rq_issued_reg + 1'b1 == rq_count);

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_issued_reg <= {RAW{1'b0}};
    end else if (rq_pop) begin
      rq_issued_reg <= {RAW{1'b0}};
    end else if (|rd_take) begin
      rq_issued_reg <= rq_issued_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < P; i = i + 1) begin
      if (!rst_n) begin
        credit_reg[i] <= 3'd0;
      end else begin
        credit_reg[i] <= credit_reg[i] + {2'b00, rd_take[i]} - {2'b00, fifo_pop[i]};
      end
    end
  end

  // =========================================================================
  // Returned lines, one queue per port
  // =========================================================================
  reg  [QAW-1:0] ret_wr_reg [0:P-1];
  reg  [QAW-1:0] ret_rd_reg [0:P-1];
  reg  [    2:0] ret_cnt_reg[0:P-1];
  wire [ LW-1:0] ret_head   [0:P-1];

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_ret
      reg [LW-1:0] mem[0:QD-1];

      always @(posedge clk) begin
        if (s_rd_valid[g]) begin
          mem[ret_wr_reg[g]] <= s_rd_data[g*LW+:LW];
        end
      end

      assign ret_head[g] = mem[ret_rd_reg[g]];
    end
  endgenerate

  always @(posedge clk) begin
    for (i = 0; i < P; i = i + 1) begin
      if (!rst_n) begin
        ret_wr_reg[i]  <= {QAW{1'b0}};
        ret_rd_reg[i]  <= {QAW{1'b0}};
        ret_cnt_reg[i] <= 3'd0;
      end else begin
        ret_wr_reg[i]  <= ret_wr_reg[i] + {{(QAW - 1) {1'b0}}, s_rd_valid[i]};
        ret_rd_reg[i]  <= ret_rd_reg[i] + {{(QAW - 1) {1'b0}}, fifo_pop[i]};
        ret_cnt_reg[i] <= ret_cnt_reg[i] + {2'b00, s_rd_valid[i]} - {2'b00, fifo_pop[i]};
      end
    end
  end

  // =========================================================================
  // Head operation
  // =========================================================================
  wire [OW-1:0] op_head = op_mem[op_rd_reg[QAW-1:0]];
  wire [1:0] op_kind = op_head[`ISL_PKOP_KIND];
  wire [`ISL_PORT_W-1:0] op_port = op_head[`ISL_PKOP_PORT];
  wire [2:0] op_offset = op_head[6:4];
  wire unused_head = &{1'b0, op_head[15:7]};
  wire [LENW-1:0] op_len = op_head[`ISL_PKOP_LEN];
  wire [OW-`ISL_PKOP_DATA_LSB-1:0] op_payload = op_head[`ISL_PKOP_DATA];
  wire op_probe = (op_kind == `ISL_PKOP_DROP) && op_payload[`ISL_PKDR_PROBE];
  wire op_kept_probe = (op_kind == `ISL_PKOP_COPY) && op_payload[`ISL_PKCP_PROBE];
  wire probe_last;

  reg [LENW-1:0] done_reg;
  // A full line waits in cur_reg until more data or the close arrives, so a
  // close always leaves together with its buffer's last line.
  reg [3:0] wp_reg;
  reg [3:0] wp_next;
  reg [LW-1:0] cur_reg;
  reg [LW-1:0] cur_next;

  // =========================================================================
  // Chunk of the head operation
  // =========================================================================
  wire first_chunk = (done_reg == {LENW{1'b0}});
  wire [2:0] src_offset = (op_kind == `ISL_PKOP_COPY && first_chunk) ? op_offset : 3'd0;
  wire [LENW-1:0] remaining = op_len - done_reg;
  wire [3:0] room = 4'd8 - {1'b0, src_offset};
  wire [3:0] chunk_words = (remaining < {{(LENW - 4) {1'b0}}, room}) ? remaining[3:0] : room;
  wire [2:0] base = wp_reg[2:0];
  wire [2:0] rotate = base - src_offset;
  wire [LW-1:0] src_copy = ret_head[op_port];
  wire [LW-1:0] src_synth = {256'd0, op_payload[255:0]};
  wire [LW-1:0] src_line = (op_kind == `ISL_PKOP_COPY) ? src_copy : src_synth;
  wire [4:0] fill = {1'b0, wp_reg} + {1'b0, chunk_words};
  wire src_ready = (op_kind != `ISL_PKOP_COPY) || (ret_cnt_reg[op_port] != 3'd0);

  reg [LW-1:0] rotated;
  reg [LW-1:0] merged;
  reg patch0;
  reg patch1;
  reg [2:0] patch1_pos;
  reg [WORD-1:0] header_word;
  reg [2:0] src_index;

  always @* begin
    for (t = 0; t < 8; t = t + 1) begin
      src_index             = t[2:0] - rotate;
      rotated[t*WORD+:WORD] = src_line[src_index*WORD+:WORD];
    end

    // header patch of a copied record
    patch0 = (op_kind == `ISL_PKOP_COPY) && first_chunk;
    patch1     = (op_kind == `ISL_PKOP_COPY) && ((first_chunk && chunk_words >= 4'd2) || (done_reg == 1));
    patch1_pos = first_chunk ? base + 3'd1 : base;
    for (t = 0; t < 8; t = t + 1) begin
      header_word = rotated[t*WORD+:WORD];
      if (patch0 && (t[2:0] == base)) begin
        header_word[`ISL_H0_EPOCH] = op_payload[`ISL_PKCP_EPOCH];
        header_word[`ISL_H0_LATE]  = op_payload[`ISL_PKCP_LATE];
        header_word[`ISL_H0_FRAC]  = op_payload[`ISL_PKCP_FRAC];
      end
      if (patch1 && (t[2:0] == patch1_pos)) begin
        header_word = op_payload[`ISL_PKCP_NS];
      end
      rotated[t*WORD+:WORD] = header_word;
    end

    for (t = 0; t < 8; t = t + 1) begin
      merged[t*WORD+:WORD] = (t < wp_reg) ? cur_reg[t*WORD+:WORD] : rotated[t*WORD+:WORD];
    end
  end

  // =========================================================================
  // Step of the head operation
  // =========================================================================
  reg          line_emit;
  reg          line_end;
  reg          step;
  reg          op_done;
  reg          close_load;
  reg  [P-1:0] rel_pulse;

  wire         close_busy;

  always @* begin
    line_emit  = 1'b0;
    line_end   = 1'b0;
    step       = 1'b0;
    op_done    = 1'b0;
    close_load = 1'b0;
    rel_pulse  = {P{1'b0}};
    wp_next    = wp_reg;
    cur_next   = cur_reg;

    if (!op_empty) begin
      case (op_kind)
        `ISL_PKOP_COPY, `ISL_PKOP_SYNTH: begin
          line_emit = (wp_reg == 4'd8) || (fill > 5'd8);
          step      = src_ready && (!line_emit || m_line_ready);
          if (step) begin
            op_done = (chunk_words == remaining[3:0]) && (remaining <= 8);
            if (line_emit) begin
              cur_next = rotated;
              wp_next  = (wp_reg == 4'd8) ? chunk_words : fill[3:0] - 4'd8;
            end else begin
              cur_next = merged;
              wp_next  = fill[3:0];
            end
            if (op_done && op_kind == `ISL_PKOP_COPY) begin
              rel_pulse[op_port] = 1'b1;
            end
          end
        end
        `ISL_PKOP_DROP: begin
          step    = !op_probe || (ret_cnt_reg[op_port] != 3'd0);
          op_done = step && probe_last;
          if (op_done) begin
            rel_pulse[op_port] = 1'b1;
          end
        end
        default: begin
          if (close_discard) begin
            step    = 1'b1;
            op_done = 1'b1;
          end else begin
            line_emit = 1'b1;
            line_end  = 1'b1;
            step      = !close_busy && m_line_ready;
            if (step) begin
              op_done    = 1'b1;
              close_load = 1'b1;
              wp_next    = 4'd0;
            end
          end
        end
      endcase
    end

    if (restart) begin
      wp_next = 4'd0;
    end
  end

  assign m_line_valid = line_emit && step;
  assign m_line_data  = merged;
  assign m_line_end   = line_end;
  assign op_pop       = op_done;

  generate
    for (g = 0; g < P; g = g + 1) begin : g_port
      assign fifo_pop[g] = step && ((op_kind == `ISL_PKOP_COPY) || op_probe) && (op_port == g) &&
          !op_empty;
      assign m_rel_len[g*LENW+:LENW] = op_len;
    end
  endgenerate

  assign m_rel_valid = rel_pulse;

  // =========================================================================
  // Builder marker counts
  // =========================================================================
  // A dropped record of marker length is read before its space is released.
  // When it is a record builder's drop marker, the records and octets it
  // counts replace the one record of 32 octets that the planner counted. A
  // placed record of marker length reports the same counts as it is copied,
  // with the tag of its host buffer, for the case that a DMA error loses it.
  wire probe_two_lines = (op_offset > 3'd4);
  wire probe_step = !op_empty && (op_probe || op_kept_probe) && step;
  wire probe_end = op_probe ? probe_last : op_done;
  wire probe_w2_first = !(op_offset[2] && op_offset[1]);
  wire [2:0] probe_w2_index = op_offset + 3'd2;

  assign probe_last = !op_probe || !probe_two_lines || !first_chunk;

  reg [7:0] probe_w0_reg;
  reg [WORD-1:0] probe_w2_reg;
  reg probe_fin_reg;
  reg probe_done_reg;
  reg probe_valid_reg;
  reg probe_fin_kept_reg;
  reg probe_kept_reg;
  reg [`ISL_PK_BUF_TAG_W-1:0] probe_fin_tag_reg;
  reg [`ISL_PK_BUF_TAG_W-1:0] probe_tag_reg;
  reg [`ISL_CNT_W-1:0] probe_records_reg;
  reg [`ISL_CNT_W-1:0] probe_octets_reg;

  wire probe_hit = (probe_w0_reg[3:0] == `ISL_REC_DROP) && (probe_w0_reg[7:4] == `ISL_DROP_RECBUF);

  always @(posedge clk) begin
    if (probe_step && first_chunk) begin
      probe_w0_reg <= {src_copy[op_offset*WORD+28+:4], src_copy[op_offset*WORD+16+:4]};
    end
    if (probe_step && (first_chunk == probe_w2_first)) begin
      probe_w2_reg <= src_copy[probe_w2_index*WORD+:WORD];
    end
    probe_records_reg <= probe_w2_reg[31:0] - 1'b1;
    probe_octets_reg  <= probe_w2_reg[63:32] - `ISL_PK_MARKER_OCTETS;
    if (probe_step) begin
      probe_fin_kept_reg <= op_kept_probe;
      probe_fin_tag_reg  <= op_payload[`ISL_PKCP_TAG];
    end
    probe_kept_reg <= probe_fin_kept_reg;
    probe_tag_reg  <= probe_fin_tag_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_fin_reg   <= 1'b0;
      probe_done_reg  <= 1'b0;
      probe_valid_reg <= 1'b0;
    end else begin
      probe_fin_reg   <= probe_step && probe_end;
      probe_done_reg  <= probe_fin_reg;
      probe_valid_reg <= probe_fin_reg && probe_hit;
    end
  end

  assign m_probe_done    = probe_done_reg;
  assign m_probe_valid   = probe_valid_reg;
  assign m_probe_kept    = probe_kept_reg;
  assign m_probe_tag     = probe_tag_reg;
  assign m_probe_records = probe_records_reg;
  assign m_probe_octets  = probe_octets_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_wr_reg <= {(QAW + 1) {1'b0}};
      op_rd_reg <= {(QAW + 1) {1'b0}};
      writes_reg <= {(QAW + 1) {1'b0}};
      rq_wr_reg <= {(QAW + 1) {1'b0}};
      rq_rd_reg <= {(QAW + 1) {1'b0}};
      done_reg  <= {LENW{1'b0}};
      wp_reg    <= 4'd0;
    end else begin
      op_wr_reg <= op_wr_reg + {{QAW{1'b0}}, op_push};
      op_rd_reg <= op_rd_reg + {{QAW{1'b0}}, op_pop};
      writes_reg <= writes_reg + {{QAW{1'b0}}, op_push && in_writes}
                    - {{QAW{1'b0}}, op_pop && (op_kind != `ISL_PKOP_DROP)};
      rq_wr_reg <= rq_wr_reg + {{QAW{1'b0}}, rq_push};
      rq_rd_reg <= rq_rd_reg + {{QAW{1'b0}}, rq_pop};
      wp_reg <= wp_next;
      if (op_done) begin
        done_reg <= {LENW{1'b0}};
      end else if (step && op_probe) begin
        done_reg <= {{(LENW - 1) {1'b0}}, 1'b1};
      end else if (step) begin
        done_reg <= done_reg + {{(LENW - 4) {1'b0}}, chunk_words};
      end
    end
  end

  always @(posedge clk) begin
    cur_reg <= cur_next;
  end

  // =========================================================================
  // Buffer close
  // =========================================================================
  reg            buf_valid_reg;
  reg  [CLW-1:0] buf_data_reg;
  wire [   14:0] close_lines = buf_data_reg[`ISL_PKCL_LINES];

  assign close_busy = buf_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_valid_reg <= 1'b0;
    end else if (close_load) begin
      buf_valid_reg <= 1'b1;
    end else if (m_buf_ready) begin
      buf_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (close_load) begin
      buf_data_reg <= op_payload[CLW-1:0];
    end
  end

  assign m_buf_valid   = buf_valid_reg;
  assign m_buf_lines   = close_lines[`ISL_STG_PTR_W-1:0];
  assign m_buf_bytes   = {close_lines[`ISL_BUF_BYTES_W-7:0], 6'd0};
  assign m_buf_records = buf_data_reg[`ISL_PKCL_RECORDS];
  assign m_buf_first   = buf_data_reg[`ISL_PKCL_FIRST];
  assign m_buf_last    = buf_data_reg[`ISL_PKCL_LAST];
  assign m_buf_flags   = buf_data_reg[`ISL_PKCL_FLAGS];

endmodule
