// =============================================================================
// isl_event_merger_checker.sv : record lane assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_merger.vh"

// =============================================================================
// Record lane
// =============================================================================
module isl_event_merger_checker #(
    parameter logic [47:0] D_REC_NS = `ISL_EM_D_REC_NS,
    parameter logic [47:0] LAG_NS   = `ISL_EM_LAG_NS
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                `ISL_PORTS-1:0] s_desc_valid,
    input logic [                `ISL_PORTS-1:0] s_desc_ready,
    input logic [    `ISL_PORTS*`ISL_TIME_W-1:0] s_desc_time,
    input logic [`ISL_PORTS*`ISL_RB_WORD_AW-1:0] s_desc_addr,
    input logic [ `ISL_PORTS*`ISL_REC_LEN_W-1:0] s_desc_len,
    input logic                                  step_pending,
    input logic                                  m_item_valid,
    input logic                                  m_item_ready,
    input logic [               `ISL_ITEM_W-1:0] m_item_kind,
    input logic [               `ISL_PORT_W-1:0] m_item_port,
    input logic [               `ISL_TIME_W-1:0] m_item_time,
    input logic [           `ISL_RB_WORD_AW-1:0] m_item_addr,
    input logic [            `ISL_REC_LEN_W-1:0] m_item_len,
    input logic                                  m_item_late,
    input logic [                `ISL_CNT_W-1:0] late_count,
    input logic [                  `ISL_PORTS:0] go,
    input logic [               `ISL_TIME_W-1:0] core_time,
    input logic [ `ISL_PORTS*`ISL_LATCOMP_W-1:0] cfg_latcomp,
    input logic                                  warm,
    input logic [               `ISL_TIME_W-1:0] rt_reg,
    input logic                                  rt_neg_reg,
    input logic [    `ISL_PORTS*`ISL_TIME_W-1:0] idle_bound,
    input logic                                  notice_go,
    input logic [               `ISL_TIME_W-1:0] notice_time
);

  localparam P = `ISL_PORTS;
  localparam TW = `ISL_TIME_W;
  localparam AW = `ISL_RB_WORD_AW;
  localparam LW = `ISL_REC_LEN_W;
  localparam CW = `ISL_LATCOMP_W;
  localparam logic [TW-1:0] D_REC = {16'd0, D_REC_NS, 16'd0};
  localparam logic [TW-1:0] LAG = {16'd0, LAG_NS, 16'd0};

  logic          item_take;
  logic [TW-1:0] prev_time;
  logic          prev_seen;
  logic          step_again_ok;

  assign item_take = m_item_valid & m_item_ready;

  // -------------------------------------------------------------------------
  // Passed notices
  // -------------------------------------------------------------------------
  // A notice that the lane passes takes the last key in release order, so
  // it counts only after the items released before it, which may still be
  // in the output queue.
  typedef struct {
    logic [TW-1:0] t;
    int            left;
  } mark_t;

  mark_t         marks            [$];
  int            in_queue;
  logic          mark_due;
  logic [TW-1:0] mark_time;
  logic [TW-1:0] before_time;
  logic          before_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marks.delete();
      in_queue  <= 0;
      mark_due  <= 1'b0;
      mark_time <= '0;
    end else begin
      in_queue <= in_queue + int'(|go) - int'(item_take);
      while (marks.size() != 0 && marks[0].left == 0) void'(marks.pop_front());
      if (item_take) foreach (marks[m]) marks[m].left--;
      if (notice_go) marks.push_back('{notice_time, in_queue - int'(item_take)});
      mark_due <= 1'b0;
      foreach (marks[m]) begin
        if (marks[m].left == 0) begin
          mark_due  <= 1'b1;
          mark_time <= marks[m].t;
        end
      end
    end
  end

  assign before_time = mark_due ? mark_time : prev_time;
  assign before_seen = mark_due | prev_seen;

  // -------------------------------------------------------------------------
  // Reference state
  // -------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_seen     <= 1'b0;
      prev_time     <= '0;
      step_again_ok <= 1'b1;
    end else begin
      if (item_take) begin
        prev_seen <= 1'b1;
        prev_time <= m_item_time;
      end else if (mark_due) begin
        prev_seen <= 1'b1;
        prev_time <= mark_time;
      end
      if (!step_pending) begin
        step_again_ok <= 1'b1;
      end else if (item_take && m_item_kind == `ISL_ITEM_STEP) begin
        step_again_ok <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Item handshake
  // -------------------------------------------------------------------------
  a_item_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_item_valid));

  a_item_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_item_valid |-> !$isunknown(
      {m_item_kind, m_item_port, m_item_time, m_item_addr, m_item_len, m_item_late}
  ));

  a_item_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_item_valid && !m_item_ready |=>
        m_item_valid && $stable(
      {m_item_kind, m_item_port, m_item_time, m_item_addr, m_item_len, m_item_late}
  ));

  a_item_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_item_valid);

  // -------------------------------------------------------------------------
  // Descriptor handshake
  // -------------------------------------------------------------------------
  a_desc_ready_known :
  assert property (@(posedge clk) !$isunknown(s_desc_ready));

  a_desc_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_desc_ready == '0);

  for (genvar p = 0; p < P; p++) begin : g_port
    a_desc_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
            rst_n && s_desc_valid[p] && !s_desc_ready[p] |=> s_desc_valid[p] &&
            $stable(
        {s_desc_time[p*TW+:TW], s_desc_addr[p*AW+:AW], s_desc_len[p*LW+:LW]}
    ));
  end

  // -------------------------------------------------------------------------
  // Lane invariants
  // -------------------------------------------------------------------------
  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(go));

  a_time_order :
  assert property (@(posedge clk) disable iff (!rst_n) item_take && before_seen |->
        m_item_time >= before_time);

  a_late_raised :
  assert property (@(posedge clk) disable iff (!rst_n) item_take && m_item_late && before_seen |->
        m_item_time == before_time);

  a_step_once :
  assert property (@(posedge clk) disable iff (!rst_n) item_take &&
        m_item_kind == `ISL_ITEM_STEP |-> step_again_ok);

  // -------------------------------------------------------------------------
  // Delayed core time, three cycles behind at the compare stage
  // -------------------------------------------------------------------------
  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) warm && !rt_neg_reg |->
        rt_reg + D_REC == $past(
      core_time, 3
  ));

  a_release_negative :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> rt_neg_reg == ($past(
      core_time, 3
  ) < D_REC));

  for (genvar p = 0; p < P; p++) begin : g_idle
    a_idle_bound :
    assert property (@(posedge clk) disable iff (!rst_n) warm |-> idle_bound[p*TW+:TW] == (($past(
        core_time, 3
    ) > {48'd0, $past(
        cfg_latcomp[p*CW+:CW], 3
    )} + LAG) ? $past(
        core_time, 3
    ) - ({48'd0, $past(
        cfg_latcomp[p*CW+:CW], 3
    )} + LAG) : '0));
  end

  // -------------------------------------------------------------------------
  // Key order and exactly once, as the formal harness states them
  // -------------------------------------------------------------------------
  // The last key is that of the last item taken that was not late. Each
  // port's accepted descriptors leave in their own order, each exactly once.
  typedef struct packed {
    logic [TW-1:0] time_value;
    logic [AW-1:0] addr;
    logic [LW-1:0] len;
  } desc_t;

  desc_t        accepted     [P][$];
  logic [ 2:0]  item_rank;
  logic [TW-1:0] last_key_time;
  logic [ 2:0]  last_key_rank;
  logic [TW-1:0] key_time;
  logic [ 2:0]  key_rank;
  logic         head_match;
  logic         head_present;
  int           steps_in;
  int           steps_out;
  logic         step_seen;

  assign item_rank = (m_item_kind == `ISL_ITEM_STEP) ? 3'd0 : {1'b0, m_item_port} + 3'd1;
  assign key_time  = mark_due ? mark_time : last_key_time;
  assign key_rank  = mark_due ? 3'd0 : last_key_rank;

  always_comb begin
    head_present = 1'b0;
    head_match   = 1'b0;
    if (m_item_kind == `ISL_ITEM_RECORD && accepted[m_item_port].size() != 0) begin
      head_present = 1'b1;
      head_match = accepted[m_item_port][0].addr == m_item_addr &&
          accepted[m_item_port][0].len == m_item_len &&
          (m_item_late || accepted[m_item_port][0].time_value == m_item_time);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < P; q++) accepted[q].delete();
      last_key_time <= '0;
      last_key_rank <= '0;
      steps_in      <= 0;
      steps_out     <= 0;
      step_seen     <= 1'b0;
    end else begin
      for (int q = 0; q < P; q++) begin
        if (s_desc_valid[q] && s_desc_ready[q]) begin
          accepted[q].push_back('{s_desc_time[q*TW+:TW], s_desc_addr[q*AW+:AW], s_desc_len[q*LW+:LW]});
        end
      end
      if (item_take && m_item_kind == `ISL_ITEM_RECORD && head_present) begin
        void'(accepted[m_item_port].pop_front());
      end
      if (item_take && !m_item_late) begin
        last_key_time <= m_item_time;
        last_key_rank <= item_rank;
      end else if (mark_due) begin
        last_key_time <= mark_time;
        last_key_rank <= 3'd0;
      end
      step_seen <= step_pending;
      if (step_pending && !step_seen) steps_in <= steps_in + 1;
      if (item_take && m_item_kind == `ISL_ITEM_STEP) steps_out <= steps_out + 1;
    end
  end

  a_key_forward :
  assert property (@(posedge clk) disable iff (!rst_n) item_take && !m_item_late |->
        m_item_time > key_time || (m_item_time == key_time && item_rank >= key_rank));

  a_late_at_last_key :
  assert property (@(posedge clk) disable iff (!rst_n) item_take && m_item_late |->
        m_item_time == key_time);

  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n)
        item_take && m_item_kind == `ISL_ITEM_RECORD |-> head_present && head_match);

  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) item_take |->
        m_item_kind == `ISL_ITEM_RECORD || m_item_kind == `ISL_ITEM_STEP);

  a_steps_not_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
        item_take && m_item_kind == `ISL_ITEM_STEP |-> steps_out < steps_in);

  a_late_count_step :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> late_count == $past(
      late_count
  ) || late_count == $past(
      late_count
  ) + 1);

endmodule

// =============================================================================
// Descriptor queue
// =============================================================================
module isl_desc_fifo_checker #(
    parameter DEPTH = 1024,
    parameter CNT_W = 11
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_ready,
    input logic             m_valid,
    input logic             m_ready,
    input logic [CNT_W-1:0] ram_count_reg,
    input logic             ram_write,
    input logic             ram_read,
    input logic             inflight_reg,
    input logic             push,
    input logic             pop,
    input logic             head_valid_reg,
    input logic             spare_valid_reg
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count_reg <= DEPTH);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_count_reg < DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count_reg != '0);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_ready |-> m_valid);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |->
        !(head_valid_reg && spare_valid_reg && !pop));

  a_no_hidden_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
        (ram_count_reg != '0) || inflight_reg |-> head_valid_reg);

  a_spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_reg |-> head_valid_reg);

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_ready);

endmodule

bind isl_event_merger isl_event_merger_checker #(
    .D_REC_NS(D_REC_NS),
    .LAG_NS  (LAG_NS)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_desc_valid(s_desc_valid),
    .s_desc_ready(s_desc_ready),
    .s_desc_time (s_desc_time),
    .s_desc_addr (s_desc_addr),
    .s_desc_len  (s_desc_len),
    .step_pending(step_pending),
    .m_item_valid(m_item_valid),
    .m_item_ready(m_item_ready),
    .m_item_kind (m_item_kind),
    .m_item_port (m_item_port),
    .m_item_time (m_item_time),
    .m_item_addr (m_item_addr),
    .m_item_len  (m_item_len),
    .m_item_late (m_item_late),
    .late_count  (late_count),
    .go          (go),
    .core_time   (core_time),
    .cfg_latcomp (cfg_latcomp),
    .warm        (warm_reg[WARM_W-1]),
    .rt_reg      (rt_reg),
    .rt_neg_reg  (rt_neg_reg),
    .idle_bound  ({g_port[3].idle_reg, g_port[2].idle_reg, g_port[1].idle_reg, g_port[0].idle_reg}),
    .notice_go   (notice_go),
    .notice_time (notice_time_reg)
);

bind isl_desc_fifo isl_desc_fifo_checker #(
    .DEPTH(DEPTH),
    .CNT_W(ADDR_W + 1)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_ready        (s_ready),
    .m_valid        (m_valid),
    .m_ready        (m_ready),
    .ram_count_reg  (ram_count_reg),
    .ram_write      (ram_write),
    .ram_read       (ram_read),
    .inflight_reg   (inflight_reg),
    .push           (push),
    .pop            (pop),
    .head_valid_reg (head_valid_reg),
    .spare_valid_reg(spare_valid_reg)
);
