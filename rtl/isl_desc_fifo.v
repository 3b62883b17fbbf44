// =============================================================================
// isl_desc_fifo.v : descriptor queue with a two-entry head
// =============================================================================

`include "isl_defs.vh"

module isl_desc_fifo #(
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10,
    parameter WIDTH  = 103
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam CNT_W = ADDR_W + 1;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;

  // =========================================================================
  // State
  // =========================================================================
  reg  [ CNT_W-1:0] ram_count_reg;
  reg  [ CNT_W-1:0] ram_count_next;
  reg  [ADDR_W-1:0] wr_addr_reg;
  reg  [ADDR_W-1:0] wr_addr_next;
  reg  [ADDR_W-1:0] rd_addr_reg;
  reg  [ADDR_W-1:0] rd_addr_next;
  reg               inflight_reg;
  reg               inflight_next;

  reg               head_valid_reg;
  reg               head_valid_next;
  reg  [ WIDTH-1:0] head_data_reg;
  reg  [ WIDTH-1:0] head_data_next;
  reg               spare_valid_reg;
  reg               spare_valid_next;
  reg  [ WIDTH-1:0] spare_data_reg;
  reg  [ WIDTH-1:0] spare_data_next;

  wire [ WIDTH-1:0] ram_rd_data;

  reg               accept;
  reg               pop;
  reg               bypass;
  reg               ram_write;
  reg               ram_read;
  reg               push;
  reg  [ WIDTH-1:0] push_data;

  assign s_ready = rst_n & (ram_count_reg != FULL_COUNT);
  assign m_valid = head_valid_reg;
  assign m_data  = head_data_reg;

  // =========================================================================
  // Next state
  // =========================================================================
  always @* begin
    accept = s_valid & s_ready;
    pop = head_valid_reg & m_ready;

    // head stage after the pop
    head_valid_next = pop ? spare_valid_reg : head_valid_reg;
    head_data_next = pop ? spare_data_reg : head_data_reg;
    spare_valid_next = pop ? 1'b0 : spare_valid_reg;
    spare_data_next = spare_data_reg;

    // An empty RAM with no read in flight lets a descriptor go straight to
    // the head stage, which keeps the lane's view of an idle port short.
    bypass           = accept & (ram_count_reg == {CNT_W{1'b0}}) & ~inflight_reg &
                           ~(head_valid_next & spare_valid_next);
    ram_write = accept & ~bypass;

    push = bypass | inflight_reg;
    push_data = inflight_reg ? ram_rd_data : s_data;
    if (push) begin
      if (!head_valid_next) begin
        head_valid_next = 1'b1;
        head_data_next  = push_data;
      end else begin
        spare_valid_next = 1'b1;
        spare_data_next  = push_data;
      end
    end

    // Read ahead whenever the head stage has room. A stored descriptor is
    // then never hidden behind an empty head, which the lane relies on when
    // it bounds a port with no head by its watermark.
    ram_read       = (ram_count_reg != {CNT_W{1'b0}}) & ~(head_valid_next & spare_valid_next);
    inflight_next  = ram_read;

    ram_count_next = ram_count_reg + {{ADDR_W{1'b0}}, ram_write} - {{ADDR_W{1'b0}}, ram_read};
    wr_addr_next   = wr_addr_reg;
    rd_addr_next   = rd_addr_reg;
    if (ram_write) begin
      wr_addr_next = (wr_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_addr_reg + 1'b1;
    end
    if (ram_read) begin
      rd_addr_next = (rd_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_addr_reg + 1'b1;
    end
  end

  // =========================================================================
  // Registers
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      ram_count_reg   <= {CNT_W{1'b0}};
      wr_addr_reg     <= {ADDR_W{1'b0}};
      rd_addr_reg     <= {ADDR_W{1'b0}};
      inflight_reg    <= 1'b0;
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      ram_count_reg   <= ram_count_next;
      wr_addr_reg     <= wr_addr_next;
      rd_addr_reg     <= rd_addr_next;
      inflight_reg    <= inflight_next;
      head_valid_reg  <= head_valid_next;
      spare_valid_reg <= spare_valid_next;
    end
  end

  always @(posedge clk) begin
    head_data_reg  <= head_data_next;
    spare_data_reg <= spare_data_next;
  end

  // =========================================================================
  // Storage
  // =========================================================================
  isl_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_addr_reg),
      .wr_data(s_data),
      .rd_en  (ram_read),
      .rd_addr(rd_addr_reg),
      .rd_data(ram_rd_data)
  );

endmodule
