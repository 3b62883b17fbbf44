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
