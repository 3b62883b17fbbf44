// =============================================================================
// merger_order.sv : record lane order and exactly-once harness
// =============================================================================

`default_nettype none
`include "isl_defs.vh"

module merger_order #(
    parameter DESC_DEPTH = 4,
    parameter DESC_AW    = 2,
    parameter COUNT_W    = 4
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [                         7:0] core_key,
    input wire [              `ISL_PORTS*4-1:0] latcomp_key,
    input wire [                `ISL_PORTS-1:0] s_desc_valid,
    input wire [              `ISL_PORTS*8-1:0] s_desc_key,
    input wire [`ISL_PORTS*`ISL_RB_WORD_AW-1:0] s_desc_addr,
    input wire [ `ISL_PORTS*`ISL_REC_LEN_W-1:0] s_desc_len,
    input wire [                `ISL_PORTS-1:0] wm_busy,
    input wire [              `ISL_PORTS*8-1:0] wm_key,
    input wire                                  step_pending,
    input wire [                         7:0] step_key,
    input wire                                  m_item_ready
);

  localparam P = `ISL_PORTS;
  localparam TW = `ISL_TIME_W;
  localparam AW = `ISL_RB_WORD_AW;
  localparam LW = `ISL_REC_LEN_W;
  localparam [COUNT_W-1:0] COUNT_TOP = {COUNT_W{1'b1}};

  // -------------------------------------------------------------------------
  // Narrow keys
  // -------------------------------------------------------------------------
  // Every time has eight free bits, four on each side of the split between
  // the halves that the lane compares in separate stages, at a grain of
  // 16 ns that holds D_rec and the lag exactly. The latency compensation has
  // four free bits at the same grain.
  function [TW-1:0] widen;
    input [7:0] key;
    begin
      widen = {{(TW - 42) {1'b0}}, key[7:4], 14'd0, key[3:0], 20'd0};
    end
  endfunction

  wire [         TW-1:0] core_time;
  wire [         TW-1:0] step_time;
  wire [       P*TW-1:0] s_desc_time;
  wire [       P*TW-1:0] wm_time;
  wire [P*`ISL_LATCOMP_W-1:0] cfg_latcomp;

  assign core_time = widen(core_key);
  assign step_time = widen(step_key);

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_key
      assign s_desc_time[g*TW+:TW] = widen(s_desc_key[g*8+:8]);
      assign wm_time[g*TW+:TW]     = widen(wm_key[g*8+:8]);
      assign cfg_latcomp[g*`ISL_LATCOMP_W+:`ISL_LATCOMP_W] = {8'd0, latcomp_key[g*4+:4], 20'd0};
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire [          P-1:0] s_desc_ready;
  wire                   m_item_valid;
  wire [`ISL_ITEM_W-1:0] m_item_kind;
  wire [`ISL_PORT_W-1:0] m_item_port;
  wire [         TW-1:0] m_item_time;
  wire [         AW-1:0] m_item_addr;
  wire [         LW-1:0] m_item_len;
  wire                   m_item_late;
  wire [ `ISL_CNT_W-1:0] late_count;
  wire [         TW-1:0] release_point;

  isl_event_merger #(
      .DESC_DEPTH(DESC_DEPTH),
      .DESC_AW   (DESC_AW)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_time    (core_time),
      .cfg_latcomp  (cfg_latcomp),
      .s_desc_valid (s_desc_valid),
      .s_desc_ready (s_desc_ready),
      .s_desc_time  (s_desc_time),
      .s_desc_addr  (s_desc_addr),
      .s_desc_len   (s_desc_len),
      .wm_busy      (wm_busy),
      .wm_time      (wm_time),
      .step_pending (step_pending),
      .step_time    (step_time),
      .notice_valid (1'b0),
      .notice_time  ({TW{1'b0}}),
      .notice_passed(),
      .m_item_valid (m_item_valid),
      .m_item_ready (m_item_ready),
      .m_item_kind  (m_item_kind),
      .m_item_port  (m_item_port),
      .m_item_time  (m_item_time),
      .m_item_addr  (m_item_addr),
      .m_item_len   (m_item_len),
      .m_item_late  (m_item_late),
      .late_count   (late_count),
      .release_point(release_point)
  );

  // -------------------------------------------------------------------------
  // Reset at the start only
  // -------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @* begin
    assume (rst_n == started_reg);
  end

  // -------------------------------------------------------------------------
  // Key order
  // -------------------------------------------------------------------------
  wire          take;
  wire [   2:0] rank;
  reg  [TW-1:0] last_time_reg = {TW{1'b0}};
  reg  [   2:0] last_rank_reg = 3'd0;
  reg  [TW-1:0] prev_time_reg = {TW{1'b0}};

  assign take = rst_n && m_item_valid && m_item_ready;
  assign rank = (m_item_kind == `ISL_ITEM_STEP) ? 3'd0 : {1'b0, m_item_port} + 3'd1;

  always @(posedge clk) begin
    if (take) begin
      prev_time_reg <= m_item_time;
      if (!m_item_late) begin
        last_time_reg <= m_item_time;
        last_rank_reg <= rank;
      end
    end
  end

  always @* begin
    if (take) begin
      a_time_forward : assert (m_item_time >= prev_time_reg);
      if (m_item_late) begin
        a_late_raised : assert (m_item_time == last_time_reg);
      end else begin
        a_key_forward :
        assert (m_item_time > last_time_reg ||
                (m_item_time == last_time_reg && rank >= last_rank_reg));
      end
    end
  end

  // -------------------------------------------------------------------------
  // One tagged descriptor: any port, any place in its sequence
  // -------------------------------------------------------------------------
  (* anyconst *) reg [`ISL_PORT_W-1:0] tag_port;
  (* anyconst *) reg [    COUNT_W-1:0] tag_index;

  reg  [COUNT_W-1:0] in_count_reg = {COUNT_W{1'b0}};
  reg  [COUNT_W-1:0] out_count_reg = {COUNT_W{1'b0}};
  reg  [     TW-1:0] tag_time_reg;
  reg  [     AW-1:0] tag_addr_reg;
  reg  [     LW-1:0] tag_len_reg;
  reg                tag_in_reg = 1'b0;
  reg                tag_out_reg = 1'b0;
  wire               tag_accept;
  wire               tag_take;

  // Fields of the tagged port, selected without a variable part-select
  reg           tag_valid;
  reg           tag_ready;
  reg  [TW-1:0] tag_time;
  reg  [AW-1:0] tag_addr;
  reg  [LW-1:0] tag_len;
  integer       port;

  always @* begin
    tag_valid = 1'b0;
    tag_ready = 1'b0;
    tag_time  = {TW{1'b0}};
    tag_addr  = {AW{1'b0}};
    tag_len   = {LW{1'b0}};
    for (port = 0; port < P; port = port + 1) begin
      if (tag_port == port) begin
        tag_valid = s_desc_valid[port];
        tag_ready = s_desc_ready[port];
        tag_time  = s_desc_time[port*TW+:TW];
        tag_addr  = s_desc_addr[port*AW+:AW];
        tag_len   = s_desc_len[port*LW+:LW];
      end
    end
  end

  assign tag_accept = rst_n && tag_valid && tag_ready;
  assign tag_take   = take && m_item_kind == `ISL_ITEM_RECORD && m_item_port == tag_port;

  always @* begin
    assume (tag_index != COUNT_TOP);
  end

  always @(posedge clk) begin
    if (tag_accept && in_count_reg != COUNT_TOP) begin
      in_count_reg <= in_count_reg + 1'b1;
    end
    if (tag_accept && in_count_reg == tag_index) begin
      tag_in_reg   <= 1'b1;
      tag_time_reg <= tag_time;
      tag_addr_reg <= tag_addr;
      tag_len_reg  <= tag_len;
    end
    if (tag_take && out_count_reg != COUNT_TOP) begin
      out_count_reg <= out_count_reg + 1'b1;
    end
    if (tag_take && out_count_reg == tag_index) begin
      tag_out_reg <= 1'b1;
    end
  end

  always @* begin
    if (tag_take && in_count_reg != COUNT_TOP) begin
      a_no_extra : assert (out_count_reg < in_count_reg);
    end
    if (tag_take && out_count_reg == tag_index) begin
      a_tag_leaves : assert (tag_in_reg && m_item_addr == tag_addr_reg && m_item_len == tag_len_reg);
      a_tag_time : assert (m_item_late || m_item_time == tag_time_reg);
    end
  end

  // -------------------------------------------------------------------------
  // No more STEP items than steps
  // -------------------------------------------------------------------------
  reg                step_q = 1'b0;
  reg  [COUNT_W-1:0] steps_in_reg = {COUNT_W{1'b0}};
  reg  [COUNT_W-1:0] steps_out_reg = {COUNT_W{1'b0}};
  wire               step_take;

  assign step_take = take && m_item_kind == `ISL_ITEM_STEP;

  always @(posedge clk) begin
    step_q <= rst_n && step_pending;
    if (rst_n && step_pending && !step_q && steps_in_reg != COUNT_TOP) begin
      steps_in_reg <= steps_in_reg + 1'b1;
    end
    if (step_take && steps_out_reg != COUNT_TOP) begin
      steps_out_reg <= steps_out_reg + 1'b1;
    end
  end

  always @* begin
    if (take) begin
      a_kind_known : assert (m_item_kind == `ISL_ITEM_STEP || m_item_kind == `ISL_ITEM_RECORD);
    end
    if (step_take && steps_in_reg != COUNT_TOP) begin
      a_step_once : assert (steps_out_reg < steps_in_reg);
    end
  end

  // -------------------------------------------------------------------------
  // Reach
  // -------------------------------------------------------------------------
  always @* begin
    c_third_record : cover (tag_take && out_count_reg == 2 && tag_index == 2);
    c_late_record : cover (tag_take && m_item_late);
    c_step : cover (step_take);
  end

endmodule
