// =============================================================================
// rmw_serial.sv : FRER stream state against serial execution
// =============================================================================

`default_nettype none
`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module rmw_serial #(
    parameter TIME_W = 12,
    parameter SEQ_W  = 9,
    parameter USED   = 2
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [            `ISL_FRER_AW-1:0] watch,

    // Lane: arrivals on sources 0 and 1, releases into slots below USED
    input wire [                        1:0] arr_go,
    input wire [     2*`ISL_FRER_LANE_AW-1:0] arr_index,
    input wire [                        1:0] arr_row,
    input wire [          2*`ISL_FRER_AW-1:0] arr_handle,
    input wire [                  2*SEQ_W-1:0] arr_seq,
    input wire [                 2*TIME_W-1:0] arr_time,
    input wire [        `ISL_FRER_SLOTS-1:0] rel_go,
    input wire [        `ISL_FRER_SLOTS-1:0] rel_source,
    input wire [`ISL_FRER_SLOTS*`ISL_FRER_LANE_AW-1:0] rel_index,

    // Stream table hints of the four ports
    input wire [             `ISL_PORTS-1:0] sid_valid,
    input wire [`ISL_PORTS*`ISL_FRER_AW-1:0] sid_handle,

    // Register writes: CMD, TIMEOUT_ARG or GLOBAL_TMO
    input wire       bus_go,
    input wire [1:0] bus_select,
    input wire [1:0] bus_high,
    input wire [9:0] bus_low,

    // Counter pipeline outputs
    input wire [`ISL_FRER_CQ_ROOM_W-1:0] counts_room,
    input wire                           counts_done,
    input wire                           counts_init
);

  localparam S = `ISL_FRER_SLOTS;
  localparam K = `ISL_FRER_SOURCES;
  localparam QA = `ISL_FRER_LANE_AW;
  localparam Q = `ISL_FRER_LANE_Q;
  localparam AW = `ISL_FRER_AW;
  localparam STW = `ISL_FRER_ST_W;
  localparam TW = `ISL_FRER_TMO_W;
  localparam NW = `ISL_NS_W;
  localparam EVW = `ISL_EV_W;
  localparam PHW = `ISL_PH_W;
  localparam N = 2 * Q;
  localparam NA = QA + 1;

  integer j, k, n;

  // -------------------------------------------------------------------------
  // Reset at the start only, one stream watched
  // -------------------------------------------------------------------------
  reg          started_reg = 1'b0;
  reg [AW-1:0] watch_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    watch_reg   <= watch;
  end

  always @* begin
    assume (rst_n == started_reg);
    if (started_reg) begin
      assume (watch == watch_reg);
    end
  end

  // -------------------------------------------------------------------------
  // Lane queues of sources 0 and 1
  // -------------------------------------------------------------------------
  reg  [       N-1:0] held_reg;
  reg  [       N-1:0] need_row_reg;
  reg  [      AW-1:0] handle_reg   [0:N-1];
  reg  [        15:0] seq_reg      [0:N-1];
  reg  [  TIME_W-1:0] time_reg     [0:N-1];
  reg  [  TIME_W-1:0] last_time_reg;
  reg  [       N-1:0] settled_reg;
  reg  [     K*Q-1:0] row_ok_reg;

  wire [K*Q-1:0] row_ok;
  wire [   S-1:0] rel_valid = rel_go & ~({S{1'b1}} << USED);
  reg  [   N-1:0] released;
  reg  [  NA-1:0] rel_at       [0:S-1];
  reg  [  NA-1:0] arr_at       [0:1];
  reg  [TIME_W-1:0] order_time;

  always @* begin
    released = {N{1'b0}};
    for (j = 0; j < S; j = j + 1) begin
      rel_at[j] = {rel_source[j], rel_index[j*QA+:QA]};
      if (rel_valid[j]) begin
        released[rel_at[j]] = 1'b1;
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      arr_at[k] = {k[0], arr_index[k*QA+:QA]};
    end
  end

  // Legal releases: an event that is held, once, and an analyzed frame end
  // only when the lane saw its row-ready flag in the cycle before, which
  // holds the lookup of that event when it arrived two or more cycles
  // before. Events leave in time order, and slots from USED on stay empty.
  always @* begin
    order_time = last_time_reg;
    for (j = 0; j < S; j = j + 1) begin
      if (rel_valid[j]) begin
        assume (started_reg);
        assume (settled_reg[rel_at[j]]);
        if (need_row_reg[rel_at[j]]) begin
          assume (row_ok_reg[rel_source[j]*Q+rel_index[j*QA+:QA]]);
        end
        assume (time_reg[rel_at[j]] >= order_time);
        order_time = time_reg[rel_at[j]];
        for (k = 0; k < j; k = k + 1) begin
          assume (!(rel_valid[k] && rel_at[k] == rel_at[j]));
        end
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (arr_go[k]) begin
        assume (started_reg);
        assume (!held_reg[arr_at[k]] || released[arr_at[k]]);
      end
    end
  end

  always @(posedge clk) begin
    row_ok_reg <= row_ok;
    if (!rst_n) begin
      held_reg      <= {N{1'b0}};
      settled_reg   <= {N{1'b0}};
      last_time_reg <= {TIME_W{1'b0}};
    end else begin
      held_reg      <= held_reg & ~released;
      settled_reg   <= held_reg & ~released;
      last_time_reg <= order_time;
      for (k = 0; k < 2; k = k + 1) begin
        if (arr_go[k]) begin
          held_reg[arr_at[k]]    <= 1'b1;
          settled_reg[arr_at[k]] <= 1'b0;
        end
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (arr_go[k]) begin
        need_row_reg[arr_at[k]] <= arr_row[k];
        handle_reg[arr_at[k]]   <= arr_handle[k*AW+:AW];
        seq_reg[arr_at[k]]      <= {{(16 - SEQ_W) {arr_seq[k*SEQ_W+SEQ_W-1]}}, arr_seq[k*SEQ_W+:SEQ_W]};
        time_reg[arr_at[k]]     <= arr_time[k*TIME_W+:TIME_W];
      end
    end
  end

  // Batch presented in the cycle after its releases
  reg [     S-1:0] batch_valid_reg;
  reg [     S-1:0] batch_row_reg;
  reg [S*AW-1:0] batch_handle_reg;
  reg [  S*16-1:0] batch_seq_reg;
  reg [S*TIME_W-1:0] batch_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      batch_valid_reg <= {S{1'b0}};
    end else begin
      batch_valid_reg <= rel_valid;
    end
    for (j = 0; j < S; j = j + 1) begin
      batch_row_reg[j]                   <= need_row_reg[rel_at[j]];
      batch_handle_reg[j*AW+:AW]         <= handle_reg[rel_at[j]];
      batch_seq_reg[j*16+:16]            <= seq_reg[rel_at[j]];
      batch_time_reg[j*TIME_W+:TIME_W]   <= time_reg[rel_at[j]];
    end
  end

  // -------------------------------------------------------------------------
  // Port signals
  // -------------------------------------------------------------------------
  reg [K-1:0] s_arr_valid;
  reg [K*QA-1:0] s_arr_index;
  reg [K-1:0] s_arr_row;
  reg [K*AW-1:0] s_arr_handle;
  reg [S*3-1:0] s_rel_source;
  reg [S*EVW-1:0] s_ev_data;
  reg [EVW-1:0] event_word;
  reg [PHW-1:0] ph_word;
  reg [`ISL_CKEY_W-1:0] class_key;

  always @* begin
    s_arr_valid  = {K{1'b0}};
    s_arr_index  = {K * QA{1'b0}};
    s_arr_row    = {K{1'b0}};
    s_arr_handle = {K * AW{1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      s_arr_valid[k]          = arr_go[k];
      s_arr_index[k*QA+:QA]   = arr_index[k*QA+:QA];
      s_arr_row[k]            = arr_row[k];
      s_arr_handle[k*AW+:AW]  = arr_handle[k*AW+:AW];
    end
    for (j = 0; j < S; j = j + 1) begin
      s_rel_source[j*3+:3] = {2'b00, rel_source[j]};
      class_key = {`ISL_CKEY_W{1'b0}};
      class_key[`ISL_CKEY_RTAG] = batch_row_reg[j];
      ph_word = {PHW{1'b0}};
      ph_word[`ISL_PH_HIT] = 1'b1;
      ph_word[`ISL_PH_CKEY] = class_key;
      ph_word[`ISL_PH_HANDLE] = {{(12 - AW) {1'b0}}, batch_handle_reg[j*AW+:AW]};
      ph_word[`ISL_PH_RSEQ] = batch_seq_reg[j*16+:16];
      event_word = {EVW{1'b0}};
      event_word[`ISL_EV_TIME] = {{(NW - TIME_W) {1'b0}}, batch_time_reg[j*TIME_W+:TIME_W],
                                  {`ISL_FRAC_W{1'b0}}};
      event_word[`ISL_EV_END] = 1'b1;
      event_word[`ISL_EV_FRAME_END] = 1'b1;
      event_word[`ISL_EV_WIRELEN] = 14'd64;
      event_word[`ISL_EV_CHECK] = batch_row_reg[j] ? `ISL_CHK_FCS : `ISL_CHK_BAD;
      event_word[`ISL_EV_PH] = ph_word;
      s_ev_data[j*EVW+:EVW] = event_word;
    end
  end

  // -------------------------------------------------------------------------
  // Register bus, writes only, one access at a time
  // -------------------------------------------------------------------------
  reg        bus_valid_reg;
  reg [11:0] bus_offset_reg;
  reg [31:0] bus_data_reg;
  wire       rb_ack;
  wire [31:0] rb_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_valid_reg <= 1'b0;
    end else if (!bus_valid_reg) begin
      bus_valid_reg <= bus_go;
    end else if (rb_ack) begin
      bus_valid_reg <= 1'b0;
    end
    if (!bus_valid_reg) begin
      case (bus_select)
        2'd1:    bus_offset_reg <= `ISL_FRER_REG_TMO_ARG;
        2'd2:    bus_offset_reg <= `ISL_FRER_REG_TMO_GLOBAL;
        default: bus_offset_reg <= `ISL_FRER_REG_CMD;
      endcase
      bus_data_reg <= {14'd0, bus_high, 6'd0, bus_low};
    end
  end

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire [S-1:0] m_vd_valid;
  wire [S*`ISL_FK_W-1:0] m_vd_kinds;

  isl_frer u_frer (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_time   ({`ISL_TIME_W{1'b0}}),
      .rb_valid    (bus_valid_reg),
      .rb_write    (1'b1),
      .rb_addr     ({8'h07, bus_offset_reg}),
      .rb_wdata    (bus_data_reg),
      .rb_ack      (rb_ack),
      .rb_rdata    (rb_rdata),
      .s_sid_valid (sid_valid),
      .s_sid_hit   (sid_valid),
      .s_sid_handle(sid_handle),
      .s_ph_valid  ({`ISL_PORTS{1'b0}}),
      .s_ph_data   ({`ISL_PORTS * PHW{1'b0}}),
      .s_arr_valid (s_arr_valid),
      .s_arr_index (s_arr_index),
      .s_arr_row   (s_arr_row),
      .s_arr_handle(s_arr_handle),
      .s_rel_valid (rel_valid),
      .s_rel_source(s_rel_source),
      .s_rel_index (rel_index),
      .m_row_ok    (row_ok),
      .s_ev_valid  (batch_valid_reg),
      .s_ev_data   (s_ev_data),
      .m_vd_valid  (m_vd_valid),
      .m_vd_kinds  (m_vd_kinds),
      .snap_valid  (1'b0),
      .snap_key    ({NW{1'b0}})
  );

  // -------------------------------------------------------------------------
  // Registers as software wrote them
  // -------------------------------------------------------------------------
  wire       execute = bus_valid_reg && !rb_ack;
  reg [TW-1:0] tmo_arg_reg;
  reg [TW-1:0] global_reg;
  reg [TW-1:0] global_at_g_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tmo_arg_reg     <= {TW{1'b0}};
      global_reg      <= `ISL_FRER_TMO_RESET;
      global_at_g_reg <= `ISL_FRER_TMO_RESET;
    end else begin
      global_at_g_reg <= global_reg;
      if (execute && bus_offset_reg == `ISL_FRER_REG_TMO_ARG) begin
        tmo_arg_reg <= bus_data_reg;
      end
      if (execute && bus_offset_reg == `ISL_FRER_REG_TMO_GLOBAL) begin
        global_reg <= bus_data_reg;
      end
    end
  end

  // Command accepted by the unit, with its argument of the write cycle
  reg [     1:0] cmd_code_reg;
  reg [  AW-1:0] cmd_handle_reg;
  reg [  TW-1:0] cmd_arg_reg;

  always @(posedge clk) begin
    if (u_frer.cmd_accept) begin
      cmd_code_reg   <= bus_data_reg[1:0];
      cmd_handle_reg <= bus_data_reg[16+:AW];
      cmd_arg_reg    <= tmo_arg_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Serial reference of the watched stream
  // -------------------------------------------------------------------------
  localparam [STW-1:0] CLEARED = {{(STW - 1) {1'b0}}, 1'b1} << `ISL_FRER_ST_TAKE_ANY;

  function [STW-1:0] apply_frame;
    input [STW-1:0] row;
    input [15:0] number;
    input [NW-1:0] frame_time;
    input [TW-1:0] global_value;
    reg [15:0] recovery;
    reg [127:0] history;
    reg take_any;
    reg [7:0] fill;
    reg [NW-1:0] last;
    reg [TW-1:0] timeout;
    reg [TW-1:0] limit;
    reg [15:0] distance;
    reg [6:0] behind;
    reg [8:0] wider;
    begin
      recovery = row[`ISL_FRER_ST_SEQ];
      history  = row[`ISL_FRER_ST_HIST];
      take_any = row[`ISL_FRER_ST_TAKE_ANY];
      fill     = row[`ISL_FRER_ST_FILL];
      last     = row[`ISL_FRER_ST_LAST];
      timeout  = row[`ISL_FRER_ST_TMO];
      limit    = (timeout != {TW{1'b0}}) ? timeout : global_value;

      // Reset timeout
      if (!take_any && limit != {TW{1'b0}} &&
          frame_time - last >= {{(NW - TW - 10) {1'b0}}, limit, 10'd0}) begin
        take_any = 1'b1;
      end

      distance = number - recovery;
      behind   = 7'd0 - distance[6:0];
      wider    = {1'b0, fill} + {2'b00, distance[6:0]};
      if (take_any) begin
        recovery = number;
        history  = 128'd1;
        fill     = 8'd1;
        take_any = 1'b0;
        last     = frame_time;
      end else if (distance >= 16'd128 && distance <= 16'hFF80) begin
        // rogue
      end else if (distance == 16'd0) begin
        // duplicate of R
      end else if (distance[15]) begin
        if (!history[behind]) begin
          history[behind] = 1'b1;
          last            = frame_time;
        end
      end else begin
        history  = (history << distance[6:0]) | 128'd1;
        recovery = number;
        fill     = (wider > 9'd128) ? 8'd128 : wider[7:0];
        last     = frame_time;
      end

      apply_frame = row;
      apply_frame[`ISL_FRER_ST_SEQ] = recovery;
      apply_frame[`ISL_FRER_ST_HIST] = history;
      apply_frame[`ISL_FRER_ST_TAKE_ANY] = take_any;
      apply_frame[`ISL_FRER_ST_FILL] = fill;
      apply_frame[`ISL_FRER_ST_LAST] = last;
    end
  endfunction

  function [STW-1:0] apply_command;
    input [STW-1:0] row;
    input [1:0] code;
    input [TW-1:0] argument;
    begin
      apply_command = row;
      if (code == `ISL_FRER_CODE_CLEAR) begin
        apply_command = CLEARED;
        apply_command[`ISL_FRER_ST_TMO] = row[`ISL_FRER_ST_TMO];
      end else if (code == `ISL_FRER_CODE_TMO) begin
        apply_command[`ISL_FRER_ST_TMO] = argument;
      end
    end
  endfunction

  // The proof starts from the memory that the clearing walk leaves, which
  // the script holds off: every row cleared.
  reg loaded_reg = 1'b0;
  wire [STW-1:0] memory_row = u_frer.u_rows.u_state_ram.g_flops.mem_reg[watch];

  always @(posedge clk) begin
    loaded_reg <= started_reg;
  end

  always @* begin
    if (started_reg && !loaded_reg) begin
      for (n = 0; n < `ISL_FRER_STREAMS; n = n + 1) begin
        assume (u_frer.u_rows.u_state_ram.g_flops.mem_reg[n] == CLEARED);
      end
    end
  end

  // Updates that enter V1 in this cycle, slot order, then the command
  wire [S-1:0] v1_valid = u_frer.v1_valid;
  wire v1_cmd_valid = u_frer.v1_cmd_valid;
  reg [STW-1:0] state_reg;
  reg [STW-1:0] state_before_reg;
  reg [STW-1:0] state_now;
  reg [STW-1:0] state_next;
  reg touched;

  always @* begin
    state_now = loaded_reg ? state_reg : memory_row;
    state_next = state_now;
    touched = 1'b0;
    for (j = 0; j < S; j = j + 1) begin
      if (v1_valid[j] && batch_handle_reg[j*AW+:AW] == watch) begin
        state_next = apply_frame(state_next, batch_seq_reg[j*16+:16],
                                 {{(NW - TIME_W) {1'b0}}, batch_time_reg[j*TIME_W+:TIME_W]},
                                 global_at_g_reg);
        touched = 1'b1;
      end
    end
    if (v1_cmd_valid && cmd_handle_reg == watch) begin
      state_next = apply_command(state_next, cmd_code_reg, cmd_arg_reg);
      touched = 1'b1;
    end
  end

  always @(posedge clk) begin
    state_reg        <= state_next;
    state_before_reg <= state_now;
  end

  // -------------------------------------------------------------------------
  // Rows of V2, cut by the script
  // -------------------------------------------------------------------------
  // The rows and effective timeouts that V2 writes are free, and a row of
  // the watched stream is assumed to be the serial state after its batch, so
  // the proof covers the row table, the buffer, the memory and the forwards
  // into G and V1 but not the chain of V2, which the bound checker covers.
  wire [     6-1:0] wr_valid = u_frer.wr_valid;
  wire [  6*AW-1:0] wr_handle = u_frer.wr_handle;
  wire [ 6*STW-1:0] wr_row = u_frer.wr_row;
  wire [  6*TW-1:0] wr_tmo = u_frer.wr_tmo;
  reg  [   STW-1:0] state_ahead_reg;

  function [TW-1:0] effective;
    input [TW-1:0] timeout;
    input [TW-1:0] global_value;
    begin
      effective = (timeout != {TW{1'b0}}) ? timeout : global_value;
    end
  endfunction

  always @(posedge clk) begin
    state_ahead_reg     <= state_now;
  end

  always @* begin
    if (loaded_reg) begin
      for (k = 0; k < 6; k = k + 1) begin
        if (wr_valid[k] && wr_handle[k*AW+:AW] == watch) begin
          assume (wr_row[k*STW+:STW] == state_before_reg);
          assume (wr_tmo[k*TW+:TW] == effective(state_before_reg[`ISL_FRER_ST_TMO], global_at_g_reg));
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------
  // V1 takes for each slot the state after every batch older than the batch
  // ahead, whose updates the chain applies.
  wire [(S+1)*STW-1:0] v1_row = u_frer.v1_row;
  wire [ (S+1)*TW-1:0] v1_tmo = u_frer.v1_tmo;
  wire                 mem_en = u_frer.u_rows.mem_en;
  wire                 mem_we = u_frer.u_rows.mem_we;
  wire [       AW-1:0] mem_addr = u_frer.u_rows.mem_addr;
  wire [      STW-1:0] mem_wdata = u_frer.u_rows.mem_wdata;
  reg  [        S:0] v1_watch;

  always @* begin
    for (j = 0; j < S; j = j + 1) begin
      v1_watch[j] = v1_valid[j] && batch_handle_reg[j*AW+:AW] == watch;
    end
    v1_watch[S] = v1_cmd_valid && cmd_handle_reg == watch;
  end

  always @* begin
    if (loaded_reg) begin
      // Only analyzed frame ends are analyzed
      for (j = 0; j < S; j = j + 1) begin
        if (v1_valid[j]) begin
          assert (batch_valid_reg[j] && batch_row_reg[j]);
        end
      end

      // Rows and effective timeouts that V1 takes
      for (j = 0; j <= S; j = j + 1) begin
        if (v1_watch[j]) begin
          assert (v1_row[j*STW+:STW] == state_ahead_reg);
          assert (v1_tmo[j*TW+:TW] == effective(state_ahead_reg[`ISL_FRER_ST_TMO], global_at_g_reg));
        end
      end

      // A row written to the state memory is the serial state
      if (mem_en && mem_we && mem_addr == watch) begin
        a_memory_row : assert (mem_wdata == state_now);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Reach
  // -------------------------------------------------------------------------
  reg [2:0] touched_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      touched_age_reg <= 3'd0;
    end else begin
      touched_age_reg <= {touched_age_reg[1:0], touched};
    end
  end

  // Batches one, two and three cycles apart take the batch ahead through the
  // chain, V2's register in V1 and the row being written in G
  always @* begin
    if (started_reg) begin
      c_next : cover (touched && touched_age_reg[0]);
      c_two_ahead : cover (touched && touched_age_reg[1] && !touched_age_reg[0]);
      c_three_ahead : cover (touched && touched_age_reg[2] && touched_age_reg[1:0] == 2'd0);
      c_command : cover (v1_watch[S] && |v1_watch[S-1:0] && cmd_code_reg == `ISL_FRER_CODE_CLEAR);
    end
  end

  wire unused = &{1'b0, m_vd_valid, m_vd_kinds, rb_rdata};

endmodule
