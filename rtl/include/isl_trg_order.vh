// =============================================================================
// isl_trg_order.vh : tree compares of the trigger sequencers
// =============================================================================

// Included inside a module body, so every unit of the sequencers builds the
// same compare trees.

  // Magnitude order {greater, equal} as a tree of bit pairs. Written out so
  // that the depth stays logarithmic however much slack synthesis assumes.
  function [1:0] order;
    input [63:0] a;
    input [63:0] b;
    reg     [63:0] greater;
    reg     [63:0] equal;
    integer        bit_index;
    integer        width;
    begin
      greater = a & ~b;
      equal   = ~(a ^ b);
      for (width = 32; width >= 1; width = width / 2) begin
        for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
          greater[bit_index] = greater[2*bit_index+1] | (equal[2*bit_index+1] & greater[2*bit_index]);
          equal[bit_index] = equal[2*bit_index+1] & equal[2*bit_index];
        end
      end
      order = {greater[0], equal[0]};
    end
  endfunction
