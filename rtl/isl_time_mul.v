// =============================================================================
// isl_time_mul.v : PTP seconds and nanoseconds to linear nanoseconds
// =============================================================================

`include "isl_defs.vh"

module isl_time_mul (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [  `ISL_SEC_W-1:0] sec,
    input  wire [`ISL_PTPNS_W-1:0] ns,
    output wire                    done,
    output wire [   `ISL_NS_W-1:0] linear
);

  localparam W = `ISL_NS_W;
  localparam TERMS = 4'd14;

  // States
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SUM = 2'd1;
  localparam [1:0] ST_LOW = 2'd2;
  localparam [1:0] ST_HIGH = 2'd3;

  reg  [  1:0] state_reg;
  reg  [  3:0] term_reg;
  reg  [W-1:0] sec_reg;
  reg  [ 31:0] ns_reg;
  reg  [W-1:0] save_reg;
  reg  [W-1:0] carry_reg;
  reg  [ 31:0] low_reg;
  reg          low_carry_reg;
  reg  [ 31:0] high_reg;
  reg          done_reg;

  reg  [W-1:0] term;
  wire [W-1:0] save_next;
  wire [W-1:0] carry_next;
  wire [ 32:0] low_sum;

  // One partial product per set bit of 10^9 (0x3B9ACA00), then the ns
  always @* begin
    case (term_reg)
      4'd0:    term = sec_reg << 9;
      4'd1:    term = sec_reg << 11;
      4'd2:    term = sec_reg << 14;
      4'd3:    term = sec_reg << 15;
      4'd4:    term = sec_reg << 17;
      4'd5:    term = sec_reg << 19;
      4'd6:    term = sec_reg << 20;
      4'd7:    term = sec_reg << 23;
      4'd8:    term = sec_reg << 24;
      4'd9:    term = sec_reg << 25;
      4'd10:   term = sec_reg << 27;
      4'd11:   term = sec_reg << 28;
      4'd12:   term = sec_reg << 29;
      default: term = {32'd0, ns_reg};
    endcase
  end

  // Carry-save accumulation keeps every cycle free of carry chains
  assign save_next  = save_reg ^ carry_reg ^ term;
  assign carry_next = ((save_reg & carry_reg) | (save_reg & term) | (carry_reg & term)) << 1;
  assign low_sum    = {1'b0, save_reg[31:0]} + {1'b0, carry_reg[31:0]};

  always @(posedge clk) begin
    if (start) begin
      sec_reg   <= {16'd0, sec};
      ns_reg    <= ns;
      save_reg  <= {W{1'b0}};
      carry_reg <= {W{1'b0}};
    end else if (state_reg == ST_SUM) begin
      save_reg  <= save_next;
      carry_reg <= carry_next;
    end
    if (state_reg == ST_LOW) begin
      low_reg       <= low_sum[31:0];
      low_carry_reg <= low_sum[32];
    end
    if (state_reg == ST_HIGH) begin
      high_reg <= save_reg[63:32] + carry_reg[63:32] + {31'd0, low_carry_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      term_reg  <= 4'd0;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        state_reg <= ST_SUM;
        term_reg  <= 4'd0;
      end else begin
        case (state_reg)
          ST_SUM: begin
            term_reg <= term_reg + 1'b1;
            if (term_reg == TERMS - 1'b1) begin
              state_reg <= ST_LOW;
            end
          end
          ST_LOW: begin
            state_reg <= ST_HIGH;
          end
          ST_HIGH: begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
          default: begin
            state_reg <= ST_IDLE;
          end
        endcase
      end
    end
  end

  assign done   = done_reg;
  assign linear = {high_reg, low_reg};

endmodule
