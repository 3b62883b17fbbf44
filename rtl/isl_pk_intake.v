// =============================================================================
// isl_pk_intake.v : packer intake, linear time and trigger markers
// =============================================================================

`include "isl_defs.vh"
`include "isl_capture_packer.vh"

module isl_pk_intake (
    input  wire                       clk,
    input  wire                       rst_n,
    // configuration
    input  wire                       cfg_capture_en,
    input  wire [                1:0] cfg_mode,
    input  wire [               31:0] cfg_post_count,
    // record lane
    input  wire                       s_item_valid,
    output wire                       s_item_ready,
    input  wire [    `ISL_ITEM_W-1:0] s_item_kind,
    input  wire [    `ISL_PORT_W-1:0] s_item_port,
    input  wire [    `ISL_TIME_W-1:0] s_item_time,
    input  wire [`ISL_RB_WORD_AW-1:0] s_item_addr,
    input  wire [ `ISL_REC_LEN_W-1:0] s_item_len,
    input  wire                       s_item_late,
    // time steps
    input  wire [   `ISL_EPOCH_W-1:0] step_epoch,
    input  wire [    `ISL_TIME_W-1:0] step_offset,
    output wire                       step_ack,
    // trigger notices
    input  wire                       s_trig_valid,
    input  wire [                1:0] s_trig_seq,
    input  wire [    `ISL_TIME_W-1:0] s_trig_event_time,
    input  wire [    `ISL_TIME_W-1:0] s_trig_fire_time,
    input  wire                       s_trig_late,
    input  wire                       s_trig_stop,
    // queue head against the record lane
    output wire                       notice_valid,
    output wire [    `ISL_TIME_W-1:0] notice_time,
    input  wire                       notice_passed,
    // items in linear time
    output wire                       m_item_valid,
    input  wire                       m_item_ready,
    output wire [    `ISL_ITEM_W-1:0] m_item_kind,
    output wire [    `ISL_PORT_W-1:0] m_item_port,
    output wire [`ISL_RB_WORD_AW-1:0] m_item_addr,
    output wire [ `ISL_REC_LEN_W-1:0] m_item_len,
    output wire                       m_item_late,
    output wire [                1:0] m_item_flags,
    output wire [   `ISL_EPOCH_W-1:0] m_item_epoch,
    output wire [    `ISL_TIME_W-1:0] m_item_linear,
    output wire [    `ISL_TIME_W-1:0] m_item_aux,
    output wire [   `ISL_EPOCH_W-1:0] m_item_aux_epoch,
    output wire [               31:0] m_item_delay,
    output wire [      `ISL_NS_W-1:0] m_item_delta,
    // status
    output wire [   `ISL_EPOCH_W-1:0] epoch,
    output wire [               31:0] stop_count,
    output wire                       trig_lost
);

  // =========================================================================
  // Widths
  // =========================================================================
  localparam TW = `ISL_TIME_W;
  localparam HW = TW / 2;
  localparam NSW = `ISL_NS_W;
  localparam FW = `ISL_FRAC_W;
  localparam EW = `ISL_EPOCH_W;
  localparam LENW = `ISL_REC_LEN_W;
  localparam AW = `ISL_RB_WORD_AW;

  localparam [LENW-1:0] MARKER_WORDS = `ISL_PK_MARKER_WORDS;

  // =========================================================================
  // Trigger notices
  // =========================================================================
  localparam NQ = `ISL_PK_TRIG_DEPTH;
  localparam NQAW = `ISL_PK_TRIG_DEPTH_AW;
  localparam NTW = 2 + TW + TW + 2;

  reg [NTW-1:0] trig_mem[0:NQ-1];
  reg [NQAW:0] trig_wr_reg;
  reg [NQAW:0] trig_rd_reg;
  reg trig_lost_reg;
  wire            trig_full = (trig_wr_reg[NQAW] != trig_rd_reg[NQAW])
                              && (trig_wr_reg[NQAW-1:0] == trig_rd_reg[NQAW-1:0]);
  wire trig_any = (trig_wr_reg != trig_rd_reg);
  wire [NTW-1:0] trig_head = trig_mem[trig_rd_reg[NQAW-1:0]];
  wire [1:0] th_seq = trig_head[NTW-1-:2];
  wire [TW-1:0] th_time = trig_head[2*TW+1:TW+2];
  wire [TW-1:0] th_fire = trig_head[TW+1:2];
  wire th_late = trig_head[1];
  wire th_stop = trig_head[0];
  wire trig_push = s_trig_valid && !trig_full;
  wire trig_pop;

  // The lane's pass answers the head of two cycles before, so it counts only
  // once the head has stayed that long.
  reg [1:0] head_age_reg;
  wire head_settled = (head_age_reg == 2'd2);

  always @(posedge clk) begin
    if (trig_push) begin
      trig_mem[trig_wr_reg[NQAW-1:0]] <= {
        s_trig_seq, s_trig_event_time, s_trig_fire_time, s_trig_late, s_trig_stop
      };
    end
  end

  // =========================================================================
  // Intake and linear time
  // =========================================================================
  // The offset is taken as each item enters, so items behind a STEP item in
  // this pipeline already carry the new epoch and offset.
  reg [EW-1:0] epoch_reg;
  reg [TW-1:0] offset_reg;
  reg step_ack_reg;

  // The epoch before the last step, for a notice whose event lies before a
  // STEP item that has already passed. Steps drain from both lanes before
  // the next one is taken, so one epoch back is enough.
  reg [TW-1:0] step_time_reg;
  reg [EW-1:0] prev_epoch_reg;
  reg [TW-1:0] prev_offset_reg;

  reg a_valid_reg;
  reg [1:0] a_kind_reg;
  reg [1:0] a_port_reg;
  reg [TW-1:0] a_time_reg;
  reg [AW-1:0] a_addr_reg;
  reg [LENW-1:0] a_len_reg;
  reg a_late_reg;
  reg [EW-1:0] a_epoch_reg;
  reg [TW-1:0] a_offset_reg;
  reg [EW-1:0] a_old_epoch_reg;
  reg [TW-1:0] a_old_reg;

  reg b_valid_reg;
  reg [1:0] b_kind_reg;
  reg [1:0] b_port_reg;
  reg [HW-1:0] b_time_hi_reg;
  reg [AW-1:0] b_addr_reg;
  reg [LENW-1:0] b_len_reg;
  reg b_late_reg;
  reg [1:0] b_flags_reg;
  reg [EW-1:0] b_epoch_reg;
  reg [HW-1:0] b_offset_hi_reg;
  reg [HW-1:0] b_old_hi_reg;
  reg [HW:0] b_sum_lo_reg;
  reg [HW:0] b_diff_lo_reg;
  reg [HW-1:0] b_aux_hi_reg;
  reg [HW:0] b_aux_lo_reg;
  reg [HW-1:0] b_aux_offset_hi_reg;
  reg [EW-1:0] b_aux_epoch_reg;
  reg [31:0] b_delay_reg;

  reg c_valid_reg;
  reg [1:0] c_kind_reg;
  reg [1:0] c_port_reg;
  reg [AW-1:0] c_addr_reg;
  reg [LENW-1:0] c_len_reg;
  reg c_late_reg;
  reg [1:0] c_flags_reg;
  reg [EW-1:0] c_epoch_reg;
  reg [TW-1:0] c_linear_reg;
  reg [TW-1:0] c_aux_reg;
  reg [EW-1:0] c_aux_epoch_reg;
  reg [31:0] c_delay_reg;
  reg [NSW-1:0] c_delta_reg;

  // Triggered stop: a TRIGGER marker that starts the post-trigger count, the
  // records counted after it, then one STOPPED marker
  reg [TW-1:0] passed_time_reg;
  reg item_passed_reg;
  reg item_step_reg;
  reg [TW-1:0] item_time_reg;
  reg stop_armed_reg;
  reg stop_due_reg;
  reg stop_sent_reg;
  reg [31:0] post_left_reg;
  reg [31:0] stop_count_reg;
  reg [1:0] stop_seq_reg;
  reg [TW-1:0] stop_event_reg;
  reg [EW-1:0] stop_epoch_reg;
  reg [TW-1:0] stop_offset_reg;

  // A notice goes ahead of the first record at or after its time and of the
  // first STEP item after it. It is behind when such an item has passed.
  wire a_is_step = a_valid_reg && (a_kind_reg == `ISL_ITEM_STEP);
  wire item_after = item_step_reg ? (item_time_reg > th_time) : (item_time_reg >= th_time);
  wire a_after = a_is_step ? (a_time_reg > th_time) : (a_time_reg >= th_time);
  wire trig_behind = item_passed_reg && item_after;

  // An item at the intake or on the lane's output was released before the
  // lane's pass, and may lie below the notice, so it goes first.
  wire lane_passed = notice_passed && head_settled && !a_valid_reg && !s_item_valid;
  wire trig_due = trig_any && (trig_behind || (a_valid_reg && a_after) || lane_passed);
  wire inject = stop_due_reg || trig_due;
  wire inject_stop = stop_due_reg;
  wire start_stop = !inject_stop && th_stop && cfg_mode ==
  `ISL_PK_MODE_TRIG_STOP
  && cfg_capture_en && !stop_armed_reg;
  wire post_active = stop_armed_reg && !stop_due_reg && !stop_sent_reg;

  // A marker takes the epoch and offset in force before the item in stage a.
  // A late TRIGGER marker takes the time of the item before it, as a late
  // lane item does, and gives its own times in the epoch of its event.
  wire [EW-1:0] mark_epoch = a_is_step ? a_old_epoch_reg : epoch_reg;
  wire [TW-1:0] mark_offset = a_is_step ? a_old_reg : offset_reg;
  wire [TW-1:0] mark_time = (inject_stop || trig_behind) ? passed_time_reg : th_time;
  wire [TW-1:HW] mark_aux_hi = inject_stop ? stop_event_reg[TW-1:HW] : th_fire[TW-1:HW];
  wire event_current = (th_time >= step_time_reg);
  wire [EW-1:0] event_epoch = event_current ? epoch_reg : prev_epoch_reg;
  wire [TW-1:0] event_offset = event_current ? offset_reg : prev_offset_reg;
  wire [EW-1:0] aux_epoch = inject_stop ? stop_epoch_reg : event_epoch;
  wire [TW-1:HW] aux_offset_hi = inject_stop ? stop_offset_reg[TW-1:HW] : event_offset[TW-1:HW];

  wire c_take = m_item_ready;
  wire c_load = b_valid_reg && (!c_valid_reg || c_take);
  wire b_free = !b_valid_reg || c_load;
  wire b_mark = inject && b_free;
  wire b_load = a_valid_reg && b_free && !inject;
  wire a_load = s_item_valid && s_item_ready;
  wire step_take = a_load && (s_item_kind == `ISL_ITEM_STEP);
  wire [TW-1:0] in_time = b_mark ? mark_time : a_time_reg;
  wire [TW-1:HW] in_offset_hi = b_mark ? mark_offset[TW-1:HW] : a_offset_reg[TW-1:HW];

  // Low halves of the record and marker times, summed ahead of the choice
  // between them, which arrives late from the planner and the trigger queue
  wire [HW:0] item_sum_lo = {1'b0, a_time_reg[HW-1:0]} + {1'b0, a_offset_reg[HW-1:0]};
  wire [HW:0] mark_sum_lo = {1'b0, mark_time[HW-1:0]} + {1'b0, mark_offset[HW-1:0]};
  wire [HW:0] stop_aux_lo = {1'b0, stop_event_reg[HW-1:0]} + {1'b0, stop_offset_reg[HW-1:0]};
  wire [HW:0] fire_current_lo = {1'b0, th_fire[HW-1:0]} + {1'b0, offset_reg[HW-1:0]};
  wire [HW:0] fire_prev_lo = {1'b0, th_fire[HW-1:0]} + {1'b0, prev_offset_reg[HW-1:0]};
  wire [HW:0] fire_aux_lo = event_current ? fire_current_lo : fire_prev_lo;

  assign s_item_ready = rst_n && (!a_valid_reg || b_load);
  assign step_ack     = step_ack_reg;
  assign trig_pop     = b_mark && !inject_stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg       <= {EW{1'b0}};
      offset_reg      <= {TW{1'b0}};
      step_ack_reg    <= 1'b0;
      step_time_reg   <= {TW{1'b0}};
      prev_epoch_reg  <= {EW{1'b0}};
      prev_offset_reg <= {TW{1'b0}};
      a_valid_reg     <= 1'b0;
      b_valid_reg     <= 1'b0;
      c_valid_reg     <= 1'b0;
      trig_wr_reg     <= {(NQAW + 1) {1'b0}};
      trig_rd_reg     <= {(NQAW + 1) {1'b0}};
      trig_lost_reg   <= 1'b0;
      head_age_reg    <= 2'd0;
      item_passed_reg <= 1'b0;
      stop_armed_reg  <= 1'b0;
      stop_due_reg    <= 1'b0;
      stop_sent_reg   <= 1'b0;
    end else begin
      step_ack_reg <= step_take;
      if (step_take) begin
        epoch_reg       <= step_epoch;
        offset_reg      <= step_offset;
        step_time_reg   <= s_item_time;
        prev_epoch_reg  <= epoch_reg;
        prev_offset_reg <= offset_reg;
      end
      if (a_load) begin
        a_valid_reg <= 1'b1;
      end else if (b_load) begin
        a_valid_reg <= 1'b0;
      end
      if (b_load || b_mark) begin
        b_valid_reg <= 1'b1;
      end else if (c_load) begin
        b_valid_reg <= 1'b0;
      end
      if (c_load) begin
        c_valid_reg <= 1'b1;
      end else if (c_take) begin
        c_valid_reg <= 1'b0;
      end

      // A notice that finds the queue full is lost. It counts as a dropped
      // TRIGGER record but joins no drop marker, because its place in lane
      // order is not known.
      if (trig_push) begin
        trig_wr_reg <= trig_wr_reg + 1'b1;
      end
      if (trig_pop) begin
        trig_rd_reg <= trig_rd_reg + 1'b1;
      end
      trig_lost_reg <= s_trig_valid && trig_full;
      if (!trig_any || trig_pop) begin
        head_age_reg <= 2'd0;
      end else if (!head_settled) begin
        head_age_reg <= head_age_reg + 2'd1;
      end

      if (b_load) begin
        item_passed_reg <= 1'b1;
      end

      // post-trigger count
      if (!cfg_capture_en) begin
        stop_armed_reg <= 1'b0;
        stop_due_reg   <= 1'b0;
        stop_sent_reg  <= 1'b0;
      end else if (b_mark && inject_stop) begin
        stop_due_reg  <= 1'b0;
        stop_sent_reg <= 1'b1;
      end else if (b_mark && start_stop) begin
        stop_armed_reg <= 1'b1;
        post_left_reg <= cfg_post_count;
        stop_count_reg <= cfg_post_count;
        stop_seq_reg <= th_seq;
        stop_event_reg <= th_time;
        stop_epoch_reg <= event_epoch;
        stop_offset_reg <= event_offset;
        stop_due_reg <= (cfg_post_count == 32'd0);
      end else if (b_load && post_active && a_kind_reg == `ISL_ITEM_RECORD) begin
        post_left_reg <= post_left_reg - 32'd1;
        stop_due_reg  <= (post_left_reg == 32'd1);
      end
    end
  end

  always @(posedge clk) begin
    if (a_load) begin
      a_kind_reg      <= s_item_kind;
      a_port_reg      <= s_item_port;
      a_time_reg      <= s_item_time;
      a_addr_reg      <= s_item_addr;
      a_len_reg       <= s_item_len;
      a_late_reg      <= s_item_late;
      a_epoch_reg     <= step_take ? step_epoch : epoch_reg;
      a_offset_reg    <= step_take ? step_offset : offset_reg;
      a_old_epoch_reg <= epoch_reg;
      a_old_reg       <= offset_reg;
    end
    if (b_load || b_mark) begin
      passed_time_reg <= in_time;
    end
    if (b_load) begin
      item_time_reg <= a_time_reg;
      item_step_reg <= a_is_step;
    end
    if (b_load) begin
      b_kind_reg    <= a_kind_reg;
      b_port_reg    <= a_port_reg;
      b_addr_reg    <= a_addr_reg;
      b_len_reg     <= a_len_reg;
      b_late_reg    <= a_late_reg;
      b_flags_reg   <= 2'b00;
      b_epoch_reg   <= a_epoch_reg;
      b_old_hi_reg  <= a_old_reg[TW-1:HW];
      b_diff_lo_reg <= {1'b0, a_offset_reg[HW-1:0]} - {1'b0, a_old_reg[HW-1:0]};
    end
    if (b_mark) begin
      b_kind_reg  <= inject_stop ? `ISL_PK_ITEM_STOPPED : `ISL_PK_ITEM_TRIGGER;
      b_port_reg  <= inject_stop ? stop_seq_reg : th_seq;
      b_addr_reg  <= {AW{1'b0}};
      b_len_reg   <= MARKER_WORDS;
      b_late_reg  <= !inject_stop && trig_behind;
      b_flags_reg <= inject_stop ? 2'b00 : {start_stop, th_late};
      b_epoch_reg <= mark_epoch;
    end
    if (b_load || b_mark) begin
      b_time_hi_reg       <= in_time[TW-1:HW];
      b_offset_hi_reg     <= in_offset_hi;
      b_sum_lo_reg        <= b_mark ? mark_sum_lo : item_sum_lo;
      b_aux_hi_reg        <= mark_aux_hi;
      b_aux_lo_reg        <= inject_stop ? stop_aux_lo : fire_aux_lo;
      b_aux_offset_hi_reg <= aux_offset_hi;
      b_aux_epoch_reg     <= aux_epoch;
      b_delay_reg         <= th_fire[FW+31:FW] - th_time[FW+31:FW];
    end
    if (c_load) begin
      c_kind_reg <= b_kind_reg;
      c_port_reg <= b_port_reg;
      c_addr_reg <= b_addr_reg;
      c_len_reg <= b_len_reg;
      c_late_reg <= b_late_reg;
      c_flags_reg <= b_flags_reg;
      c_epoch_reg <= b_epoch_reg;
      c_linear_reg <= {
        b_time_hi_reg + b_offset_hi_reg + {{(HW - 1) {1'b0}}, b_sum_lo_reg[HW]},
        b_sum_lo_reg[HW-1:0]
      };
      c_aux_reg <= {
        b_aux_hi_reg + b_aux_offset_hi_reg + {{(HW - 1) {1'b0}}, b_aux_lo_reg[HW]},
        b_aux_lo_reg[HW-1:0]
      };
      c_aux_epoch_reg <= b_aux_epoch_reg;
      c_delay_reg <= b_delay_reg;
      c_delta_reg <= {
        b_offset_hi_reg - b_old_hi_reg - {{(HW - 1) {1'b0}}, b_diff_lo_reg[HW]},
        b_diff_lo_reg[HW-1:FW]
      };
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign notice_valid     = trig_any;
  assign notice_time      = th_time;
  assign m_item_valid     = c_valid_reg;
  assign m_item_kind      = c_kind_reg;
  assign m_item_port      = c_port_reg;
  assign m_item_addr      = c_addr_reg;
  assign m_item_len       = c_len_reg;
  assign m_item_late      = c_late_reg;
  assign m_item_flags     = c_flags_reg;
  assign m_item_epoch     = c_epoch_reg;
  assign m_item_linear    = c_linear_reg;
  assign m_item_aux       = c_aux_reg;
  assign m_item_aux_epoch = c_aux_epoch_reg;
  assign m_item_delay     = c_delay_reg;
  assign m_item_delta     = c_delta_reg;
  assign epoch            = epoch_reg;
  assign stop_count       = stop_count_reg;
  assign trig_lost        = trig_lost_reg;

endmodule
