// =============================================================================
// isl_gate_hist.v : gate transition history and parallel lookup
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module isl_gate_hist (
    input wire clk,
    input wire rst_n,

    // Tracker writes
    input wire                     wr_valid,
    input wire [`ISL_GM_REC_W-1:0] wr_rec,

    // Record leaving the history
    output wire                     age_valid,
    output wire [`ISL_GM_SER_W-1:0] age_ser,
    output wire [              7:0] age_gates,

    // Entry lookup, result two cycles after the time
    input  wire [    `ISL_NS_W-1:0] a_time,
    output wire [`ISL_GM_REC_W-1:0] a_sel,
    output wire [`ISL_GM_REC_W-1:0] a_succ,
    output wire                     a_succ_valid,
    output wire                     a_miss,

    // First-octet lookup, same timing
    input  wire [    `ISL_NS_W-1:0] s_time,
    output wire [`ISL_GM_REC_W-1:0] s_sel,
    output wire                     s_miss,

    // Every slot, for the gap test
    output wire [`ISL_GM_HIST*`ISL_GM_SER_W-1:0] slot_ser,
    output wire [            `ISL_GM_HIST*8-1:0] slot_gates,
    output wire [              `ISL_GM_HIST-1:0] slot_valid
);

  localparam D = `ISL_GM_HIST;
  localparam DW = `ISL_GM_HIST_W;
  localparam RW = `ISL_GM_REC_W;
  localparam SW = `ISL_GM_SER_W;

  wire [D*RW-1:0] slots;
  reg [D-1:0] valid_reg;
  reg [DW-1:0] wp_reg;
  reg [SW-1:0] ser_reg;
  wire [DW-1:0] newest;

  assign newest = wp_reg - 1'b1;

  // =========================================================================
  // Writes
  // =========================================================================
  // One register per slot, because the history is compared in parallel and
  // is larger than the synthesis limit for a register array.
  genvar g;
  generate
    for (g = 0; g < D; g = g + 1) begin : g_slot
      reg [RW-1:0] slot_reg;

      always @(posedge clk) begin
        if (wr_valid && wp_reg == g) begin
          slot_reg <= {ser_reg, wr_rec[`ISL_GM_REC_ERR:0]};
        end
      end

      assign slots[g*RW+:RW] = slot_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {D{1'b0}};
      wp_reg    <= {DW{1'b0}};
      ser_reg   <= {SW{1'b0}};
    end else if (wr_valid) begin
      valid_reg[wp_reg] <= 1'b1;
      wp_reg            <= wp_reg + 1'b1;
      ser_reg           <= ser_reg + 1'b1;
    end
  end

  assign age_valid = wr_valid && valid_reg[wp_reg];
  localparam SER_LO = `ISL_GM_REC_ERR + 1;
  localparam GATES_LO = `ISL_GM_TIME_W;

  assign age_ser   = slots[wp_reg*RW+SER_LO+:SW];
  assign age_gates = slots[wp_reg*RW+GATES_LO+:8];

  generate
    for (g = 0; g < D; g = g + 1) begin : g_export
      assign slot_ser[g*SW+:SW] = slots[g*RW+SER_LO+:SW];
      assign slot_gates[g*8+:8] = slots[g*RW+GATES_LO+:8];
    end
  endgenerate
  assign slot_valid = valid_reg;

  // Serial numbers are given here
  wire             unused_bits = ^{wr_rec[`ISL_GM_REC_SER]};

  // =========================================================================
  // Compare stage
  // =========================================================================
  reg     [ D-1:0] a_le_reg;
  reg     [ D-1:0] s_le_reg;
  reg     [DW-1:0] a_newest_reg;
  reg     [DW-1:0] s_newest_reg;
  reg     [DW-1:0] a_wp_reg;
  reg     [DW-1:0] s_wp_reg;
  reg              a_wr_reg;
  reg              s_wr_reg;
  integer          i;

  // Compare in halves, to keep the chain short behind the wide fanout of
  // the lookup times
  function automatic at_or_before;
    input [`ISL_GM_TIME_W-1:0] slot_time;
    input [`ISL_GM_TIME_W-1:0] lookup_time;
    begin
      at_or_before = (slot_time[`ISL_GM_TIME_W-1:32] < lookup_time[`ISL_GM_TIME_W-1:32]) ||
                     ((slot_time[`ISL_GM_TIME_W-1:32] == lookup_time[`ISL_GM_TIME_W-1:32]) &&
                      (slot_time[31:0] <= lookup_time[31:0]));
    end
  endfunction

  always @(posedge clk) begin
    for (i = 0; i < D; i = i + 1) begin
      a_le_reg[i] <= valid_reg[i] && at_or_before(slots[i*RW+:`ISL_GM_TIME_W], a_time);
      s_le_reg[i] <= valid_reg[i] && at_or_before(slots[i*RW+:`ISL_GM_TIME_W], s_time);
    end
    a_newest_reg <= newest;
    s_newest_reg <= newest;
    a_wp_reg     <= wp_reg;
    s_wp_reg     <= wp_reg;
    a_wr_reg     <= wr_valid;
    s_wr_reg     <= wr_valid;
  end

  // =========================================================================
  // Select stage
  // =========================================================================
  // Times rise from the oldest slot to the newest, so the matches form one
  // run and the covering record is the newest slot of that run. A slot
  // overwritten between the stages was the oldest, which a lookup within
  // the history's reach never selects, so it is reported as a miss.
  reg [ D-1:0] a_onehot;
  reg [ D-1:0] s_onehot;
  reg [RW-1:0] a_sel_mux;
  reg [RW-1:0] a_succ_mux;
  reg [RW-1:0] s_sel_mux;
  reg          a_succ_any;
  reg          a_lost;
  reg          s_lost;
  reg [DW-1:0] next_slot;

  always @* begin
    a_sel_mux  = {RW{1'b0}};
    a_succ_mux = {RW{1'b0}};
    s_sel_mux  = {RW{1'b0}};
    a_succ_any = 1'b0;
    a_lost     = 1'b0;
    s_lost     = 1'b0;
    for (i = 0; i < D; i = i + 1) begin
      next_slot   = i[DW-1:0] + 1'b1;
      a_onehot[i] = a_le_reg[i] && ((i[DW-1:0] == a_newest_reg) || !a_le_reg[next_slot]);
      s_onehot[i] = s_le_reg[i] && ((i[DW-1:0] == s_newest_reg) || !s_le_reg[next_slot]);
      if (a_onehot[i]) begin
        a_sel_mux  = a_sel_mux | slots[i*RW+:RW];
        a_succ_mux = a_succ_mux | slots[next_slot*RW+:RW];
        a_succ_any = a_succ_any | (i[DW-1:0] != a_newest_reg);
        a_lost     = a_lost | (a_wr_reg && (i[DW-1:0] == a_wp_reg));
      end
      if (s_onehot[i]) begin
        s_sel_mux = s_sel_mux | slots[i*RW+:RW];
        s_lost    = s_lost | (s_wr_reg && (i[DW-1:0] == s_wp_reg));
      end
    end
  end

  reg [RW-1:0] a_sel_reg;
  reg [RW-1:0] a_succ_reg;
  reg [RW-1:0] s_sel_reg;
  reg          a_succ_valid_reg;
  reg          a_miss_reg;
  reg          s_miss_reg;

  always @(posedge clk) begin
    a_sel_reg        <= a_sel_mux;
    a_succ_reg       <= a_succ_mux;
    s_sel_reg        <= s_sel_mux;
    a_succ_valid_reg <= a_succ_any;
    a_miss_reg       <= (a_le_reg == {D{1'b0}}) || a_lost;
    s_miss_reg       <= (s_le_reg == {D{1'b0}}) || s_lost;
  end

  assign a_sel        = a_sel_reg;
  assign a_succ       = a_succ_reg;
  assign a_succ_valid = a_succ_valid_reg;
  assign a_miss       = a_miss_reg;
  assign s_sel        = s_sel_reg;
  assign s_miss       = s_miss_reg;

endmodule
