// =============================================================================
// isl_frer_checker.sv : FRER row table and side array assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

// -----------------------------------------------------------------------------
// Row table, read queue and write-back buffer
// -----------------------------------------------------------------------------
module isl_frer_rows_checker (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [                `ISL_FRER_RT-1:0] ent_valid_reg,
    input logic [                `ISL_FRER_RT-1:0] ent_ready_reg,
    input logic [  `ISL_FRER_RT*`ISL_FRER_AW-1:0] m_handles,
    input logic [                `ISL_FRER_WB-1:0] wb_valid_reg,
    input logic [                `ISL_FRER_AW-1:0] wb_handle_reg        [`ISL_FRER_WB],
    input logic                                    rd_valid_reg,
    input logic [             `ISL_FRER_RT_AW-1:0] rd_entry_reg,
    input logic [                `ISL_FRER_AW-1:0] rd_handle_reg,
    input logic [             `ISL_FRER_RDQ_AW:0] rdq_head_reg,
    input logic [             `ISL_FRER_RDQ_AW:0] rdq_tail_reg,
    input logic [             `ISL_FRER_ALLOC-1:0] rank_valid,
    input logic [             `ISL_FRER_ALLOC-1:0] slot_valid,
    input logic [             `ISL_FRER_ALLOC-1:0] slot_dirty,
    input logic [             `ISL_FRER_ALLOC-1:0] push_valid,
    input logic [                           6-1:0] s_wr_valid,
    input logic [         6*`ISL_FRER_RT_AW-1:0] s_wr_entry
);

  localparam int E = `ISL_FRER_RT;
  localparam int AW = `ISL_FRER_AW;
  localparam int EW = `ISL_FRER_RT_AW;

  // Read data go only into an entry that holds the stream and waits for it
  a_read_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_reg |-> ent_valid_reg[rd_entry_reg] && !ent_ready_reg[rd_entry_reg] &&
      m_handles[rd_entry_reg*AW+:AW] == rd_handle_reg);

  // No row waits in the buffer while its stream is in the table
  for (genvar w = 0; w < `ISL_FRER_WB; w++) begin : g_buffer
    for (genvar e = 0; e < E; e++) begin : g_entry
      a_not_both :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(wb_valid_reg[w] && ent_valid_reg[e] && wb_handle_reg[w] == m_handles[e*AW+:AW]));
    end
  end

  // One handle in one entry at most
  for (genvar a = 0; a < E; a++) begin : g_one
    for (genvar b = a + 1; b < E; b++) begin : g_other
      a_one_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(ent_valid_reg[a] && ent_valid_reg[b] && m_handles[a*AW+:AW] == m_handles[b*AW+:AW]));
    end
  end

  // Every dirty victim finds a place, and the read queue never overflows
  for (genvar k = 0; k < `ISL_FRER_ALLOC; k++) begin : g_victim
    a_victim_place :
    assert property (@(posedge clk) disable iff (!rst_n)
        rank_valid[k] && slot_valid[k] && slot_dirty[k] |-> push_valid[k]);
  end

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (`ISL_FRER_RDQ_AW + 1)'(rdq_tail_reg - rdq_head_reg) <= (1 << `ISL_FRER_RDQ_AW));

  // V2 writes only rows of entries that hold their stream
  for (genvar k = 0; k < 6; k++) begin : g_write
    a_write_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_wr_valid[k] |-> ent_valid_reg[s_wr_entry[k*EW+:EW]] && ent_ready_reg[s_wr_entry[k*EW+:EW]]);
  end

endmodule

bind isl_frer_rows isl_frer_rows_checker u_checker (.*);

// -----------------------------------------------------------------------------
// Side array and row-ready flags
// -----------------------------------------------------------------------------
module isl_frer_checker (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [`ISL_FRER_SOURCES*`ISL_FRER_LANE_Q-1:0] m_row_ok,
    input logic [                  8*`ISL_FRER_LANE_Q-1:0] side_valid_reg,
    input logic [                 `ISL_FRER_SIDE_W-1:0] side_code_reg   [8*`ISL_FRER_LANE_Q],
    input logic [                  `ISL_FRER_RT_AW-1:0] side_entry_reg  [8*`ISL_FRER_LANE_Q],
    input logic [                     `ISL_FRER_RT-1:0] ent_valid_reg,
    input logic [                     `ISL_FRER_RT-1:0] ent_ready_reg,
    input logic [                     `ISL_FRER_RT-1:0] ent_issued_reg,
    input logic [       `ISL_FRER_RT*`ISL_FRER_AW-1:0] table_handles,
    input logic [                  `ISL_FRER_SLOTS-1:0] v1_valid,
    input logic [  `ISL_FRER_SLOTS*`ISL_FRER_RT_AW-1:0] g_entry,
    input logic [     `ISL_FRER_SLOTS*`ISL_FRER_AW-1:0] ev_handle
);

  localparam int N = `ISL_FRER_SOURCES * `ISL_FRER_LANE_Q;
  localparam int AW = `ISL_FRER_AW;
  localparam int EW = `ISL_FRER_RT_AW;

  // A row-ready flag of a frame end with a row is set only once its read
  // has issued, and its entry still holds the row or the read
  for (genvar n = 0; n < N; n++) begin : g_lane
    a_row_ok_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_row_ok[n] && side_valid_reg[n] && side_code_reg[n] == `ISL_FRER_SIDE_ROW |->
        ent_valid_reg[side_entry_reg[n]] && (ent_ready_reg[side_entry_reg[n]] || ent_issued_reg[side_entry_reg[n]]));
  end

  // Stage G took the row of the slot's own stream from a ready entry
  for (genvar j = 0; j < `ISL_FRER_SLOTS; j++) begin : g_slot
    a_row_of_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
        v1_valid[j] |-> ent_valid_reg[g_entry[j*EW+:EW]] && ent_ready_reg[g_entry[j*EW+:EW]] &&
        table_handles[g_entry[j*EW+:EW]*AW+:AW] == ev_handle[j*AW+:AW]);
  end

endmodule

bind isl_frer isl_frer_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_row_ok     (m_row_ok),
    .side_valid_reg   (u_lanes.side_valid_reg),
    .side_code_reg    (u_lanes.side_code_reg),
    .side_entry_reg   (u_lanes.side_entry_reg),
    .ent_valid_reg    (u_rows.ent_valid_reg),
    .ent_ready_reg    (u_rows.ent_ready_reg),
    .ent_issued_reg   (u_rows.ent_issued_reg),
    .table_handles(table_handles),
    .v1_valid     (v1_valid),
    .g_entry      (g_entry),
    .ev_handle    (ev_handle)
);

// -----------------------------------------------------------------------------
// Stream state against serial execution
// -----------------------------------------------------------------------------
module isl_frer_state_checker (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         cmd_accept,
    input logic [                                  1:0] accept_code,
    input logic [                     `ISL_FRER_AW-1:0] accept_handle,
    input logic [                  `ISL_FRER_TMO_W-1:0] timeout_arg,
    input logic [                  `ISL_FRER_TMO_W-1:0] global_tmo,
    input logic [                  `ISL_FRER_SLOTS-1:0] v1_valid,
    input logic                                         v1_cmd_valid,
    input logic [     `ISL_FRER_SLOTS*`ISL_FRER_AW-1:0] ev_handle,
    input logic [  `ISL_FRER_SLOTS*`ISL_FRER_SEQ_W-1:0] ev_seq,
    input logic [        `ISL_FRER_SLOTS*`ISL_NS_W-1:0] ev_time,
    input logic [                                6-1:0] wr_valid,
    input logic [                   6*`ISL_FRER_AW-1:0] wr_handle,
    input logic [                 6*`ISL_FRER_ST_W-1:0] wr_row,
    input logic                                         mem_en,
    input logic                                         mem_we,
    input logic [                     `ISL_FRER_AW-1:0] mem_addr,
    input logic [                   `ISL_FRER_ST_W-1:0] mem_wdata
);

  localparam int S = `ISL_FRER_SLOTS;
  localparam int AW = `ISL_FRER_AW;
  localparam int STW = `ISL_FRER_ST_W;
  localparam int TW = `ISL_FRER_TMO_W;
  localparam int NW = `ISL_NS_W;
  localparam int SW = `ISL_FRER_SEQ_W;
  localparam logic [STW-1:0] CLEARED = STW'(1) << `ISL_FRER_ST_TAKE_ANY;

  // One frame of section 20.3 applied to a row
  function automatic logic [STW-1:0] apply_frame(input logic [STW-1:0] row, input logic [SW-1:0] number,
                                                 input logic [NW-1:0] frame_time,
                                                 input logic [TW-1:0] global_value);
    logic [SW-1:0] recovery = row[`ISL_FRER_ST_SEQ];
    logic [127:0] history = row[`ISL_FRER_ST_HIST];
    logic take_any = row[`ISL_FRER_ST_TAKE_ANY];
    logic [7:0] fill = row[`ISL_FRER_ST_FILL];
    logic [NW-1:0] last = row[`ISL_FRER_ST_LAST];
    logic [TW-1:0] timeout = row[`ISL_FRER_ST_TMO];
    logic [TW-1:0] limit = (timeout != '0) ? timeout : global_value;
    logic [SW-1:0] distance;
    logic [6:0] behind;
    logic [8:0] wider;
    if (!take_any && limit != '0 && frame_time - last >= (NW'(limit) << `ISL_FRER_TMO_SHIFT)) begin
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
    apply_frame                         = row;
    apply_frame[`ISL_FRER_ST_SEQ]       = recovery;
    apply_frame[`ISL_FRER_ST_HIST]      = history;
    apply_frame[`ISL_FRER_ST_TAKE_ANY]  = take_any;
    apply_frame[`ISL_FRER_ST_FILL]      = fill;
    apply_frame[`ISL_FRER_ST_LAST]      = last;
  endfunction

  // Command register and GLOBAL_TMO as software wrote them
  logic [   1:0] code_reg;
  logic [AW-1:0] handle_reg;
  logic [TW-1:0] arg_reg;
  logic [TW-1:0] global_at_g_reg;

  always_ff @(posedge clk) begin
    global_at_g_reg <= global_tmo;
    if (cmd_accept) begin
      code_reg   <= accept_code;
      handle_reg <= accept_handle;
      arg_reg    <= timeout_arg;
    end
  end

  // Rows of one batch applied one by one, the frame ends in slot order and
  // then the command, starting from each stream's row before the batch
  function automatic logic [6*STW-1:0] serial_batch(
      input logic [6*STW-1:0] start, input logic [6-1:0] valid, input logic [6*AW-1:0] handle,
      input logic [S*SW-1:0] number, input logic [S*NW-1:0] frame_time, input logic [TW-1:0] global_value,
      input logic [1:0] code, input logic [TW-1:0] argument);
    logic [6*STW-1:0] step;
    logic [  STW-1:0] row;
    for (int j = 0; j < 6; j++) begin
      row = start[j*STW+:STW];
      for (int k = 0; k < j; k++) begin
        if (valid[k] && handle[k*AW+:AW] == handle[j*AW+:AW]) begin
          row = step[k*STW+:STW];
        end
      end
      if (j < S) begin
        row = apply_frame(row, number[j*SW+:SW], frame_time[j*NW+:NW], global_value);
      end else if (code == `ISL_FRER_CODE_CLEAR) begin
        row = CLEARED | (row & (STW'({TW{1'b1}}) << `ISL_FRER_ST_TMO_LSB));
      end else if (code == `ISL_FRER_CODE_TMO) begin
        row[`ISL_FRER_ST_TMO] = argument;
      end
      step[j*STW+:STW] = row;
    end
    // Every position gives the last row of its stream in the batch
    for (int j = 0; j < 6; j++) begin
      serial_batch[j*STW+:STW] = step[j*STW+:STW];
      for (int k = j + 1; k < 6; k++) begin
        if (valid[k] && handle[k*AW+:AW] == handle[j*AW+:AW]) begin
          serial_batch[j*STW+:STW] = step[k*STW+:STW];
        end
      end
    end
  endfunction

  // Serial state of every stream, updated in V1 order
  logic [STW-1:0] state_reg[`ISL_FRER_STREAMS];
  logic [    6-1:0] touched;
  logic [ 6*AW-1:0] touched_handle;
  logic [6*STW-1:0] before_row;
  logic [6*STW-1:0] final_row;

  always_comb begin
    touched = '0;
    touched_handle = '0;
    for (int j = 0; j < S; j++) begin
      touched[j] = v1_valid[j];
      touched_handle[j*AW+:AW] = ev_handle[j*AW+:AW];
    end
    touched[S] = v1_cmd_valid;
    touched_handle[S*AW+:AW] = handle_reg;
    for (int j = 0; j < 6; j++) begin
      before_row[j*STW+:STW] = state_reg[touched_handle[j*AW+:AW]];
    end
    final_row = serial_batch(before_row, touched, touched_handle, ev_seq, ev_time, global_at_g_reg, code_reg,
                             arg_reg);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < `ISL_FRER_STREAMS; h++) begin
        state_reg[h] <= CLEARED;
      end
    end else begin
      for (int j = 0; j < 6; j++) begin
        if (touched[j]) begin
          state_reg[touched_handle[j*AW+:AW]] <= final_row[j*STW+:STW];
        end
      end
    end
  end

  // Rows after each batch, compared two cycles later when V2 writes them
  logic [     6-1:0] expect_valid_reg [2];
  logic [  6*AW-1:0] expect_handle_reg[2];
  logic [ 6*STW-1:0] expect_reg       [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_reg[0] <= '0;
      expect_valid_reg[1] <= '0;
    end else begin
      expect_valid_reg[0] <= touched;
      expect_valid_reg[1] <= expect_valid_reg[0];
    end
    expect_handle_reg[0] <= touched_handle;
    expect_handle_reg[1] <= expect_handle_reg[0];
    expect_reg[0]        <= final_row;
    expect_reg[1]        <= expect_reg[0];
  end

  // Each row that V2 writes matches the row of its stream after the batch
  logic [6-1:0] serial_ok;

  always_comb begin
    for (int k = 0; k < 6; k++) begin
      serial_ok[k] = 1'b0;
      for (int j = 0; j < 6; j++) begin
        if (expect_valid_reg[1][j] && expect_handle_reg[1][j*AW+:AW] == wr_handle[k*AW+:AW] &&
            expect_reg[1][j*STW+:STW] == wr_row[k*STW+:STW]) begin
          serial_ok[k] = 1'b1;
        end
      end
    end
  end

  // A row that V2 writes into the table is its stream's serial state after
  // the batch
  for (genvar k = 0; k < 6; k++) begin : g_row
    a_row_serial :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[k] |-> serial_ok[k]);
  end

  // A row written to the state memory is its stream's serial state
  a_memory_serial :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_en && mem_we |-> mem_wdata == state_reg[mem_addr]);

endmodule

bind isl_frer isl_frer_state_checker u_state_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_accept   (cmd_accept),
    .accept_code  (accept_code),
    .accept_handle(accept_handle),
    .timeout_arg  (timeout_arg),
    .global_tmo   (global_tmo),
    .v1_valid     (v1_valid),
    .v1_cmd_valid (v1_cmd_valid),
    .ev_handle    (ev_handle),
    .ev_seq       (ev_seq),
    .ev_time      (ev_time),
    .wr_valid     (wr_valid),
    .wr_handle    (wr_handle),
    .wr_row       (wr_row),
    .mem_en       (u_rows.mem_en),
    .mem_we       (u_rows.mem_we),
    .mem_addr     (u_rows.mem_addr),
    .mem_wdata    (u_rows.mem_wdata)
);
