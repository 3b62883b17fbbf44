// =============================================================================
// isl_rx_port.v : 25GMII port receiver
// =============================================================================

`include "isl_defs.vh"
`include "isl_rx_port.vh"

module isl_rx_port (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [ `ISL_RXD_W-1:0] rx_data,
    input  wire [ `ISL_RXC_W-1:0] rx_ctrl,
    input  wire [  `ISL_NS_W-1:0] time_ns,
    input  wire [`ISL_FRAC_W-1:0] time_frac,
    input  wire                   time_locked,
    input  wire                   cfg_valid,
    input  wire [`ISL_PCFG_W-1:0] cfg_data,
    input  wire                   fifo_open,
    output wire                   m_valid,
    output wire [ `ISL_RXE_W-1:0] m_entry
);

  // -------------------------------------------------------------------------
  // Widths and constants
  // -------------------------------------------------------------------------
  localparam HALF_W = 40;
  localparam LOW_SUM_W = HALF_W + 1;
  localparam LOW_DIFF_W = HALF_W + 2;
  localparam CRC_W = 32;
  localparam OS_DATA_W = 24;
  localparam TYPE_W = 2;
  localparam CTRL_W = `ISL_RXE_W - `ISL_TAG_W - `ISL_RXD_W - TYPE_W;
  localparam KEY_LOW_W = 24;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [CRC_W-1:0] CRC_ZERO = 32'h00000000;
  localparam [`ISL_RXD_W-1:0] DATA_ZERO = {`ISL_RXD_W{1'b0}};
  localparam [CRC_W-1:0] MCRC_MASK = 32'h0000FFFF;
  localparam [`ISL_LEN_W-1:0] CHECK_OCTETS = 14'd4;

  // Octet position offsets
  function automatic [`ISL_RX_OFS_W-1:0] offset(input [3:0] position);
    begin
      case (position)
        4'd0:    offset = `ISL_RX_OFS_0;
        4'd1:    offset = `ISL_RX_OFS_1;
        4'd2:    offset = `ISL_RX_OFS_2;
        4'd3:    offset = `ISL_RX_OFS_3;
        4'd4:    offset = `ISL_RX_OFS_4;
        4'd5:    offset = `ISL_RX_OFS_5;
        4'd6:    offset = `ISL_RX_OFS_6;
        4'd7:    offset = `ISL_RX_OFS_7;
        4'd8:    offset = `ISL_RX_OFS_8;
        4'd9:    offset = `ISL_RX_OFS_9;
        4'd10:   offset = `ISL_RX_OFS_10;
        4'd11:   offset = `ISL_RX_OFS_11;
        4'd12:   offset = `ISL_RX_OFS_12;
        4'd13:   offset = `ISL_RX_OFS_13;
        4'd14:   offset = `ISL_RX_OFS_14;
        default: offset = `ISL_RX_OFS_15;
      endcase
    end
  endfunction

  // -------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------
  reg                       active_enable_reg;
  reg                       active_preempt_reg;
  reg  [    `ISL_LEN_W-1:0] active_max_len_reg;
  reg  [`ISL_LATCOMP_W-1:0] active_latcomp_reg;
  reg  [     `ISL_CT_W-1:0] active_codes_reg;
  reg  [    `ISL_TAG_W-1:0] active_tag_reg;
  reg                       pending_valid_reg;
  reg  [   `ISL_PCFG_W-1:0] pending_reg;

  reg                       judged_valid_reg;
  reg                       judged_enable_reg;
  reg                       judged_preempt_reg;
  reg  [    `ISL_LEN_W-1:0] judged_max_len_reg;
  reg  [`ISL_LATCOMP_W-1:0] judged_latcomp_reg;
  reg  [     `ISL_CT_W-1:0] judged_codes_reg;
  reg  [    `ISL_TAG_W-1:0] judged_tag_reg;
  reg  [     KEY_LOW_W-1:0] judged_key_low_reg;

  reg  [    `ISL_LEN_W-1:0] packet_max_len_reg;

  reg                       fifo_open_reg;
  wire                      core_close = fifo_open_reg && !fifo_open;

  wire [`ISL_LATCOMP_W-1:0] pending_latcomp = pending_reg[`ISL_PCFG_LATCOMP];
  wire [    `ISL_LEN_W-1:0] pending_max_len = pending_reg[`ISL_PCFG_MAX_LEN];
  wire [     `ISL_NS_W-1:0] pending_key = pending_reg[`ISL_PCFG_KEY];

  // -------------------------------------------------------------------------
  // Pin and previous-word registers
  // -------------------------------------------------------------------------
  reg  [    `ISL_RXD_W-1:0] pin_data_reg;
  reg  [    `ISL_RXC_W-1:0] pin_ctrl_reg;

  reg  [    `ISL_RXD_W-1:0] prev_data_reg;
  reg  [    `ISL_RXC_W-1:0] prev_ctrl_reg;
  reg  [        HALF_W-1:0] prev_high_reg;
  reg  [        HALF_W-1:0] prev_high_dec_reg;
  reg  [        HALF_W-1:0] prev_high_inc_reg;
  reg  [        HALF_W-1:0] prev_low_reg;
  reg                       prev_locked_reg;

  wire [        HALF_W-1:0] time_high = time_ns[`ISL_NS_W-1:`ISL_NS_W-HALF_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_data_reg  <= {`ISL_LANES{`ISL_CC_IDLE}};
      pin_ctrl_reg  <= {`ISL_RXC_W{1'b1}};
      prev_data_reg <= {`ISL_LANES{`ISL_CC_IDLE}};
      prev_ctrl_reg <= {`ISL_RXC_W{1'b1}};
    end else begin
      pin_data_reg  <= rx_data;
      pin_ctrl_reg  <= rx_ctrl;
      prev_data_reg <= pin_data_reg;
      prev_ctrl_reg <= pin_ctrl_reg;
    end
  end

  // A word stands for the edge that samples it into the pin register, and the
  // port time of that edge is the one shown in the cycle that edge opens. The
  // time therefore joins its word one stage after the pins, with the upper
  // half pre-stepped both ways for the carry.
  always @(posedge clk) begin
    prev_high_reg     <= time_high;
    prev_high_dec_reg <= time_high - 40'd1;
    prev_high_inc_reg <= time_high + 40'd1;
    prev_low_reg      <= {time_ns[`ISL_NS_W-HALF_W-1:0], time_frac};
    prev_locked_reg   <= time_locked;
  end

  // -------------------------------------------------------------------------
  // Delineation
  // -------------------------------------------------------------------------
  wire                   item_valid;
  wire [ `ISL_RXI_W-1:0] item_type;
  wire [ `ISL_RXD_W-1:0] item_data;
  wire [            3:0] item_nbytes;
  wire                   item_giant;
  wire                   item_code_err;
  wire [ `ISL_RXC_W-1:0] item_code_lanes;
  wire [ `ISL_LEN_W-1:0] item_len;
  wire [            3:0] item_position;
  wire [`ISL_LINE_W-1:0] item_line_kind;
  wire [  OS_DATA_W-1:0] item_line_data;
  wire                   item_late_start;
  wire                   item_late_waited;
  wire                   item_late_save;
  wire                   item_late_line;
  wire                   item_late_owe;

  isl_rx_delineate u_delineate (
      .clk         (clk),
      .rst_n       (rst_n),
      .cur_data    (pin_data_reg),
      .cur_ctrl    (pin_ctrl_reg),
      .prev_data   (prev_data_reg),
      .prev_ctrl   (prev_ctrl_reg),
      .max_len     (packet_max_len_reg),
      .m_valid     (item_valid),
      .m_type      (item_type),
      .m_data      (item_data),
      .m_nbytes    (item_nbytes),
      .m_giant     (item_giant),
      .m_code_err  (item_code_err),
      .m_code_lanes(item_code_lanes),
      .m_len       (item_len),
      .m_position  (item_position),
      .m_line_kind (item_line_kind),
      .m_line_data (item_line_data),
      .late_start  (item_late_start),
      .late_waited (item_late_waited),
      .late_save   (item_late_save),
      .late_line   (item_late_line),
      .late_owe    (item_late_owe)
  );

  reg [HALF_W-1:0] item_high_reg;
  reg [HALF_W-1:0] item_high_dec_reg;
  reg [HALF_W-1:0] item_high_inc_reg;
  reg [HALF_W-1:0] item_low_reg;
  reg              item_locked_reg;

  reg [HALF_W-1:0] saved_high_reg;
  reg [HALF_W-1:0] saved_high_dec_reg;
  reg [HALF_W-1:0] saved_high_inc_reg;
  reg [HALF_W-1:0] saved_low_reg;
  reg              saved_locked_reg;

  // A start that waits for its turn keeps the time of its own word
  always @(posedge clk) begin
    if (item_late_save) begin
      saved_high_reg     <= prev_high_reg;
      saved_high_dec_reg <= prev_high_dec_reg;
      saved_high_inc_reg <= prev_high_inc_reg;
      saved_low_reg      <= prev_low_reg;
      saved_locked_reg   <= prev_locked_reg;
    end
  end

  reg [HALF_W-1:0] owed_high_reg;
  reg [HALF_W-1:0] owed_high_dec_reg;
  reg [HALF_W-1:0] owed_high_inc_reg;
  reg [HALF_W-1:0] owed_low_reg;
  reg              owed_locked_reg;

  // Word time of the first discarded start
  always @(posedge clk) begin
    if (item_late_owe) begin
      owed_high_reg     <= prev_high_reg;
      owed_high_dec_reg <= prev_high_dec_reg;
      owed_high_inc_reg <= prev_high_inc_reg;
      owed_low_reg      <= prev_low_reg;
      owed_locked_reg   <= prev_locked_reg;
    end
  end

  // The event of discarded starts is marked, because its time can lie behind
  // starts already delivered and so cannot decide an adoption.
  reg item_owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_owed_reg <= 1'b0;
    end else begin
      item_owed_reg <= item_late_line;
    end
  end

  // A start delivered a cycle late keeps the time of its own word, and a
  // start that waited or the event of discarded starts takes its saved one.
  always @(posedge clk) begin
    if (item_late_line) begin
      item_high_reg     <= owed_high_reg;
      item_high_dec_reg <= owed_high_dec_reg;
      item_high_inc_reg <= owed_high_inc_reg;
      item_low_reg      <= owed_low_reg;
      item_locked_reg   <= owed_locked_reg;
    end else if (item_late_start && item_late_waited) begin
      item_high_reg     <= saved_high_reg;
      item_high_dec_reg <= saved_high_dec_reg;
      item_high_inc_reg <= saved_high_inc_reg;
      item_low_reg      <= saved_low_reg;
      item_locked_reg   <= saved_locked_reg;
    end else if (!item_late_start) begin
      item_high_reg     <= prev_high_reg;
      item_high_dec_reg <= prev_high_dec_reg;
      item_high_inc_reg <= prev_high_inc_reg;
      item_low_reg      <= prev_low_reg;
      item_locked_reg   <= prev_locked_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Hold stage
  // -------------------------------------------------------------------------
  reg                   hold_valid_reg;
  reg [ `ISL_RXI_W-1:0] hold_type_reg;
  reg [ `ISL_RXD_W-1:0] hold_data_reg;
  reg [            3:0] hold_nbytes_reg;
  reg                   hold_giant_reg;
  reg                   hold_code_err_reg;
  reg [ `ISL_RXC_W-1:0] hold_code_lanes_reg;
  reg [ `ISL_LEN_W-1:0] hold_len_reg;
  reg [`ISL_LINE_W-1:0] hold_line_kind_reg;
  reg [  OS_DATA_W-1:0] hold_line_data_reg;
  reg [     HALF_W-1:0] hold_high_reg;
  reg [     HALF_W-1:0] hold_high_dec_reg;
  reg [     HALF_W-1:0] hold_high_inc_reg;
  reg [  LOW_SUM_W-1:0] hold_low_reg;
  reg                   hold_locked_reg;
  reg                   hold_owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_owed_reg  <= 1'b0;
    end else begin
      hold_valid_reg <= item_valid;
      hold_owed_reg  <= item_valid && item_owed_reg;
    end
  end

  // Without an item the time is taken at lane 0, so that the key compare
  // below tells whether the port time itself has passed the key.
  wire [3:0] hold_position = item_valid ? item_position : 4'd0;

  always @(posedge clk) begin
    hold_type_reg <= item_type;
    hold_data_reg <= item_data;
    hold_nbytes_reg <= item_nbytes;
    hold_giant_reg <= item_giant;
    hold_code_err_reg <= item_code_err;
    hold_code_lanes_reg <= item_code_lanes;
    hold_len_reg <= item_len;
    hold_line_kind_reg <= item_line_kind;
    hold_line_data_reg <= item_line_data;
    hold_high_reg <= item_high_reg;
    hold_high_dec_reg <= item_high_dec_reg;
    hold_high_inc_reg <= item_high_inc_reg;
    hold_low_reg <= {1'b0, item_low_reg} + {{(LOW_SUM_W - `ISL_RX_OFS_W) {1'b0}}, offset(
        hold_position
    )};
    hold_locked_reg <= item_locked_reg;
  end

  // -------------------------------------------------------------------------
  // Check stage registers
  // -------------------------------------------------------------------------
  reg                    check_valid_reg;
  reg  [     TYPE_W-1:0] check_type_reg;
  reg  [ `ISL_RXD_W-1:0] check_payload_reg;
  reg  [            3:0] check_nbytes_reg;
  reg                    check_last_reg;
  reg                    check_giant_reg;
  reg                    check_code_err_reg;
  reg  [ `ISL_RXC_W-1:0] check_code_lanes_reg;
  reg  [ `ISL_LEN_W-1:0] check_len_reg;
  reg  [      CRC_W-1:0] check_crc_reg;
  reg  [      CRC_W-1:0] check_octets_reg;
  reg  [`ISL_TIME_W-1:0] check_time_cur_reg;
  reg  [`ISL_TIME_W-1:0] check_time_pending_reg;
  reg                    check_key_high_gt_reg;
  reg                    check_key_high_eq_reg;
  reg                    check_replaced_reg;
  reg                    check_locked_reg;
  reg                    check_idle_reg;
  reg                    check_owed_reg;
  reg  [`ISL_KIND_W-1:0] check_kind_cur_reg;
  reg  [            1:0] check_frame_cur_reg;
  reg  [            1:0] check_frag_cur_reg;
  reg                    check_bad_pre_cur_reg;
  reg  [`ISL_KIND_W-1:0] check_kind_pending_reg;
  reg  [            1:0] check_frame_pending_reg;
  reg  [            1:0] check_frag_pending_reg;
  reg                    check_bad_pre_pending_reg;
  reg  [`ISL_LINE_W-1:0] check_line_kind_reg;
  reg  [  OS_DATA_W-1:0] check_line_data_reg;

  wire                   check_is_start = check_valid_reg && (check_type_reg == `ISL_RXT_START);
  wire                   check_is_data = check_valid_reg && (check_type_reg == `ISL_RXT_DATA);
  wire                   check_is_line = check_valid_reg && (check_type_reg == `ISL_RXT_LINE);

  // -------------------------------------------------------------------------
  // Hold stage: last flag, CRC octets and check octets
  // -------------------------------------------------------------------------
  wire                   next_is_end = item_valid && (item_type == `ISL_RXI_END);
  wire                   next_is_empty_end = next_is_end && (item_nbytes == 4'd0);

  reg                    hold_emit;
  reg  [     TYPE_W-1:0] hold_entry_type;
  reg                    hold_last;
  reg  [            3:0] hold_out_nbytes;
  reg  [            3:0] crc_count;
  reg  [            3:0] last_octets;
  reg                    hold_out_giant;
  reg                    hold_out_code_err;
  reg  [ `ISL_LEN_W-1:0] hold_out_len;

  always @* begin
    hold_emit         = hold_valid_reg;
    hold_entry_type   = `ISL_RXT_DATA;
    hold_last         = 1'b0;
    hold_out_nbytes   = 4'd8;
    crc_count         = 4'd0;
    last_octets       = 4'd8;
    hold_out_giant    = hold_giant_reg;
    hold_out_code_err = hold_code_err_reg;
    hold_out_len      = hold_len_reg;
    case (hold_type_reg)
      `ISL_RXI_HDR: begin
        hold_entry_type = `ISL_RXT_START;
        hold_out_nbytes = 4'd0;
      end
      `ISL_RXI_LINE: begin
        hold_entry_type = `ISL_RXT_LINE;
        hold_out_nbytes = 4'd0;
      end
      `ISL_RXI_DATA: begin
        hold_last         = next_is_empty_end;
        hold_out_giant    = item_giant;
        hold_out_code_err = item_code_err;
        hold_out_len      = item_len;
        if (next_is_end && item_nbytes < 4'd4) begin
          crc_count = item_nbytes + 4'd4;
        end else begin
          crc_count = 4'd8;
        end
      end
      default: begin
        // An empty end is written only after a bare header, since otherwise
        // the word before it already carried the last flag.
        hold_emit       = hold_valid_reg && ((hold_nbytes_reg != 4'd0) || check_is_start);
        hold_last       = 1'b1;
        hold_out_nbytes = hold_nbytes_reg;
        last_octets     = hold_nbytes_reg;
        crc_count       = (hold_nbytes_reg > 4'd4) ? hold_nbytes_reg - 4'd4 : 4'd0;
      end
    endcase
  end

  wire [`ISL_RXD_W+CRC_W-1:0] check_window = {hold_data_reg, check_payload_reg[`ISL_RXD_W-1:CRC_W]};
  reg [CRC_W-1:0] check_octets;

  // Last four data octets, ending at the last octet of the held word
  always @* begin
    case (last_octets)
      4'd0:    check_octets = check_window[0+:CRC_W];
      4'd1:    check_octets = check_window[8+:CRC_W];
      4'd2:    check_octets = check_window[16+:CRC_W];
      4'd3:    check_octets = check_window[24+:CRC_W];
      4'd4:    check_octets = check_window[32+:CRC_W];
      4'd5:    check_octets = check_window[40+:CRC_W];
      4'd6:    check_octets = check_window[48+:CRC_W];
      4'd7:    check_octets = check_window[56+:CRC_W];
      default: check_octets = check_window[64+:CRC_W];
    endcase
  end

  reg     [`ISL_RXD_W-1:0] hold_payload;
  reg     [`ISL_RXC_W-1:0] hold_code_lanes;
  integer                  lane;

  // Header lanes keep their code lanes, data lanes only the delivered ones
  always @* begin
    for (lane = 0; lane < `ISL_LANES; lane = lane + 1) begin
      hold_payload[8*lane+:8] = (lane < hold_out_nbytes) ? hold_data_reg[8*lane+:8] : 8'h00;
      hold_code_lanes[lane]   = hold_code_lanes_reg[lane] &&
          ((hold_type_reg == `ISL_RXI_HDR) || (lane < hold_out_nbytes));
    end
  end

  // -------------------------------------------------------------------------
  // Preemptable frame context
  // -------------------------------------------------------------------------
  reg frame_open_reg;
  reg [1:0] frame_number_reg;
  reg [1:0] frame_expect_reg;
  reg [CRC_W-1:0] frame_crc_reg;

  reg packet_enable_reg;
  reg [`ISL_TAG_W-1:0] packet_tag_reg;
  reg [`ISL_KIND_W-1:0] packet_kind_reg;
  reg [1:0] packet_frame_reg;
  reg [1:0] packet_frag_reg;

  // -------------------------------------------------------------------------
  // Check stage: configuration adoption and start fields
  // -------------------------------------------------------------------------
  wire [KEY_LOW_W-1:0] pending_time_ns_low = check_time_pending_reg[`ISL_FRAC_W+:KEY_LOW_W];
  wire key_reached = check_key_high_gt_reg ||
        (check_key_high_eq_reg && (pending_time_ns_low >= judged_key_low_reg));

  // Every START and line event takes the pending word once its own time under
  // that word reaches the key. Items reach this stage in time order, except
  // the event of discarded starts, which takes the word in force. A line
  // event does not adopt a word that was replaced a cycle ago, because a line
  // event right behind it would find neither word in its fields.
  wire check_is_item = check_is_start || (check_is_line && !check_owed_reg && !check_replaced_reg);
  wire item_reach = check_is_item && key_reached;

  // An idle port adopts from its own time, a few cycles after that time
  // reached the key, so that every item still in flight lies past the key.
  reg floor_reg;
  reg [1:0] floor_age_reg;
  wire floor_adopt = floor_reg && (floor_age_reg == 2'd3);
  wire floor_hit = check_idle_reg && key_reached && judged_valid_reg && pending_valid_reg &&
        !check_replaced_reg;

  // The first word after a reset is adopted whatever its key, because the port
  // time restarts from 0 and cannot be judged until the servo acquires it.
  reg restart_reg;

  // The item behind an adoption had its fields under the active word computed
  // against the old one, so it adopts the same word again.
  reg follow_reg;
  wire adopt = judged_valid_reg && (restart_reg || item_reach || floor_adopt || follow_reg);

  always @(posedge clk) begin
    if (!rst_n || core_close) begin
      follow_reg <= 1'b0;
    end else begin
      follow_reg <= adopt && !follow_reg && !check_replaced_reg;
    end
  end

  wire [`ISL_TAG_W-1:0] item_tag = adopt ? judged_tag_reg : active_tag_reg;

  wire [`ISL_KIND_W-1:0] start_kind = adopt ? check_kind_pending_reg : check_kind_cur_reg;
  wire [1:0] start_frame = adopt ? check_frame_pending_reg : check_frame_cur_reg;
  wire [1:0] start_frag = adopt ? check_frag_pending_reg : check_frag_cur_reg;
  wire start_bad_pre = adopt ? check_bad_pre_pending_reg : check_bad_pre_cur_reg;
  wire [`ISL_TIME_W-1:0] start_time = adopt ? check_time_pending_reg : check_time_cur_reg;
  wire start_enable = adopt ? judged_enable_reg : active_enable_reg;
  wire start_preempt = adopt ? judged_preempt_reg : active_preempt_reg;
  wire [`ISL_LEN_W-1:0] start_max_len = adopt ? judged_max_len_reg : active_max_len_reg;
  wire [`ISL_TIME_W-1:0] line_time = adopt ? check_time_pending_reg : check_time_cur_reg;

  wire frame_match = frame_open_reg && (start_frame == frame_number_reg) && (start_frag == frame_expect_reg);
  wire start_is_cont = (start_kind == `ISL_KIND_CONT);
  wire frag_break = start_is_cont && !frame_match;
  wire resume = start_is_cont && frame_match;

  // -------------------------------------------------------------------------
  // Hold stage: CRC step
  // -------------------------------------------------------------------------
  // The step is linear, so the data and each possible base run through
  // their own XOR trees. The base is chosen by the adoption and fragment
  // checks late in the cycle, and then meets only the final XOR.
  wire [CRC_W-1:0] crc_of_data;
  wire [CRC_W-1:0] crc_of_frame;
  wire [CRC_W-1:0] crc_of_init;
  wire [CRC_W-1:0] crc_of_check;

  isl_crc32_x64 u_crc_data (
      .crc_in (CRC_ZERO),
      .data   (hold_data_reg),
      .count  (crc_count),
      .crc_out(crc_of_data)
  );

  isl_crc32_x64 u_crc_frame (
      .crc_in (frame_crc_reg),
      .data   (DATA_ZERO),
      .count  (crc_count),
      .crc_out(crc_of_frame)
  );

  isl_crc32_x64 u_crc_init (
      .crc_in (CRC_INIT),
      .data   (DATA_ZERO),
      .count  (crc_count),
      .crc_out(crc_of_init)
  );

  isl_crc32_x64 u_crc_check (
      .crc_in (check_crc_reg),
      .data   (DATA_ZERO),
      .count  (crc_count),
      .crc_out(crc_of_check)
  );

  wire [CRC_W-1:0] crc_of_base = check_is_start ? (resume ? crc_of_frame : crc_of_init) : crc_of_check;
  wire [CRC_W-1:0] crc_next = crc_of_data ^ crc_of_base;

  // -------------------------------------------------------------------------
  // Hold stage: latency compensation and key compare
  // -------------------------------------------------------------------------
  // The compensation is subtracted from the lower 32 bits only. The bits
  // above take the borrow by a select, so that the sign and carry that pick
  // the upper time half follow a 32-bit chain, not a 42-bit one.
  localparam UPPER_W = LOW_SUM_W - `ISL_LATCOMP_W;

  function automatic [LOW_DIFF_W-1:0] compensate;
    input [LOW_SUM_W-1:0] sum;
    input [`ISL_LATCOMP_W-1:0] latcomp;
    reg [`ISL_LATCOMP_W:0] low;
    reg [UPPER_W-1:0] upper;
    begin
      low = {1'b0, sum[`ISL_LATCOMP_W-1:0]} - {1'b0, latcomp};
      upper = sum[LOW_SUM_W-1:`ISL_LATCOMP_W];
      compensate = {
        low[`ISL_LATCOMP_W] && (upper == {UPPER_W{1'b0}}),
        low[`ISL_LATCOMP_W] ? upper - 1'b1 : upper,
        low[`ISL_LATCOMP_W-1:0]
      };
    end
  endfunction

  wire [LOW_DIFF_W-1:0] low_cur = compensate(hold_low_reg, active_latcomp_reg);
  wire [LOW_DIFF_W-1:0] low_pending = compensate(hold_low_reg, pending_latcomp);

  wire [    HALF_W-1:0] high_cur = low_cur[LOW_DIFF_W-1] ? hold_high_dec_reg :
                                     (low_cur[HALF_W] ? hold_high_inc_reg : hold_high_reg);
  wire [    HALF_W-1:0] high_pending = low_pending[LOW_DIFF_W-1] ? hold_high_dec_reg :
                                         (low_pending[HALF_W] ? hold_high_inc_reg : hold_high_reg);

  wire [HALF_W-1:0] key_high = pending_key[`ISL_NS_W-1:KEY_LOW_W];
  wire key_gt_dec = hold_high_dec_reg > key_high;
  wire key_gt_same = hold_high_reg > key_high;
  wire key_gt_inc = hold_high_inc_reg > key_high;
  wire key_eq_dec = hold_high_dec_reg == key_high;
  wire key_eq_same = hold_high_reg == key_high;
  wire key_eq_inc = hold_high_inc_reg == key_high;
  wire key_high_gt = low_pending[LOW_DIFF_W-1] ? key_gt_dec : (low_pending[HALF_W] ? key_gt_inc : key_gt_same);
  wire key_high_eq = low_pending[LOW_DIFF_W-1] ? key_eq_dec : (low_pending[HALF_W] ? key_eq_inc : key_eq_same);

  // -------------------------------------------------------------------------
  // Hold stage: classification under both words
  // -------------------------------------------------------------------------
  wire [`ISL_KIND_W-1:0] kind_cur;
  wire [1:0] frame_cur;
  wire [1:0] frag_cur;
  wire bad_pre_cur;
  wire [`ISL_KIND_W-1:0] kind_pending;
  wire [1:0] frame_pending;
  wire [1:0] frag_pending;
  wire bad_pre_pending;

  isl_rx_classify u_classify_cur (
      .header      (hold_data_reg[`ISL_RXD_W-1:8]),
      .codes       (active_codes_reg),
      .preempt     (active_preempt_reg),
      .kind        (kind_cur),
      .frame       (frame_cur),
      .frag        (frag_cur),
      .bad_preamble(bad_pre_cur)
  );

  isl_rx_classify u_classify_pending (
      .header      (hold_data_reg[`ISL_RXD_W-1:8]),
      .codes       (pending_reg[`ISL_PCFG_CODES]),
      .preempt     (pending_reg[`ISL_PCFG_PREEMPT]),
      .kind        (kind_pending),
      .frame       (frame_pending),
      .frag        (frag_pending),
      .bad_preamble(bad_pre_pending)
  );

  // -------------------------------------------------------------------------
  // Check stage registers
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
      check_type_reg  <= `ISL_RXT_DATA;
      check_idle_reg  <= 1'b0;
      check_owed_reg  <= 1'b0;
    end else begin
      check_valid_reg <= hold_emit;
      check_type_reg  <= hold_entry_type;
      check_idle_reg  <= !hold_valid_reg;
      check_owed_reg  <= hold_owed_reg;
    end
  end

  always @(posedge clk) begin
    check_payload_reg         <= hold_payload;
    check_nbytes_reg          <= hold_out_nbytes;
    check_last_reg            <= hold_last;
    check_giant_reg           <= hold_out_giant;
    check_code_err_reg        <= hold_out_code_err;
    check_code_lanes_reg      <= hold_code_lanes;
    check_len_reg             <= hold_out_len;
    check_crc_reg             <= crc_next;
    check_octets_reg          <= check_octets;
    check_time_cur_reg        <= {high_cur, low_cur[HALF_W-1:0]};
    check_time_pending_reg    <= {high_pending, low_pending[HALF_W-1:0]};
    check_key_high_gt_reg     <= key_high_gt;
    check_key_high_eq_reg     <= key_high_eq;
    check_locked_reg          <= hold_locked_reg;
    check_kind_cur_reg        <= kind_cur;
    check_frame_cur_reg       <= frame_cur;
    check_frag_cur_reg        <= frag_cur;
    check_bad_pre_cur_reg     <= bad_pre_cur;
    check_kind_pending_reg    <= kind_pending;
    check_frame_pending_reg   <= frame_pending;
    check_frag_pending_reg    <= frag_pending;
    check_bad_pre_pending_reg <= bad_pre_pending;
    check_line_kind_reg       <= hold_line_kind_reg;
    check_line_data_reg       <= hold_line_data_reg;
  end

  // -------------------------------------------------------------------------
  // Check stage: check result and frame context
  // -------------------------------------------------------------------------
  wire [CRC_W-1:0] crc_result = ~check_crc_reg;
  reg [`ISL_CHK_W-1:0] check_result;

  always @* begin
    if (check_len_reg < CHECK_OCTETS) begin
      check_result = `ISL_CHK_NONE;
    end else if (check_octets_reg == crc_result) begin
      check_result = `ISL_CHK_FCS;
    end else if (check_octets_reg == (crc_result ^ MCRC_MASK)) begin
      check_result = `ISL_CHK_MCRC;
    end else begin
      check_result = `ISL_CHK_BAD;
    end
  end

  wire packet_preemptable = (packet_kind_reg == `ISL_KIND_START) || (packet_kind_reg == `ISL_KIND_CONT);
  wire frame_update = check_is_data && check_last_reg && packet_preemptable;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_open_reg <= 1'b0;
    end else if (frame_update) begin
      frame_open_reg <= (check_result == `ISL_CHK_MCRC);
    end else if (check_is_start && !start_preempt) begin
      frame_open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (frame_update) begin
      frame_number_reg <= packet_frame_reg;
      frame_expect_reg <= (packet_kind_reg == `ISL_KIND_START) ? 2'd0 : packet_frag_reg + 2'd1;
      frame_crc_reg    <= check_crc_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_enable_reg  <= 1'b0;
      packet_kind_reg    <= `ISL_KIND_EXPRESS;
      packet_max_len_reg <= `ISL_MAX_LEN_RESET;
      packet_tag_reg     <= {`ISL_TAG_W{1'b0}};
    end else if (check_is_start) begin
      packet_enable_reg  <= start_enable;
      packet_kind_reg    <= start_kind;
      packet_max_len_reg <= start_max_len;
      packet_tag_reg     <= item_tag;
    end
  end

  always @(posedge clk) begin
    if (check_is_start) begin
      packet_frame_reg <= start_frame;
      packet_frag_reg  <= start_frag;
    end
  end

  // -------------------------------------------------------------------------
  // Configuration registers
  // -------------------------------------------------------------------------
  wire [`ISL_LEN_W-1:0] adopted_max_len = (pending_max_len < `ISL_RX_MIN_MAX_LEN) ? `ISL_RX_MIN_MAX_LEN : pending_max_len;

  // A core reset closes the FIFO. The port then returns to its reset word and
  // drops a pending one, so that it agrees with the core units from there on.
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_open_reg <= 1'b0;
    end else begin
      fifo_open_reg <= fifo_open;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || core_close) begin
      active_enable_reg  <= 1'b0;
      active_preempt_reg <= 1'b0;
      active_max_len_reg <= `ISL_MAX_LEN_RESET;
      active_latcomp_reg <= {`ISL_LATCOMP_W{1'b0}};
      active_codes_reg   <= `ISL_CT_RESET;
      active_tag_reg     <= {`ISL_TAG_W{1'b0}};
    end else if (adopt) begin
      active_enable_reg  <= judged_enable_reg;
      active_preempt_reg <= judged_preempt_reg;
      active_max_len_reg <= judged_max_len_reg;
      active_latcomp_reg <= judged_latcomp_reg;
      active_codes_reg   <= judged_codes_reg;
      active_tag_reg     <= judged_tag_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || cfg_valid || adopt || core_close) begin
      floor_reg     <= 1'b0;
      floor_age_reg <= 2'd0;
    end else if (floor_reg) begin
      if (floor_age_reg != 2'd3) floor_age_reg <= floor_age_reg + 2'd1;
    end else if (floor_hit) begin
      floor_reg <= 1'b1;
    end
  end

  // A new word can replace the pending one between the hold and check stages.
  // The check stage therefore keeps a copy of the word its fields were computed
  // against and adopts that copy, so that every mPacket is judged by one word.
  always @(posedge clk) begin
    if (!rst_n || core_close) begin
      check_replaced_reg <= 1'b0;
      judged_valid_reg   <= 1'b0;
    end else begin
      check_replaced_reg <= cfg_valid;
      judged_valid_reg   <= pending_valid_reg;
    end
  end

  always @(posedge clk) begin
    judged_enable_reg  <= pending_reg[`ISL_PCFG_ENABLE];
    judged_preempt_reg <= pending_reg[`ISL_PCFG_PREEMPT];
    judged_max_len_reg <= adopted_max_len;
    judged_latcomp_reg <= pending_latcomp;
    judged_codes_reg   <= pending_reg[`ISL_PCFG_CODES];
    judged_tag_reg     <= pending_reg[`ISL_PCFG_TAG];
    judged_key_low_reg <= pending_key[KEY_LOW_W-1:0];
  end

  // A word that replaced the adopted copy stays pending
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
    end else if (cfg_valid) begin
      pending_valid_reg <= 1'b1;
    end else if (core_close) begin
      pending_valid_reg <= 1'b0;
    end else if (adopt && !check_replaced_reg) begin
      pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cfg_valid) pending_reg <= cfg_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_reg <= 1'b1;
    end else if (adopt) begin
      restart_reg <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Entry assembly
  // -------------------------------------------------------------------------
  reg [2:0] first_code_lane;
  integer code_lane;

  always @* begin
    first_code_lane = 3'd0;
    for (code_lane = `ISL_LANES - 1; code_lane >= 0; code_lane = code_lane - 1) begin
      if (check_code_lanes_reg[code_lane]) first_code_lane = code_lane[2:0];
    end
  end

  reg                   entry_valid;
  reg  [`ISL_RXD_W-1:0] entry_payload;
  reg  [    CTRL_W-1:0] entry_ctrl;

  wire [`ISL_TAG_W-1:0] entry_tag = check_is_data ? packet_tag_reg : item_tag;

  always @* begin
    entry_valid   = 1'b0;
    entry_payload = check_payload_reg;
    entry_ctrl    = {CTRL_W{1'b0}};
    if (check_is_start) begin
      entry_valid                     = start_enable;
      entry_payload                   = start_time[`ISL_TIME_W-1:`ISL_FRAC_W];
      entry_ctrl[`ISL_RXS_FRAC]       = start_time[`ISL_FRAC_W-1:0];
      entry_ctrl[`ISL_RXS_KIND]       = start_kind;
      entry_ctrl[`ISL_RXS_FRAME]      = start_frame;
      entry_ctrl[`ISL_RXS_FRAG]       = start_frag;
      entry_ctrl[`ISL_RXS_FRAG_BREAK] = frag_break;
      entry_ctrl[`ISL_RXS_BAD_PRE]    = start_bad_pre;
      entry_ctrl[`ISL_RXS_UNLOCKED]   = !check_locked_reg;
      entry_ctrl[`ISL_RXS_PREEMPT]    = start_preempt;
      entry_ctrl[`ISL_RXS_CODE_ERR]   = |check_code_lanes_reg;
    end else if (check_is_line) begin
      entry_valid                  = adopt ? judged_enable_reg : active_enable_reg;
      entry_payload                = line_time[`ISL_TIME_W-1:`ISL_FRAC_W];
      entry_ctrl[`ISL_RXL_FRAC]    = line_time[`ISL_FRAC_W-1:0];
      entry_ctrl[`ISL_RXL_KIND]    = check_line_kind_reg;
      entry_ctrl[`ISL_RXL_OS_DATA] = check_line_data_reg;
    end else if (check_is_data) begin
      entry_valid                    = packet_enable_reg;
      entry_ctrl[`ISL_RXD_NBYTES]    = check_nbytes_reg;
      entry_ctrl[`ISL_RXD_LAST]      = check_last_reg;
      entry_ctrl[`ISL_RXD_WCODE]     = |check_code_lanes_reg;
      entry_ctrl[`ISL_RXD_WCODE_OCT] = first_code_lane;
      if (check_last_reg) begin
        entry_ctrl[`ISL_RXD_CHK]      = check_result;
        entry_ctrl[`ISL_RXD_CODE_ERR] = check_code_err_reg;
        entry_ctrl[`ISL_RXD_GIANT]    = check_giant_reg;
        entry_ctrl[`ISL_RXD_RUNT]     = (check_len_reg < `ISL_RX_RUNT_LEN);
        entry_ctrl[`ISL_RXD_LEN]      = check_len_reg;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Output register and FIFO gate
  // -------------------------------------------------------------------------
  reg                  out_valid_reg;
  reg [    TYPE_W-1:0] out_type_reg;
  reg                  out_last_reg;
  reg [`ISL_RXE_W-1:0] out_entry_reg;
  reg                  delivering_reg;
  reg                  delivering_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= entry_valid;
    end
  end

  always @(posedge clk) begin
    out_type_reg  <= check_type_reg;
    out_last_reg  <= check_last_reg;
    out_entry_reg <= {entry_tag, check_type_reg, entry_payload, entry_ctrl};
  end

  // An mPacket is written whole or from its start until the FIFO closes, never
  // from its middle, so the core side sees a truncation it can close.
  wire out_is_start = (out_type_reg == `ISL_RXT_START);
  wire out_is_data = (out_type_reg == `ISL_RXT_DATA);

  always @* begin
    delivering_next = delivering_reg;
    if (out_valid_reg && out_is_start) begin
      delivering_next = fifo_open;
    end else if (out_valid_reg && out_is_data) begin
      delivering_next = delivering_reg && fifo_open && !out_last_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delivering_reg <= 1'b0;
    end else begin
      delivering_reg <= delivering_next;
    end
  end

  assign m_valid = out_valid_reg && fifo_open && (!out_is_data || delivering_reg);
  assign m_entry = out_entry_reg;

endmodule
