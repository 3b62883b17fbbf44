// =============================================================================
// lane_order.sv : event lane order, exactly-once and due bound harness
// =============================================================================

`default_nettype none
`include "isl_defs.vh"
`include "isl_event_lane.vh"

module lane_order #(
    parameter COUNT_W   = 4,
    parameter FIXED_LAG = 0,
    parameter [4:0] ACTIVE = 5'b10001
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    core_carry,
    input wire [`ISL_PORTS*`ISL_LATCOMP_W-1:0]    cfg_latcomp,
    input wire [`ISL_EVL_SOURCES-1:0]             in_valid,
    input wire [                             6:0] core_high,
    input wire [                             6:0] core_low,
    input wire [      `ISL_EVL_SOURCES*5-1:0] in_delta
);

  localparam S = `ISL_EVL_SOURCES;
  localparam TW = `ISL_TIME_W;
  localparam EW = `ISL_EV_W;
  localparam CMP_LSB = 85;
  localparam [TW-1:0] PERIOD = 80'h2_8F5C;
  localparam [TW-1:0] LAG = {48'd0, `ISL_EVL_L_EVT};
  localparam [COUNT_W-1:0] COUNT_TOP = {COUNT_W{1'b1}};

  integer s;
  integer j;

  // -------------------------------------------------------------------------
  // Reset in the first two cycles only, and a nominal time base
  // -------------------------------------------------------------------------
  // Every reset reaches the lane through a three-flop synchronizer, so it
  // lasts at least three cycles. The proof takes two, the least that the
  // release bound needs: it is a register without reset that takes a cycle
  // to follow the lag after the lag is reset.
  // Core time starts up to 127 ns below a free multiple of 2^34 units (2^18
  // ns), so the lane's keys wrap within the trace for a small start and the
  // split at bit 40 is crossed for a start at a multiple of 2^40. It
  // advances by 2.56 ns in every cycle, the reset cycle included, in whole
  // 2^-16 ns steps of 0x28F5C or 0x28F5D. With a start free in all its bits
  // the solver did not finish the first cycle of output in ten minutes.
  reg [   1:0] reset_count_reg = 2'd0;
  reg [TW-1:0] core_time_reg;
  reg [TW-1:0] core_prev_reg;
  wire         started = reset_count_reg == 2'd2;

  always @(posedge clk) begin
    if (!started) begin
      reset_count_reg <= reset_count_reg + 2'd1;
    end
    core_prev_reg <= core_time_reg;
    core_time_reg <= core_time_reg + PERIOD + core_carry;
  end

  // An event's time lies within 128 ns either side of the core time of the
  // cycle before its arrival, at a grain of 8 ns, so every case of the late
  // rule is reached (on time, below the bound, and after the core time) and
  // equal times are frequent.
  wire [S*TW-1:0] in_time;

  genvar g;
  generate
    for (g = 0; g < S; g = g + 1) begin : g_time
      assign in_time[g*TW+:TW] = core_prev_reg +
          {{(TW - 24) {in_delta[g*5+4]}}, in_delta[g*5+:5], 19'd0};
    end
  endgenerate

  always @* begin
    assume (rst_n == started);
    if (reset_count_reg == 2'd0) begin
      assume (core_high != 7'd0 && core_time_reg == {{(TW - 41) {1'b0}}, core_high, 34'd0} - {{(TW - 23) {1'b0}}, core_low, 16'd0});
    end
    if (FIXED_LAG) begin
      assume (cfg_latcomp == {(`ISL_PORTS * `ISL_LATCOMP_W) {1'b0}});
    end
  end

  // -------------------------------------------------------------------------
  // Sources: each event carries its source and its index in the source
  // -------------------------------------------------------------------------
  // The index sits in the comparator field, which the lane carries unchanged.
  // Every other field is zero.
  reg  [ COUNT_W-1:0] in_count_reg [0:S-1];
  reg  [`ISL_PORTS*EW-1:0] s_ev_data;
  reg  [          EW-1:0] s_tin_data;
  reg  [          EW-1:0] event_word;

  always @* begin
    s_ev_data  = {(`ISL_PORTS * EW) {1'b0}};
    s_tin_data = {EW{1'b0}};
    for (s = 0; s < S; s = s + 1) begin
      event_word                              = {EW{1'b0}};
      event_word[`ISL_EV_TIME]                = in_time[s*TW+:TW];
      event_word[CMP_LSB+:3]                  = s[2:0];
      event_word[CMP_LSB+3+:COUNT_W]          = in_count_reg[s];
      if (s < `ISL_PORTS) begin
        s_ev_data[s*EW+:EW] = event_word;
      end else begin
        s_tin_data = {{(EW - `ISL_EVC_W) {1'b0}}, event_word[`ISL_EVC_W-1:0]};
      end
    end
  end

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire [           S-1:0] m_ev_valid;
  wire [        S*EW-1:0] m_ev_data;
  wire                    m_wm_valid;
  wire [  `ISL_EVC_W-1:0] m_wm_data;
  wire                    rb_ack;
  wire [`ISL_REG_DATA_W-1:0] rb_rdata;
  wire [  `ISL_CNT_W-1:0] late_count;

  isl_event_lane dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time_reg),
      .cfg_latcomp   (cfg_latcomp),
      .s_ev_valid    (in_valid[`ISL_PORTS-1:0]),
      .s_ev_data     (s_ev_data),
      .s_tin_valid   (in_valid[S-1]),
      .s_tin_data    (s_tin_data),
      .m_ev_valid    (m_ev_valid),
      .m_ev_data     (m_ev_data),
      .m_wm_valid    (m_wm_valid),
      .m_wm_data     (m_wm_data),
      .bld_drop_count({(`ISL_PORTS * `ISL_CNT_W) {1'b0}}),
      .bld_queue_peak({(`ISL_PORTS * `ISL_EVB_QUEUE_CNT_W) {1'b0}}),
      .rb_valid      (1'b0),
      .rb_write      (1'b0),
      .rb_addr       ({`ISL_REG_ADDR_W{1'b0}}),
      .rb_wdata      ({`ISL_REG_DATA_W{1'b0}}),
      .rb_ack        (rb_ack),
      .rb_rdata      (rb_rdata),
      .late_count    (late_count)
  );

  // -------------------------------------------------------------------------
  // Output slots
  // -------------------------------------------------------------------------
  wire [  TW-1:0] slot_time  [0:S-1];
  wire [     2:0] slot_src   [0:S-1];
  wire [COUNT_W-1:0] slot_index[0:S-1];

  generate
    for (g = 0; g < S; g = g + 1) begin : g_slot
      assign slot_time[g]  = m_ev_data[g*EW+:TW];
      assign slot_src[g]   = m_ev_data[g*EW+CMP_LSB+:3];
      assign slot_index[g] = m_ev_data[g*EW+CMP_LSB+3+:COUNT_W];
    end
  endgenerate

  function key_le;
    input [TW-1:0] a_time;
    input [2:0] a_src;
    input [TW-1:0] b_time;
    input [2:0] b_src;
    begin
      key_le = (a_time < b_time) || (a_time == b_time && a_src <= b_src);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Order: keys never decrease, tokens never decrease and never pass an event
  // -------------------------------------------------------------------------
  reg [TW-1:0] last_time_reg;
  reg [   2:0] last_src_reg;
  reg          last_seen_reg;
  reg [TW-1:0] wm_last_reg;
  reg          wm_seen_reg;
  reg [TW-1:0] run_time;
  reg [   2:0] run_src;
  reg          run_seen;
  reg          order_ok;
  reg          packed_ok;
  reg          token_ok;

  always @* begin
    run_time  = last_time_reg;
    run_src   = last_src_reg;
    run_seen  = last_seen_reg;
    order_ok  = 1'b1;
    packed_ok = 1'b1;
    token_ok  = 1'b1;
    for (j = 0; j < S; j = j + 1) begin
      if (m_ev_valid[j]) begin
        if (run_seen && !key_le(run_time, run_src, slot_time[j], slot_src[j])) begin
          order_ok = 1'b0;
        end
        if (m_wm_valid && slot_time[j] < m_wm_data[`ISL_EV_TIME]) begin
          token_ok = 1'b0;
        end
        if (wm_seen_reg && slot_time[j] < wm_last_reg) begin
          token_ok = 1'b0;
        end
        run_time = slot_time[j];
        run_src  = slot_src[j];
        run_seen = 1'b1;
      end
    end
    for (j = 1; j < S; j = j + 1) begin
      if (m_ev_valid[j] && !m_ev_valid[j-1]) begin
        packed_ok = 1'b0;
      end
    end
    if (m_wm_valid && wm_seen_reg && m_wm_data[`ISL_EV_TIME] < wm_last_reg) begin
      token_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_seen_reg <= 1'b0;
      wm_seen_reg   <= 1'b0;
    end else begin
      last_time_reg <= run_time;
      last_src_reg  <= run_src;
      last_seen_reg <= run_seen;
      if (m_wm_valid) begin
        wm_seen_reg <= 1'b1;
        wm_last_reg <= m_wm_data[`ISL_EV_TIME];
      end
    end
  end

  always @* begin
    if (rst_n) begin
      a_key_order : assert (order_ok);
      a_slots_packed : assert (packed_ok);
      a_token_below : assert (token_ok);
    end
  end

  // -------------------------------------------------------------------------
  // Exactly once: every source's events leave in its own order, none twice
  // -------------------------------------------------------------------------
  reg [COUNT_W-1:0] out_count_reg[0:S-1];
  reg [COUNT_W-1:0] out_next     [0:S-1];
  reg               once_ok;
  reg               source_ok;

  always @* begin
    once_ok   = 1'b1;
    source_ok = 1'b1;
    for (s = 0; s < S; s = s + 1) begin
      out_next[s] = out_count_reg[s];
    end
    for (j = 0; j < S; j = j + 1) begin
      if (m_ev_valid[j]) begin
        if (slot_src[j] >= S) begin
          source_ok = 1'b0;
        end
        for (s = 0; s < S; s = s + 1) begin
          if (slot_src[j] == s) begin
            if (slot_index[j] != out_next[s] || out_next[s] >= in_count_reg[s]) begin
              once_ok = 1'b0;
            end
            out_next[s] = out_next[s] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < S; s = s + 1) begin
      if (!rst_n) begin
        in_count_reg[s]  <= {COUNT_W{1'b0}};
        out_count_reg[s] <= {COUNT_W{1'b0}};
      end else begin
        out_count_reg[s] <= out_next[s];
        if (in_valid[s]) begin
          in_count_reg[s] <= in_count_reg[s] + 1'b1;
        end
      end
    end
  end

  always @* begin
    for (s = 0; s < S; s = s + 1) begin
      assume (!(in_valid[s] && in_count_reg[s] == COUNT_TOP));
    end
    if (!rst_n) begin
      assume (in_valid == {S{1'b0}});
    end
    // Only the sources in ACTIVE deliver, which keeps the proof to minutes.
    assume ((in_valid & ~ACTIVE) == {S{1'b0}});
    if (rst_n) begin
    end
  end

  // -------------------------------------------------------------------------
  // Due bound, with the lag fixed at L_evt
  // -------------------------------------------------------------------------
  // Every event arrives on time (B < t <= T) and no source goes back in
  // time. The tagged event becomes due in the first cycle c whose core time
  // is at or after t + L_evt. From cycle c + 3 on, every cycle until it is
  // presented must present an event ahead of it: a lower key, or an earlier
  // event of its own source.
  reg  [      2:0] tag_src;
  reg  [COUNT_W-1:0] tag_index;
  reg  [   TW-1:0] tag_time_reg;
  reg              tag_in_reg;
  reg              tag_out_reg;
  reg  [      1:0] tag_age_reg;
  reg  [   TW-1:0] src_last_reg[0:S-1];
  reg              src_seen_reg[0:S-1];
  reg              tag_now;
  reg              ahead_now;
  reg  [   TW-1:0] tag_in_time;
  wire             tag_due = tag_in_reg && core_time_reg >= tag_time_reg + LAG;

  always @(posedge clk) begin
    tag_src   <= tag_src;
    tag_index <= tag_index;
  end

  always @* begin
    tag_now     = 1'b0;
    ahead_now   = 1'b0;
    tag_in_time = {TW{1'b0}};
    for (s = 0; s < S; s = s + 1) begin
      if (tag_src == s) begin
        tag_in_time = in_time[s*TW+:TW];
      end
    end
    for (j = 0; j < S; j = j + 1) begin
      if (m_ev_valid[j] && slot_src[j] == tag_src && slot_index[j] == tag_index) begin
        tag_now = 1'b1;
      end
      if (m_ev_valid[j] && (slot_src[j] == tag_src ? slot_index[j] < tag_index :
                            !key_le(tag_time_reg, tag_src, slot_time[j], slot_src[j]))) begin
        ahead_now = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < S; s = s + 1) begin
      if (!rst_n) begin
        src_seen_reg[s] <= 1'b0;
      end else if (in_valid[s]) begin
        src_seen_reg[s] <= 1'b1;
        src_last_reg[s] <= in_time[s*TW+:TW];
      end
    end
    if (!rst_n) begin
      tag_in_reg  <= 1'b0;
      tag_out_reg <= 1'b0;
      tag_age_reg <= 2'd0;
    end else begin
      if (tag_src < S && in_valid[tag_src] && in_count_reg[tag_src] == tag_index) begin
        tag_in_reg   <= 1'b1;
        tag_time_reg <= tag_in_time;
      end
      if (tag_now) begin
        tag_out_reg <= 1'b1;
      end
      if (tag_due && tag_age_reg != 2'd3) begin
        tag_age_reg <= tag_age_reg + 2'd1;
      end
    end
  end

  // The lane releases nothing in its first three cycles after reset, so an
  // event due then waits for the warm-up. The tagged event arrives two or
  // more cycles after the reset ends, and its first decision cycle then
  // lies after the warm-up.
  reg [1:0] warm_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      warm_count_reg <= 2'd0;
    end else if (warm_count_reg != 2'd3) begin
      warm_count_reg <= warm_count_reg + 2'd1;
    end
  end

  generate
    if (FIXED_LAG) begin : g_due
      always @* begin
        if (tag_src < S && in_valid[tag_src] && in_count_reg[tag_src] == tag_index) begin
          assume (warm_count_reg >= 2'd2);
        end
        for (s = 0; s < S; s = s + 1) begin
          if (in_valid[s] && rst_n) begin
            assume (in_time[s*TW+:TW] <= core_prev_reg);
            assume (in_time[s*TW+:TW] + LAG > core_prev_reg);
            if (src_seen_reg[s]) begin
              assume (in_time[s*TW+:TW] >= src_last_reg[s]);
            end
          end
        end
        if (rst_n && tag_due && tag_age_reg == 2'd3 && !tag_out_reg && !tag_now) begin
          a_due_progress : assert (ahead_now);
        end
        if (rst_n) begin
          c_due_wait : cover (tag_now && tag_age_reg == 2'd3 && tag_index == 1);
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Reach
  // -------------------------------------------------------------------------
  always @* begin
    if (rst_n) begin
      c_four : cover (m_ev_valid[3]);
    end
  end

  generate
    if (!FIXED_LAG) begin : g_late
      always @* begin
        if (rst_n) begin
          c_late : cover (m_ev_valid[1] && m_ev_data[EW+`ISL_EV_LATE]);
        end
      end
    end
  endgenerate

endmodule
