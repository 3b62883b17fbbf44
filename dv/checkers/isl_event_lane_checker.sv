// =============================================================================
// isl_event_lane_checker.sv : event lane assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_lane.vh"

// =============================================================================
// Source queue
// =============================================================================
module isl_evl_fifo_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               1:0] pop_count,
    input logic                      head_valid,
    input logic                      second_valid,
    input logic                      drop,
    input logic [`ISL_EVL_CNT_W-1:0] count_reg,
    input logic                      head_hold,
    input logic                      second_hold
);

  a_pop_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pop_count <= 2'd2)
  else $error("lane released more than two events of one source");

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_count != 2'd0) |-> head_valid)
  else $error("lane released from an empty queue");

  a_pop_second :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_count == 2'd2) |-> second_valid)
  else $error("lane released two events from a queue holding one");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= `ISL_EVL_DEPTH)
  else $error("lane queue holds more than its depth");

  a_hold_head :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_count != 2'd0) |-> !head_hold)
  else $error("lane released a head that waits for its row");

  a_hold_second :
  assert property (@(posedge clk) disable iff (!rst_n) (pop_count == 2'd2) |-> !second_hold)
  else $error("lane released a second entry that waits for its row");

  // No event is dropped at line rate.
  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !drop)
  else $error("lane queue full, event dropped");

endmodule

bind isl_evl_fifo isl_evl_fifo_checker u_checker (.*);

// =============================================================================
// Ordered output
// =============================================================================
module isl_event_lane_out_checker (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [             `ISL_EVL_SOURCES-1:0] m_ev_valid,
    input logic [`ISL_EVL_SOURCES*`ISL_EV_W-1:0]    m_ev_data,
    input logic                                      m_wm_valid,
    input logic [                   `ISL_EVC_W-1:0] m_wm_data,
    input logic [                  `ISL_PORTS-1:0] s_ev_valid,
    input logic [       `ISL_PORTS*`ISL_EV_W-1:0] s_ev_data,
    input logic                                      s_tin_valid,
    input logic [                     `ISL_EV_W-1:0] s_tin_data,
    input logic [             `ISL_EVL_SOURCES-1:0] drop_pulse,
    input logic [             `ISL_EVL_SOURCES-1:0] late_pulse,
    input logic [                  `ISL_TIME_W-1:0] bound_time,
    input logic [             `ISL_EVL_SOURCES-1:0] m_rel_valid,
    input logic [           2*`ISL_EVL_SOURCES-1:0] held
);

  localparam S = `ISL_EVL_SOURCES;
  localparam EW = `ISL_EV_W;

  logic [`ISL_TIME_W-1:0] wm_last;
  logic                   wm_seen;
  logic [`ISL_TIME_W-1:0] ev_last;
  logic                   ev_seen;
  logic [`ISL_TIME_W-1:0] ev_newest;
  logic                   carry_ok;
  logic                   packed_ok;
  logic                   order_ok;

  always_comb begin
    packed_ok = 1'b1;
    order_ok  = 1'b1;
    for (int s = 1; s < S; s++) begin
      if (m_ev_valid[s] && !m_ev_valid[s-1]) packed_ok = 1'b0;
      if (m_ev_valid[s] && m_ev_data[s*EW+:`ISL_TIME_W] < m_ev_data[(s-1)*EW+:`ISL_TIME_W])
        order_ok = 1'b0;
    end
    ev_newest = ev_last;
    carry_ok  = 1'b1;
    for (int s = 0; s < S; s++) begin
      if (m_ev_valid[s]) begin
        if (ev_seen && m_ev_data[s*EW+:`ISL_TIME_W] < ev_last) carry_ok = 1'b0;
        if (wm_seen && m_ev_data[s*EW+:`ISL_TIME_W] < wm_last) carry_ok = 1'b0;
        ev_newest = m_ev_data[s*EW+:`ISL_TIME_W];
      end
    end
    for (int s = 0; s < S; s++) begin
      if (m_ev_valid[s] && m_wm_valid && m_ev_data[s*EW+:`ISL_TIME_W] < m_wm_data[`ISL_EV_TIME])
        order_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wm_seen <= 1'b0;
      wm_last <= '0;
    end else if (m_wm_valid) begin
      wm_seen <= 1'b1;
      wm_last <= m_wm_data[`ISL_EV_TIME];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_seen <= 1'b0;
      ev_last <= '0;
    end else if (m_ev_valid != '0) begin
      ev_seen <= 1'b1;
      ev_last <= ev_newest;
    end
  end

  a_cycle_order :
  assert property (@(posedge clk) disable iff (!rst_n) carry_ok)
  else $error("lane output earlier than an event of a previous cycle");

  a_slots_packed :
  assert property (@(posedge clk) disable iff (!rst_n) packed_ok)
  else $error("lane output slots not packed from slot 0");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("lane output out of time order within a cycle");

  a_token_monotone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_wm_valid && wm_seen) |-> m_wm_data[`ISL_EV_TIME] >= wm_last)
  else $error("watermark token went backwards");

  // Every release names the slot that the next cycle fills
  a_release_slots :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_ev_valid == $past(m_rel_valid))
  else $error("lane output slots differ from the releases of the cycle before");

  a_token_bit :
  assert property (@(posedge clk) disable iff (!rst_n) m_wm_valid |-> m_wm_data[`ISL_EV_WM])
  else $error("token without its WM bit");

  // =========================================================================
  // Every event leaves once, in its own source's order
  // =========================================================================
  // An output event is matched against the oldest queued event of its source
  // (the port field, or source 4 when a trigger-input bit is set). The lane
  // may raise the time and set the late flag, and changes nothing else.
  typedef struct packed {
    logic [EW-1:0] data;
    logic [2:0]    src;
    logic          late;
    logic [31:0]   arrival;
  } lane_entry_t;

  lane_entry_t         queued[S][$];
  logic [31:0]         cycle;
  lane_entry_t         oldest;
  logic [EW-1:0]       out_word;
  logic [EW-1:0]       in_word;
  logic [2:0]          out_src;

  function automatic logic [EW-1:0] fixed_part(input logic [EW-1:0] word);
    fixed_part = word;
    fixed_part[`ISL_EV_TIME] = '0;
    fixed_part[`ISL_EV_LATE] = 1'b0;
  endfunction

  function automatic logic [2:0] source_of(input logic [EW-1:0] word);
    source_of = (word[`ISL_EV_TIN] != '0) ? 3'd4 : {1'b0, word[`ISL_EV_PORT]};
  endfunction

  // Key order: time, then source
  function automatic logic key_before(input logic [`ISL_TIME_W-1:0] a_time, input logic [2:0] a_src,
                                      input logic [`ISL_TIME_W-1:0] b_time, input logic [2:0] b_src);
    key_before = (a_time < b_time) || (a_time == b_time && a_src < b_src);
  endfunction

  logic [`ISL_TIME_W-1:0] key_last_time;
  logic [2:0]             key_last_src;
  logic                   key_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < S; q++) queued[q].delete();
      key_seen = 1'b0;
    end else begin
      // output side first, as an event leaves two cycles after its arrival at the earliest
      for (int k = 0; k < S; k++) begin
        if (m_ev_valid[k]) begin
          out_word = m_ev_data[k*EW+:EW];
          out_src  = source_of(out_word);
          a_event_queued : assert (queued[out_src].size() != 0)
          else $error("lane presented an event that was not queued, source %0d", out_src);
          if (queued[out_src].size() != 0) begin
            oldest = queued[out_src].pop_front();
            a_event_in_order : assert (fixed_part(oldest.data) == fixed_part(out_word))
            else $error("lane presented source %0d out of its order", out_src);
            a_time_kept : assert (out_word[`ISL_EV_LATE] ||
                                  out_word[`ISL_EV_TIME] == oldest.data[`ISL_EV_TIME])
            else $error("lane changed the time of an event not marked late");
          end
          a_key_order : assert (!key_seen || !key_before(out_word[`ISL_EV_TIME], out_src,
                                                         key_last_time, key_last_src))
          else $error("lane output below the key of an earlier output");
          key_seen      = 1'b1;
          key_last_time = out_word[`ISL_EV_TIME];
          key_last_src  = out_src;
        end
      end
      for (int q = 0; q < `ISL_PORTS; q++) begin
        if (s_ev_valid[q] && !drop_pulse[q]) begin
          in_word = s_ev_data[q*EW+:EW];
          queued[q].push_back('{data: in_word, src: 3'(q), late: late_pulse[q], arrival: cycle});
        end
      end
      if (s_tin_valid && !drop_pulse[S-1]) begin
        in_word = '0;
        in_word[`ISL_EVC_W-1:0] = s_tin_data[`ISL_EVC_W-1:0];
        queued[S-1].push_back('{data: in_word, src: 3'(S - 1), late: late_pulse[S-1], arrival: cycle});
      end
    end
  end

  // =========================================================================
  // Due events leave unless an event ahead of them leaves
  // =========================================================================
  // An on-time event whose time lies at or below the bound of decision cycle
  // k - 2, and that arrived before that cycle, is presented in cycle k, or an
  // event ahead of it (a lower key, or an earlier event of its own source) is
  // presented in cycle k.
  logic [`ISL_TIME_W-1:0] bound_past1;
  logic [`ISL_TIME_W-1:0] bound_past2;
  logic                   due_ok;
  logic                   shown;
  logic                   ahead;
  logic [EW-1:0]          slot_word;

  // A frame end held for its row stops every higher key, which the hold
  // checker covers, so the rule is not applied to a decision cycle with a hold.
  logic                   held_past1;
  logic                   held_past2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 32'd0;
    end else begin
      cycle <= cycle + 32'd1;
    end
    bound_past1 <= bound_time;
    bound_past2 <= bound_past1;
    held_past1  <= |held;
    held_past2  <= held_past1;
  end

  int shown_count[S];

  always_comb begin
    due_ok = 1'b1;
    for (int q = 0; q < S; q++) shown_count[q] = 0;
    for (int k = 0; k < S; k++) begin
      if (m_ev_valid[k]) shown_count[source_of(m_ev_data[k*EW+:EW])]++;
    end
    for (int q = 0; q < S; q++) begin
      for (int e = 0; e < queued[q].size(); e++) begin
        if (!queued[q][e].late && queued[q][e].arrival + 32'd3 <= cycle &&
            bound_past2 >= queued[q][e].data[`ISL_EV_TIME]) begin
          shown = e < shown_count[q];
          ahead = e > 0 && shown_count[q] > 0;
          for (int k = 0; k < S; k++) begin
            slot_word = m_ev_data[k*EW+:EW];
            if (m_ev_valid[k] && source_of(slot_word) != q[2:0] &&
                key_before(slot_word[`ISL_EV_TIME], source_of(slot_word),
                           queued[q][e].data[`ISL_EV_TIME], q[2:0])) begin
              ahead = 1'b1;
            end
          end
          if (!shown && !ahead) due_ok = 1'b0;
        end
      end
    end
  end

  a_due_leaves :
  assert property (@(posedge clk) disable iff (!rst_n || cycle < 32'd6) held_past2 || due_ok)
  else $error("lane held a due event while no event ahead of it left");

endmodule

bind isl_event_lane isl_event_lane_out_checker u_out_checker (.*);

// =============================================================================
// Row hold across sources
// =============================================================================
module isl_event_lane_hold_checker #(
    parameter int C = 2 * `ISL_EVL_SOURCES
) (
    input logic           clk,
    input logic           rst_n,
    input logic [  C-1:0] pop,
    input logic [  C-1:0] held,
    input logic [C*C-1:0] ahead
);

  logic passed_held;

  always_comb begin
    passed_held = 1'b0;
    for (int x = 0; x < C; x++) begin
      for (int y = 0; y < C; y++) begin
        if (pop[x] && held[y] && (y == x || ahead[y*C+x])) passed_held = 1'b1;
      end
    end
  end

  a_hold_order :
  assert property (@(posedge clk) disable iff (!rst_n) !passed_held)
  else $error("lane released an event at or behind a held frame end");

endmodule

bind isl_event_lane isl_event_lane_hold_checker u_hold_checker (.*);
