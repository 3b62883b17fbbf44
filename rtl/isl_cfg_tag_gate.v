// =============================================================================
// isl_cfg_tag_gate.v : apply tag of receive entries to bank
// =============================================================================

`include "isl_defs.vh"

module isl_cfg_tag_gate (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cfg_apply,
    input  wire [`ISL_TAG_W-1:0] cfg_tag,
    input  wire [`ISL_RXE_W-1:0] s_rx_entry,
    output reg  [`ISL_RXE_W-1:0] m_rx_entry
);

  // -------------------------------------------------------------------------
  // Last two applies
  // -------------------------------------------------------------------------
  // Every unit that keeps applied settings fills the bank named by bank_reg
  // at the same pulse, so the bank of a tag is the same in all of them.
  reg [`ISL_TAG_W-1:0] cur_tag_reg;
  reg [`ISL_TAG_W-1:0] prev_tag_reg;
  reg                  bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_tag_reg  <= {`ISL_TAG_W{1'b0}};
      prev_tag_reg <= {`ISL_TAG_W{1'b1}};
      bank_reg     <= 1'b0;
    end else if (cfg_apply) begin
      cur_tag_reg  <= cfg_tag;
      prev_tag_reg <= cur_tag_reg;
      bank_reg     <= !bank_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Bank and stale flag
  // -------------------------------------------------------------------------
  // An entry whose apply is no longer held takes the current bank, and its
  // START is marked unlocked.
  wire [`ISL_TAG_W-1:0] tag = s_rx_entry[`ISL_RXE_TAG];
  wire is_prev = (tag == prev_tag_reg);
  wire stale = (tag != cur_tag_reg) && !is_prev;
  wire is_start = (s_rx_entry[`ISL_RXE_TYPE] == `ISL_RXT_START);

  always @* begin
    m_rx_entry = s_rx_entry;
    m_rx_entry[`ISL_RXE_BANK] = is_prev ? !bank_reg : bank_reg;
    m_rx_entry[`ISL_RXE_STALE] = stale;
    if (is_start && stale) m_rx_entry[`ISL_RXS_UNLOCKED] = 1'b1;
  end

endmodule
