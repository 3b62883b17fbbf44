// =============================================================================
// record_close_ph.sv : parser result at every complete close
// =============================================================================

module record_close_ph (
    input  wire gold_close_now,
    input  wire gold_close_trunc,
    input  wire ph_valid,
    output wire compare_frame_header
);

  // Assumed here, proved on the header parser and the record delay
  always @* begin
    if (gold_close_now && !gold_close_trunc) begin
      assume (ph_valid);
    end
  end

  // The builder takes the frame header only in a closing cycle
  assign compare_frame_header = gold_close_now;

endmodule
