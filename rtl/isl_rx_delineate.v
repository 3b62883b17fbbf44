// =============================================================================
// isl_rx_delineate.v : mPacket delineation and line-event detection
// =============================================================================

`include "isl_defs.vh"
`include "isl_rx_port.vh"

module isl_rx_delineate (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [ `ISL_RXD_W-1:0] cur_data,
    input  wire [ `ISL_RXC_W-1:0] cur_ctrl,
    input  wire [ `ISL_RXD_W-1:0] prev_data,
    input  wire [ `ISL_RXC_W-1:0] prev_ctrl,
    input  wire [ `ISL_LEN_W-1:0] max_len,
    output wire                   m_valid,
    output wire [ `ISL_RXI_W-1:0] m_type,
    output wire [ `ISL_RXD_W-1:0] m_data,
    output wire [            3:0] m_nbytes,
    output wire                   m_giant,
    output wire                   m_code_err,
    output wire [ `ISL_RXC_W-1:0] m_code_lanes,
    output wire [ `ISL_LEN_W-1:0] m_len,
    output wire [            3:0] m_position,
    output wire [`ISL_LINE_W-1:0] m_line_kind,
    output wire [           23:0] m_line_data,
    output wire                   late_start,
    output wire                   late_waited,
    output wire                   late_save,
    output wire                   late_line,
    output wire                   late_owe
);

  // -------------------------------------------------------------------------
  // States
  // -------------------------------------------------------------------------
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_DATA = 3'd1;
  localparam [STATE_W-1:0] STATE_DISCARD = 3'd2;
  localparam [STATE_W-1:0] STATE_LATE_START = 3'd3;
  localparam [STATE_W-1:0] STATE_LATE_END = 3'd4;
  localparam [STATE_W-1:0] STATE_LATE_LINE = 3'd5;

  localparam LANE_POS_W = 4;
  localparam OS_DATA_W = 24;
  localparam [OS_DATA_W-1:0] OWED_MAX = {OS_DATA_W{1'b1}};
  localparam [OS_DATA_W-1:0] OS_LOCAL_FAULT = 24'h010000;
  localparam [OS_DATA_W-1:0] OS_REMOTE_FAULT = 24'h020000;

  // Lowest set lane, 8 when none
  function automatic [LANE_POS_W-1:0] first_lane(input [`ISL_LANES-1:0] mask);
    integer i;
    begin
      first_lane = 4'd8;
      for (i = `ISL_LANES - 1; i >= 0; i = i - 1) begin
        if (mask[i]) first_lane = i[LANE_POS_W-1:0];
      end
    end
  endfunction

  // Lanes at or above a position, none for 8
  function automatic [`ISL_LANES-1:0] lanes_from(input [LANE_POS_W-1:0] position);
    begin
      lanes_from = position[3] ? 8'h00 : (8'hFF << position[2:0]);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  reg     [     STATE_W-1:0] state_reg;
  reg     [     STATE_W-1:0] state_next;
  reg     [             2:0] shift_reg;
  reg     [             2:0] shift_next;
  reg     [  LANE_POS_W-1:0] free_reg;
  reg     [  LANE_POS_W-1:0] free_next;
  reg     [  `ISL_LEN_W-1:0] count_reg;
  reg     [  `ISL_LEN_W-1:0] count_next;
  reg                        sticky_reg;
  reg                        sticky_next;
  reg                        run_valid_reg;
  reg                        run_valid_next;
  reg     [ `ISL_LINE_W-1:0] run_kind_reg;
  reg     [ `ISL_LINE_W-1:0] run_kind_next;
  reg     [   OS_DATA_W-1:0] run_data_reg;
  reg     [   OS_DATA_W-1:0] run_data_next;
  reg     [  `ISL_RXD_W-1:0] older_data_reg;
  reg     [  `ISL_RXC_W-1:0] older_ctrl_reg;
  reg     [             2:0] late_lane_reg;
  reg                        ended_reg;
  reg                        ended_next;
  reg                        waited_reg;
  reg                        waited_next;
  reg                        wait_valid_reg;
  reg                        wait_valid_next;
  reg                        wait_take;
  reg     [  `ISL_RXD_W-1:0] wait_data_reg;
  reg     [  `ISL_RXC_W-2:0] wait_ctrl_reg;
  reg     [             2:0] wait_lane_reg;
  reg     [   OS_DATA_W-1:0] owed_count_reg;
  reg     [   OS_DATA_W-1:0] owed_count_next;
  reg     [             2:0] owed_lane_reg;
  reg                        owe_take;

  reg                        item_valid_reg;
  reg                        item_valid_next;
  reg     [  `ISL_RXI_W-1:0] item_type_reg;
  reg     [  `ISL_RXI_W-1:0] item_type_next;
  reg     [  `ISL_RXD_W-1:0] item_data_reg;
  reg     [  `ISL_RXD_W-1:0] item_data_next;
  reg     [             3:0] item_nbytes_reg;
  reg     [             3:0] item_nbytes_next;
  reg                        item_giant_reg;
  reg                        item_giant_next;
  reg                        item_code_err_reg;
  reg                        item_code_err_next;
  reg     [  `ISL_RXC_W-1:0] item_code_lanes_reg;
  reg     [  `ISL_RXC_W-1:0] item_code_lanes_next;
  reg     [  `ISL_LEN_W-1:0] item_len_reg;
  reg     [  `ISL_LEN_W-1:0] item_len_next;
  reg     [  LANE_POS_W-1:0] item_position_reg;
  reg     [  LANE_POS_W-1:0] item_position_next;
  reg     [ `ISL_LINE_W-1:0] item_line_kind_reg;
  reg     [ `ISL_LINE_W-1:0] item_line_kind_next;
  reg     [   OS_DATA_W-1:0] item_line_data_reg;
  reg     [   OS_DATA_W-1:0] item_line_data_next;

  // -------------------------------------------------------------------------
  // Lane decode
  // -------------------------------------------------------------------------
  wire    [2*`ISL_RXD_W-1:0] window_data = {cur_data, prev_data};
  wire    [2*`ISL_RXC_W-1:0] window_ctrl = {cur_ctrl, prev_ctrl};

  reg     [  `ISL_LANES-1:0] prev_start;
  reg     [  `ISL_LANES-1:0] prev_term;
  reg     [  `ISL_LANES-1:0] prev_idle;
  reg     [  `ISL_LANES-1:0] aligned_start;
  reg     [  `ISL_LANES-1:0] aligned_term;
  reg     [  `ISL_LANES-1:0] aligned_idle;
  integer                    lane;

  wire    [  `ISL_RXD_W-1:0] aligned_data = window_data[{1'b0, shift_reg, 3'b000}+:`ISL_RXD_W];
  wire    [  `ISL_RXC_W-1:0] aligned_ctrl = window_ctrl[{1'b0, shift_reg}+:`ISL_RXC_W];

  always @* begin
    for (lane = 0; lane < `ISL_LANES; lane = lane + 1) begin
      prev_start[lane]    = prev_ctrl[lane] && (prev_data[8*lane+:8] == `ISL_CC_START);
      prev_term[lane]     = prev_ctrl[lane] && (prev_data[8*lane+:8] == `ISL_CC_TERM);
      prev_idle[lane]     = prev_ctrl[lane] && (prev_data[8*lane+:8] == `ISL_CC_IDLE);
      aligned_start[lane] = aligned_ctrl[lane] && (aligned_data[8*lane+:8] == `ISL_CC_START);
      aligned_term[lane]  = aligned_ctrl[lane] && (aligned_data[8*lane+:8] == `ISL_CC_TERM);
      aligned_idle[lane]  = aligned_ctrl[lane] && (aligned_data[8*lane+:8] == `ISL_CC_IDLE);
    end
  end

  // -------------------------------------------------------------------------
  // Data word: end search and giant cut
  // -------------------------------------------------------------------------
  // An idle inside the data is where a receive clock that stopped in the
  // mPacket came back, so it ends the mPacket like a /T/.
  wire [`ISL_LANES-1:0] aligned_ender = aligned_start | aligned_term | aligned_idle;
  wire [LANE_POS_W-1:0] ender_lane = first_lane(aligned_ender);
  wire ender_found = !ender_lane[3];
  wire ender_is_start = ender_found && aligned_start[ender_lane[2:0]];
  wire ender_is_idle = ender_found && aligned_idle[ender_lane[2:0]];

  // The count never passes the maximum, which changes only within an
  // mPacket's first words and is at least 64.
  wire [`ISL_LEN_W-1:0] room = max_len - count_reg;
  wire cut = room < {10'd0, ender_lane};
  wire [3:0] end_bytes = cut ? room[3:0] : ender_lane;
  wire data_end = ender_found || cut;
  wire [`ISL_LANES-1:0] below_end = ~lanes_from(end_bytes);
  wire ctrl_before_end = |(aligned_ctrl & below_end);
  wire [LANE_POS_W-1:0] end_position = {1'b0, shift_reg} + end_bytes;
  wire prev_ender_after = |((prev_start | prev_term) & lanes_from({1'b0, end_position[2:0]}));

  // A /S/ at or after an end in the older word is not searched in the next
  // cycle, so it is delivered in the next two cycles without data, its header
  // taken from a copy of that word. Those two cycles still search their words,
  // and a /S/ found there waits and is delivered without data right after.
  wire [`ISL_LANES-1:0] late_starts = prev_start & lanes_from({1'b0, end_position[2:0]});
  wire late_found = !end_position[3] && (|late_starts);
  wire [LANE_POS_W-1:0] late_lane = first_lane(late_starts);
  wire unused_late_lane = late_lane[3];
  wire [2*`ISL_RXD_W-1:0] late_window_data = {prev_data, older_data_reg};
  wire [2*`ISL_RXC_W-1:0] late_window_ctrl = {prev_ctrl, older_ctrl_reg};

  // -------------------------------------------------------------------------
  // Idle word: start search and line events
  // -------------------------------------------------------------------------
  // A start received without data masks its own header lanes in the word
  // after its /S/ word. Every other search starts at the free position.
  wire late_own = (state_reg == STATE_LATE_START) && !waited_reg;
  wire [LANE_POS_W-1:0] search_from = late_own ? {1'b0, late_lane_reg} : free_reg;
  wire [`ISL_LANES-1:0] free_lanes = lanes_from(search_from);
  wire [`ISL_LANES-1:0] start_free = prev_start & free_lanes;
  wire [`ISL_LANES-1:0] term_free = prev_term & free_lanes;
  wire [LANE_POS_W-1:0] start_lane = first_lane(start_free);
  wire start_found = |start_free;

  wire [`ISL_RXD_W-1:0] header_data = window_data[{1'b0, start_lane[2:0], 3'b000}+:`ISL_RXD_W];
  wire [`ISL_RXC_W-2:0] header_ctrl_lanes = window_ctrl[{1'b0, start_lane[2:0]}+1+:`ISL_RXC_W-1];
  wire header_ctrl = |header_ctrl_lanes;

  wire os_low = prev_ctrl[0] && (prev_data[7:0] == `ISL_CC_SEQ) && !(|prev_ctrl[3:1]);
  wire os_high = prev_ctrl[4] && (prev_data[39:32] == `ISL_CC_SEQ) && !(|prev_ctrl[7:5]);
  wire [`ISL_LANES-1:0] os_lanes = {3'b000, os_high, 3'b000, os_low};
  wire [`ISL_LANES-1:0] bad_lanes = prev_ctrl & ~prev_idle & ~prev_term & ~prev_start & ~os_lanes;
  wire line_error = |bad_lanes;
  wire line_os = os_low || os_high;
  wire [    OS_DATA_W-1:0] os_data = os_low ? {prev_data[31:24], prev_data[23:16], prev_data[15:8]} :
                                                {prev_data[63:56], prev_data[55:48], prev_data[47:40]};

  reg [`ISL_LINE_W-1:0] line_kind;
  reg [OS_DATA_W-1:0] line_data;
  reg [LANE_POS_W-1:0] line_lane;

  always @* begin
    line_kind = `ISL_LINE_ERROR;
    line_data = {OS_DATA_W{1'b0}};
    line_lane = first_lane(bad_lanes);
    if (!line_error) begin
      line_data = os_data;
      line_lane = os_low ? 4'd0 : 4'd4;
      if (os_data == OS_LOCAL_FAULT) begin
        line_kind = `ISL_LINE_LOCAL_FAULT;
      end else if (os_data == OS_REMOTE_FAULT) begin
        line_kind = `ISL_LINE_REMOTE_FAULT;
      end else begin
        line_kind = `ISL_LINE_OTHER_OS;
      end
    end
  end

  wire line_event = line_error || line_os;
  wire line_same = run_valid_reg && (run_kind_reg == line_kind) && (run_data_reg == line_data);

  // -------------------------------------------------------------------------
  // Next state
  // -------------------------------------------------------------------------
  always @* begin
    state_next           = state_reg;
    shift_next           = shift_reg;
    free_next            = 4'd0;
    count_next           = count_reg;
    sticky_next          = sticky_reg;
    run_valid_next       = 1'b0;
    run_kind_next        = run_kind_reg;
    run_data_next        = run_data_reg;
    ended_next           = ended_reg;
    waited_next          = 1'b0;
    wait_valid_next      = wait_valid_reg;
    wait_take            = 1'b0;
    owed_count_next      = owed_count_reg;
    owe_take             = 1'b0;

    item_valid_next      = 1'b0;
    item_type_next       = `ISL_RXI_DATA;
    item_data_next       = aligned_data;
    item_nbytes_next     = 4'd8;
    item_giant_next      = 1'b0;
    item_code_err_next   = 1'b0;
    item_code_lanes_next = aligned_ctrl;
    item_len_next        = count_reg + {10'd0, end_bytes};
    item_position_next   = line_lane;
    item_line_kind_next  = line_kind;
    item_line_data_next  = line_data;

    case (state_reg)
      STATE_DATA: begin
        item_valid_next = 1'b1;
        if (data_end) begin
          item_type_next     = `ISL_RXI_END;
          item_nbytes_next   = end_bytes;
          item_giant_next    = cut;
          item_code_err_next = sticky_reg || ctrl_before_end || (!cut && ender_is_start);
          if (!cut && ender_is_idle) begin
            item_code_err_next = 1'b1;
          end
          item_code_lanes_next = aligned_ctrl & below_end;
          state_next           = STATE_IDLE;
          if (late_found) begin
            state_next = STATE_LATE_START;
            ended_next = 1'b0;
          end else if (cut) begin
            // A giant cut in the older word is followed by lanes that the
            // next cycle no longer sees, so a /T/ or /S/ there ends the discard.
            if (end_position[3]) begin
              state_next = STATE_DISCARD;
              free_next  = {1'b0, end_position[2:0]};
            end else if (!prev_ender_after) begin
              state_next = STATE_DISCARD;
            end
          end else if (end_position[3]) begin
            free_next = ender_is_start ? {1'b0, end_position[2:0]} : {1'b0, end_position[2:0]} + 4'd1;
          end
        end else begin
          count_next  = count_reg + 14'd8;
          sticky_next = sticky_reg || (|aligned_ctrl);
        end
      end

      STATE_LATE_START: begin
        item_valid_next      = 1'b1;
        item_type_next       = `ISL_RXI_HDR;
        item_data_next       = late_window_data[{1'b0, late_lane_reg, 3'b000}+:`ISL_RXD_W];
        item_code_lanes_next = {late_window_ctrl[{1'b0, late_lane_reg}+1+:`ISL_RXC_W-1], 1'b0};
        item_position_next   = {1'b1, late_lane_reg};
        if (waited_reg) begin
          item_data_next       = wait_data_reg;
          item_code_lanes_next = {wait_ctrl_reg, 1'b0};
          item_position_next   = {1'b1, wait_lane_reg};
        end
        state_next      = STATE_LATE_END;
        count_next      = {`ISL_LEN_W{1'b0}};
        sticky_next     = 1'b1;
        wait_valid_next = 1'b0;
        if (start_found) begin
          wait_take       = 1'b1;
          wait_valid_next = 1'b1;
          ended_next      = 1'b0;
          free_next       = start_lane;
        end else if (|term_free) begin
          ended_next = 1'b1;
        end
      end

      STATE_LATE_END: begin
        item_valid_next      = 1'b1;
        item_type_next       = `ISL_RXI_END;
        item_nbytes_next     = 4'd0;
        item_code_err_next   = 1'b1;
        item_code_lanes_next = {`ISL_RXC_W{1'b0}};
        item_len_next        = {`ISL_LEN_W{1'b0}};
        state_next           = ended_reg ? STATE_IDLE : STATE_DISCARD;
        // Only one start can wait. A second one, which needs the waiting
        // mPacket to be under 16 octets, is discarded with the data and
        // counted in an error line event after the last delivery.
        if (start_found && !wait_valid_reg) begin
          wait_take       = 1'b1;
          wait_valid_next = 1'b1;
          ended_next      = 1'b0;
          free_next       = start_lane;
        end else begin
          if (start_found) begin
            owe_take        = (owed_count_reg == {OS_DATA_W{1'b0}});
            owed_count_next = (owed_count_reg == OWED_MAX) ? OWED_MAX : owed_count_reg + 1'b1;
          end
          if (|term_free) begin
            ended_next = 1'b1;
            state_next = STATE_IDLE;
          end
        end
        if (wait_valid_next) begin
          state_next  = STATE_LATE_START;
          waited_next = 1'b1;
        end else if (owed_count_reg != {OS_DATA_W{1'b0}}) begin
          state_next = STATE_LATE_LINE;
        end
      end

      STATE_LATE_LINE: begin
        item_valid_next     = 1'b1;
        item_type_next      = `ISL_RXI_LINE;
        item_position_next  = {1'b0, owed_lane_reg};
        item_line_kind_next = `ISL_LINE_ERROR;
        item_line_data_next = owed_count_reg;
        owed_count_next     = {OS_DATA_W{1'b0}};
        state_next          = ended_reg ? STATE_IDLE : STATE_DISCARD;
        if (start_found) begin
          wait_take       = 1'b1;
          wait_valid_next = 1'b1;
          ended_next      = 1'b0;
          free_next       = start_lane;
          state_next      = STATE_LATE_START;
          waited_next     = 1'b1;
        end else if (|term_free) begin
          ended_next = 1'b1;
          state_next = STATE_IDLE;
        end
      end

      default: begin
        if (start_found) begin
          item_valid_next      = 1'b1;
          item_type_next       = `ISL_RXI_HDR;
          item_data_next       = header_data;
          item_code_lanes_next = {header_ctrl_lanes, 1'b0};
          item_position_next   = start_lane + 4'd8;
          state_next           = STATE_DATA;
          shift_next           = start_lane[2:0];
          count_next           = {`ISL_LEN_W{1'b0}};
          sticky_next          = header_ctrl;
        end else if (state_reg == STATE_DISCARD) begin
          if (|term_free) state_next = STATE_IDLE;
        end else if (free_reg == 4'd0 && line_event) begin
          run_valid_next = 1'b1;
          run_kind_next  = line_kind;
          run_data_next  = line_data;
          if (!line_same) begin
            item_valid_next = 1'b1;
            item_type_next  = `ISL_RXI_LINE;
          end
        end
      end
    endcase
  end

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= STATE_IDLE;
      shift_reg      <= 3'd0;
      free_reg       <= 4'd0;
      count_reg      <= {`ISL_LEN_W{1'b0}};
      sticky_reg     <= 1'b0;
      run_valid_reg  <= 1'b0;
      run_kind_reg   <= `ISL_LINE_ERROR;
      run_data_reg   <= {OS_DATA_W{1'b0}};
      item_valid_reg <= 1'b0;
      item_type_reg  <= `ISL_RXI_DATA;
      ended_reg      <= 1'b0;
      waited_reg     <= 1'b0;
      wait_valid_reg <= 1'b0;
      owed_count_reg <= {OS_DATA_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      shift_reg      <= shift_next;
      free_reg       <= free_next;
      count_reg      <= count_next;
      sticky_reg     <= sticky_next;
      run_valid_reg  <= run_valid_next;
      run_kind_reg   <= run_kind_next;
      run_data_reg   <= run_data_next;
      item_valid_reg <= item_valid_next;
      item_type_reg  <= item_type_next;
      ended_reg      <= ended_next;
      waited_reg     <= waited_next;
      wait_valid_reg <= wait_valid_next;
      owed_count_reg <= owed_count_next;
    end
  end

  always @(posedge clk) begin
    older_data_reg <= prev_data;
    older_ctrl_reg <= prev_ctrl;
    late_lane_reg  <= late_lane[2:0];
  end

  always @(posedge clk) begin
    if (wait_take) begin
      wait_data_reg <= header_data;
      wait_ctrl_reg <= header_ctrl_lanes;
      wait_lane_reg <= start_lane[2:0];
    end
    if (owe_take) begin
      owed_lane_reg <= start_lane[2:0];
    end
  end

  always @(posedge clk) begin
    item_data_reg       <= item_data_next;
    item_nbytes_reg     <= item_nbytes_next;
    item_giant_reg      <= item_giant_next;
    item_code_err_reg   <= item_code_err_next;
    item_code_lanes_reg <= item_code_lanes_next;
    item_len_reg        <= item_len_next;
    item_position_reg   <= item_position_next;
    item_line_kind_reg  <= item_line_kind_next;
    item_line_data_reg  <= item_line_data_next;
  end

  assign m_valid      = item_valid_reg;
  assign m_type       = item_type_reg;
  assign m_data       = item_data_reg;
  assign m_nbytes     = item_nbytes_reg;
  assign m_giant      = item_giant_reg;
  assign m_code_err   = item_code_err_reg;
  assign m_code_lanes = item_code_lanes_reg;
  assign m_len        = item_len_reg;
  assign m_position   = item_position_reg;
  assign m_line_kind  = item_line_kind_reg;
  assign m_line_data  = item_line_data_reg;
  assign late_start   = (state_reg == STATE_LATE_START);
  assign late_waited  = waited_reg;
  assign late_save    = wait_take;
  assign late_line    = (state_reg == STATE_LATE_LINE);
  assign late_owe     = owe_take;

endmodule
