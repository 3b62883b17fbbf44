// =============================================================================
// isl_gate_cover.sv : gate state cover points of one port
// =============================================================================

`include "isl_defs.vh"

module isl_gate_frame_cover (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   p3_valid_reg,
    input wire [            1:0] p3_type_reg,
    input wire                   p3_last_reg,
    input wire [`ISL_TIME_W-1:0] p3_t_reg,
    input wire [`ISL_TIME_W-1:0] p3_x_reg,
    input wire                   chg_valid,
    input wire [  `ISL_NS_W-1:0] chg_e,
    input wire                   pg_valid,
    input wire [  `ISL_PG_W-1:0] pg_data
);

  localparam [1:0] ET_START = 2'd1;
  localparam [1:0] ET_DATA = 2'd2;

  // ===========================================================================
  // List change inside the mPacket
  // ===========================================================================
  // A change pending at the first octet with its time at or before the last
  // octet falls inside the mPacket. The flag waits in a queue for the gate
  // result of its END entry, because pg_valid follows every END entry.
  reg                 pending_reg;
  reg [`ISL_NS_W-1:0] change_reg;
  bit                 inside_queue[$];
  bit                 change_inside;

  wire                start_now = p3_valid_reg && p3_type_reg == ET_START;
  wire                end_now = p3_valid_reg && p3_type_reg == ET_DATA && p3_last_reg;
  wire [`ISL_NS_W-1:0] first_ns = p3_t_reg[`ISL_TIME_W-1:`ISL_FRAC_W];
  wire [`ISL_NS_W-1:0] last_ns = p3_x_reg[`ISL_TIME_W-1:`ISL_FRAC_W];
  wire                judged = pg_valid && !pg_data[`ISL_PG_IDLE] && !pg_data[`ISL_PG_LIST_ERR];

  // ===========================================================================
  // Gate at the first and the last octet
  // ===========================================================================
  covergroup cg_gate_state with function sample (bit change, bit first, bit last, bit closed);
    cp_state: coverpoint {change, first, last} {
      bins closed_closed = {3'b000};
      bins closed_open = {3'b001};
      bins open_closed = {3'b010};
      bins open_open = {3'b011};
      bins change_closed_closed = {3'b100};
      bins change_closed_open = {3'b101};
      bins change_open_closed = {3'b110};
      bins change_open_open = {3'b111};
    }
    cp_closed_inside: coverpoint closed iff (first && last) {bins set = {1'b1};}
  endgroup

  cg_gate_state u_cg_state = new();

  // The result is sampled before the queue moves on in the same edge
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      inside_queue.delete();
    end else begin
      if (start_now) begin
        pending_reg <= chg_valid && first_ns < chg_e;
        change_reg  <= chg_e;
      end
      if (pg_valid) begin
        change_inside = inside_queue.size() != 0 && inside_queue[0];
        if (inside_queue.size() != 0) inside_queue.pop_front();
        if (judged) begin
          u_cg_state.sample(change_inside, pg_data[`ISL_PG_FIRST], pg_data[`ISL_PG_LAST],
                            pg_data[`ISL_PG_CLOSED]);
        end
      end
      if (end_now) begin
        inside_queue.push_back(pending_reg && last_ns >= change_reg);
      end
    end
  end

endmodule

bind isl_gate_frame isl_gate_frame_cover u_gate_cover (.*);
