// =============================================================================
// isl_dma_cmpl.v : DMA completion entries and bursts
// =============================================================================

`include "isl_defs.vh"
`include "isl_dma.vh"

module isl_dma_cmpl (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire                            overwrite,
    input wire [                    63:6] cmpl_base,
    input wire [`ISL_DMA_CMPL_SIZE_W-1:0] cmpl_size,
    input wire [ `ISL_DMA_CMPL_CNT_W-1:0] cmpl_cons,
    input wire                            error,
    input wire                            halted,
    input wire                            flush,
    input wire                            clear,

    // Buffer queue
    input  wire [    `ISL_DMA_SLOT_W:0] ack_ptr,
    output wire [    `ISL_DMA_SLOT_W:0] free_slot_ptr,
    input  wire                         err_entry,
    input  wire [  `ISL_DMA_SLOT_W-1:0] err_slot,
    input  wire [`ISL_DMA_BURSTS_W-1:0] err_bursts,
    output wire [  `ISL_DMA_SLOT_W-1:0] rd_slot_a,
    input  wire [ `ISL_DMA_ENTRY_W-1:0] rd_fields_a,
    output wire [  `ISL_DMA_SLOT_W-1:0] rd_slot_b,
    input  wire [ `ISL_DMA_ENTRY_W-1:0] rd_fields_b,
    output wire [  `ISL_DMA_SLOT_W-1:0] rd_slot_c,
    input  wire [   `ISL_DMA_DESC_AW:0] rd_count_c,

    // Completion write address and beats
    output wire                       m_aw_valid,
    input  wire                       m_aw_ready,
    output wire [`ISL_AXI_ADDR_W-1:0] m_aw_addr,
    output wire [                7:0] m_aw_len,
    output wire                       m_w_valid,
    input  wire                       m_w_ready,
    output wire [`ISL_AXI_DATA_W-1:0] m_w_data,
    output wire [`ISL_AXI_STRB_W-1:0] m_w_strb,

    // Completion write responses
    input  wire b_valid,
    input  wire b_error,
    output wire error_set,
    output wire stopped,

    // Results
    output wire [`ISL_DMA_CMPL_CNT_W-1:0] cmpl_prod,
    output wire [     `ISL_DMA_DESC_AW:0] cons_done,
    output wire                           buf_done,
    output wire                           mod_valid,
    output wire [                    4:0] mod_count,
    output wire                           busy,
    output wire                           all_planned
);

  localparam SLOT_W = `ISL_DMA_SLOT_W;
  localparam CW = `ISL_DMA_CMPL_CNT_W;
  localparam SW = `ISL_DMA_CMPL_SIZE_W;
  localparam DCW = `ISL_DMA_DESC_AW + 1;
  localparam EW = `ISL_DMA_ENTRY_W;
  localparam OUT_N = `ISL_DMA_CMPL_OUT_MAX;
  localparam NMAX = `ISL_DMA_CMPL_BURST_MAX;

  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_ROOM = 3'd1;
  localparam [2:0] P_MIN = 3'd2;
  localparam [2:0] P_LEN = 3'd3;
  localparam [2:0] P_AW = 3'd4;

  // =========================================================================
  // Planner
  // =========================================================================
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [SLOT_W:0] cptr_reg;
  reg [SLOT_W:0] cptr_next;
  reg [SLOT_W:0] fptr_reg;
  reg [SLOT_W:0] fptr_next;
  reg [CW-1:0] cnt_reg;
  reg [CW-1:0] cnt_next;
  reg [CW-1:0] prod_reg;
  reg [CW-1:0] prod_next;
  reg [DCW-1:0] cons_done_reg;
  reg [DCW-1:0] cons_done_next;
  reg cerr_reg;
  reg cerr_next;
  reg [6:0] owed_reg;
  reg [6:0] owed_next;

  reg [4:0] pend_reg;
  reg half_reg;
  reg phase_reg;
  reg [15:0] low_reg;
  reg [CW-1:0] ring_room_reg;
  reg [CW-1:0] used_reg;
  reg [63:20] hi_reg;
  reg [7:0] page_room_reg;
  reg [CW-1:0] free_room_reg;
  reg [4:0] n_reg;

  reg [2:0] out_count_reg;
  reg [2:0] wg_count_reg;

  wire [CW-1:0] size_ext = {1'b0, cmpl_size};
  wire [CW-1:0] mask = {cmpl_size, 1'b0} - 1'b1;
  wire [SLOT_W:0] pending = ack_ptr - cptr_reg;
  wire can_plan = (pending != 0) && (out_count_reg < OUT_N) && !cerr_reg && !halted && !flush;
  wire [SW-1:0] idx_now = cnt_reg[SW-1:0] & (cmpl_size - 1'b1);
  wire [4:0] n_ring = (ring_room_reg < {12'd0, pend_reg}) ? ring_room_reg[4:0] : pend_reg;
  wire [4:0] n_page = (page_room_reg < {3'd0, n_reg}) ? page_room_reg[4:0] : n_reg;
  wire [4:0] n_len = (free_room_reg < {12'd0, n_page}) ? free_room_reg[4:0] : n_page;
  wire [5:0] beats = ({5'd0, half_reg} + {1'b0, n_reg} + 6'd1) >> 1;
  wire [SLOT_W-1:0] last_slot = cptr_reg[SLOT_W-1:0] + n_reg - 1'b1;
  wire aw_fire = (state_reg == P_AW) && m_aw_ready;
  wire has_err = err_entry && (last_slot == err_slot);

  // Responses
  reg [4:0] out_n_reg[0:OUT_N-1];
  reg out_err_reg[0:OUT_N-1];
  reg [DCW-1:0] out_cons_reg[0:OUT_N-1];
  reg [1:0] out_wr_reg;
  reg [1:0] out_rd_reg;
  wire [4:0] b_n = out_n_reg[out_rd_reg];
  wire b_ok = b_valid && !b_error && !cerr_reg;
  wire b_bad = b_valid && b_error && !cerr_reg;

  // Beat generator
  reg [SLOT_W-1:0] wg_slot_reg[0:OUT_N-1];
  reg [4:0] wg_n_reg[0:OUT_N-1];
  reg wg_half_reg[0:OUT_N-1];
  reg wg_phase_reg[0:OUT_N-1];
  reg [1:0] wg_wr_reg;
  reg [1:0] wg_rd_reg;
  reg [4:0] emit_reg;
  reg first_reg;

  wire [SLOT_W-1:0] wg_slot = wg_slot_reg[wg_rd_reg];
  wire [4:0] wg_n = wg_n_reg[wg_rd_reg];
  wire wg_half = wg_half_reg[wg_rd_reg];
  wire wg_phase = wg_phase_reg[wg_rd_reg];
  wire hi_only = first_reg && wg_half;
  wire two = !hi_only && ((emit_reg + 5'd1) < wg_n);
  wire [4:0] emitted = two ? 5'd2 : 5'd1;
  wire beat_last = ((emit_reg + emitted) == wg_n);
  wire w_valid = (wg_count_reg != 3'd0);
  wire w_pop = w_valid && m_w_ready;

  always @* begin
    state_next     = state_reg;
    cptr_next      = cptr_reg;
    fptr_next      = fptr_reg;
    cnt_next       = cnt_reg;
    prod_next      = prod_reg;
    cons_done_next = cons_done_reg;
    cerr_next      = cerr_reg;
    owed_next      = owed_reg - {6'd0, (owed_reg != 7'd0)};

    case (state_reg)
      P_IDLE: begin
        if (can_plan) begin
          state_next = P_ROOM;
        end
      end
      P_ROOM: begin
        state_next = P_MIN;
      end
      P_MIN: begin
        state_next = P_LEN;
      end
      P_LEN: begin
        state_next = (n_len == 5'd0) ? P_IDLE : P_AW;
      end
      P_AW: begin
        if (m_aw_ready) begin
          state_next = P_IDLE;
          cptr_next  = cptr_reg + {1'b0, n_reg};
          cnt_next   = (cnt_reg + {12'd0, n_reg}) & mask;
        end
      end
      default: begin
        state_next = P_IDLE;
      end
    endcase

    if (w_pop && beat_last) begin
      fptr_next = fptr_reg + {1'b0, wg_n};
    end

    if (b_ok) begin
      prod_next      = (prod_reg + {12'd0, b_n}) & mask;
      owed_next      = owed_next + {2'd0, b_n} - {6'd0, out_err_reg[out_rd_reg]};
      cons_done_next = out_cons_reg[out_rd_reg];
    end
    if (b_bad) begin
      cerr_next = 1'b1;
    end

    if (flush) begin
      state_next = P_IDLE;
      cptr_next  = {(SLOT_W + 1) {1'b0}};
      fptr_next  = {(SLOT_W + 1) {1'b0}};
      cnt_next   = prod_reg;
      cerr_next  = 1'b0;
    end
    if (clear) begin
      cnt_next       = {CW{1'b0}};
      prod_next      = {CW{1'b0}};
      cons_done_next = {DCW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= P_IDLE;
      cptr_reg      <= {(SLOT_W + 1) {1'b0}};
      fptr_reg      <= {(SLOT_W + 1) {1'b0}};
      cnt_reg       <= {CW{1'b0}};
      prod_reg      <= {CW{1'b0}};
      cons_done_reg <= {DCW{1'b0}};
      cerr_reg      <= 1'b0;
      owed_reg      <= 7'd0;
    end else begin
      state_reg     <= state_next;
      cptr_reg      <= cptr_next;
      fptr_reg      <= fptr_next;
      cnt_reg       <= cnt_next;
      prod_reg      <= prod_next;
      cons_done_reg <= cons_done_next;
      cerr_reg      <= cerr_next;
      owed_reg      <= owed_next;
    end
  end

  // Plan stages: address and room, then the minimum
  reg [   4:0] pend_next;
  reg          half_next;
  reg          phase_next;
  reg [  15:0] low_next;
  reg [CW-1:0] ring_room_next;
  reg [CW-1:0] used_next;
  reg [ 63:20] hi_next;
  reg [   7:0] page_room_next;
  reg [CW-1:0] free_room_next;
  reg [   4:0] n_next;

  always @* begin
    pend_next      = pend_reg;
    half_next      = half_reg;
    phase_next     = phase_reg;
    low_next       = low_reg;
    ring_room_next = ring_room_reg;
    used_next      = used_reg;
    hi_next        = hi_reg;
    page_room_next = page_room_reg;
    free_room_next = free_room_reg;
    n_next         = n_reg;

    if (state_reg == P_IDLE) begin
      pend_next      = (pending > NMAX) ? NMAX[4:0] : pending[4:0];
      half_next      = idx_now[0];
      phase_next     = ((cnt_reg & size_ext) == {CW{1'b0}});
      low_next       = {1'b0, cmpl_base[19:6], 1'b0} + {1'b0, idx_now[14:0]};
      ring_room_next = size_ext - {1'b0, idx_now};
      used_next      = (cnt_reg - cmpl_cons) & mask;
    end
    if (state_reg == P_ROOM) begin
      hi_next        = cmpl_base[63:20] + {43'd0, low_reg[15]};
      page_room_next = 8'd128 - {1'b0, low_reg[6:0]};
      free_room_next = overwrite ? NMAX : (size_ext - used_reg);
      n_next         = n_ring;
    end
    if (state_reg == P_MIN) begin
      n_next = n_len;
    end
  end

  always @(posedge clk) begin
    pend_reg      <= pend_next;
    half_reg      <= half_next;
    phase_reg     <= phase_next;
    low_reg       <= low_next;
    ring_room_reg <= ring_room_next;
    used_reg      <= used_next;
    hi_reg        <= hi_next;
    page_room_reg <= page_room_next;
    free_room_reg <= free_room_next;
    n_reg         <= n_next;
  end

  // =========================================================================
  // Queues
  // =========================================================================
  reg [1:0] out_wr_next;
  reg [1:0] out_rd_next;
  reg [2:0] out_count_next;
  reg [1:0] wg_wr_next;
  reg [1:0] wg_rd_next;
  reg [2:0] wg_count_next;
  reg [4:0] emit_next;
  reg       first_next;

  always @* begin
    out_wr_next    = out_wr_reg + {1'b0, aw_fire};
    out_rd_next    = out_rd_reg + {1'b0, b_valid};
    out_count_next = out_count_reg + {2'd0, aw_fire} - {2'd0, b_valid};
    wg_wr_next     = wg_wr_reg + {1'b0, aw_fire};
    wg_rd_next     = wg_rd_reg;
    wg_count_next  = wg_count_reg + {2'd0, aw_fire} - {2'd0, w_pop && beat_last};
    emit_next      = emit_reg;
    first_next     = first_reg;

    if (w_pop) begin
      if (beat_last) begin
        emit_next  = 5'd0;
        first_next = 1'b1;
        wg_rd_next = wg_rd_reg + 1'b1;
      end else begin
        emit_next  = emit_reg + emitted;
        first_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_wr_reg    <= 2'd0;
      out_rd_reg    <= 2'd0;
      out_count_reg <= 3'd0;
      wg_wr_reg     <= 2'd0;
      wg_rd_reg     <= 2'd0;
      wg_count_reg  <= 3'd0;
      emit_reg      <= 5'd0;
      first_reg     <= 1'b1;
    end else begin
      out_wr_reg    <= out_wr_next;
      out_rd_reg    <= out_rd_next;
      out_count_reg <= out_count_next;
      wg_wr_reg     <= wg_wr_next;
      wg_rd_reg     <= wg_rd_next;
      wg_count_reg  <= wg_count_next;
      emit_reg      <= emit_next;
      first_reg     <= first_next;
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      out_n_reg[out_wr_reg]    <= n_reg;
      out_err_reg[out_wr_reg]  <= has_err;
      out_cons_reg[out_wr_reg] <= rd_count_c + 1'b1;
      wg_slot_reg[wg_wr_reg]   <= cptr_reg[SLOT_W-1:0];
      wg_n_reg[wg_wr_reg]      <= n_reg;
      wg_half_reg[wg_wr_reg]   <= half_reg;
      wg_phase_reg[wg_wr_reg]  <= phase_reg;
    end
  end

  // =========================================================================
  // Entry format
  // =========================================================================
  function [EW-1:0] entry;
    input [EW-1:0] fields;
    input failed;
    input [`ISL_DMA_BURSTS_W-1:0] bursts;
    input phase;
    begin
      if (failed) begin
        entry = {EW{1'b0}};
        entry[`ISL_DMA_E_OCTETS] = {bursts, 12'd0};
        entry[`ISL_DMA_E_DESC] = fields[`ISL_DMA_E_DESC];
        entry[`ISL_DMA_E_ERROR] = 1'b1;
      end else begin
        entry = fields;
      end
      entry[`ISL_DMA_E_PHASE] = phase;
    end
  endfunction

  wire [SLOT_W-1:0] slot_a = wg_slot + emit_reg;
  wire [SLOT_W-1:0] slot_b = slot_a + 1'b1;
  wire [EW-1:0] entry_a = entry(
      rd_fields_a, err_entry && (slot_a == err_slot), err_bursts, wg_phase
  );
  wire [EW-1:0] entry_b = entry(
      rd_fields_b, err_entry && (slot_b == err_slot), err_bursts, wg_phase
  );

  assign m_w_valid = w_valid;
  assign m_w_data = hi_only ? {entry_a, {EW{1'b0}}} : {two ? entry_b : {EW{1'b0}}, entry_a};
  assign m_w_strb = hi_only ? {{32{1'b1}}, 32'd0} : {{32{two}}, {32{1'b1}}};

  // =========================================================================
  // Outputs
  // =========================================================================
  assign free_slot_ptr = fptr_reg;
  assign rd_slot_a = slot_a;
  assign rd_slot_b = slot_b;
  assign rd_slot_c = last_slot;
  assign m_aw_valid = (state_reg == P_AW);
  assign m_aw_addr = {hi_reg, low_reg[14:1], 6'd0};
  assign m_aw_len = {2'd0, beats} - 8'd1;
  assign error_set = b_bad && !error;
  assign stopped = cerr_reg;
  assign cmpl_prod = prod_reg;
  assign cons_done = cons_done_reg;
  assign buf_done = (owed_reg != 7'd0);
  assign mod_valid = b_ok;
  assign mod_count = b_n;
  assign busy          = (state_reg != P_IDLE) || (out_count_reg != 3'd0)
                         || (wg_count_reg != 3'd0) || (owed_reg != 7'd0);
  assign all_planned = (cptr_reg == ack_ptr);

endmodule
