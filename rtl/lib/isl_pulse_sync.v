// =============================================================================
// isl_pulse_sync.v : sticky event crossing to another clock
// =============================================================================

`include "isl_defs.vh"

module isl_pulse_sync (
    input  wire src_clk,
    input  wire src_rst_n,
    input  wire src_pulse,
    input  wire dst_clk,
    input  wire dst_rst_n,
    output wire dst_pulse
);

    // Source sticky level
    // The level only rises, so a source reset that clears it gives no event.
    reg seen_reg;

    always @(posedge src_clk) begin
        if (!src_rst_n) begin
            seen_reg <= 1'b0;
        end else if (src_pulse) begin
            seen_reg <= 1'b1;
        end
    end

    // Destination rising edge
    wire seen_sync;
    reg  seen_last_reg;

    isl_sync2 #(
        .WIDTH(1)
    ) u_seen_sync (
        .clk  (dst_clk),
        .rst_n(dst_rst_n),
        .d    (seen_reg),
        .q    (seen_sync)
    );

    always @(posedge dst_clk) begin
        if (!dst_rst_n) begin
            seen_last_reg <= 1'b0;
        end else begin
            seen_last_reg <= seen_sync;
        end
    end

    assign dst_pulse = seen_sync & ~seen_last_reg;

endmodule
