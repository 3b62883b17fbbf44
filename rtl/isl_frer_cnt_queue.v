// =============================================================================
// isl_frer_cnt_queue.v : FRER count request queue, six writes a cycle
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer_cnt.vh"

module isl_frer_cnt_queue #(
    parameter ENTRY_W = `ISL_FRER_CQ_W,
    parameter ADDR_W  = `ISL_FRER_CQ_AW
) (
    input wire clk,
    input wire rst_n,

    // Intake, in order of slot
    input wire [        `ISL_FRER_CQ_SLOTS-1:0] s_valid,
    input wire [`ISL_FRER_CQ_SLOTS*ENTRY_W-1:0] s_data,

    // Head
    output wire               m_valid,
    output wire [ENTRY_W-1:0] m_data,
    input  wire               m_pop,

    // Status
    output reg            overflow,
    output reg [ADDR_W:0] used
);

  localparam N = `ISL_FRER_CQ_SLOTS;
  localparam RW = ENTRY_W;
  localparam D = 1 << ADDR_W;
  localparam AW = ADDR_W;
  localparam CNW = ADDR_W + 1;
  localparam [CNW-1:0] DEPTH = D;

  // -------------------------------------------------------------------------
  // Intake register
  // -------------------------------------------------------------------------
  // The requests are registered before the queue write, so the write offsets
  // and the entry decode start from flops.
  reg [N-1:0] in_valid_reg;
  reg [N*RW-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= {N{1'b0}};
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    in_data_reg <= s_data;
  end

  // -------------------------------------------------------------------------
  // Write offsets
  // -------------------------------------------------------------------------
  reg     [CNW-1:0] offset[0:N];
  integer           k;

  always @* begin
    offset[0] = {CNW{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      offset[k+1] = offset[k] + {{(CNW - 1) {1'b0}}, in_valid_reg[k]};
    end
  end

  // -------------------------------------------------------------------------
  // Entries
  // -------------------------------------------------------------------------
  reg [RW-1:0] data_reg[0:D-1];
  reg [AW-1:0] wr_ptr_reg;
  reg [AW-1:0] rd_ptr_reg;

  wire pop = m_pop && m_valid;
  wire fit = ({1'b0, offset[N]} + {1'b0, used}) <= {1'b0, DEPTH};
  wire [CNW-1:0] used_next = used + (fit ? offset[N] : {CNW{1'b0}}) - {{(CNW - 1) {1'b0}}, pop};

  assign m_valid = (used != {CNW{1'b0}});
  assign m_data  = data_reg[rd_ptr_reg];

  always @(posedge clk) begin
    if (fit) begin
      for (k = 0; k < N; k = k + 1) begin
        if (in_valid_reg[k]) begin
          data_reg[wr_ptr_reg+offset[k][AW-1:0]] <= in_data_reg[k*RW+:RW];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      used       <= {CNW{1'b0}};
      overflow   <= 1'b0;
    end else begin
      if (fit) begin
        wr_ptr_reg <= wr_ptr_reg + offset[N][AW-1:0];
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      used     <= used_next;
      overflow <= !fit;
    end
  end

endmodule
