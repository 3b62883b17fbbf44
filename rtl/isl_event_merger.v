// =============================================================================
// isl_event_merger.v : record lane, four ports into time order
// =============================================================================

`include "isl_defs.vh"
`include "isl_event_merger.vh"

module isl_event_merger #(
    parameter [47:0] D_REC_NS   = `ISL_EM_D_REC_NS,
    parameter [47:0] LAG_NS     = `ISL_EM_LAG_NS,
    parameter        DESC_DEPTH = `ISL_EM_DESC_DEPTH,
    parameter        DESC_AW    = `ISL_EM_DESC_AW
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [              `ISL_TIME_W-1:0] core_time,
    input wire [`ISL_PORTS*`ISL_LATCOMP_W-1:0] cfg_latcomp,

    // Descriptors, per port
    input  wire [                `ISL_PORTS-1:0] s_desc_valid,
    output wire [                `ISL_PORTS-1:0] s_desc_ready,
    input  wire [    `ISL_PORTS*`ISL_TIME_W-1:0] s_desc_time,
    input  wire [`ISL_PORTS*`ISL_RB_WORD_AW-1:0] s_desc_addr,
    input  wire [ `ISL_PORTS*`ISL_REC_LEN_W-1:0] s_desc_len,

    // Watermarks, per port
    input wire [            `ISL_PORTS-1:0] wm_busy,
    input wire [`ISL_PORTS*`ISL_TIME_W-1:0] wm_time,

    // Pending step
    input wire                   step_pending,
    input wire [`ISL_TIME_W-1:0] step_time,

    // Trigger notice waiting at the packer
    input  wire                   notice_valid,
    input  wire [`ISL_TIME_W-1:0] notice_time,
    output wire                   notice_passed,

    // Items to the packer
    output wire                       m_item_valid,
    input  wire                       m_item_ready,
    output wire [    `ISL_ITEM_W-1:0] m_item_kind,
    output wire [    `ISL_PORT_W-1:0] m_item_port,
    output wire [    `ISL_TIME_W-1:0] m_item_time,
    output wire [`ISL_RB_WORD_AW-1:0] m_item_addr,
    output wire [ `ISL_REC_LEN_W-1:0] m_item_len,
    output wire                       m_item_late,
    output wire [     `ISL_CNT_W-1:0] late_count,

    // Release point: delayed core time less D_rec
    output wire [`ISL_TIME_W-1:0] release_point
);

  localparam P = `ISL_PORTS;
  localparam TW = `ISL_TIME_W;
  localparam HW = TW / 2;
  localparam AW = `ISL_RB_WORD_AW;
  localparam LW = `ISL_REC_LEN_W;
  localparam CW = `ISL_LATCOMP_W;
  localparam DESC_W = TW + AW + LW;
  localparam OUT_W = `ISL_ITEM_W + `ISL_PORT_W + TW + AW + LW + 1;

  // Source 0 is the pending step, source 1 + p is port p. A lower source
  // number wins a tie, which puts a step ahead of records at its instant.
  localparam NSRC = P + 1;
  localparam RANK_W = 3;
  localparam SRC_STEP = 0;

  // Both constants must stay below 2^24 ns. They then sit in the low half of
  // the time, and the high half of each subtraction only takes a borrow.
  localparam [TW-1:0] D_REC_TIME = {16'd0, D_REC_NS, 16'd0};
  localparam [TW-1:0] LAG_TIME = {16'd0, LAG_NS, 16'd0};

  localparam WARM_W = 4;

  // =========================================================================
  // Staged comparison
  // =========================================================================
  // A key a comes before b when a < b, or a = b and the tie goes to a. The
  // halves are compared in one stage and joined in the next.
  function [2:0] split_before;
    input [TW-1:0] a;
    input [TW-1:0] b;
    input tie;
    begin
      split_before[2] = a[TW-1:HW] < b[TW-1:HW];
      split_before[1] = a[TW-1:HW] == b[TW-1:HW];
      split_before[0] = (a[HW-1:0] < b[HW-1:0]) | ((a[HW-1:0] == b[HW-1:0]) & tie);
    end
  endfunction

  function join_before;
    input [2:0] split;
    begin
      join_before = split[2] | (split[1] & split[0]);
    end
  endfunction

  // =========================================================================
  // Delayed core time and release bound
  // =========================================================================
  reg [    TW-1:0] ct_reg;
  reg [    TW-1:0] ct_next;
  reg [    HW-1:0] ct_hi_reg;
  reg [    HW-1:0] ct_hi_next;
  reg [    HW-1:0] rt_lo_reg;
  reg [    HW-1:0] rt_lo_next;
  reg              rt_borrow_reg;
  reg              rt_borrow_next;
  reg [    TW-1:0] rt_reg;
  reg [    TW-1:0] rt_next;
  reg              rt_neg_reg;
  reg              rt_neg_next;
  reg [WARM_W-1:0] warm_reg;
  reg [WARM_W-1:0] warm_next;

  always @* begin
    ct_next                      = core_time;
    ct_hi_next                   = ct_reg[TW-1:HW];
    {rt_borrow_next, rt_lo_next} = {1'b0, ct_reg[HW-1:0]} - {1'b0, D_REC_TIME[HW-1:0]};
    rt_neg_next                  = rt_borrow_reg & (ct_hi_reg == {HW{1'b0}});
    rt_next                      = {ct_hi_reg - {{(HW - 1) {1'b0}}, rt_borrow_reg}, rt_lo_reg};
    warm_next                    = {warm_reg[WARM_W-2:0], 1'b1};
  end

  always @(posedge clk) begin
    ct_reg        <= ct_next;
    ct_hi_reg     <= ct_hi_next;
    rt_lo_reg     <= rt_lo_next;
    rt_borrow_reg <= rt_borrow_next;
    rt_reg        <= rt_next;
    rt_neg_reg    <= rt_neg_next;
  end

  assign release_point = rt_neg_reg ? {TW{1'b0}} : rt_reg;

  // Decisions wait after reset until the time pipeline holds real values.
  always @(posedge clk) begin
    if (!rst_n) begin
      warm_reg <= {WARM_W{1'b0}};
    end else begin
      warm_reg <= warm_next;
    end
  end

  // =========================================================================
  // Ports: queues and bounds
  // =========================================================================
  wire [   P-1:0] head_valid;
  wire [P*TW-1:0] head_time;
  wire [P*AW-1:0] head_addr;
  wire [P*LW-1:0] head_len;
  wire [   P-1:0] head_pop;
  wire [P*TW-1:0] bound;

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      wire [DESC_W-1:0] desc_in;
      wire [DESC_W-1:0] desc_head;

      reg  [    HW-1:0] lag_reg;
      reg  [    HW-1:0] lag_next;
      reg  [    HW-1:0] idle_lo_reg;
      reg  [    HW-1:0] idle_lo_next;
      reg               idle_borrow_reg;
      reg               idle_borrow_next;
      reg  [    TW-1:0] idle_reg;
      reg  [    TW-1:0] idle_next;
      reg               busy_reg;
      reg               busy_next;
      reg  [    TW-1:0] wm_time_reg;
      reg  [    TW-1:0] wm_time_next;
      reg  [    TW-1:0] bound_reg;
      reg  [    TW-1:0] bound_next;

      assign desc_in = {s_desc_time[p*TW+:TW], s_desc_addr[p*AW+:AW], s_desc_len[p*LW+:LW]};

      isl_desc_fifo #(
          .DEPTH (DESC_DEPTH),
          .ADDR_W(DESC_AW),
          .WIDTH (DESC_W)
      ) u_desc_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_desc_valid[p]),
          .s_ready(s_desc_ready[p]),
          .s_data (desc_in),
          .m_valid(head_valid[p]),
          .m_ready(head_pop[p]),
          .m_data (desc_head)
      );

      assign head_time[p*TW+:TW] = desc_head[DESC_W-1-:TW];
      assign head_addr[p*AW+:AW] = desc_head[LW+:AW];
      assign head_len[p*LW+:LW]  = desc_head[LW-1:0];

      // The idle bound uses a core time two cycles older than the busy flag it
      // is paired with, so an mPacket whose start has not yet raised the flag
      // is still covered.
      always @* begin
        lag_next = {{(HW - CW) {1'b0}}, cfg_latcomp[p*CW+:CW]} + LAG_TIME[HW-1:0];
        {idle_borrow_next, idle_lo_next} = {1'b0, ct_reg[HW-1:0]} - {1'b0, lag_reg};
        if (idle_borrow_reg && (ct_hi_reg == {HW{1'b0}})) begin
          idle_next = {TW{1'b0}};
        end else begin
          idle_next = {ct_hi_reg - {{(HW - 1) {1'b0}}, idle_borrow_reg}, idle_lo_reg};
        end
        busy_next    = wm_busy[p];
        wm_time_next = wm_time[p*TW+:TW];
        bound_next   = busy_reg ? wm_time_reg : idle_reg;
      end

      always @(posedge clk) begin
        lag_reg         <= lag_next;
        idle_lo_reg     <= idle_lo_next;
        idle_borrow_reg <= idle_borrow_next;
        idle_reg        <= idle_next;
        wm_time_reg     <= wm_time_next;
        bound_reg       <= bound_next;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg <= 1'b0;
        end else begin
          busy_reg <= busy_next;
        end
      end

      assign bound[p*TW+:TW] = bound_reg;
    end
  endgenerate

  // =========================================================================
  // Pending step
  // =========================================================================
  reg           step_active_reg;
  reg           step_active_next;
  reg           step_done_reg;
  reg           step_done_next;
  reg  [TW-1:0] step_time_reg;
  reg  [TW-1:0] step_time_next;
  wire          step_release;

  always @* begin
    step_active_next = step_pending;
    step_done_next   = step_pending & (step_done_reg | step_release);
    step_time_next   = (step_pending && !step_active_reg) ? step_time : step_time_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_active_reg <= 1'b0;
      step_done_reg   <= 1'b0;
    end else begin
      step_active_reg <= step_active_next;
      step_done_reg   <= step_done_next;
    end
  end

  always @(posedge clk) begin
    step_time_reg <= step_time_next;
  end

  // =========================================================================
  // Sources
  // =========================================================================
  wire [   NSRC-1:0] src_valid;
  wire [NSRC*TW-1:0] src_time;

  assign src_valid = {head_valid, step_active_reg & ~step_done_reg};
  assign src_time  = {head_time, step_time_reg};

  // =========================================================================
  // Compare stage
  // =========================================================================
  reg  [       TW-1:0] last_time_reg;
  reg  [       TW-1:0] last_time_next;
  reg  [   RANK_W-1:0] last_rank_reg;
  reg  [   RANK_W-1:0] last_rank_next;

  reg  [     NSRC-1:0] cmp_valid_reg;
  reg                  cmp_warm_reg;

  wire [NSRC*NSRC-1:0] ahead;
  wire [   NSRC*P-1:0] under_bound;
  wire [     NSRC-1:0] under_release;
  wire [     NSRC-1:0] under_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg <= {NSRC{1'b0}};
      cmp_warm_reg  <= 1'b0;
    end else begin
      cmp_valid_reg <= src_valid;
      cmp_warm_reg  <= warm_reg[WARM_W-1] & ~rt_neg_reg;
    end
  end

  genvar i;
  genvar j;
  generate
    for (i = 0; i < NSRC; i = i + 1) begin : g_src
      reg [2:0] release_split_reg;
      reg [2:0] release_split_next;
      reg [2:0] last_split_reg;
      reg [2:0] last_split_next;

      always @* begin
        release_split_next = split_before(src_time[i*TW+:TW], rt_reg, 1'b1);
        last_split_next    = split_before(src_time[i*TW+:TW], last_time_reg,
                                                  i < last_rank_reg);
      end

      always @(posedge clk) begin
        release_split_reg <= release_split_next;
        last_split_reg    <= last_split_next;
      end

      assign under_release[i] = join_before(release_split_reg);
      assign under_last[i]    = join_before(last_split_reg);
      assign ahead[i*NSRC+i] = 1'b1;

      // one comparator per pair, the reverse order is its complement
      for (j = i + 1; j < NSRC; j = j + 1) begin : g_pair
        reg [2:0] order_split_reg;
        reg [2:0] order_split_next;

        always @* begin
          order_split_next = split_before(src_time[i*TW+:TW], src_time[j*TW+:TW], 1'b1);
        end

        always @(posedge clk) begin
          order_split_reg <= order_split_next;
        end

        assign ahead[i*NSRC+j] = join_before(order_split_reg);
        assign ahead[j*NSRC+i] = ~join_before(order_split_reg);
      end

      for (j = 0; j < P; j = j + 1) begin : g_bound
        if (i == j + 1) begin : g_own
          assign under_bound[i*P+j] = 1'b1;
        end else begin : g_other
          reg [2:0] bound_split_reg;
          reg [2:0] bound_split_next;

          always @* begin
            bound_split_next = split_before(src_time[i*TW+:TW], bound[j*TW+:TW], i < j + 1);
          end

          always @(posedge clk) begin
            bound_split_reg <= bound_split_next;
          end

          assign under_bound[i*P+j] = join_before(bound_split_reg);
        end
      end
    end
  endgenerate

  // =========================================================================
  // Trigger notice
  // =========================================================================
  // The notice's key is its event time, behind a step at that time and ahead
  // of every port. It is compared with the sources and bounds of the same
  // cycle as the items are, so a pass covers every release from then on.
  reg             notice_valid_reg;
  reg  [  TW-1:0] notice_time_reg;
  reg  [     2:0] notice_last_split_reg;
  reg  [     2:0] notice_last_split_next;
  wire [NSRC-1:0] notice_ahead;
  wire [   P-1:0] notice_under_bound;

  always @(posedge clk) begin
    if (!rst_n) begin
      notice_valid_reg <= 1'b0;
    end else begin
      notice_valid_reg <= notice_valid;
    end
  end

  always @* begin
    notice_last_split_next = split_before(notice_time, last_time_reg, 1'b1);
  end

  always @(posedge clk) begin
    notice_time_reg       <= notice_time;
    notice_last_split_reg <= notice_last_split_next;
  end

  generate
    for (i = 0; i < NSRC; i = i + 1) begin : g_notice_src
      reg [2:0] split_reg;
      reg [2:0] split_next;

      always @* begin
        split_next = split_before(notice_time, src_time[i*TW+:TW], i != SRC_STEP);
      end

      always @(posedge clk) begin
        split_reg <= split_next;
      end

      assign notice_ahead[i] = join_before(split_reg);
    end

    for (j = 0; j < P; j = j + 1) begin : g_notice_bound
      reg [2:0] split_reg;
      reg [2:0] split_next;

      always @* begin
        split_next = split_before(notice_time, bound[j*TW+:TW], 1'b1);
      end

      always @(posedge clk) begin
        split_reg <= split_next;
      end

      assign notice_under_bound[j] = join_before(split_reg);
    end
  endgenerate

  // =========================================================================
  // Decision stage
  // =========================================================================
  // Results compared against a state that a release has just changed are
  // one cycle old, so the cycle after a release makes no decision.
  reg                       stale_reg;
  reg                       stale_next;
  reg     [       NSRC-1:0] winner;
  reg     [       NSRC-1:0] eligible;
  reg     [       NSRC-1:0] go;
  reg                       release_now;
  reg                       release_late;
  reg     [         TW-1:0] release_time;
  reg     [         AW-1:0] release_addr;
  reg     [         LW-1:0] release_len;
  reg     [`ISL_PORT_W-1:0] release_port;
  reg     [     RANK_W-1:0] release_rank;
  reg                       out_space;
  reg                       all_before;
  reg                       all_bounds;
  reg                       notice_clear;
  reg                       notice_go;
  reg                       notice_passed_reg;
  integer                   k;
  integer                   q;

  // A passed notice moves the last key to its own, so a descriptor that
  // breaks its bound after the TRIGGER record is placed is late.
  always @* begin
    notice_clear = notice_valid_reg & cmp_warm_reg & (&(notice_ahead | ~cmp_valid_reg)) &
        (&(notice_under_bound | cmp_valid_reg[NSRC-1:1]));
    notice_go = notice_clear & ~stale_reg & ~join_before(notice_last_split_reg);
  end

  always @* begin
    for (k = 0; k < NSRC; k = k + 1) begin
      all_before = 1'b1;
      for (q = 0; q < NSRC; q = q + 1) begin
        all_before = all_before & (~cmp_valid_reg[q] | ahead[k*NSRC+q]);
      end
      all_bounds = 1'b1;
      for (q = 0; q < P; q = q + 1) begin
        all_bounds = all_bounds & (cmp_valid_reg[q+1] | under_bound[k*P+q]);
      end
      winner[k]   = cmp_valid_reg[k] & src_valid[k] & all_before;
      eligible[k] = under_last[k] | (cmp_warm_reg & under_release[k] & all_bounds);
    end

    go           = winner & eligible & {NSRC{~stale_reg & out_space}};
    release_now  = |go;
    release_late = |(go & under_last);

    release_time = {TW{1'b0}};
    release_addr = {AW{1'b0}};
    release_len  = {LW{1'b0}};
    release_port = {`ISL_PORT_W{1'b0}};
    release_rank = {RANK_W{1'b0}};
    for (k = 0; k < NSRC; k = k + 1) begin
      release_time = release_time | ({TW{winner[k]}} & src_time[k*TW+:TW]);
      release_rank = release_rank | ({RANK_W{winner[k]}} & k[RANK_W-1:0]);
    end
    for (k = 0; k < P; k = k + 1) begin
      release_addr = release_addr | ({AW{winner[k+1]}} & head_addr[k*AW+:AW]);
      release_len  = release_len | ({LW{winner[k+1]}} & head_len[k*LW+:LW]);
      release_port = release_port | ({`ISL_PORT_W{winner[k+1]}} & k[`ISL_PORT_W-1:0]);
    end

    stale_next     = release_now | notice_go;
    last_time_next = last_time_reg;
    last_rank_next = last_rank_reg;
    if (release_now && !release_late) begin
      last_time_next = release_time;
      last_rank_next = release_rank;
    end else if (notice_go) begin
      last_time_next = notice_time_reg;
      last_rank_next = {RANK_W{1'b0}};
    end
  end

  assign head_pop     = go[NSRC-1:1];
  assign step_release = go[SRC_STEP];

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg         <= 1'b0;
      last_time_reg     <= {TW{1'b0}};
      last_rank_reg     <= {RANK_W{1'b0}};
      notice_passed_reg <= 1'b0;
    end else begin
      stale_reg         <= stale_next;
      last_time_reg     <= last_time_next;
      last_rank_reg     <= last_rank_next;
      notice_passed_reg <= notice_clear;
    end
  end

  assign notice_passed = notice_passed_reg;

  // =========================================================================
  // Output queue
  // =========================================================================
  reg [     OUT_W-1:0] out_head_reg;
  reg [     OUT_W-1:0] out_head_next;
  reg [     OUT_W-1:0] out_spare_reg;
  reg [     OUT_W-1:0] out_spare_next;
  reg                  out_head_valid_reg;
  reg                  out_head_valid_next;
  reg                  out_spare_valid_reg;
  reg                  out_spare_valid_next;
  reg [     OUT_W-1:0] out_item;
  reg                  out_pop;

  reg                  late_pulse_reg;
  reg                  late_pulse_next;
  reg [`ISL_CNT_W-1:0] late_count_reg;
  reg [`ISL_CNT_W-1:0] late_count_next;

  always @* begin
    out_space = ~out_spare_valid_reg;
    out_item = {
      go[SRC_STEP] ? `ISL_ITEM_STEP : `ISL_ITEM_RECORD,
      release_port,
      release_late ? last_time_reg : release_time,
      release_addr,
      release_len,
      release_late
    };
    out_pop = out_head_valid_reg & m_item_ready;

    out_head_valid_next = out_pop ? out_spare_valid_reg : out_head_valid_reg;
    out_head_next = out_pop ? out_spare_reg : out_head_reg;
    out_spare_valid_next = out_pop ? 1'b0 : out_spare_valid_reg;
    out_spare_next = out_spare_reg;
    if (release_now) begin
      if (!out_head_valid_next) begin
        out_head_valid_next = 1'b1;
        out_head_next       = out_item;
      end else begin
        out_spare_valid_next = 1'b1;
        out_spare_next       = out_item;
      end
    end

    late_pulse_next = release_now & release_late;
    late_count_next = late_count_reg + {{(`ISL_CNT_W - 1) {1'b0}}, late_pulse_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_head_valid_reg  <= 1'b0;
      out_spare_valid_reg <= 1'b0;
      late_pulse_reg      <= 1'b0;
      late_count_reg      <= {`ISL_CNT_W{1'b0}};
    end else begin
      out_head_valid_reg  <= out_head_valid_next;
      out_spare_valid_reg <= out_spare_valid_next;
      late_pulse_reg      <= late_pulse_next;
      late_count_reg      <= late_count_next;
    end
  end

  always @(posedge clk) begin
    out_head_reg  <= out_head_next;
    out_spare_reg <= out_spare_next;
  end

  assign m_item_valid = out_head_valid_reg;
  assign {m_item_kind, m_item_port, m_item_time, m_item_addr, m_item_len, m_item_late} =
        out_head_reg;
  assign late_count = late_count_reg;

endmodule
