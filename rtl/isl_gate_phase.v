// =============================================================================
// isl_gate_phase.v : list changes, step phases and bank bookkeeping
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module isl_gate_phase (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`ISL_NS_W-1:0] core_ns,
    input wire                 enable,

    // Commit, accepted by the register block
    input wire                     commit,
    input wire [`ISL_GM_LEN_W-1:0] adm_len,
    input wire [             31:0] adm_cycle,
    input wire [             31:0] adm_ext,
    input wire [   `ISL_SEC_W-1:0] base_sec,
    input wire [ `ISL_PTPNS_W-1:0] base_ns,
    input wire [   `ISL_SEC_W-1:0] change_sec,
    input wire [ `ISL_PTPNS_W-1:0] change_ns,

    // Step hand-over
    input wire                 step_pending,
    input wire [`ISL_NS_W-1:0] step_time,
    input wire [`ISL_NS_W-1:0] step_offset,

    // Build pass
    output wire       build_start,
    output wire       build_abort,
    input  wire       build_done,
    input  wire       build_err,
    input  wire [7:0] build_gates0,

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
    input  wire                     swap,
    input  wire                     stop,
    output wire                     refresh,

    // Banks
    output wire [2*`ISL_GM_LEN_W-1:0] bank_len,
    output wire [               63:0] bank_cycle,
    output wire [                1:0] bank_err,
    output wire [               15:0] bank_gates0,
    output wire                       op_bank,
    output wire                       adm_bank,
    output wire                       running,

    // Pending change, monotonic ns
    output wire                 pend,
    output wire [`ISL_NS_W-1:0] pend_e,
    output wire                 pend_final,
    output wire [`ISL_NS_W-1:0] pend_sf,

    // Cut limits for the time left, after and before the pending step
    output wire                 chg_valid,
    output wire [`ISL_NS_W-1:0] chg_e,
    output wire [`ISL_NS_W-1:0] chg_lim,
    output wire [`ISL_NS_W-1:0] chg_pre_e,
    output wire [`ISL_NS_W-1:0] chg_pre_lim,
    output wire                 step_loaded,

    // Status and view
    output wire                 busy,
    output wire                 holdoff,
    output wire                 refused,
    output wire                 admin_err,
    output wire [         31:0] op_cycle,
    output wire [         31:0] op_ext,
    output wire [`ISL_NS_W-1:0] op_anchor,
    output wire [`ISL_NS_W-1:0] change_linear
);

  localparam W = `ISL_NS_W;
  localparam LW = `ISL_GM_LEN_W;
  localparam SQ = `ISL_GM_SQ_W;

  reg  [SQ-1:0] state_reg;
  reg  [SQ-1:0] ret_reg;

  // =========================================================================
  // Shared arithmetic: 64-bit add or subtract over two cycles, remainder
  // and PTP conversion
  // =========================================================================
  reg  [  32:0] alu_low_reg;
  reg  [  31:0] alu_a_high_reg;
  reg  [  31:0] alu_b_high_reg;
  reg           alu_sub_reg;
  reg  [ W-1:0] alu_res_reg;
  reg           alu_neg_reg;
  wire [  32:0] alu_high;

  assign alu_high = {1'b0, alu_a_high_reg} + {1'b0, alu_b_high_reg} + {32'd0, alu_low_reg[32]};

  reg          mod_start_reg;
  reg  [W-1:0] mod_dividend_reg;
  reg  [ 31:0] mod_divisor_reg;
  wire         mod_done;
  wire [ 31:0] mod_rem;

  isl_gate_mod u_mod (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (mod_start_reg),
      .dividend (mod_dividend_reg),
      .divisor  (mod_divisor_reg),
      .done     (mod_done),
      .remainder(mod_rem)
  );

  reg                     mul_start_reg;
  reg  [  `ISL_SEC_W-1:0] mul_sec_reg;
  reg  [`ISL_PTPNS_W-1:0] mul_ns_reg;
  wire                    mul_done;
  wire [           W-1:0] mul_linear;

  isl_time_mul u_mul (
      .clk   (clk),
      .rst_n (rst_n),
      .start (mul_start_reg),
      .sec   (mul_sec_reg),
      .ns    (mul_ns_reg),
      .done  (mul_done),
      .linear(mul_linear)
  );

  `include "isl_gate_add.vh"

  // =========================================================================
  // State
  // =========================================================================
  // Banks
  reg [          LW-1:0] len_reg          [0:1];
  reg [            31:0] cycle_reg        [0:1];
  reg [            31:0] ext_reg          [0:1];
  reg [             1:0] err_reg;
  reg [             7:0] gates0_reg       [0:1];
  reg [           W-1:0] anchor_reg       [0:1];
  reg                    op_bank_reg;
  reg                    running_reg;

  // Commit in progress
  reg [          LW-1:0] c_len_reg;
  reg [            31:0] c_cycle_reg;
  reg [            31:0] c_ext_reg;
  reg [  `ISL_SEC_W-1:0] c_change_sec_reg;
  reg [`ISL_PTPNS_W-1:0] c_change_ns_reg;
  reg [           W-1:0] c_now_reg;
  reg [           W-1:0] c_lead_reg;
  reg [           W-1:0] c_base_reg;
  reg [           W-1:0] c_change_reg;
  reg [           W-1:0] c_e_reg;
  reg [           W-1:0] c_sf_reg;
  reg [           W-1:0] c_lim_reg;
  reg [           W-1:0] c_e_mono_reg;
  reg [           W-1:0] c_sf_mono_reg;
  reg [           W-1:0] c_lim_mono_reg;
  reg                    c_final_reg;
  reg [            32:0] c_last_reg;
  reg [            31:0] c_gap_reg;
  reg                    c_err_reg;
  reg [             7:0] c_gates0_reg;
  reg                    build_start_reg;
  reg                    build_abort_reg;

  // Pending change, linear and monotonic
  reg                    pend_reg;
  reg [           W-1:0] e_reg;
  reg [           W-1:0] sf_reg;
  reg [           W-1:0] lim_reg;
  reg                    final_reg;
  reg [           W-1:0] e_mono_reg;
  reg [           W-1:0] sf_mono_reg;
  reg                    refresh_reg;
  reg                    chg_valid_reg;
  reg [           W-1:0] chg_e_reg;
  reg [           W-1:0] chg_lim_reg;

  // Status
  reg                    refused_reg;
  reg                    admin_err_reg;
  reg [           W-1:0] hold_until_reg;
  reg [            32:0] hold_low_reg;
  reg                    hold_arm_reg;
  reg                    holdoff_reg;

  function is_commit_state;
    input [SQ-1:0] state;
    begin
      is_commit_state = ((state >= `ISL_GM_SQ_C_MUL_B) && (state <= `ISL_GM_SQ_C_ARM)) ||
                        (state == `ISL_GM_SQ_C_SUB_LAST);
    end
  endfunction

  wire        step_rise;
  wire        commit_flow;
  wire [31:0] op_cycle_now;
  wire        step_flow;

  assign commit_flow = is_commit_state(
      state_reg
  ) || ((state_reg == `ISL_GM_SQ_ALU_HIGH || state_reg == `ISL_GM_SQ_MOD_WAIT ||
         state_reg == `ISL_GM_SQ_MUL_WAIT) && is_commit_state(
      ret_reg
  ));
  assign op_cycle_now = cycle_reg[op_bank_reg];
  assign step_flow = (state_reg >= `ISL_GM_SQ_S_BEGIN) && (state_reg <= `ISL_GM_SQ_S_READY);

  // =========================================================================
  // Step flow
  // =========================================================================
  wire [SQ-1:0] step_state_next;
  wire [SQ-1:0] step_ret_next;
  wire          step_alu_load;
  wire [  32:0] step_alu_low;
  wire [  31:0] step_alu_a_high;
  wire [  31:0] step_alu_b_high;
  wire          step_alu_sub;
  wire          step_mod_start;
  wire [ W-1:0] step_mod_dividend;
  wire [  31:0] step_mod_divisor;
  wire          step_taken;
  wire [ W-1:0] offset;
  wire [ W-1:0] step_e_mono;
  wire [ W-1:0] step_sf_mono;
  wire [ W-1:0] step_lim_mono;

  isl_gate_step u_step (
      .clk             (clk),
      .rst_n           (rst_n),
      .state           (state_reg),
      .state_next      (step_state_next),
      .ret_next        (step_ret_next),
      .step_pending    (step_pending),
      .step_rise       (step_rise),
      .step_time       (step_time),
      .step_offset     (step_offset),
      .alu_res         (alu_res_reg),
      .alu_neg         (alu_neg_reg),
      .alu_sub         (alu_sub_reg),
      .alu_load        (step_alu_load),
      .alu_low_next    (step_alu_low),
      .alu_a_high_next (step_alu_a_high),
      .alu_b_high_next (step_alu_b_high),
      .alu_sub_next    (step_alu_sub),
      .mod_rem         (mod_rem),
      .mod_start       (step_mod_start),
      .mod_dividend    (step_mod_dividend),
      .mod_divisor     (step_mod_divisor),
      .op_bank         (op_bank_reg),
      .running         (running_reg),
      .op_len          (len_reg[op_bank_reg]),
      .adm_len         (len_reg[!op_bank_reg]),
      .op_cycle        (op_cycle_now),
      .adm_cycle       (cycle_reg[!op_bank_reg]),
      .op_anchor       (anchor_reg[op_bank_reg]),
      .pend            (pend_reg),
      .pend_final      (final_reg),
      .pend_e          (e_reg),
      .pend_sf         (sf_reg),
      .pend_lim        (lim_reg),
      .srch_req        (srch_req),
      .srch_bank       (srch_bank),
      .srch_addr       (srch_addr),
      .srch_gnt        (srch_gnt),
      .srch_rdata      (srch_rdata),
      .load_valid      (load_valid),
      .load_time       (load_time),
      .load_list       (load_list),
      .load_swap       (load_swap),
      .load_bank       (load_bank),
      .load_idx        (load_idx),
      .load_delta      (load_delta),
      .load_gates      (load_gates),
      .load_cycle_start(load_cycle_start),
      .load_take       (load_take),
      .taken           (step_taken),
      .offset          (offset),
      .step_loaded     (step_loaded),
      .chg_e           (chg_e_reg),
      .chg_lim         (chg_lim_reg),
      .chg_pre_e       (chg_pre_e),
      .chg_pre_lim     (chg_pre_lim),
      .e_mono          (step_e_mono),
      .sf_mono         (step_sf_mono),
      .lim_mono        (step_lim_mono)
  );

  // =========================================================================
  // Sequencer
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= `ISL_GM_SQ_IDLE;
      ret_reg         <= `ISL_GM_SQ_IDLE;
      mod_start_reg   <= 1'b0;
      mul_start_reg   <= 1'b0;
      build_start_reg <= 1'b0;
      build_abort_reg <= 1'b0;
      err_reg         <= 2'b00;
      op_bank_reg     <= 1'b0;
      running_reg     <= 1'b0;
      pend_reg        <= 1'b0;
      final_reg       <= 1'b0;
      refresh_reg     <= 1'b0;
      chg_valid_reg   <= 1'b0;
      refused_reg     <= 1'b0;
      admin_err_reg   <= 1'b0;
      hold_arm_reg    <= 1'b0;
      holdoff_reg     <= 1'b0;
      len_reg[0]      <= {LW{1'b0}};
      len_reg[1]      <= {LW{1'b0}};
    end else begin
      mod_start_reg   <= 1'b0;
      mul_start_reg   <= 1'b0;
      build_start_reg <= 1'b0;
      build_abort_reg <= 1'b0;
      refresh_reg     <= 1'b0;
      refused_reg     <= 1'b0;

      // Bank swap at the change, by the tracker
      if (swap) begin
        op_bank_reg  <= !op_bank_reg;
        running_reg  <= 1'b1;
        pend_reg     <= 1'b0;
        hold_arm_reg <= 1'b1;
        hold_low_reg <= {1'b0, core_ns[31:0]} + {1'b0, `ISL_GM_HOLD};
        holdoff_reg  <= 1'b1;
      end
      if (stop) begin
        running_reg <= 1'b0;
      end

      // Hold-off after a swap, while lookups may still read the old bank
      if (hold_arm_reg) begin
        hold_arm_reg   <= 1'b0;
        hold_until_reg <= {core_ns[63:32] + {31'd0, hold_low_reg[32]}, hold_low_reg[31:0]};
      end else if (holdoff_reg && (core_ns >= hold_until_reg)) begin
        holdoff_reg <= 1'b0;
      end

      if (!enable) begin
        pend_reg      <= 1'b0;
        chg_valid_reg <= 1'b0;
      end

      if (step_rise) begin
        // A step abandons a commit in progress
        if (commit_flow) begin
          build_abort_reg <= 1'b1;
          refused_reg     <= 1'b1;
        end
        state_reg <= `ISL_GM_SQ_S_BEGIN;
      end else if (commit_flow && !enable) begin
        build_abort_reg <= 1'b1;
        refused_reg     <= 1'b1;
        state_reg       <= `ISL_GM_SQ_IDLE;
      end else if (step_flow) begin
        state_reg <= step_state_next;
        if (step_alu_load) begin
          alu_low_reg    <= step_alu_low;
          alu_a_high_reg <= step_alu_a_high;
          alu_b_high_reg <= step_alu_b_high;
          alu_sub_reg    <= step_alu_sub;
          ret_reg        <= step_ret_next;
        end
        if (step_mod_start) begin
          mod_start_reg    <= 1'b1;
          mod_dividend_reg <= step_mod_dividend;
          mod_divisor_reg  <= step_mod_divisor;
          ret_reg          <= step_ret_next;
        end
        if (step_taken && pend_reg) begin
          e_mono_reg  <= step_e_mono;
          sf_mono_reg <= step_sf_mono;
          chg_e_reg   <= step_e_mono;
          chg_lim_reg <= step_lim_mono;
        end
      end else begin
        case (state_reg)
          `ISL_GM_SQ_IDLE: begin
            if (commit) begin
              c_len_reg        <= adm_len;
              c_cycle_reg      <= adm_cycle;
              c_ext_reg        <= adm_ext;
              c_change_sec_reg <= change_sec;
              c_change_ns_reg  <= change_ns;
              c_now_reg        <= core_ns;
              chg_valid_reg    <= 1'b0;
              mul_start_reg    <= 1'b1;
              mul_sec_reg      <= base_sec;
              mul_ns_reg       <= base_ns;
              ret_reg          <= `ISL_GM_SQ_C_MUL_B;
              state_reg        <= `ISL_GM_SQ_MUL_WAIT;
            end
          end

          // -------------------------------------------------------------------
          // Shared waits
          // -------------------------------------------------------------------
          `ISL_GM_SQ_ALU_HIGH: begin
            alu_res_reg <= {alu_high[31:0], alu_low_reg[31:0]};
            alu_neg_reg <= alu_sub_reg && !alu_high[32];
            state_reg   <= ret_reg;
          end

          `ISL_GM_SQ_MOD_WAIT: begin
            if (mod_done) begin
              state_reg <= ret_reg;
            end
          end

          `ISL_GM_SQ_MUL_WAIT: begin
            if (mul_done) begin
              state_reg <= ret_reg;
            end
          end

          // -------------------------------------------------------------------
          // Commit: change time by the rules for a base time in the past
          // -------------------------------------------------------------------
          `ISL_GM_SQ_C_MUL_B: begin
            c_base_reg    <= mul_linear;
            mul_start_reg <= 1'b1;
            mul_sec_reg   <= c_change_sec_reg;
            mul_ns_reg    <= c_change_ns_reg;
            ret_reg       <= `ISL_GM_SQ_C_MUL_T;
            state_reg     <= `ISL_GM_SQ_MUL_WAIT;
          end

          `ISL_GM_SQ_C_MUL_T: begin
            c_change_reg   <= mul_linear;
            alu_low_reg    <= add_low(c_now_reg[31:0], `ISL_GM_CHANGE_LEAD, 1'b0);
            alu_a_high_reg <= c_now_reg[63:32];
            alu_b_high_reg <= 32'd0;
            alu_sub_reg    <= 1'b0;
            ret_reg        <= `ISL_GM_SQ_C_LEAD;
            state_reg      <= `ISL_GM_SQ_ALU_HIGH;
          end

          `ISL_GM_SQ_C_LEAD: begin
            c_lead_reg      <= alu_res_reg;
            build_start_reg <= 1'b1;
            state_reg       <= `ISL_GM_SQ_C_BUILD_WAIT;
          end

          `ISL_GM_SQ_C_BUILD_WAIT: begin
            if (build_done) begin
              c_err_reg      <= build_err;
              c_gates0_reg   <= build_gates0;
              alu_low_reg    <= add_low(c_change_reg[31:0], ~c_base_reg[31:0], 1'b1);
              alu_a_high_reg <= c_change_reg[63:32];
              alu_b_high_reg <= ~c_base_reg[63:32];
              alu_sub_reg    <= 1'b1;
              ret_reg        <= `ISL_GM_SQ_C_DIFF;
              state_reg      <= `ISL_GM_SQ_ALU_HIGH;
            end
          end

          `ISL_GM_SQ_C_DIFF: begin
            if (alu_neg_reg) begin
              c_e_reg   <= c_base_reg;
              state_reg <= `ISL_GM_SQ_C_RUN;
            end else begin
              mod_start_reg    <= 1'b1;
              mod_dividend_reg <= alu_res_reg;
              mod_divisor_reg  <= c_cycle_reg;
              ret_reg          <= `ISL_GM_SQ_C_REM;
              state_reg        <= `ISL_GM_SQ_MOD_WAIT;
            end
          end

          `ISL_GM_SQ_C_REM: begin
            if (mod_rem == 32'd0) begin
              c_e_reg   <= c_change_reg;
              state_reg <= `ISL_GM_SQ_C_RUN;
            end else begin
              alu_low_reg    <= add_low(c_change_reg[31:0], c_gap_reg, 1'b0);
              alu_a_high_reg <= c_change_reg[63:32];
              alu_b_high_reg <= 32'd0;
              alu_sub_reg    <= 1'b0;
              ret_reg        <= `ISL_GM_SQ_C_E;
              state_reg      <= `ISL_GM_SQ_ALU_HIGH;
            end
          end

          `ISL_GM_SQ_C_E: begin
            c_e_reg   <= alu_res_reg;
            state_reg <= `ISL_GM_SQ_C_RUN;
          end

          // The last cycle of the running list ends at the change
          `ISL_GM_SQ_C_RUN: begin
            if (running_reg) begin
              alu_low_reg <= add_low(c_e_reg[31:0], ~anchor_reg[op_bank_reg][31:0], 1'b1);
              alu_a_high_reg <= c_e_reg[63:32];
              alu_b_high_reg <= ~anchor_reg[op_bank_reg][63:32];
              alu_sub_reg <= 1'b1;
              ret_reg <= `ISL_GM_SQ_C_RUN_MOD;
              state_reg <= `ISL_GM_SQ_ALU_HIGH;
            end else begin
              c_final_reg <= 1'b0;
              c_sf_reg    <= c_e_reg;
              c_lim_reg   <= c_e_reg;
              state_reg   <= `ISL_GM_SQ_C_MONO_E;
            end
          end

          `ISL_GM_SQ_C_RUN_MOD: begin
            mod_start_reg    <= 1'b1;
            mod_dividend_reg <= alu_res_reg;
            mod_divisor_reg  <= op_cycle_now;
            ret_reg          <= `ISL_GM_SQ_C_LAST;
            state_reg        <= `ISL_GM_SQ_MOD_WAIT;
          end

          `ISL_GM_SQ_C_LAST: begin
            if (mod_rem > ext_reg[op_bank_reg]) begin
              c_last_reg <= {1'b0, mod_rem};
            end else begin
              c_last_reg <= add_low(mod_rem, op_cycle_now, 1'b0);
            end
            state_reg <= `ISL_GM_SQ_C_SUB_LAST;
          end

          `ISL_GM_SQ_C_SUB_LAST: begin
            alu_low_reg    <= add_low(c_e_reg[31:0], ~c_last_reg[31:0], 1'b1);
            alu_a_high_reg <= c_e_reg[63:32];
            alu_b_high_reg <= ~{31'd0, c_last_reg[32]};
            alu_sub_reg    <= 1'b1;
            ret_reg        <= `ISL_GM_SQ_C_SF;
            state_reg      <= `ISL_GM_SQ_ALU_HIGH;
          end

          `ISL_GM_SQ_C_SF: begin
            c_sf_reg    <= alu_res_reg;
            c_final_reg <= 1'b1;
            if (c_last_reg >= {1'b0, op_cycle_now}) begin
              alu_low_reg    <= add_low(alu_res_reg[31:0], op_cycle_now, 1'b0);
              alu_a_high_reg <= alu_res_reg[63:32];
              alu_b_high_reg <= 32'd0;
              alu_sub_reg    <= 1'b0;
              ret_reg        <= `ISL_GM_SQ_C_LIM;
              state_reg      <= `ISL_GM_SQ_ALU_HIGH;
            end else begin
              c_lim_reg <= c_e_reg;
              state_reg <= `ISL_GM_SQ_C_MONO_E;
            end
          end

          `ISL_GM_SQ_C_LIM: begin
            c_lim_reg <= alu_res_reg;
            state_reg <= `ISL_GM_SQ_C_MONO_E;
          end

          `ISL_GM_SQ_C_MONO_E: begin
            alu_low_reg    <= add_low(c_e_reg[31:0], ~offset[31:0], 1'b1);
            alu_a_high_reg <= c_e_reg[63:32];
            alu_b_high_reg <= ~offset[63:32];
            alu_sub_reg    <= 1'b1;
            ret_reg        <= `ISL_GM_SQ_C_MONO_SF;
            state_reg      <= `ISL_GM_SQ_ALU_HIGH;
          end

          `ISL_GM_SQ_C_MONO_SF: begin
            c_e_mono_reg   <= alu_res_reg;
            alu_low_reg    <= add_low(c_sf_reg[31:0], ~offset[31:0], 1'b1);
            alu_a_high_reg <= c_sf_reg[63:32];
            alu_b_high_reg <= ~offset[63:32];
            ret_reg        <= `ISL_GM_SQ_C_MONO_LIM;
            state_reg      <= `ISL_GM_SQ_ALU_HIGH;
          end

          `ISL_GM_SQ_C_MONO_LIM: begin
            c_sf_mono_reg  <= alu_res_reg;
            alu_low_reg    <= add_low(c_lim_reg[31:0], ~offset[31:0], 1'b1);
            alu_a_high_reg <= c_lim_reg[63:32];
            alu_b_high_reg <= ~offset[63:32];
            ret_reg        <= `ISL_GM_SQ_C_CHECK;
            state_reg      <= `ISL_GM_SQ_ALU_HIGH;
          end

          // The lead is measured to the limit, not to the change. In an extended
          // last cycle the hold starts there, and mPackets annotated before the
          // commit cannot be redone, so a hold inside the lead is refused.
          `ISL_GM_SQ_C_CHECK: begin
            c_lim_mono_reg <= alu_res_reg;
            alu_low_reg    <= add_low(alu_res_reg[31:0], ~c_lead_reg[31:0], 1'b1);
            alu_a_high_reg <= alu_res_reg[63:32];
            alu_b_high_reg <= ~c_lead_reg[63:32];
            ret_reg        <= `ISL_GM_SQ_C_ARM;
            state_reg      <= `ISL_GM_SQ_ALU_HIGH;
          end

          `ISL_GM_SQ_C_ARM: begin
            admin_err_reg <= c_err_reg;
            state_reg     <= `ISL_GM_SQ_IDLE;
            if (alu_neg_reg) begin
              refused_reg <= 1'b1;
            end else begin
              len_reg[!op_bank_reg]    <= c_len_reg;
              cycle_reg[!op_bank_reg]  <= c_cycle_reg;
              ext_reg[!op_bank_reg]    <= c_ext_reg;
              err_reg[!op_bank_reg]    <= c_err_reg;
              gates0_reg[!op_bank_reg] <= c_gates0_reg;
              anchor_reg[!op_bank_reg] <= c_e_reg;
              pend_reg                 <= 1'b1;
              e_reg                    <= c_e_reg;
              sf_reg                   <= c_sf_reg;
              lim_reg                  <= c_lim_reg;
              final_reg                <= c_final_reg;
              e_mono_reg               <= c_e_mono_reg;
              sf_mono_reg              <= c_sf_mono_reg;
              chg_valid_reg            <= 1'b1;
              chg_e_reg                <= c_e_mono_reg;
              chg_lim_reg              <= c_lim_mono_reg;
              refresh_reg              <= 1'b1;
            end
          end

          // -------------------------------------------------------------------
          default: begin
            state_reg <= `ISL_GM_SQ_IDLE;
          end
        endcase
      end
    end
  end

  // The step from the remainder to the next cycle start, for the commit's
  // change time. The remainder holds from its done cycle, so the register
  // is ready in the state after it.
  always @(posedge clk) begin
    c_gap_reg <= c_cycle_reg - mod_rem;
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign build_start = build_start_reg;
  assign build_abort = build_abort_reg;

  assign refresh = refresh_reg;

  assign bank_len = {len_reg[1], len_reg[0]};
  assign bank_cycle = {cycle_reg[1], cycle_reg[0]};
  assign bank_err = err_reg;
  assign bank_gates0 = {gates0_reg[1], gates0_reg[0]};
  assign op_bank = op_bank_reg;
  assign adm_bank = !op_bank_reg;
  assign running = running_reg;

  assign pend = pend_reg;
  assign pend_e = e_mono_reg;
  assign pend_final = final_reg;
  assign pend_sf = sf_mono_reg;

  assign chg_valid = chg_valid_reg;
  assign chg_e = chg_e_reg;
  assign chg_lim = chg_lim_reg;

  assign busy = commit_flow;
  assign holdoff = holdoff_reg;
  assign refused = refused_reg;
  assign admin_err = admin_err_reg;
  assign op_cycle = cycle_reg[op_bank_reg];
  assign op_ext = ext_reg[op_bank_reg];
  assign op_anchor = anchor_reg[op_bank_reg];
  assign change_linear = e_reg;

endmodule
