// =============================================================================
// isl_frer_counts_checker.sv : FRER counter pipeline assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module isl_frer_counts_checker (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [                  `ISL_FRER_CQ_SLOTS-1:0] s_rq_valid,
    input logic [`ISL_FRER_CQ_SLOTS*`ISL_FRER_CQ_W-1:0] s_rq_data,
    input logic [                `ISL_FRER_CQ_CLAIM_W-1:0] s_claim,
    input logic [                 `ISL_FRER_CQ_ROOM_W-1:0] m_room,
    input logic                                          walking,
    input logic                                          issue,
    input logic                                          drain,
    input logic                                          mem_en,
    input logic                                          mem_we,
    input logic [                      `ISL_FRER_CQ_W-1:0] queue_head,
    input logic                                          queue_overflow,
    input logic                                          wb_overflow,
    input logic [                 `ISL_FRER_CWB_CNT_W-1:0] wb_used,
    input logic                                          c_valid_reg,
    input logic [                      `ISL_FRER_CQ_W-1:0] c_request_reg,
    input logic [                      `ISL_FRER_CT_W-1:0] c_row_in,
    input logic [                      `ISL_FRER_CT_W-1:0] c_row_next,
    input logic                                          c_writes,
    input logic [                  `ISL_FRER_CQ_CNT_W-1:0] m_queue_used
);

  localparam int N = `ISL_FRER_CQ_SLOTS;
  localparam int QW = `ISL_FRER_CQ_W;
  localparam int CTW = `ISL_FRER_CT_W;

  // ---------------------------------------------------------------------------
  // Room and capacity
  // ---------------------------------------------------------------------------
  a_claim_within_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_claim <= m_room)
  else $error("claim %0d beyond room %0d", s_claim, m_room);

  a_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_room <= `ISL_FRER_CQ_DEPTH);

  a_queue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow)
  else $error("count requests dropped at the queue");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_queue_used <= `ISL_FRER_CQ_DEPTH);

  a_wb_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_overflow)
  else $error("counter row dropped at the write-back buffer");

  // The row inserted in a cycle counts against the issue limit in that cycle
  a_wb_seven :
  assert property (@(posedge clk) disable iff (!rst_n) wb_used <= `ISL_FRER_CWB_DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Memory port and walk
  // ---------------------------------------------------------------------------
  a_single_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && drain));

  a_write_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_en && mem_we) |-> (drain || walking) && !issue);

  a_no_issue_walking :
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> !issue && !drain);

  a_no_request_walking :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking |-> (s_rq_valid == '0) && (s_claim == '0));

  // ---------------------------------------------------------------------------
  // Every request claimed, issued once and counted once, in order
  // ---------------------------------------------------------------------------
  logic [QW-1:0] queued[$];
  logic [QW-1:0] issued[$];
  int            reserved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued.delete();
      issued.delete();
      reserved = 0;
    end else begin
      automatic int pushes = $countones(s_rq_valid);

      reserved = reserved + int'(s_claim);
      a_pushes_claimed :
      assert (pushes <= reserved)
      else $error("%0d requests pushed with %0d places claimed", pushes, reserved);
      reserved = reserved - pushes;

      if (issue) begin
        a_issue_known :
        assert (queued.size() > 0)
        else $error("issue with no request in the queue");
        if (queued.size() > 0) begin
          a_issue_in_order :
          assert (queue_head == queued[0])
          else $error("issued request differs from the oldest queued one");
          void'(queued.pop_front());
        end
        issued.push_back(queue_head);
      end

      if (c_valid_reg) begin
        a_count_known :
        assert (issued.size() > 0)
        else $error("request in stage c that was never issued");
        if (issued.size() > 0) begin
          a_count_in_order :
          assert (c_request_reg == issued[0])
          else $error("stage c holds a request other than the oldest issued one");
          void'(issued.pop_front());
        end
      end

      for (int k = 0; k < N; k++) begin
        if (s_rq_valid[k]) queued.push_back(s_rq_data[k*QW+:QW]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------
  // The row that stage c uses must be the row that the youngest earlier
  // writing request of the stream left, or the cleared row of the walk.
  logic [CTW-1:0] shadow[int];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else if (c_valid_reg) begin
      automatic int handle = int'(c_request_reg[`ISL_FRER_CQ_HANDLE]);
      automatic logic [1:0] op = c_request_reg[`ISL_FRER_CQ_OP];
      automatic logic [CTW-1:0] expected = shadow.exists(handle) ? shadow[handle] : '0;

      if (op == `ISL_FRER_CQ_OP_COUNT || op == `ISL_FRER_CQ_OP_READ) begin
        a_row_youngest :
        assert (c_row_in == expected)
        else $error("stream %0d: stage c took a row other than the youngest update", handle);
      end
      if (c_writes) shadow[handle] = c_row_next;
    end
  end

  final begin
    if (queued.size() != 0 || issued.size() != 0 || reserved != 0)
      $error("requests left over: %0d queued, %0d issued, %0d claimed",
             queued.size(), issued.size(), reserved);
  end

endmodule

// -----------------------------------------------------------------------------
// Write-back buffer
// -----------------------------------------------------------------------------
// The lookup gives the last row inserted for a stream while that row waits,
// a drain writes that row, and the buffer never holds more than eight rows.
module isl_frer_cnt_wb_checker #(
    parameter ROW_W = `ISL_FRER_CT_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ins_valid,
    input logic [       `ISL_FRER_AW-1:0] ins_handle,
    input logic [              ROW_W-1:0] ins_row,
    input logic                           drain,
    input logic                           head_valid,
    input logic [       `ISL_FRER_AW-1:0] head_handle,
    input logic [              ROW_W-1:0] head_row,
    input logic [       `ISL_FRER_AW-1:0] look_handle,
    input logic                           look_hit,
    input logic [              ROW_W-1:0] look_row,
    input logic [`ISL_FRER_CWB_CNT_W-1:0] used,
    input logic                           overflow
);

  logic [ROW_W-1:0] waiting[int];

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= `ISL_FRER_CWB_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
    end else begin
      automatic int look = int'(look_handle);
      automatic int head = int'(head_handle);

      a_hit :
      assert (look_hit == waiting.exists(look))
      else $error("stream %0d: lookup hit %0d with a row waiting %0d", look, look_hit,
                  waiting.exists(look));
      if (waiting.exists(look)) begin
        a_youngest :
        assert (look_row == waiting[look])
        else $error("stream %0d: lookup gave a row other than the last inserted", look);
      end
      if (drain && head_valid) begin
        a_drain_latest :
        assert (waiting.exists(head) && head_row == waiting[head])
        else $error("stream %0d: drained a row other than the last inserted", head);
        waiting.delete(head);
      end
      if (ins_valid) waiting[int'(ins_handle)] = ins_row;
    end
  end

endmodule

bind isl_frer_counts isl_frer_counts_checker u_checker (.*);
bind isl_frer_cnt_wb isl_frer_cnt_wb_checker #(.ROW_W(ROW_W)) u_checker (.*);
