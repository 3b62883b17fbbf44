// =============================================================================
// isl_gate_add.vh : split low-half add of the gate mirror's adders
// =============================================================================

// Included inside a module body, so the phase and step sequencers build the
// same adder.

  // 32-bit add for the low half of a shared adder. The upper 16 bits are
  // formed for both carries and selected, to halve the carry chain behind
  // the operand select.
  function automatic [32:0] add_low;
    input [31:0] augend;
    input [31:0] addend;
    input carry;
    reg [16:0] low;
    reg [16:0] high_zero;
    reg [16:0] high_one;
    begin
      low       = {1'b0, augend[15:0]} + {1'b0, addend[15:0]} + {16'd0, carry};
      high_zero = {1'b0, augend[31:16]} + {1'b0, addend[31:16]};
      high_one  = {1'b0, augend[31:16]} + {1'b0, addend[31:16]} + 17'd1;
      add_low   = {low[16] ? high_one : high_zero, low[15:0]};
    end
  endfunction
