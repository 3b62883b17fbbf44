// =============================================================================
// isl_preempt_tracker_checker.sv : preemption tracker assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_preempt_tracker.vh"

module isl_preempt_tracker_checker #(
    parameter PORT = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rb_valid,
    input logic [`ISL_REG_ADDR_W-1:0] rb_addr,
    input logic                       rb_ack,
    input logic [`ISL_REG_DATA_W-1:0] rb_rdata,
    input logic                       s_rx_valid,
    input logic [     `ISL_RXE_W-1:0] s_rx_entry,
    input logic [      `ISL_PK_W-1:0] tw_kind,
    input logic [                2:0] tw_oct,
    input logic                       pt_valid,
    input logic [      `ISL_PT_W-1:0] pt_data,
    input logic                       start_valid,
    input logic [     `ISL_RXE_W-1:0] start_entry,
    input logic                       start_mode
);

  localparam LAT = `ISL_PT_LAT;
  localparam [1:0] PORT_ID = PORT;

  // -------------------------------------------------------------------------
  // Entries taken, aligned with the outputs
  // -------------------------------------------------------------------------
  logic                   take_start;
  logic                   take_end;
  logic [`ISL_KIND_W-1:0] open_kind;
  logic                   open_seen;
  logic [        LAT-1:0] start_hist;
  logic [        LAT-1:0] end_hist;
  logic [        LAT-1:0] complete_hist;
  logic                   completes;

  assign take_start = s_rx_valid && s_rx_entry[`ISL_RXE_TYPE] == `ISL_RXT_START;
  assign take_end = s_rx_valid && s_rx_entry[`ISL_RXE_TYPE] == `ISL_RXT_DATA &&
      s_rx_entry[`ISL_RXD_LAST];

  // An mPacket may complete a frame when it is whole on the express side, or
  // when it is a fragment that does not end with an mCRC
  always_comb begin
    completes = 1'b0;
    if (open_seen) begin
      case (open_kind)
        `ISL_KIND_EXPRESS, `ISL_KIND_VERIFY, `ISL_KIND_RESPOND: completes = 1'b1;
        `ISL_KIND_START, `ISL_KIND_CONT: completes = s_rx_entry[`ISL_RXD_CHK] != `ISL_CHK_MCRC;
        default: completes = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_seen     <= 1'b0;
      open_kind     <= `ISL_KIND_EXPRESS;
      start_hist    <= '0;
      end_hist      <= '0;
      complete_hist <= '0;
    end else begin
      if (take_start) begin
        open_seen <= 1'b1;
        open_kind <= s_rx_entry[`ISL_RXS_KIND];
      end else if (take_end) begin
        open_seen <= 1'b0;
      end
      start_hist    <= {start_hist[LAT-2:0], take_start};
      end_hist      <= {end_hist[LAT-2:0], take_end};
      complete_hist <= {complete_hist[LAT-2:0], take_end && completes};
    end
  end

  // -------------------------------------------------------------------------
  // Results
  // -------------------------------------------------------------------------
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tw_kind, tw_oct, pt_valid, rb_ack}
  ));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) pt_valid |-> !$isunknown(pt_data));

  a_one_result_per_end :
  assert property (@(posedge clk) disable iff (!rst_n) pt_valid == end_hist[LAT-1])
  else $error("pt_valid %b for END taken %0d cycles before: %b", pt_valid, LAT, end_hist[LAT-1]);

  a_frame_end_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      pt_valid && pt_data[`ISL_PT_FRAME_END] |-> complete_hist[LAT-1])
  else $error("frame end for an mPacket that completes no frame");

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pt_valid |-> pt_data[`ISL_PT_RSV] == '0);

  a_end_kinds_in_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      pt_valid |-> (tw_kind & ~pt_data[`ISL_PT_KINDS]) == '0);

  // -------------------------------------------------------------------------
  // Per-entry decisions
  // -------------------------------------------------------------------------
  a_kind_on_start_or_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_kind != '0 |-> start_hist[LAT-1] || end_hist[LAT-1]);

  a_start_kinds_on_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tw_kind & ~(8'(1) << `ISL_PK_SHORT | 8'(1) << `ISL_PK_SHORT_FINAL)) != '0 |->
      start_hist[LAT-1] && tw_oct == 3'd0);

  a_end_kinds_on_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_kind[`ISL_PK_SHORT] || tw_kind[`ISL_PK_SHORT_FINAL] |-> end_hist[LAT-1]);

  a_break_reasons_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tw_kind[`ISL_PK_CONT_NO_OPEN], tw_kind[`ISL_PK_CONT_FRAME], tw_kind[`ISL_PK_FRAG_COUNT]}
  ));

  a_gate_only_on_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_kind[`ISL_PK_GATE_CLOSE] || tw_kind[`ISL_PK_GATE_RESUME] |->
      !tw_kind[`ISL_PK_CONT_NO_OPEN] && !tw_kind[`ISL_PK_CONT_FRAME] &&
      !tw_kind[`ISL_PK_FRAG_COUNT] && !tw_kind[`ISL_PK_START_OPEN]);

  // A stale START was classified by the receiver under an apply whose bank
  // has since been refilled, so only the others must agree with their bank.
  a_start_mode_of_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_entry[`ISL_RXE_STALE] |->
      start_entry[`ISL_RXS_PREEMPT] == start_mode)
  else $error("START preemption bit differs from the preemption handling of its bank");

  a_oct_zero_without_kind :
  assert property (@(posedge clk) disable iff (!rst_n) tw_kind == '0 |-> tw_oct == 3'd0);

  // -------------------------------------------------------------------------
  // Register bus
  // -------------------------------------------------------------------------
  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |=> !rb_ack);

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack |-> $past(
      rb_valid
  ) && $past(
      rb_addr[19:12]
  ) == `ISL_WIN_PT && $past(
      rb_addr[11:`ISL_PT_PORT_LSB]
  ) == PORT_ID);

  a_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !rb_ack |-> rb_rdata == '0);

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rb_ack && !pt_valid && tw_kind == '0);

endmodule

bind isl_preempt_tracker isl_preempt_tracker_checker #(
    .PORT(PORT)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .rb_valid  (rb_valid),
    .rb_addr   (rb_addr),
    .rb_ack    (rb_ack),
    .rb_rdata  (rb_rdata),
    .s_rx_valid(s_rx_valid),
    .s_rx_entry(s_rx_entry),
    .tw_kind   (tw_kind),
    .tw_oct    (tw_oct),
    .pt_valid  (pt_valid),
    .pt_data   (pt_data),
    .start_valid(is_start),
    .start_entry(in_entry_reg),
    .start_mode (mode_active)
);
