// =============================================================================
// cq_order.sv : FRER count request queue order and exactly-once harness
// =============================================================================

`default_nettype none
`include "isl_defs.vh"
`include "isl_frer.vh"
`include "isl_frer_cnt.vh"

module cq_order #(
    parameter ENTRY_W = 2,
    parameter ADDR_W  = 2,
    parameter COUNT_W = 5
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [        `ISL_FRER_CQ_SLOTS-1:0] s_valid,
    input wire [`ISL_FRER_CQ_SLOTS*ENTRY_W-1:0] s_data,
    input wire                                  m_pop
);

  localparam N = `ISL_FRER_CQ_SLOTS;
  localparam CNW = ADDR_W + 1;
  localparam [CNW-1:0] DEPTH = 1 << ADDR_W;

  // -------------------------------------------------------------------------
  // Reset at the start only
  // -------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @* begin
    assume (rst_n == started_reg);
  end

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire               m_valid;
  wire [ENTRY_W-1:0] m_data;
  wire               overflow;
  wire [    CNW-1:0] used;

  isl_frer_cnt_queue #(
      .ENTRY_W(ENTRY_W),
      .ADDR_W (ADDR_W)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_data  (s_data),
      .m_valid (m_valid),
      .m_data  (m_data),
      .m_pop   (m_pop),
      .overflow(overflow),
      .used    (used)
  );

  // -------------------------------------------------------------------------
  // Room, as the claims of the admitting stage keep it
  // -------------------------------------------------------------------------
  // The requests follow their claim at once, the shortest distance.
  reg     [CNW-1:0] room_reg;
  reg     [CNW-1:0] pushes;
  integer           k;

  always @* begin
    pushes = {CNW{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      pushes = pushes + {{(CNW - 1) {1'b0}}, s_valid[k]};
    end
  end

  wire pop = m_pop && m_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      room_reg <= DEPTH;
    end else begin
      room_reg <= room_reg - pushes + {{(CNW - 1) {1'b0}}, pop};
    end
  end

  always @* begin
    if (started_reg && rst_n) begin
      assume (pushes <= room_reg);
    end
  end

  // -------------------------------------------------------------------------
  // One tagged request in the order of slots and cycles
  // -------------------------------------------------------------------------
  (* anyconst *) reg [COUNT_W-1:0] tag;

  reg     [COUNT_W-1:0] in_count_reg = {COUNT_W{1'b0}};
  reg     [COUNT_W-1:0] out_count_reg = {COUNT_W{1'b0}};
  reg                   tag_in_reg = 1'b0;
  reg     [ENTRY_W-1:0] tag_data_reg;
  reg     [COUNT_W-1:0] index;
  integer               j;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_count_reg  <= {COUNT_W{1'b0}};
      out_count_reg <= {COUNT_W{1'b0}};
      tag_in_reg    <= 1'b0;
    end else begin
      index = in_count_reg;
      for (j = 0; j < N; j = j + 1) begin
        if (s_valid[j]) begin
          if (index == tag) begin
            tag_in_reg   <= 1'b1;
            tag_data_reg <= s_data[j*ENTRY_W+:ENTRY_W];
          end
          index = index + 1'b1;
        end
      end
      in_count_reg <= index;
      if (pop) begin
        out_count_reg <= out_count_reg + 1'b1;
      end
    end
  end

  always @* begin
    assume (tag != {COUNT_W{1'b1}});
    if (started_reg && rst_n) begin
      a_no_overflow : assert (!overflow);
      a_bound : assert (used <= DEPTH);
      if (m_valid) begin
        a_no_extra : assert (out_count_reg < in_count_reg);
        if (out_count_reg == tag) begin
          a_tag_leaves : assert (tag_in_reg && m_data == tag_data_reg);
        end
      end
      c_full : cover (used == DEPTH);
      c_tag_out : cover (pop && out_count_reg == tag && tag > 5'd5);
    end
  end

endmodule
