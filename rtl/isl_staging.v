// =============================================================================
// isl_staging.v : staging SRAM, row writer and DMA read port
// =============================================================================

`include "isl_defs.vh"

module isl_staging (
    input  wire                       clk,
    input  wire                       rst_n,
    // line writer
    input  wire                       s_line_valid,
    output wire                       s_line_ready,
    input  wire [`ISL_STG_LINE_W-1:0] s_line_data,
    input  wire                       s_line_end,
    // control
    input  wire                       restart,
    input  wire [ `ISL_STG_PTR_W-1:0] restart_line,
    input  wire                       close_pending,
    input  wire                       commit_freeze,
    // DMA read port
    input  wire                       s_stg_rd_valid,
    output wire                       s_stg_rd_ready,
    input  wire [ `ISL_STG_PTR_W-2:0] s_stg_rd_line,
    output wire                       m_stg_rd_valid,
    output wire [`ISL_STG_LINE_W-1:0] m_stg_rd_data,
    output wire [ `ISL_STG_PTR_W-1:0] stg_commit_ptr
);

  // =========================================================================
  // Geometry
  // =========================================================================
  localparam LW = `ISL_STG_LINE_W;
  localparam PW = `ISL_STG_PTR_W;
  localparam ROW_W = 2 * LW;
  localparam ROWS = `ISL_STG_LINES / 2;
  localparam ROW_AW = PW - 2;

  // =========================================================================
  // State
  // =========================================================================
  reg               phase_reg;
  reg               phase_next;
  reg  [    PW-1:0] line_ptr_reg;
  reg  [    PW-1:0] line_ptr_next;
  reg  [ ROW_W-1:0] row_data_reg;
  reg  [ ROW_W-1:0] row_data_next;
  reg  [ROW_AW-1:0] row_index_reg;
  reg  [ROW_AW-1:0] row_index_next;
  reg               row_valid_reg;
  reg               row_valid_next;
  reg               row_dirty_reg;
  reg               row_dirty_next;
  reg  [    PW-1:0] row_top_reg;
  reg  [    PW-1:0] row_top_next;
  reg  [    PW-1:0] written_reg;
  reg  [    PW-1:0] written_next;
  reg  [    PW-1:0] end_ptr_reg;
  reg  [    PW-1:0] end_ptr_next;
  reg  [    PW-1:0] commit_reg;
  reg  [    PW-1:0] commit_next;

  reg               r0_valid_reg;
  reg               r0_read_reg;
  reg  [ROW_AW-1:0] r0_row_reg;
  reg               r0_half_reg;
  reg               r1_valid_reg;
  reg               r1_read_reg;
  reg  [ROW_AW-1:0] r1_row_reg;
  reg               r1_half_reg;
  reg               mac_en_reg;
  reg               mac_we_reg;
  reg  [ROW_AW-1:0] mac_addr_reg;
  reg  [ ROW_W-1:0] mac_wdata_reg;
  reg  [ ROW_W-1:0] held_data_reg;
  reg  [ROW_AW-1:0] held_row_reg;
  reg               held_valid_reg;
  reg               out_valid_reg;
  reg  [    LW-1:0] out_data_reg;

  // =========================================================================
  // Row writer
  // =========================================================================
  // The macro has no write mask, so the row is always rewritten whole from the
  // register that collects its two lines.
  wire              write_slot = phase_reg;
  wire              same_row = row_valid_reg && (row_index_reg == line_ptr_reg[PW-2:1]);
  wire              line_take = s_line_valid && s_line_ready;

  reg  [ ROW_W-1:0] row_insert;
  reg               ram_we;
  reg  [ROW_AW-1:0] ram_waddr;
  reg  [ ROW_W-1:0] ram_wdata;

  assign s_line_ready = rst_n && (same_row || !row_dirty_reg || write_slot);

  always @* begin
    row_insert = row_data_reg;
    if (line_ptr_reg[0]) begin
      row_insert[LW+:LW] = s_line_data;
    end else begin
      row_insert[0+:LW] = s_line_data;
    end
  end

  always @* begin
    line_ptr_next  = line_ptr_reg;
    row_data_next  = row_data_reg;
    row_index_next = row_index_reg;
    row_valid_next = row_valid_reg;
    row_dirty_next = row_dirty_reg;
    row_top_next   = row_top_reg;
    written_next   = written_reg;
    end_ptr_next   = end_ptr_reg;
    ram_we         = 1'b0;
    ram_waddr      = row_index_reg;
    ram_wdata      = row_data_reg;

    // line intake
    if (line_take) begin
      line_ptr_next  = line_ptr_reg + 1'b1;
      row_data_next  = row_insert;
      row_index_next = line_ptr_reg[PW-2:1];
      row_valid_next = 1'b1;
      row_dirty_next = 1'b1;
      row_top_next   = line_ptr_reg + 1'b1;
      if (s_line_end) begin
        end_ptr_next = line_ptr_reg + 1'b1;
      end
    end

    // row write in the write slot
    if (write_slot) begin
      if (line_take && (same_row || !row_dirty_reg)) begin
        ram_we         = 1'b1;
        ram_waddr      = line_ptr_reg[PW-2:1];
        ram_wdata      = row_insert;
        row_dirty_next = 1'b0;
        written_next   = line_ptr_reg + 1'b1;
      end else if (row_dirty_reg) begin
        ram_we         = 1'b1;
        ram_waddr      = row_index_reg;
        ram_wdata      = row_data_reg;
        row_dirty_next = line_take;
        written_next   = row_top_reg;
      end
    end

    if (restart) begin
      line_ptr_next  = restart_line;
      row_valid_next = 1'b0;
      row_dirty_next = 1'b0;
      written_next   = restart_line;
    end
  end

  // =========================================================================
  // Commit
  // =========================================================================
  // A pending close holds the commit at the end of its buffer, so no line of
  // the next buffer is committed before the close is taken.
  wire [PW-1:0] past_end = written_reg - end_ptr_reg;
  wire          beyond_end = !past_end[PW-1] && (past_end != {PW{1'b0}});

  always @* begin
    commit_next = commit_reg;
    if (!commit_freeze) begin
      commit_next = (close_pending && beyond_end) ? end_ptr_reg : written_reg;
    end
  end

  assign stg_commit_ptr = commit_reg;

  // =========================================================================
  // DMA read port
  // =========================================================================
  // Read slots read the whole row. In a write slot a request is taken only
  // when its row is the last one read, in flight or held, so two lines of one
  // row leave in consecutive cycles. A request reaches the macro in stage r0
  // and its row in stage r1.
  wire [ROW_AW-1:0] req_row = s_stg_rd_line[PW-2:1];
  wire r0_busy = r0_valid_reg && r0_read_reg;
  wire r1_busy = r1_valid_reg && r1_read_reg;
  wire hit_inflight = r0_busy ? (req_row == r0_row_reg) : (r1_busy && (req_row == r1_row_reg));
  wire hit_held = !r0_busy && !r1_busy && held_valid_reg && (req_row == held_row_reg);
  wire rd_take;
  wire ram_re;
  wire [ROW_W-1:0] ram_rdata;
  wire [ROW_W-1:0] r1_row_data = r1_read_reg ? ram_rdata : held_data_reg;

  assign s_stg_rd_ready = rst_n && (!write_slot || hit_inflight || hit_held);
  assign rd_take        = s_stg_rd_valid && s_stg_rd_ready;
  assign ram_re         = rd_take && !write_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      r0_valid_reg   <= 1'b0;
      r0_read_reg    <= 1'b0;
      r1_valid_reg   <= 1'b0;
      r1_read_reg    <= 1'b0;
      held_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      r0_valid_reg  <= rd_take;
      r0_read_reg   <= ram_re;
      r1_valid_reg  <= r0_valid_reg;
      r1_read_reg   <= r0_read_reg;
      out_valid_reg <= r1_valid_reg;
      if (r1_busy) begin
        held_valid_reg <= !(mac_we_reg && (mac_addr_reg == r1_row_reg));
      end else if (mac_we_reg && (mac_addr_reg == held_row_reg)) begin
        held_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_take) begin
      r0_row_reg  <= req_row;
      r0_half_reg <= s_stg_rd_line[0];
    end
    if (r0_valid_reg) begin
      r1_row_reg  <= r0_row_reg;
      r1_half_reg <= r0_half_reg;
    end
    if (r1_valid_reg && r1_read_reg) begin
      held_data_reg <= ram_rdata;
      held_row_reg  <= r1_row_reg;
    end
    if (r1_valid_reg) begin
      out_data_reg <= r1_half_reg ? r1_row_data[LW+:LW] : r1_row_data[0+:LW];
    end
  end

  assign m_stg_rd_valid = out_valid_reg;
  assign m_stg_rd_data  = out_data_reg;

  // =========================================================================
  // Staging SRAM
  // =========================================================================
  // Address, enables and write data are registered beside the macros,
  // because the line writer's decision arrives late and the address fans out
  // to every macro. Reads and writes pass the register in their order, so a
  // committed line is in the macro before any read of it.
  always @(posedge clk) begin
    if (!rst_n) begin
      mac_en_reg <= 1'b0;
      mac_we_reg <= 1'b0;
    end else begin
      mac_en_reg <= ram_we || ram_re;
      mac_we_reg <= ram_we;
    end
  end

  always @(posedge clk) begin
    if (ram_we || ram_re) begin
      mac_addr_reg <= ram_we ? ram_waddr : req_row;
    end
    if (ram_we) begin
      mac_wdata_reg <= ram_wdata;
    end
  end

  isl_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (ROW_W),
      .ADDR_W(ROW_AW)
  ) u_ram (
      .clk  (clk),
      .en   (mac_en_reg),
      .we   (mac_we_reg),
      .addr (mac_addr_reg),
      .wdata(mac_wdata_reg),
      .rdata(ram_rdata)
  );

  // =========================================================================
  // Registers
  // =========================================================================
  always @* begin
    phase_next = !phase_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg     <= 1'b0;
      line_ptr_reg  <= {PW{1'b0}};
      row_valid_reg <= 1'b0;
      row_dirty_reg <= 1'b0;
      row_top_reg   <= {PW{1'b0}};
      written_reg   <= {PW{1'b0}};
      end_ptr_reg   <= {PW{1'b0}};
      commit_reg    <= {PW{1'b0}};
    end else begin
      phase_reg     <= phase_next;
      line_ptr_reg  <= line_ptr_next;
      row_valid_reg <= row_valid_next;
      row_dirty_reg <= row_dirty_next;
      row_top_reg   <= row_top_next;
      written_reg   <= written_next;
      end_ptr_reg   <= end_ptr_next;
      commit_reg    <= commit_next;
    end
  end

  always @(posedge clk) begin
    row_data_reg  <= row_data_next;
    row_index_reg <= row_index_next;
  end

endmodule
