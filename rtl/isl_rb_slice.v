// =============================================================================
// isl_rb_slice.v : register bus slice between two units
// =============================================================================

`include "isl_defs.vh"

module isl_rb_slice #(
    parameter VALIDS = 1
) (
    input wire clk,
    input wire rst_n,

    // Register block side
    input  wire [         VALIDS-1:0] s_rb_valid,
    input  wire                       s_rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] s_rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] s_rb_wdata,
    output wire                       s_rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] s_rb_rdata,

    // Unit side
    output wire [         VALIDS-1:0] m_rb_valid,
    output wire                       m_rb_write,
    output wire [`ISL_REG_ADDR_W-1:0] m_rb_addr,
    output wire [`ISL_REG_DATA_W-1:0] m_rb_wdata,
    input  wire                       m_rb_ack,
    input  wire [`ISL_REG_DATA_W-1:0] m_rb_rdata
);

  reg  [         VALIDS-1:0] valid_reg;
  reg                        write_reg;
  reg  [`ISL_REG_ADDR_W-1:0] addr_reg;
  reg  [`ISL_REG_DATA_W-1:0] wdata_reg;
  reg                        ack_reg;
  reg  [`ISL_REG_DATA_W-1:0] rdata_reg;
  reg                        done_reg;

  // The register block sees the acknowledge a cycle late and holds its valid
  // one cycle longer, so the access is marked done until that valid drops.
  wire                       taken = (|valid_reg) && m_rb_ack;
  wire                       done_next = (|s_rb_valid) && (done_reg || taken);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {VALIDS{1'b0}};
      ack_reg   <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      valid_reg <= done_next ? {VALIDS{1'b0}} : s_rb_valid;
      ack_reg   <= taken;
      done_reg  <= done_next;
    end
  end

  // The request is taken only under this slice's own valids. Slices that
  // loaded it every cycle would be equal, and synthesis would merge them
  // back into one register with the full fan-out.
  always @(posedge clk) begin
    if (|s_rb_valid) begin
      write_reg <= s_rb_write;
      addr_reg  <= s_rb_addr;
      wdata_reg <= s_rb_wdata;
    end
    rdata_reg <= m_rb_rdata;
  end

  assign m_rb_valid = valid_reg;
  assign m_rb_write = write_reg;
  assign m_rb_addr  = addr_reg;
  assign m_rb_wdata = wdata_reg;
  assign s_rb_ack   = ack_reg;
  assign s_rb_rdata = rdata_reg;

endmodule
