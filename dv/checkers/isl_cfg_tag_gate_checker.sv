// =============================================================================
// isl_cfg_tag_gate_checker.sv : assertions for the apply tags of a port
// =============================================================================

`include "isl_defs.vh"

module isl_cfg_tag_gate_checker (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  cfg_apply,
    input wire [`ISL_TAG_W-1:0] cfg_tag,
    input wire                  s_rx_valid,
    input wire                  s_rx_ready,
    input wire [`ISL_RXE_W-1:0] s_rx_entry
);

  localparam [3:0] QUIET_CYCLES = 4'd8;

  wire                  take = s_rx_valid && s_rx_ready;
  wire [`ISL_TAG_W-1:0] tag = s_rx_entry[`ISL_RXE_TAG];

  // Cycles since the last apply pulse
  reg  [           3:0] since_reg;
  reg  [`ISL_TAG_W-1:0] new_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reg   <= 4'hF;
      new_tag_reg <= {`ISL_TAG_W{1'b0}};
    end else if (cfg_apply) begin
      since_reg   <= 4'd1;
      new_tag_reg <= cfg_tag;
    end else if (since_reg != 4'hF) begin
      since_reg <= since_reg + 4'd1;
    end
  end

  // An entry under a new apply crosses to the receiver, is judged there and
  // crosses back through the FIFO, so the banks that the pulse fills are
  // written long before it reaches the gate.
  a_new_tag_in_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) take && cfg_apply |-> tag != cfg_tag)
  else $error("entry with the tag of an apply in its pulse cycle");

  a_new_tag_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && since_reg <= QUIET_CYCLES |-> tag != new_tag_reg)
  else $error("entry with the tag of an apply within eight cycles of its pulse");

endmodule

bind isl_port_pipe isl_cfg_tag_gate_checker u_tag_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg_apply (cfg_apply),
    .cfg_tag   (cfg_tag),
    .s_rx_valid(s_rx_valid),
    .s_rx_ready(s_rx_ready),
    .s_rx_entry(s_rx_entry)
);
