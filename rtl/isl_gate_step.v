// =============================================================================
// isl_gate_step.v : list phase and tracker load at a step
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module isl_gate_step (
    input wire clk,
    input wire rst_n,

    // Sequencer
    input  wire [`ISL_GM_SQ_W-1:0] state,
    output wire [`ISL_GM_SQ_W-1:0] state_next,
    output wire [`ISL_GM_SQ_W-1:0] ret_next,

    // Step hand-over
    input  wire                 step_pending,
    input  wire [`ISL_NS_W-1:0] step_time,
    input  wire [`ISL_NS_W-1:0] step_offset,
    output wire                 step_rise,

    // Shared arithmetic
    input  wire [`ISL_NS_W-1:0] alu_res,
    input  wire                 alu_neg,
    input  wire                 alu_sub,
    output wire                 alu_load,
    output wire [         32:0] alu_low_next,
    output wire [         31:0] alu_a_high_next,
    output wire [         31:0] alu_b_high_next,
    output wire                 alu_sub_next,
    input  wire [         31:0] mod_rem,
    output wire                 mod_start,
    output wire [`ISL_NS_W-1:0] mod_dividend,
    output wire [         31:0] mod_divisor,

    // Banks and pending change, linear ns
    input wire                     op_bank,
    input wire                     running,
    input wire [`ISL_GM_LEN_W-1:0] op_len,
    input wire [`ISL_GM_LEN_W-1:0] adm_len,
    input wire [             31:0] op_cycle,
    input wire [             31:0] adm_cycle,
    input wire [    `ISL_NS_W-1:0] op_anchor,
    input wire                     pend,
    input wire                     pend_final,
    input wire [    `ISL_NS_W-1:0] pend_e,
    input wire [    `ISL_NS_W-1:0] pend_sf,
    input wire [    `ISL_NS_W-1:0] pend_lim,

    // List reads for the phase search
    output wire                     srch_req,
    output wire                     srch_bank,
    output wire [`ISL_GM_IDX_W-1:0] srch_addr,
    input  wire                     srch_gnt,
    input  wire [`ISL_GM_ROW_W-1:0] srch_rdata,

    // Tracker
    output wire                     load_valid,
    output wire [    `ISL_NS_W-1:0] load_time,
    output wire                     load_list,
    output wire                     load_swap,
    output wire                     load_bank,
    output wire [`ISL_GM_IDX_W-1:0] load_idx,
    output wire [             31:0] load_delta,
    output wire [              7:0] load_gates,
    output wire [    `ISL_NS_W-1:0] load_cycle_start,
    input  wire                     load_take,

    // Hand-back when the tracker takes the load
    output wire                 taken,
    output wire [`ISL_NS_W-1:0] e_mono,
    output wire [`ISL_NS_W-1:0] sf_mono,
    output wire [`ISL_NS_W-1:0] lim_mono,

    // Offset in force, and the cut limits from before the step
    output wire [`ISL_NS_W-1:0] offset,
    output wire                 step_loaded,
    input  wire [`ISL_NS_W-1:0] chg_e,
    input  wire [`ISL_NS_W-1:0] chg_lim,
    output wire [`ISL_NS_W-1:0] chg_pre_e,
    output wire [`ISL_NS_W-1:0] chg_pre_lim
);

  localparam W = `ISL_NS_W;
  localparam IW = `ISL_GM_IDX_W;
  localparam LW = `ISL_GM_LEN_W;
  localparam SQ = `ISL_GM_SQ_W;

  `include "isl_gate_add.vh"

  // Two's complement with the carry into the upper half taken from a zero
  // test of the lower half, not from a 64-bit chain
  function automatic [W-1:0] negate;
    input [W-1:0] value;
    begin
      negate = {~value[W-1:32] + {31'd0, value[31:0] == 32'd0}, ~value[31:0] + 32'd1};
    end
  endfunction

  // =========================================================================
  // State
  // =========================================================================
  reg           step_seen_reg;
  reg           step_loaded_reg;
  reg  [ W-1:0] offset_reg;
  reg  [ W-1:0] chg_pre_e_reg;
  reg  [ W-1:0] chg_pre_lim_reg;

  reg  [ W-1:0] s_time_reg;
  reg  [ W-1:0] s_offset_reg;
  reg  [ W-1:0] s_ptp_reg;
  reg  [  31:0] s_phase_reg;
  reg  [  31:0] s_key_reg;
  reg           s_list_reg;
  reg           s_swap_reg;
  reg           s_bank_reg;
  reg  [LW-1:0] s_len_reg;
  reg  [IW-1:0] s_idx_reg;
  reg  [   3:0] s_bit_reg;
  reg  [IW-1:0] s_probe_reg;
  reg  [  31:0] s_delta_reg;
  reg  [  31:0] s_row_start_reg;
  reg  [   7:0] s_gates_reg;
  reg  [ W-1:0] s_cs_reg;
  reg  [ W-1:0] s_e_mono_reg;
  reg  [ W-1:0] s_sf_mono_reg;
  reg  [ W-1:0] s_lim_mono_reg;
  reg           load_valid_reg;

  reg  [ W-1:0] s_ptp_next;
  reg  [  31:0] s_phase_next;
  reg  [  31:0] s_key_next;
  reg           s_list_next;
  reg           s_swap_next;
  reg           s_bank_next;
  reg  [LW-1:0] s_len_next;
  reg  [IW-1:0] s_idx_next;
  reg  [   3:0] s_bit_next;
  reg  [IW-1:0] s_probe_next;
  reg  [  31:0] s_delta_next;
  reg  [  31:0] s_row_start_next;
  reg  [   7:0] s_gates_next;
  reg  [ W-1:0] s_cs_next;
  reg  [ W-1:0] s_e_mono_next;
  reg  [ W-1:0] s_sf_mono_next;
  reg  [ W-1:0] s_lim_mono_next;
  reg           load_valid_next;

  // Sequencer requests
  reg  [SQ-1:0] state_req;
  reg  [SQ-1:0] ret_req;
  reg           alu_req;
  reg  [  32:0] alu_low_req;
  reg  [  31:0] alu_a_high_req;
  reg  [  31:0] alu_b_high_req;
  reg           alu_sub_req;
  reg           mod_req;
  reg  [ W-1:0] mod_dividend_req;
  reg  [  31:0] mod_divisor_req;
  reg           taken_req;

  wire          step_fall;
  wire [LW-1:0] probe_len_ok;
  wire [IW-1:0] probe_idx;

  assign step_rise    = step_pending && !step_seen_reg;
  assign step_fall    = !step_pending && step_seen_reg;
  assign probe_idx    = s_idx_reg | (10'd1 << s_bit_reg);
  assign probe_len_ok = {1'b0, probe_idx};

  // =========================================================================
  // Next values per state
  // =========================================================================
  always @* begin
    s_ptp_next       = s_ptp_reg;
    s_phase_next     = s_phase_reg;
    s_key_next       = s_key_reg;
    s_list_next      = s_list_reg;
    s_swap_next      = s_swap_reg;
    s_bank_next      = s_bank_reg;
    s_len_next       = s_len_reg;
    s_idx_next       = s_idx_reg;
    s_bit_next       = s_bit_reg;
    s_probe_next     = s_probe_reg;
    s_delta_next     = s_delta_reg;
    s_row_start_next = s_row_start_reg;
    s_gates_next     = s_gates_reg;
    s_cs_next        = s_cs_reg;
    s_e_mono_next    = s_e_mono_reg;
    s_sf_mono_next   = s_sf_mono_reg;
    s_lim_mono_next  = s_lim_mono_reg;
    load_valid_next  = load_valid_reg;

    state_req        = state;
    ret_req          = `ISL_GM_SQ_IDLE;
    alu_req          = 1'b0;
    alu_low_req      = 33'd0;
    alu_a_high_req   = 32'd0;
    alu_b_high_req   = 32'd0;
    alu_sub_req      = alu_sub;
    mod_req          = 1'b0;
    mod_dividend_req = {W{1'b0}};
    mod_divisor_req  = 32'd0;
    taken_req        = 1'b0;

    case (state)
      // Phase at the new PTP time of the step instant
      `ISL_GM_SQ_S_BEGIN: begin
        load_valid_next = 1'b0;
        alu_req         = 1'b1;
        alu_low_req     = add_low(s_time_reg[31:0], s_offset_reg[31:0], 1'b0);
        alu_a_high_req  = s_time_reg[63:32];
        alu_b_high_req  = s_offset_reg[63:32];
        alu_sub_req     = 1'b0;
        ret_req         = `ISL_GM_SQ_S_P;
        state_req       = `ISL_GM_SQ_ALU_HIGH;
      end

      `ISL_GM_SQ_S_P: begin
        s_ptp_next  = alu_res;
        s_swap_next = 1'b0;
        s_list_next = 1'b1;
        s_bank_next = op_bank;
        s_len_next  = op_len;
        if (pend) begin
          alu_req        = 1'b1;
          alu_low_req    = add_low(alu_res[31:0], ~pend_e[31:0], 1'b1);
          alu_a_high_req = alu_res[63:32];
          alu_b_high_req = ~pend_e[63:32];
          alu_sub_req    = 1'b1;
          ret_req        = `ISL_GM_SQ_S_CASE;
          state_req      = `ISL_GM_SQ_ALU_HIGH;
        end else begin
          state_req = `ISL_GM_SQ_S_OP;
        end
      end

      // At or after the change time the new list runs
      `ISL_GM_SQ_S_CASE: begin
        if (!alu_neg) begin
          s_swap_next      = 1'b1;
          s_bank_next      = !op_bank;
          s_len_next       = adm_len;
          mod_req          = 1'b1;
          mod_dividend_req = alu_res;
          mod_divisor_req  = adm_cycle;
          ret_req          = `ISL_GM_SQ_S_NEW;
          state_req        = `ISL_GM_SQ_MOD_WAIT;
        end else begin
          state_req = `ISL_GM_SQ_S_OP;
        end
      end

      `ISL_GM_SQ_S_NEW: begin
        s_phase_next = mod_rem;
        s_key_next   = mod_rem;
        s_idx_next   = {IW{1'b0}};
        s_bit_next   = 4'd9;
        state_req    = `ISL_GM_SQ_S_PROBE;
      end

      `ISL_GM_SQ_S_OP: begin
        if (!running) begin
          s_list_next = 1'b0;
          state_req   = `ISL_GM_SQ_S_CHG;
        end else if (pend && pend_final) begin
          alu_req        = 1'b1;
          alu_low_req    = add_low(s_ptp_reg[31:0], ~pend_sf[31:0], 1'b1);
          alu_a_high_req = s_ptp_reg[63:32];
          alu_b_high_req = ~pend_sf[63:32];
          alu_sub_req    = 1'b1;
          ret_req        = `ISL_GM_SQ_S_FINAL;
          state_req      = `ISL_GM_SQ_ALU_HIGH;
        end else begin
          state_req = `ISL_GM_SQ_S_ANCHOR;
        end
      end

      // Inside the last cycle before the change, which can be longer
      `ISL_GM_SQ_S_FINAL: begin
        if (!alu_neg) begin
          s_phase_next = alu_res[31:0];
          s_key_next   = (alu_res[31:0] < op_cycle) ? alu_res[31:0] : op_cycle - 1'b1;
          s_idx_next   = {IW{1'b0}};
          s_bit_next   = 4'd9;
          state_req    = `ISL_GM_SQ_S_PROBE;
        end else begin
          state_req = `ISL_GM_SQ_S_ANCHOR;
        end
      end

      `ISL_GM_SQ_S_ANCHOR: begin
        alu_req        = 1'b1;
        alu_low_req    = add_low(s_ptp_reg[31:0], ~op_anchor[31:0], 1'b1);
        alu_a_high_req = s_ptp_reg[63:32];
        alu_b_high_req = ~op_anchor[63:32];
        alu_sub_req    = 1'b1;
        ret_req        = `ISL_GM_SQ_S_BEFORE;
        state_req      = `ISL_GM_SQ_ALU_HIGH;
      end

      // A time before the anchor runs the list backwards from it
      `ISL_GM_SQ_S_BEFORE: begin
        mod_req         = 1'b1;
        mod_divisor_req = op_cycle;
        state_req       = `ISL_GM_SQ_MOD_WAIT;
        if (!alu_neg) begin
          mod_dividend_req = alu_res;
          ret_req          = `ISL_GM_SQ_S_PHASE;
        end else begin
          mod_dividend_req = negate(alu_res);
          ret_req          = `ISL_GM_SQ_S_PHASE_NEG;
        end
      end

      `ISL_GM_SQ_S_PHASE: begin
        s_phase_next = mod_rem;
        s_key_next   = mod_rem;
        s_idx_next   = {IW{1'b0}};
        s_bit_next   = 4'd9;
        state_req    = `ISL_GM_SQ_S_PROBE;
      end

      `ISL_GM_SQ_S_PHASE_NEG: begin
        s_phase_next = (mod_rem == 32'd0) ? 32'd0 : op_cycle - mod_rem;
        s_key_next   = (mod_rem == 32'd0) ? 32'd0 : op_cycle - mod_rem;
        s_idx_next   = {IW{1'b0}};
        s_bit_next   = 4'd9;
        state_req    = `ISL_GM_SQ_S_PROBE;
      end

      // Binary search for the last entry that starts at or before the key
      `ISL_GM_SQ_S_PROBE: begin
        s_probe_next = probe_idx;
        if (probe_len_ok >= s_len_reg) begin
          if (s_bit_reg == 4'd0) begin
            state_req = `ISL_GM_SQ_S_ROW;
          end else begin
            s_bit_next = s_bit_reg - 1'b1;
          end
        end else if (srch_gnt) begin
          state_req = `ISL_GM_SQ_S_PROBE_DATA;
        end
      end

      `ISL_GM_SQ_S_PROBE_DATA: begin
        if (srch_rdata[`ISL_GM_ROW_START] <= s_key_reg) begin
          s_idx_next = s_probe_reg;
        end
        if (s_bit_reg == 4'd0) begin
          state_req = `ISL_GM_SQ_S_ROW;
        end else begin
          s_bit_next = s_bit_reg - 1'b1;
          state_req  = `ISL_GM_SQ_S_PROBE;
        end
      end

      `ISL_GM_SQ_S_ROW: begin
        if (srch_gnt) begin
          state_req = `ISL_GM_SQ_S_ROW_DATA;
        end
      end

      `ISL_GM_SQ_S_ROW_DATA: begin
        s_gates_next     = srch_rdata[`ISL_GM_ROW_GATES];
        s_row_start_next = srch_rdata[`ISL_GM_ROW_START];
        alu_req          = 1'b1;
        alu_low_req      = add_low(s_ptp_reg[31:0], ~s_phase_reg, 1'b1);
        alu_a_high_req   = s_ptp_reg[63:32];
        alu_b_high_req   = 32'hFFFFFFFF;
        alu_sub_req      = 1'b1;
        ret_req          = `ISL_GM_SQ_S_CS;
        state_req        = `ISL_GM_SQ_ALU_HIGH;
      end

      `ISL_GM_SQ_S_CS: begin
        s_delta_next   = s_phase_reg - s_row_start_reg;
        alu_req        = 1'b1;
        alu_low_req    = add_low(alu_res[31:0], ~s_offset_reg[31:0], 1'b1);
        alu_a_high_req = alu_res[63:32];
        alu_b_high_req = ~s_offset_reg[63:32];
        ret_req        = `ISL_GM_SQ_S_CS_MONO;
        state_req      = `ISL_GM_SQ_ALU_HIGH;
      end

      `ISL_GM_SQ_S_CS_MONO: begin
        s_cs_next = alu_res;
        state_req = `ISL_GM_SQ_S_CHG;
      end

      // Pending change under the new offset
      `ISL_GM_SQ_S_CHG: begin
        if (pend && !s_swap_reg) begin
          alu_req        = 1'b1;
          alu_low_req    = add_low(pend_e[31:0], ~s_offset_reg[31:0], 1'b1);
          alu_a_high_req = pend_e[63:32];
          alu_b_high_req = ~s_offset_reg[63:32];
          alu_sub_req    = 1'b1;
          ret_req        = `ISL_GM_SQ_S_CHG_SF;
          state_req      = `ISL_GM_SQ_ALU_HIGH;
        end else begin
          s_e_mono_next   = s_time_reg;
          s_sf_mono_next  = s_time_reg;
          s_lim_mono_next = s_time_reg;
          load_valid_next = 1'b1;
          state_req       = `ISL_GM_SQ_S_READY;
        end
      end

      `ISL_GM_SQ_S_CHG_SF: begin
        s_e_mono_next  = alu_res;
        alu_req        = 1'b1;
        alu_low_req    = add_low(pend_sf[31:0], ~s_offset_reg[31:0], 1'b1);
        alu_a_high_req = pend_sf[63:32];
        alu_b_high_req = ~s_offset_reg[63:32];
        ret_req        = `ISL_GM_SQ_S_CHG_LIM;
        state_req      = `ISL_GM_SQ_ALU_HIGH;
      end

      `ISL_GM_SQ_S_CHG_LIM: begin
        s_sf_mono_next = alu_res;
        alu_req        = 1'b1;
        alu_low_req    = add_low(pend_lim[31:0], ~s_offset_reg[31:0], 1'b1);
        alu_a_high_req = pend_lim[63:32];
        alu_b_high_req = ~s_offset_reg[63:32];
        ret_req        = `ISL_GM_SQ_S_CHG_DONE;
        state_req      = `ISL_GM_SQ_ALU_HIGH;
      end

      `ISL_GM_SQ_S_CHG_DONE: begin
        s_lim_mono_next = alu_res;
        load_valid_next = 1'b1;
        state_req       = `ISL_GM_SQ_S_READY;
      end

      `ISL_GM_SQ_S_READY: begin
        if (load_take) begin
          load_valid_next = 1'b0;
          taken_req       = 1'b1;
          state_req       = `ISL_GM_SQ_IDLE;
        end
      end

      default: begin
      end
    endcase
  end

  // =========================================================================
  // Registers
  // =========================================================================
  // A step that rises during the search restarts it, so the search state
  // moves only while no new step rises.
  always @(posedge clk) begin
    if (!rst_n) begin
      step_seen_reg   <= 1'b0;
      step_loaded_reg <= 1'b0;
      offset_reg      <= {W{1'b0}};
      load_valid_reg  <= 1'b0;
    end else begin
      step_seen_reg <= step_pending;
      if (step_fall) begin
        offset_reg      <= s_offset_reg;
        step_loaded_reg <= 1'b0;
      end

      if (step_rise) begin
        s_time_reg   <= step_time;
        s_offset_reg <= step_offset;
      end else begin
        s_ptp_reg       <= s_ptp_next;
        s_phase_reg     <= s_phase_next;
        s_key_reg       <= s_key_next;
        s_list_reg      <= s_list_next;
        s_swap_reg      <= s_swap_next;
        s_bank_reg      <= s_bank_next;
        s_len_reg       <= s_len_next;
        s_idx_reg       <= s_idx_next;
        s_bit_reg       <= s_bit_next;
        s_probe_reg     <= s_probe_next;
        s_delta_reg     <= s_delta_next;
        s_row_start_reg <= s_row_start_next;
        s_gates_reg     <= s_gates_next;
        s_cs_reg        <= s_cs_next;
        s_e_mono_reg    <= s_e_mono_next;
        s_sf_mono_reg   <= s_sf_mono_next;
        s_lim_mono_reg  <= s_lim_mono_next;
        load_valid_reg  <= load_valid_next;
        if (taken_req) begin
          step_loaded_reg <= 1'b1;
          chg_pre_e_reg   <= chg_e;
          chg_pre_lim_reg <= chg_lim;
        end
      end
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign state_next = state_req;
  assign ret_next = ret_req;
  assign alu_load = alu_req;
  assign alu_low_next = alu_low_req;
  assign alu_a_high_next = alu_a_high_req;
  assign alu_b_high_next = alu_b_high_req;
  assign alu_sub_next = alu_sub_req;
  assign mod_start = mod_req;
  assign mod_dividend = mod_dividend_req;
  assign mod_divisor = mod_divisor_req;
  assign taken = taken_req;

  assign srch_req         = ((state == `ISL_GM_SQ_S_PROBE) && (probe_len_ok < s_len_reg)) ||
                            (state == `ISL_GM_SQ_S_ROW);
  assign srch_bank = s_bank_reg;
  assign srch_addr = (state == `ISL_GM_SQ_S_ROW) ? s_idx_reg : probe_idx;

  assign load_valid = load_valid_reg;
  assign load_time = s_time_reg;
  assign load_list = s_list_reg;
  assign load_swap = s_swap_reg;
  assign load_bank = s_bank_reg;
  assign load_idx = s_idx_reg;
  assign load_delta = s_delta_reg;
  assign load_gates = s_gates_reg;
  assign load_cycle_start = s_cs_reg;

  assign offset = offset_reg;
  assign step_loaded = step_loaded_reg;
  assign chg_pre_e = chg_pre_e_reg;
  assign chg_pre_lim = chg_pre_lim_reg;
  assign e_mono = s_e_mono_reg;
  assign sf_mono = s_sf_mono_reg;
  assign lim_mono = s_lim_mono_reg;

  wire unused_bits = ^{srch_rdata[`ISL_GM_ROW_IVL]};

endmodule
