// =============================================================================
// isl_ram_sp.v : single-port RAM wrapper
// =============================================================================

module isl_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // -------------------------------------------------------------------------
  // Geometry
  // -------------------------------------------------------------------------
  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_W = 256;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_AW = 8;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ADDR_W > MACRO_AW) ? ADDR_W - MACRO_AW : 1;
  localparam PAD_W = COLS * MACRO_W;

  generate
    if ((1 << ADDR_W) < DEPTH) begin : g_bad_addr_w
      isl_ram_sp_addr_w_too_small u_refuse ();
    end

    if (USE_MACRO == 0) begin : g_flops

      // ---------------------------------------------------------------------
      // Flop array
      // ---------------------------------------------------------------------
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      // ---------------------------------------------------------------------
      // Macro tiling
      // ---------------------------------------------------------------------
      wire    [MACRO_AW-1:0] macro_addr;
      wire    [   ROW_W-1:0] row;
      wire    [   PAD_W-1:0] wdata_pad;
      wire    [   PAD_W-1:0] row_rdata  [0:ROWS-1];
      reg     [   ROW_W-1:0] row_reg;
      reg     [   WIDTH-1:0] rdata_mux;
      integer                index;

      if (ADDR_W > MACRO_AW) begin : g_deep
        assign macro_addr = addr[MACRO_AW-1:0];
        assign row        = addr[ADDR_W-1:MACRO_AW];
      end else begin : g_shallow
        assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
        assign row        = 1'b0;
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = r;

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          fakeram7_256x256 u_macro (
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W]),
              .addr_in(macro_addr),
              .we_in  (we),
              .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
              .clk    (clk),
              .ce_in  (en && (row == ROW_ID))
          );
        end
      end

      // Read row select
      always @(posedge clk) begin
        if (en && !we) begin
          row_reg <= row;
        end
      end

      always @* begin
        rdata_mux = row_rdata[0][WIDTH-1:0];
        for (index = 1; index < ROWS; index = index + 1) begin
          if (row_reg == index[ROW_W-1:0]) begin
            rdata_mux = row_rdata[index][WIDTH-1:0];
          end
        end
      end

      assign rdata = rdata_mux;

    end
  endgenerate

endmodule
