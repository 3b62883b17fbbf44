// =============================================================================
// isl_record_builder_checker.sv : assertions for the record builder
// =============================================================================

`include "isl_defs.vh"

module isl_record_builder_checker #(
    parameter POOL = 8
) (
    input wire            clk,
    input wire            rst_n,
    input wire            s_rx_valid,
    input wire            s_rx_ready,
    input wire            m_desc_valid,
    input wire            m_desc_ready,
    input wire [    79:0] m_desc_time,
    input wire [    11:0] m_desc_addr,
    input wire [    10:0] m_desc_len,
    input wire            wm_busy,
    input wire [    79:0] wm_time,
    input wire            s_rd_valid,
    input wire            s_rd_ready,
    input wire            m_rd_valid,
    input wire            s_rel_valid,
    input wire [    10:0] s_rel_len,
    input wire            is_start,
    input wire            is_line,
    input wire [    79:0] in_time,
    input wire            front_item,
    input wire [    79:0] front_time,
    input wire [    79:0] last_time_reg,
    input wire            front_replace,
    input wire            is_data,
    input wire            data_last,
    input wire            ph_valid,
    input wire            pg_valid,
    input wire            pt_valid,
    input wire            open_reg,
    input wire            p2_valid_reg,
    input wire [     2:0] dq_count_reg,
    input wire [     1:0] dq_read_reg,
    input wire [POOL-1:0] wait_mask,
    input wire [    12:0] head_ptr_reg,
    input wire [    12:0] tail_ptr_reg,
    input wire            begin_valid,
    input wire            tail_valid_reg,
    input wire            word_alloc,
    input wire [POOL-1:0] free_mask,
    input wire [POOL-1:0] pend_reg,
    input wire [POOL-1:0] written
);

  localparam DQ_DEPTH = 4;
  localparam BUF_WORDS = 4096;

  logic [79:0] last_desc_time;
  logic        last_desc_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_desc_valid <= 1'b0;
    end else if (m_desc_valid && m_desc_ready) begin
      last_desc_time  <= m_desc_time;
      last_desc_valid <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Receive entries
  // -------------------------------------------------------------------------
  a_rx_ready :
  assert property (@(posedge clk) rst_n |-> s_rx_ready)
  else $error("s_rx_ready low outside reset");

  a_rx_not_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_rx_ready)
  else $error("s_rx_ready high in reset");

  a_start_between :
  assert property (@(posedge clk) disable iff (!rst_n) is_start || is_line |-> !open_reg)
  else $error("START or LINE entry inside an mPacket");

  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n)
        front_item |-> front_time >= last_time_reg)
  else $error("item time %h below the previous item's %h", front_time, last_time_reg);

  a_item_time_known :
  assert property (@(posedge clk) disable iff (!rst_n) front_item |-> !$isunknown(
      {front_replace, front_time}
  ))
  else $error("item time unknown");

  // Items reach the record logic in the order and with the times they left the checks
  logic [79:0] last_back_time;
  logic        last_back_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_back_valid <= 1'b0;
    end else if (is_start || is_line) begin
      last_back_time  <= in_time;
      last_back_valid <= 1'b1;
    end
  end

  a_back_order :
  assert property (@(posedge clk) disable iff (!rst_n)
        (is_start || is_line) && last_back_valid |-> in_time >= last_back_time)
  else $error("item time %h below the previous item's %h at the record logic", in_time,
               last_back_time);

  // -------------------------------------------------------------------------
  // Analysis results
  // -------------------------------------------------------------------------
  // Each result belongs to the END that the record logic handles when the
  // parser result is due, so a result pulse anywhere else would be lost.
  localparam GATE_WAIT = `ISL_ANL_LAT - `ISL_GATE_LAT;
  localparam PT_WAIT = `ISL_ANL_LAT - `ISL_PT_LAT;

  wire is_end = is_data && data_last;

  a_ph_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) ph_valid |-> is_end)
  else $error("parser result without an END at the join");

  // Word 3 of a complete record is built from this pulse only, so every END
  // must meet one
  a_end_has_ph :
  assert property (@(posedge clk) disable iff (!rst_n) is_end |-> ph_valid)
  else $error("END at the join without a parser result");

  a_pg_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
        pg_valid |-> ##GATE_WAIT is_end || !rst_n)
  else $error("gate result without an END at the join");

  a_pt_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
        pt_valid |-> ##PT_WAIT is_end || !rst_n)
  else $error("tracker result without an END at the join");

  // -------------------------------------------------------------------------
  // Descriptors and watermark
  // -------------------------------------------------------------------------
  a_desc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_desc_valid, wm_busy}))
  else $error("descriptor valid or watermark busy unknown");

  a_desc_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> !$isunknown(
      {m_desc_time, m_desc_addr, m_desc_len}
  ))
  else $error("descriptor fields unknown");

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_desc_valid && !m_desc_ready |=> m_desc_valid && $stable(
      {m_desc_time, m_desc_addr, m_desc_len}
  ))
  else $error("descriptor changed before it was taken");

  a_desc_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> m_desc_len >= 11'd4)
  else $error("descriptor length out of range");

  a_desc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_desc_valid && last_desc_valid |-> m_desc_time >= last_desc_time)
  else $error("descriptor times decrease");

  a_wm_known :
  assert property (@(posedge clk) disable iff (!rst_n) wm_busy |-> !$isunknown(wm_time))
  else $error("watermark time unknown");

  a_wm_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_desc_valid |-> wm_busy && wm_time <= m_desc_time)
  else $error("watermark above a waiting descriptor");

  a_dq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
        p2_valid_reg |-> dq_count_reg < DQ_DEPTH || (m_desc_valid && m_desc_ready))
  else $error("descriptor queue overflow");

  a_dq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> dq_count_reg != 3'd0)
  else $error("descriptor from an empty queue");

  // -------------------------------------------------------------------------
  // Record buffer space
  // -------------------------------------------------------------------------
  a_space :
  assert property (@(posedge clk) disable iff (!rst_n)
        13'(head_ptr_reg - tail_ptr_reg) <= 13'(BUF_WORDS))
  else $error("record buffer holds more than its size");

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
        s_rel_valid |-> {2'd0, s_rel_len} <= 13'(head_ptr_reg - tail_ptr_reg))
  else $error("release beyond the written records");

  // -------------------------------------------------------------------------
  // Line pool
  // -------------------------------------------------------------------------
  a_pool_begin :
  assert property (@(posedge clk) disable iff (!rst_n) begin_valid |-> $countones(
      free_mask
  ) >= (tail_valid_reg ? 1 : 2))
  else $error("no free line register for a record start");

  a_pool_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_alloc |-> free_mask != '0)
  else $error("no free line register for a data line");

  a_written_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (written & ~pend_reg) == '0)
  else $error("line written without a pending flag");

  // Once a second descriptor waits, the oldest one's lines are written
  // ahead of packer reads, one a cycle. The run counts the cycles in a row
  // that one head has waited so.
  logic [$clog2(POOL)+1:0] wait_run;
  logic [             1:0] wait_head;

  always @(posedge clk) begin
    wait_head <= dq_read_reg;
    if (!rst_n || wait_mask == '0) begin
      wait_run <= '0;
    end else if (wait_run != '0 && dq_read_reg == wait_head) begin
      wait_run <= wait_run + 1'b1;
    end else begin
      wait_run <= 1;
    end
  end

  a_wait_written :
  assert property (@(posedge clk) disable iff (!rst_n) wait_run <= POOL)
  else $error("oldest descriptor still waits for its lines after %0d cycles", POOL);

  // -------------------------------------------------------------------------
  // Read port
  // -------------------------------------------------------------------------
  a_read_return :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_valid |-> $past(
      s_rd_valid && s_rd_ready
  ))
  else $error("read data without a request");

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_rd_ready, m_rd_valid}))
  else $error("read handshake unknown");

endmodule

bind isl_record_builder isl_record_builder_checker #(
    .POOL(POOL)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_rx_valid    (s_rx_valid),
    .s_rx_ready    (s_rx_ready),
    .m_desc_valid  (m_desc_valid),
    .m_desc_ready  (m_desc_ready),
    .m_desc_time   (m_desc_time),
    .m_desc_addr   (m_desc_addr),
    .m_desc_len    (m_desc_len),
    .wm_busy       (wm_busy),
    .wm_time       (wm_time),
    .s_rd_valid    (s_rd_valid),
    .s_rd_ready    (s_rd_ready),
    .m_rd_valid    (m_rd_valid),
    .s_rel_valid   (s_rel_valid),
    .s_rel_len     (s_rel_len),
    .is_start      (is_start),
    .is_line       (is_line),
    .in_time       (in_time),
    .front_item    (u_delay.in_item),
    .front_time    (u_delay.in_time),
    .last_time_reg (u_delay.u_time.last_time_reg),
    .front_replace (u_delay.replace),
    .is_data       (is_data),
    .data_last     (in_ctrl[`ISL_RXD_LAST]),
    .ph_valid      (ph_valid),
    .pg_valid      (pg_valid),
    .pt_valid      (pt_valid),
    .open_reg      (open_reg),
    .p2_valid_reg  (p2_valid_reg),
    .dq_count_reg  (u_space.dq_count_reg),
    .dq_read_reg   (u_space.dq_read_reg),
    .wait_mask     (u_space.wait_mask),
    .head_ptr_reg  (head_ptr_reg),
    .tail_ptr_reg  (u_space.tail_ptr_reg),
    .begin_valid   (u_buffer.begin_valid),
    .tail_valid_reg(u_buffer.tail_valid_reg),
    .word_alloc    (u_buffer.word_alloc),
    .free_mask     (u_buffer.free_mask),
    .pend_reg      (u_buffer.pend_reg),
    .written       (u_buffer.write_onehot)
);

// -----------------------------------------------------------------------------
// Line pool of the record buffer
// -----------------------------------------------------------------------------
module isl_record_buffer_checker #(
    parameter POOL = 8
) (
    input wire            clk,
    input wire            rst_n,
    input wire [POOL-1:0] pend_reg,
    input wire [     8:0] line_addr_reg[POOL]
);

  // Two pending registers for one line would let an older write land last
  for (genvar i = 0; i < POOL; i++) begin : g_first
    for (genvar j = i + 1; j < POOL; j++) begin : g_second
      a_one_pending_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          pend_reg[i] && pend_reg[j] |-> line_addr_reg[i] != line_addr_reg[j])
      else $error("line %0d pending in two registers", line_addr_reg[i]);
    end
  end

endmodule

bind isl_record_buffer isl_record_buffer_checker #(
    .POOL(POOL)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .pend_reg     (pend_reg),
    .line_addr_reg(line_addr_reg)
);

// -----------------------------------------------------------------------------
// Time left code of the record join
// -----------------------------------------------------------------------------
module isl_record_join_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        pg_valid,
    input wire [31:0] left_ns,
    input wire [ 5:0] left_code
);

  function automatic longint unsigned code_value(input logic [6:0] code);
    longint unsigned exponent = code[5:2];
    longint unsigned mantissa = code[1:0];
    if (code > 7'd63) return 64'hFFFF_FFFF_FFFF;
    if (exponent == 0) return mantissa * 8;
    return (4 + mantissa) << (exponent + 2);
  endfunction

  // Rounded down: the code's value fits under the time left and the next
  // code's value does not, except at the saturating top code
  a_left_rounded_down :
  assert property (@(posedge clk) disable iff (!rst_n)
        pg_valid |-> code_value({1'b0, left_code}) <= longint'(left_ns) &&
        code_value({1'b0, left_code} + 7'd1) > longint'(left_ns))
  else $error("time left %0d ns coded as %0d", $sampled(left_ns), $sampled(left_code));

endmodule

bind isl_record_join isl_record_join_checker u_left_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .pg_valid (pg_valid),
    .left_ns  (left_ns),
    .left_code(left_code)
);
