// =============================================================================
// isl_ram_1r1w.v : one-read one-write RAM wrapper
// =============================================================================

module isl_ram_1r1w #(
    parameter DEPTH  = 16,
    parameter WIDTH  = 32,
    parameter ADDR_W = 4
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // -------------------------------------------------------------------------
  // Geometry
  // -------------------------------------------------------------------------
  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_W = 64;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_AW = 7;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ADDR_W > MACRO_AW) ? ADDR_W - MACRO_AW : 1;
  localparam PAD_W = COLS * MACRO_W;

  generate
    if ((1 << ADDR_W) < DEPTH) begin : g_bad_addr_w
      isl_ram_1r1w_addr_w_too_small u_refuse ();
    end

    if (USE_MACRO == 0) begin : g_flops

      // ---------------------------------------------------------------------
      // Flop array
      // ---------------------------------------------------------------------
      reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Both statements sample the array before the write lands, so a read
      // and a write of one address return the old word.
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros

      // ---------------------------------------------------------------------
      // Write buffer
      // ---------------------------------------------------------------------
      // Writes reach the macros one cycle late. A read of the address in
      // the buffer takes the buffered word, so the wrapper never relies on
      // the macro's behaviour when a read and a write meet, and a read in
      // the cycle of its own write still returns the old word.
      reg                    wbuf_valid_reg;
      reg     [  ADDR_W-1:0] wbuf_addr_reg;
      reg     [   WIDTH-1:0] wbuf_data_reg;
      reg                    forward_reg;
      reg     [   WIDTH-1:0] forward_data_reg;
      reg     [   ROW_W-1:0] rd_row_reg;
      wire    [MACRO_AW-1:0] rd_macro_addr;
      wire    [MACRO_AW-1:0] wr_macro_addr;
      wire    [   ROW_W-1:0] rd_row;
      wire    [   ROW_W-1:0] wr_row;
      wire    [   PAD_W-1:0] wr_data_pad;
      wire    [   PAD_W-1:0] row_rdata        [0:ROWS-1];
      reg     [   WIDTH-1:0] rd_data_mux;
      integer                index;

      always @(posedge clk) begin
        wbuf_valid_reg <= wr_en;
        if (wr_en) begin
          wbuf_addr_reg <= wr_addr;
          wbuf_data_reg <= wr_data;
        end
        if (rd_en) begin
          forward_reg      <= wbuf_valid_reg && wbuf_addr_reg == rd_addr;
          forward_data_reg <= wbuf_data_reg;
          rd_row_reg       <= rd_row;
        end
      end

      // ---------------------------------------------------------------------
      // Macro tiling
      // ---------------------------------------------------------------------
      if (ADDR_W > MACRO_AW) begin : g_deep
        assign rd_macro_addr = rd_addr[MACRO_AW-1:0];
        assign wr_macro_addr = wbuf_addr_reg[MACRO_AW-1:0];
        assign rd_row        = rd_addr[ADDR_W-1:MACRO_AW];
        assign wr_row        = wbuf_addr_reg[ADDR_W-1:MACRO_AW];
      end else begin : g_shallow
        assign rd_macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
        assign wr_macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, wbuf_addr_reg};
        assign rd_row        = 1'b0;
        assign wr_row        = 1'b0;
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wbuf_data_reg};
      end else begin : g_no_pad
        assign wr_data_pad = wbuf_data_reg;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = r;

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (rd_en && (rd_row == ROW_ID)),
              .raddr_in (rd_macro_addr),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (wbuf_valid_reg && (wr_row == ROW_ID)),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end

      always @* begin
        rd_data_mux = row_rdata[0][WIDTH-1:0];
        for (index = 1; index < ROWS; index = index + 1) begin
          if (rd_row_reg == index[ROW_W-1:0]) begin
            rd_data_mux = row_rdata[index][WIDTH-1:0];
          end
        end
        if (forward_reg) begin
          rd_data_mux = forward_data_reg;
        end
      end

      assign rd_data = rd_data_mux;

    end
  endgenerate

endmodule
