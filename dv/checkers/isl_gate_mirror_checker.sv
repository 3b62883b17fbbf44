// =============================================================================
// isl_gate_mirror_checker.sv : gate mirror assertions
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module isl_gate_mirror_checker (
    input wire clk,
    input wire rst_n
);

  // One result per END entry, ISL_GATE_LAT cycles later
  wire end_taken = isl_gate_mirror.s_rx_valid &&
                   (isl_gate_mirror.s_rx_entry[`ISL_RXE_TYPE] == `ISL_RXT_DATA) &&
                   isl_gate_mirror.s_rx_entry[`ISL_RXD_LAST];

  property p_result_per_end;
    @(posedge clk) disable iff (!rst_n) end_taken |-> ##(`ISL_GATE_LAT) isl_gate_mirror.pg_valid;
  endproperty
  a_result_per_end : assert property (p_result_per_end);

  property p_no_stray_result;
    @(posedge clk) disable iff (!rst_n) isl_gate_mirror.pg_valid |-> $past(end_taken, `ISL_GATE_LAT);
  endproperty
  a_no_stray_result : assert property (p_no_stray_result);

  // The early class comes from a START or DATA entry, and every END knows it
  wire entry_taken = isl_gate_mirror.s_rx_valid &&
                     (isl_gate_mirror.s_rx_entry[`ISL_RXE_TYPE] != `ISL_RXT_LINE);

  property p_early_on_entry;
    @(posedge clk) disable iff (!rst_n) isl_gate_mirror.pe_valid |-> $past(entry_taken, `ISL_PARSE_LAT);
  endproperty
  a_early_on_entry : assert property (p_early_on_entry);

  property p_class_at_end;
    @(posedge clk) disable iff (!rst_n) isl_gate_mirror.u_frame.is_end |-> isl_gate_mirror.u_frame.cls_known;
  endproperty
  a_class_at_end : assert property (p_class_at_end);

  // Banks swap only at the change time or at a step instant
  property p_swap_at_time;
    @(posedge clk) disable iff (!rst_n)
      isl_gate_mirror.swap |->
        (isl_gate_mirror.u_track.next_time_reg == isl_gate_mirror.pend_e) ||
        (isl_gate_mirror.load_take && isl_gate_mirror.load_swap);
  endproperty
  a_swap_at_time : assert property (p_swap_at_time);

  property p_swap_when_pending;
    @(posedge clk) disable iff (!rst_n) isl_gate_mirror.swap |-> isl_gate_mirror.pend;
  endproperty
  a_swap_when_pending : assert property (p_swap_when_pending);

  // An armed change leaves the lead between the commit and the first
  // departure from the old list's cycles
  property p_change_lead;
    @(posedge clk) disable iff (!rst_n)
      $rose(isl_gate_mirror.pend) |->
        (isl_gate_mirror.chg_lim >= isl_gate_mirror.u_phase.c_now_reg + `ISL_GM_CHANGE_LEAD) &&
        (isl_gate_mirror.chg_lim <= isl_gate_mirror.chg_e);
  endproperty
  a_change_lead : assert property (p_change_lead);

  // History records never go back in time
  reg [`ISL_NS_W-1:0] last_rec_reg;
  reg                 seen_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
    end else if (isl_gate_mirror.hist_wr_valid) begin
      seen_reg     <= 1'b1;
      last_rec_reg <= isl_gate_mirror.hist_wr_rec[`ISL_GM_REC_TIME];
    end
  end

  property p_history_order;
    @(posedge clk) disable iff (!rst_n)
      (isl_gate_mirror.hist_wr_valid && seen_reg) |->
        (isl_gate_mirror.hist_wr_rec[`ISL_GM_REC_TIME] >= last_rec_reg);
  endproperty
  a_history_order : assert property (p_history_order);

  // The build pass never writes a close table bank that a lookup reads
  property p_close_table_free;
    @(posedge clk) disable iff (!rst_n)
      !(isl_gate_mirror.build_ct_en && isl_gate_mirror.ct_req &&
        (isl_gate_mirror.ct_bank == isl_gate_mirror.adm_bank));
  endproperty
  a_close_table_free : assert property (p_close_table_free);

  // One-cycle acknowledge
  property p_ack_pulse;
    @(posedge clk) disable iff (!rst_n) isl_gate_mirror.rb_ack |=> !isl_gate_mirror.rb_ack;
  endproperty
  a_ack_pulse : assert property (p_ack_pulse);

endmodule

bind isl_gate_mirror isl_gate_mirror_checker u_checker (
    .clk  (clk),
    .rst_n(rst_n)
);
