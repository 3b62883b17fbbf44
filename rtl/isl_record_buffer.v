// =============================================================================
// isl_record_buffer.v : record buffer with write-gather line pool
// =============================================================================

`include "isl_defs.vh"

module isl_record_buffer #(
    parameter POOL = 8
) (
    input wire clk,
    input wire rst_n,

    // Record placement
    input wire                       begin_valid,
    input wire [`ISL_RB_WORD_AW-1:0] begin_addr,
    input wire                       word_valid,
    input wire [`ISL_RB_WORD_AW-1:0] word_addr,
    input wire [               63:0] word_data,
    input wire                       close_valid,
    input wire                       close_keep,
    input wire [`ISL_RB_WORD_AW-1:0] close_next,

    // Header of the record closed in the previous cycle
    input wire         patch_valid,
    input wire [255:0] patch_words,

    // Write tracking
    output wire [POOL-1:0] pend_mask,
    output wire [POOL-1:0] retired,
    output wire            pool_short,
    input  wire [POOL-1:0] wait_mask,

    // Packer reads
    input  wire                       s_rd_valid,
    output wire                       s_rd_ready,
    input  wire [`ISL_RB_LINE_AW-1:0] s_rd_addr,
    output wire                       m_rd_valid,
    output wire [ `ISL_RB_LINE_W-1:0] m_rd_data
);

  localparam LINE_AW = `ISL_RB_LINE_AW;
  localparam LINE_W = `ISL_RB_LINE_W;
  localparam IDX_W = $clog2(POOL);
  localparam HDR_WORD = 4;
  localparam [LINE_AW-1:0] HALF_LINES = 9'd256;

  // -------------------------------------------------------------------------
  // Line registers and roles
  // -------------------------------------------------------------------------
  reg     [ LINE_W-1:0] line_data_reg       [0:POOL-1];
  reg     [ LINE_W-1:0] line_data_next      [0:POOL-1];
  reg     [LINE_AW-1:0] line_addr_reg       [0:POOL-1];
  reg     [LINE_AW-1:0] line_addr_next      [0:POOL-1];
  reg     [   POOL-1:0] pend_reg;
  reg     [   POOL-1:0] pend_next;

  reg                   open_reg;
  reg                   open_next;
  reg     [LINE_AW-1:0] h0_line_reg;
  reg     [LINE_AW-1:0] h0_line_next;
  reg     [        2:0] start_offset_reg;
  reg     [        2:0] start_offset_next;
  reg     [  IDX_W-1:0] h0_idx_reg;
  reg     [  IDX_W-1:0] h0_idx_next;
  reg     [  IDX_W-1:0] h1_idx_reg;
  reg     [  IDX_W-1:0] h1_idx_next;
  reg                   g_valid_reg;
  reg                   g_valid_next;
  reg     [  IDX_W-1:0] g_idx_reg;
  reg     [  IDX_W-1:0] g_idx_next;
  reg                   tail_valid_reg;
  reg                   tail_valid_next;
  reg     [  IDX_W-1:0] tail_idx_reg;
  reg     [  IDX_W-1:0] tail_idx_next;

  // Roles of the record closed in the previous cycle, kept for the patch
  reg                   closed_valid_reg;
  reg                   closed_valid_next;
  reg     [        2:0] closed_offset_reg;
  reg     [        2:0] closed_offset_next;
  reg     [  IDX_W-1:0] closed_h0_reg;
  reg     [  IDX_W-1:0] closed_h0_next;
  reg     [  IDX_W-1:0] closed_h1_reg;
  reg     [  IDX_W-1:0] closed_h1_next;
  reg                   closed_h1_used_reg;
  reg                   closed_h1_used_next;
  reg                   closed_g_valid_reg;
  reg                   closed_g_valid_next;
  reg     [  IDX_W-1:0] closed_g_reg;
  reg     [  IDX_W-1:0] closed_g_next;

  // -------------------------------------------------------------------------
  // Free registers
  // -------------------------------------------------------------------------
  reg     [   POOL-1:0] in_use;
  wire    [   POOL-1:0] free_mask;
  reg     [  IDX_W-1:0] alloc_low;
  reg     [  IDX_W-1:0] alloc_high;
  reg     [    IDX_W:0] free_count;
  wire                  pool_low;
  integer               index;

  always @* begin
    in_use = {POOL{1'b0}};
    if (open_reg) begin
      in_use[h0_idx_reg] = 1'b1;
      in_use[h1_idx_reg] = 1'b1;
      if (g_valid_reg) begin
        in_use[g_idx_reg] = 1'b1;
      end
    end
    if (tail_valid_reg) begin
      in_use[tail_idx_reg] = 1'b1;
    end
    if (closed_valid_reg) begin
      in_use[closed_h0_reg] = 1'b1;
      in_use[closed_h1_reg] = 1'b1;
      if (closed_g_valid_reg) begin
        in_use[closed_g_reg] = 1'b1;
      end
    end
  end

  assign free_mask = ~pend_reg & ~in_use;

  always @* begin
    alloc_low  = {IDX_W{1'b0}};
    alloc_high = {IDX_W{1'b0}};
    free_count = {(IDX_W + 1) {1'b0}};
    for (index = POOL - 1; index >= 0; index = index - 1) begin
      if (free_mask[index]) begin
        alloc_low = index[IDX_W-1:0];
      end
    end
    for (index = 0; index < POOL; index = index + 1) begin
      if (free_mask[index]) begin
        alloc_high = index[IDX_W-1:0];
        free_count = free_count + 1'b1;
      end
    end
  end

  // A new record takes at most two registers. Fewer free ones cannot occur
  // at the rates of the receive stream, and the builder then drops.
  assign pool_short = free_count < 2;

  // Reads go ahead of gather writes while at least four registers are free.
  // With writes always first, a port that is receiving at line rate keeps its
  // memory busy a third of the time and holds off the packer.
  assign pool_low   = free_count < 4;

  // -------------------------------------------------------------------------
  // Writer
  // -------------------------------------------------------------------------
  reg  [IDX_W-1:0] write_idx;
  reg  [ POOL-1:0] write_onehot;
  wire [ POOL-1:0] urgent_pend;
  wire [ POOL-1:0] write_pick;
  wire             write_urgent;
  wire             write_valid;
  wire             write_go;

  assign urgent_pend  = pend_reg & wait_mask;
  assign write_urgent = |urgent_pend;
  assign write_pick   = write_urgent ? urgent_pend : pend_reg;

  always @* begin
    write_idx    = {IDX_W{1'b0}};
    write_onehot = {POOL{1'b0}};
    for (index = POOL - 1; index >= 0; index = index - 1) begin
      if (write_pick[index]) begin
        write_idx = index[IDX_W-1:0];
      end
    end
    write_onehot[write_idx] = write_go;
  end

  // The lines that the oldest descriptor waits for also go ahead of reads
  // once a second descriptor is queued behind it. While the packer drains
  // this port's backlog, they would otherwise wait until the descriptor
  // queue is full and the next kept record is dropped.
  assign write_valid = |pend_reg;
  assign write_go    = write_valid && (pool_low || write_urgent || !s_rd_valid);

  // -------------------------------------------------------------------------
  // Placement
  // -------------------------------------------------------------------------
  wire    [LINE_AW-1:0] word_line;
  wire    [        2:0] word_offset;
  wire    [LINE_AW-1:0] begin_line;
  wire    [        2:0] begin_offset;
  wire    [LINE_AW-1:0] next_line;
  wire    [        2:0] next_offset;

  reg     [  IDX_W-1:0] eff_h0;
  reg     [  IDX_W-1:0] eff_h1;
  reg     [LINE_AW-1:0] eff_h0_line;
  reg                   eff_g_valid;
  reg     [  IDX_W-1:0] eff_g;
  reg     [  IDX_W-1:0] word_idx;
  reg                   word_alloc;
  reg     [   POOL-1:0] new_pend;
  reg     [   POOL-1:0] patch_pend;
  reg     [   POOL-1:0] cancel_mask;
  reg     [LINE_AW-1:0] cancel_distance;
  reg     [        2:0] eff_offset;
  reg                   close_h1_used;
  reg     [  IDX_W-1:0] next_tail;
  reg     [        2:0] patch_word_offset;
  reg     [  IDX_W-1:0] patch_idx;
  integer               word;

  assign word_line    = word_addr[`ISL_RB_WORD_AW-1:3];
  assign word_offset  = word_addr[2:0];
  assign begin_line   = begin_addr[`ISL_RB_WORD_AW-1:3];
  assign begin_offset = begin_addr[2:0];
  assign next_line    = close_next[`ISL_RB_WORD_AW-1:3];
  assign next_offset  = close_next[2:0];

  always @* begin
    open_next           = open_reg;
    h0_line_next        = h0_line_reg;
    start_offset_next   = start_offset_reg;
    h0_idx_next         = h0_idx_reg;
    h1_idx_next         = h1_idx_reg;
    g_valid_next        = g_valid_reg;
    g_idx_next          = g_idx_reg;
    tail_valid_next     = tail_valid_reg;
    tail_idx_next       = tail_idx_reg;
    closed_valid_next   = 1'b0;
    closed_offset_next  = closed_offset_reg;
    closed_h0_next      = closed_h0_reg;
    closed_h1_next      = closed_h1_reg;
    closed_h1_used_next = closed_h1_used_reg;
    closed_g_valid_next = closed_g_valid_reg;
    closed_g_next       = closed_g_reg;
    new_pend            = {POOL{1'b0}};
    patch_pend          = {POOL{1'b0}};
    word_idx            = g_idx_reg;
    word_alloc          = 1'b0;
    close_h1_used       = 1'b0;
    next_tail           = h0_idx_reg;
    patch_word_offset   = 3'd0;
    patch_idx           = closed_h0_reg;
    pend_next           = pend_reg;
    for (index = 0; index < POOL; index = index + 1) begin
      line_data_next[index] = line_data_reg[index];
      line_addr_next[index] = line_addr_reg[index];
    end

    // Record start: the line at the start comes from the tail register
    // when the previous record ended inside it
    eff_h0      = h0_idx_reg;
    eff_h1      = h1_idx_reg;
    eff_h0_line = h0_line_reg;
    eff_g_valid = g_valid_reg;
    eff_g       = g_idx_reg;
    eff_offset  = start_offset_reg;
    if (begin_valid) begin
      eff_offset  = begin_offset;
      eff_h0_line = begin_line;
      eff_g_valid = 1'b0;
      if (tail_valid_reg) begin
        eff_h0 = tail_idx_reg;
        eff_h1 = alloc_low;
      end else begin
        eff_h0 = alloc_low;
        eff_h1 = alloc_high;
      end
      line_addr_next[eff_h0] = begin_line;
      line_addr_next[eff_h1] = begin_line + 1'b1;
      open_next              = 1'b1;
      h0_line_next           = begin_line;
      start_offset_next      = begin_offset;
      h0_idx_next            = eff_h0;
      h1_idx_next            = eff_h1;
      g_valid_next           = 1'b0;
      tail_valid_next        = 1'b0;
    end

    // Data word
    if (word_valid) begin
      if (word_line == eff_h0_line) begin
        word_idx = eff_h0;
      end else if (word_line == eff_h0_line + 1'b1) begin
        word_idx = eff_h1;
      end else if (eff_g_valid && word_offset != 3'd0) begin
        word_idx = eff_g;
      end else begin
        word_idx   = alloc_low;
        word_alloc = 1'b1;
      end
      line_data_next[word_idx][word_offset*64+:64] = word_data;
      if (word_alloc) begin
        line_addr_next[word_idx] = word_line;
        eff_g_valid              = 1'b1;
        eff_g                    = word_idx;
        g_valid_next             = 1'b1;
        g_idx_next               = word_idx;
      end
      if (word_offset == 3'd7) begin
        new_pend[word_idx] = 1'b1;
      end
    end

    // Record end: keep the roles for the patch and find the next tail
    if (close_valid) begin
      open_next = 1'b0;
      if (next_line == eff_h0_line) begin
        next_tail = eff_h0;
      end else if (next_line == eff_h0_line + 1'b1) begin
        next_tail = eff_h1;
      end else begin
        next_tail = eff_g;
      end
      tail_valid_next = next_offset != 3'd0;
      tail_idx_next   = next_tail;
      if (close_keep) begin
        close_h1_used       = close_next != {eff_h0_line + 1'b1, 3'd0} && next_line != eff_h0_line;
        closed_valid_next   = 1'b1;
        closed_offset_next  = eff_offset;
        closed_h0_next      = eff_h0;
        closed_h1_next      = eff_h1;
        closed_h1_used_next = close_h1_used;
        closed_g_valid_next = eff_g_valid;
        closed_g_next       = eff_g;
      end
    end

    // Header patch of the record closed in the previous cycle
    if (patch_valid && closed_valid_reg) begin
      for (word = 0; word < HDR_WORD; word = word + 1) begin
        patch_word_offset = closed_offset_reg + word[2:0];
        if ({1'b0, closed_offset_reg} + word[3:0] < 4'd8) begin
          patch_idx = closed_h0_reg;
        end else begin
          patch_idx = closed_h1_reg;
        end
        line_data_next[patch_idx][patch_word_offset*64+:64] = patch_words[word*64+:64];
      end
      patch_pend[closed_h0_reg] = 1'b1;
      if (closed_h1_used_reg) begin
        patch_pend[closed_h1_reg] = 1'b1;
      end
      if (closed_g_valid_reg) begin
        patch_pend[closed_g_reg] = 1'b1;
      end
    end

    // A record given up leaves lines that only it had touched. Their pending
    // writes are cancelled, because a later record may hold the same line in
    // another register, and an old write landing after its write would
    // corrupt it.
    cancel_mask     = {POOL{1'b0}};
    cancel_distance = {LINE_AW{1'b0}};
    if (close_valid && !close_keep) begin
      for (index = 0; index < POOL; index = index + 1) begin
        cancel_distance = line_addr_reg[index] - eff_h0_line;
        if (cancel_distance <= HALF_LINES &&
            (cancel_distance != {LINE_AW{1'b0}} || eff_offset == 3'd0)) begin
          cancel_mask[index] = 1'b1;
        end
      end
    end

    pend_next = ((pend_reg & ~write_onehot) | new_pend | patch_pend) & ~cancel_mask;
  end

  assign pend_mask = pend_next;
  assign retired   = write_onehot | cancel_mask;

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    for (index = 0; index < POOL; index = index + 1) begin
      line_data_reg[index] <= line_data_next[index];
      line_addr_reg[index] <= line_addr_next[index];
    end
    h0_line_reg        <= h0_line_next;
    start_offset_reg   <= start_offset_next;
    h0_idx_reg         <= h0_idx_next;
    h1_idx_reg         <= h1_idx_next;
    g_idx_reg          <= g_idx_next;
    tail_idx_reg       <= tail_idx_next;
    closed_offset_reg  <= closed_offset_next;
    closed_h0_reg      <= closed_h0_next;
    closed_h1_reg      <= closed_h1_next;
    closed_h1_used_reg <= closed_h1_used_next;
    closed_g_valid_reg <= closed_g_valid_next;
    closed_g_reg       <= closed_g_next;
    if (!rst_n) begin
      pend_reg         <= {POOL{1'b0}};
      open_reg         <= 1'b0;
      g_valid_reg      <= 1'b0;
      tail_valid_reg   <= 1'b0;
      closed_valid_reg <= 1'b0;
    end else begin
      pend_reg         <= pend_next;
      open_reg         <= open_next;
      g_valid_reg      <= g_valid_next;
      tail_valid_reg   <= tail_valid_next;
      closed_valid_reg <= closed_valid_next;
    end
  end

  // -------------------------------------------------------------------------
  // Memory and read port
  // -------------------------------------------------------------------------
  reg  m_rd_valid_reg;
  wire read_take;

  assign s_rd_ready = rst_n && !write_go;
  assign read_take  = s_rd_valid && s_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rd_valid_reg <= 1'b0;
    end else begin
      m_rd_valid_reg <= read_take;
    end
  end

  isl_ram_sp #(
      .DEPTH (`ISL_RB_LINES),
      .WIDTH (LINE_W),
      .ADDR_W(LINE_AW)
  ) u_ram (
      .clk  (clk),
      .en   (write_go || read_take),
      .we   (write_go),
      .addr (write_go ? line_addr_reg[write_idx] : s_rd_addr),
      .wdata(line_data_reg[write_idx]),
      .rdata(m_rd_data)
  );

  assign m_rd_valid = m_rd_valid_reg;

endmodule
