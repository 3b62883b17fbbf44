// =============================================================================
// isl_evl_fifo.v : event lane queue of one source
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_lane.vh"

module isl_evl_fifo #(
    parameter WIDTH = `ISL_EV_W
) (
    input wire clk,
    input wire rst_n,

    // Release bound of this cycle and the core time it was taken from, split
    // at bit 40, with the neighbouring high halves
    input wire [`ISL_TIME_W-1:0] bound_time,
    input wire [           39:0] bound_hi_up,
    input wire [           39:0] limit_lo,
    input wire [           39:0] limit_hi,
    input wire [           39:0] limit_hi_down,

    // Events in, and the slot each one is written to
    input  wire                   s_valid,
    input  wire [      WIDTH-1:0] s_data,
    input  wire                   s_need_row,
    output wire                   arr_take,
    output wire [`ISL_EVL_AW-1:0] arr_index,

    // First three entries
    output wire                      head_valid,
    output wire [`ISL_EVL_KEY_W-1:0] head_key,
    output wire                      second_valid,
    output wire [`ISL_EVL_KEY_W-1:0] second_key,
    output wire                      third_valid,
    output wire [`ISL_EVL_KEY_W-1:0] third_key,
    input  wire [               1:0] pop_count,

    // Row hold of the head and the second entry
    input  wire [`ISL_EVL_DEPTH-1:0] row_ok,
    output wire [   `ISL_EVL_AW-1:0] head_index,
    output wire                      head_hold,
    output wire                      second_hold,

    // Payload of the previous cycle's head and second entry
    output wire [WIDTH-1:0] head_data,
    output wire [WIDTH-1:0] second_data,

    // Status
    output wire                      late_pulse,
    output wire                      drop_pulse,
    output wire [`ISL_EVL_CNT_W-1:0] peak,
    input  wire                      peak_clear
);

  localparam DEPTH = `ISL_EVL_DEPTH;
  localparam AW = `ISL_EVL_AW;
  localparam CW = `ISL_EVL_CNT_W;
  localparam KW = `ISL_EVL_KEY_W;
  localparam TW = `ISL_TIME_W;
  localparam HW = 40;
  localparam BANK_DEPTH = DEPTH / 2;
  localparam BANK_AW = AW - 1;
  localparam [CW-1:0] FULL = DEPTH;

  // =========================================================================
  // Occupancy
  // =========================================================================
  reg  [AW-1:0] rd_ptr_reg;
  reg  [AW-1:0] rd_ptr_next;
  reg  [AW-1:0] wr_ptr_reg;
  reg  [AW-1:0] wr_ptr_next;
  reg  [CW-1:0] count_reg;
  reg  [CW-1:0] count_next;
  reg  [CW-1:0] peak_reg;
  reg  [CW-1:0] peak_next;
  reg           clear_pending_reg;
  wire          take;
  wire          drop;

  assign take = s_valid & (count_reg != FULL);
  assign drop = s_valid & (count_reg == FULL);

  always @* begin
    rd_ptr_next = rd_ptr_reg + {{(AW - 2) {1'b0}}, pop_count};
    wr_ptr_next = wr_ptr_reg + {{(AW - 1) {1'b0}}, take};
    count_next  = count_reg + {{(CW - 1) {1'b0}}, take} - {{(CW - 2) {1'b0}}, pop_count};
  end

  // The peak follows the count one cycle late, and a clear takes the count
  // one cycle after the write, so the release decision ends at the count.
  always @* begin
    peak_next = clear_pending_reg ? count_reg : ((count_reg > peak_reg) ? count_reg : peak_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg        <= {AW{1'b0}};
      wr_ptr_reg        <= {AW{1'b0}};
      count_reg         <= {CW{1'b0}};
      peak_reg          <= {CW{1'b0}};
      clear_pending_reg <= 1'b0;
    end else begin
      rd_ptr_reg        <= rd_ptr_next;
      wr_ptr_reg        <= wr_ptr_next;
      count_reg         <= count_next;
      peak_reg          <= peak_next;
      clear_pending_reg <= peak_clear;
    end
  end

  // =========================================================================
  // Late check in the arrival cycle
  // =========================================================================
  // An event is on time when bound < t <= limit. Each side is a 40-bit
  // subtract of the low halves, and its borrow picks which high half must
  // equal the event's, so no 80-bit carry chain is built.
  wire [TW-1:0] s_time = s_data[`ISL_EV_TIME];
  wire [HW-1:0] s_lo = s_time[HW-1:0];
  wire [HW-1:0] s_hi = s_time[TW-1:HW];
  wire [HW-1:0] bound_lo = bound_time[HW-1:0];
  wire [HW-1:0] bound_hi = bound_time[TW-1:HW];
  wire [HW:0] above_diff = {1'b0, s_lo} - {1'b0, bound_lo};
  wire [HW:0] below_diff = {1'b0, limit_lo} - {1'b0, s_lo};
  wire          above = above_diff[HW] ? (s_hi == bound_hi_up) :
                        ((s_hi == bound_hi) && (above_diff[HW-1:0] != {HW{1'b0}}));
  wire not_future = below_diff[HW] ? (s_hi == limit_hi_down) : (s_hi == limit_hi);
  wire late = ~(above & not_future);

  // An event below the newest entry still queued from its source is raised
  // to that entry's time. A port passes through such a step backwards when a
  // raised LATCOMP takes effect. A queued key lies within the release window,
  // so the short key compare is exact there.
  reg [TW-1:0] last_time_reg;
  wire [KW-1:0] last_key = last_time_reg[KW-1:0];
  wire [KW-1:0] s_key_diff = s_time[KW-1:0] - last_key;
  wire [KW-1:0] bound_key_diff = bound_time[KW-1:0] - last_key;
  wire below_last = (count_reg != {CW{1'b0}}) & (late ? bound_key_diff[KW-1] : s_key_diff[KW-1]);
  reg [WIDTH-1:0] final_data;

  always @* begin
    final_data = s_data;
    if (below_last) begin
      final_data[`ISL_EV_TIME] = last_time_reg;
      final_data[`ISL_EV_LATE] = 1'b1;
    end else if (late) begin
      final_data[`ISL_EV_TIME] = bound_time;
      final_data[`ISL_EV_LATE] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      last_time_reg <= final_data[`ISL_EV_TIME];
    end
  end

  // =========================================================================
  // Keys
  // =========================================================================
  // The first three keys are kept in flops, so that the release decision
  // starts without a read of the key array. After the pops of a cycle they
  // are refilled from the next five places, where the entry written in the
  // same cycle replaces the array's stale copy.
  localparam NEAR = 5;

  reg     [     KW-1:0] key_reg                                                [0:DEPTH-1];
  reg     [     KW-1:0] head_key_reg;
  reg     [     KW-1:0] second_key_reg;
  reg     [     KW-1:0] third_key_reg;
  reg     [NEAR*KW-1:0] near_key;
  reg     [   3*KW-1:0] front_next;
  wire    [     AW-1:0] rd_ptr_second = rd_ptr_reg + {{(AW - 1) {1'b0}}, 1'b1};
  wire    [     AW-1:0] rd_ptr_fourth = rd_ptr_reg + {{(AW - 2) {1'b0}}, 2'd3};
  wire    [     AW-1:0] rd_ptr_fifth = rd_ptr_reg + {{(AW - 3) {1'b0}}, 3'd4};
  integer               n;

  always @(posedge clk) begin
    if (take) begin
      key_reg[wr_ptr_reg] <= final_data[KW-1:0];
    end
  end

  always @* begin
    near_key = {
      key_reg[rd_ptr_fifth], key_reg[rd_ptr_fourth], third_key_reg, second_key_reg, head_key_reg
    };
    for (n = 0; n < NEAR; n = n + 1) begin
      if (take && (count_reg == n[CW-1:0])) begin
        near_key[n*KW+:KW] = final_data[KW-1:0];
      end
    end
    for (n = 0; n < 3; n = n + 1) begin
      front_next[n*KW+:KW] = pop_count[1] ? near_key[(n+2)*KW+:KW] :
          pop_count[0] ? near_key[(n+1)*KW+:KW] : near_key[n*KW+:KW];
    end
  end

  always @(posedge clk) begin
    head_key_reg   <= front_next[0+:KW];
    second_key_reg <= front_next[KW+:KW];
    third_key_reg  <= front_next[2*KW+:KW];
  end

  assign head_valid   = count_reg != {CW{1'b0}};
  assign head_key     = head_key_reg;
  assign second_valid = count_reg > {{(CW - 1) {1'b0}}, 1'b1};
  assign second_key   = second_key_reg;
  assign third_valid  = count_reg > {{(CW - 2) {1'b0}}, 2'd2};
  assign third_key    = third_key_reg;

  // =========================================================================
  // Row hold
  // =========================================================================
  // An entry that needs a row waits for its row_ok, and in the cycle after
  // its arrival also ignores it. The young bit covers that cycle, because
  // row_ok can still hold the value left by the entry's previous event.
  reg  [DEPTH-1:0] need_row_reg;
  reg  [DEPTH-1:0] young_reg;
  reg  [DEPTH-1:0] take_onehot;
  wire [DEPTH-1:0] waiting = need_row_reg & ~(row_ok & ~young_reg);

  always @* begin
    take_onehot             = {DEPTH{1'b0}};
    take_onehot[wr_ptr_reg] = take;
  end

  always @(posedge clk) begin
    if (take) begin
      need_row_reg[wr_ptr_reg] <= s_need_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      young_reg <= {DEPTH{1'b0}};
    end else begin
      young_reg <= take_onehot;
    end
  end

  assign head_index  = rd_ptr_reg;
  assign head_hold   = waiting[rd_ptr_reg];
  assign second_hold = waiting[rd_ptr_second];
  assign arr_take    = take;
  assign arr_index   = wr_ptr_reg;

  // =========================================================================
  // Payload
  // =========================================================================
  // Even and odd entries sit in two banks, so the head and the second entry
  // are read together in every cycle and are ready one cycle later.
  wire [BANK_AW-1:0] even_addr = rd_ptr_reg[AW-1:1] + {{(BANK_AW - 1) {1'b0}}, rd_ptr_reg[0]};
  wire [BANK_AW-1:0] odd_addr = rd_ptr_reg[AW-1:1];
  wire [  WIDTH-1:0] even_data;
  wire [  WIDTH-1:0] odd_data;
  reg                head_odd_reg;

  always @(posedge clk) begin
    head_odd_reg <= rd_ptr_reg[0];
  end

  isl_ram_1r1w #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(BANK_AW)
  ) u_even (
      .clk    (clk),
      .wr_en  (take && !wr_ptr_reg[0]),
      .wr_addr(wr_ptr_reg[AW-1:1]),
      .wr_data(final_data),
      .rd_en  (1'b1),
      .rd_addr(even_addr),
      .rd_data(even_data)
  );

  isl_ram_1r1w #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(BANK_AW)
  ) u_odd (
      .clk    (clk),
      .wr_en  (take && wr_ptr_reg[0]),
      .wr_addr(wr_ptr_reg[AW-1:1]),
      .wr_data(final_data),
      .rd_en  (1'b1),
      .rd_addr(odd_addr),
      .rd_data(odd_data)
  );

  assign head_data   = head_odd_reg ? odd_data : even_data;
  assign second_data = head_odd_reg ? even_data : odd_data;

  assign late_pulse  = take & (late | below_last);
  assign drop_pulse  = drop;
  assign peak        = peak_reg;

endmodule
