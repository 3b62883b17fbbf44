// =============================================================================
// isl_frer_rows.v : FRER row table, read queue and state memory
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_rows (
    input wire clk,
    input wire rst_n,

    // Lookups: lane arrivals, hints, then the command, in priority order
    input wire [`ISL_FRER_LOOKUPS-1:0] s_req_valid,
    input wire [`ISL_FRER_LOOKUPS*`ISL_FRER_AW-1:0] s_req_handle,
    input wire [`ISL_FRER_LOOKUPS-1:0] s_req_hint,
    output reg [`ISL_FRER_LOOKUPS-1:0] m_req_found,
    output reg [`ISL_FRER_LOOKUPS*`ISL_FRER_RT_AW-1:0] m_req_entry,
    output reg [`ISL_FRER_LOOKUPS-1:0] m_req_issued,

    // Read issue of this cycle
    output wire                       m_issue_valid,
    output wire [`ISL_FRER_RT_AW-1:0] m_issue_entry,

    // Entries held by the lane, the stages and the command
    input wire [`ISL_FRER_RT-1:0] s_pin,

    // Table for stage G
    output wire [               `ISL_FRER_RT-1:0] m_ready,
    output wire [`ISL_FRER_RT*`ISL_FRER_ST_W-1:0] m_rows,
    output wire [  `ISL_FRER_RT*`ISL_FRER_AW-1:0] m_handles,
    output wire [               `ISL_FRER_RT-1:0] m_tmo_zero,

    // Rows after V2
    input wire [                6-1:0] s_wr_valid,
    input wire [6*`ISL_FRER_RT_AW-1:0] s_wr_entry,
    input wire [ 6*`ISL_FRER_ST_W-1:0] s_wr_row,

    // Status
    output reg                     m_walk,
    output reg [`ISL_FRER_RT_AW:0] m_used,
    output reg [`ISL_FRER_WB_AW:0] m_wb_used
);

  localparam NR = `ISL_FRER_LOOKUPS;
  localparam E = `ISL_FRER_RT;
  localparam EW = `ISL_FRER_RT_AW;
  localparam AW = `ISL_FRER_AW;
  localparam STW = `ISL_FRER_ST_W;
  localparam WB = `ISL_FRER_WB;
  localparam WBW = `ISL_FRER_WB_AW;
  localparam NA = `ISL_FRER_ALLOC;
  localparam GROUP = E / NA;
  localparam QW = `ISL_FRER_RDQ_AW;
  localparam [3:0] HOLD = `ISL_FRER_HINT_HOLD;
  localparam [WBW:0] WB_SIZE = WB;

  // =========================================================================
  // Table state
  // =========================================================================
  reg [    E-1:0] ent_valid_reg;
  reg [    E-1:0] ent_ready_reg;
  reg [    E-1:0] ent_issued_reg;
  reg [    E-1:0] ent_dirty_reg;
  reg [    E-1:0] ent_used_reg;
  reg [   AW-1:0] ent_handle_reg   [0:E-1];
  reg [E*STW-1:0] ent_rows_reg;
  reg [    E-1:0] ent_tmo_zero_reg;
  reg [      3:0] ent_hint_time_reg[0:E-1];

  genvar ge;
  generate
    for (ge = 0; ge < E; ge = ge + 1) begin : g_out
      assign m_rows[ge*STW+:STW]  = ent_rows_reg[ge*STW+:STW];
      assign m_handles[ge*AW+:AW] = ent_handle_reg[ge];
    end
  endgenerate
  assign m_ready = ent_valid_reg & ent_ready_reg;
  assign m_tmo_zero = ent_tmo_zero_reg;

  // A zero TIMEOUT is noted with every row, so that stage G selects the
  // effective timeout without a zero test behind its row select.
  function tmo_zero;
    input [`ISL_FRER_TMO_W-1:0] timeout;
    begin
      tmo_zero = ~|timeout;
    end
  endfunction

  // Cleared row that the walk writes
  localparam [STW-1:0] CLEARED_ROW = {{(STW - 1) {1'b0}}, 1'b1} << `ISL_FRER_ST_TAKE_ANY;

  // =========================================================================
  // Write-back buffer and read queue state
  // =========================================================================
  reg  [    WB-1:0] wb_valid_reg;
  reg  [    AW-1:0] wb_handle_reg                              [     0:WB-1];
  reg  [   STW-1:0] wb_row_reg                                 [     0:WB-1];
  reg  [    WB-1:0] wb_tmo_zero_reg;

  reg  [    EW-1:0] rdq_entry_reg                              [0:(1<<QW)-1];
  reg  [    AW-1:0] rdq_handle_reg                             [0:(1<<QW)-1];
  reg  [      QW:0] rdq_head_reg;
  reg  [      QW:0] rdq_tail_reg;
  wire              rdq_empty = (rdq_head_reg == rdq_tail_reg);

  // =========================================================================
  // Lookup
  // =========================================================================
  reg  [     E-1:0] pinned;
  reg  [     E-1:0] hit_now;
  reg  [    NR-1:0] hit;
  reg  [    NR-1:0] dup;
  reg  [    NR-1:0] miss_lead;
  reg  [ NR*EW-1:0] hit_entry;
  reg  [  NR*4-1:0] lead_of;
  reg  [  NR*4-1:0] rank;
  reg  [    NR-1:0] wb_hit;
  reg  [NR*WBW-1:0] wb_slot;
  integer i, j, e, w;

  always @* begin
    hit_now = {E{1'b0}};
    for (i = 0; i < NR; i = i + 1) begin
      hit[i] = 1'b0;
      hit_entry[i*EW+:EW] = {EW{1'b0}};
      for (e = 0; e < E; e = e + 1) begin
        if (s_req_valid[i] && ent_valid_reg[e] && ent_handle_reg[e] == s_req_handle[i*AW+:AW]) begin
          hit[i] = 1'b1;
          hit_entry[i*EW+:EW] = hit_entry[i*EW+:EW] | e[EW-1:0];
          hit_now[e] = 1'b1;
        end
      end
      wb_hit[i] = 1'b0;
      wb_slot[i*WBW+:WBW] = {WBW{1'b0}};
      for (w = 0; w < WB; w = w + 1) begin
        if (wb_valid_reg[w] && wb_handle_reg[w] == s_req_handle[i*AW+:AW]) begin
          wb_hit[i] = 1'b1;
          wb_slot[i*WBW+:WBW] = wb_slot[i*WBW+:WBW] | w[WBW-1:0];
        end
      end
      dup[i] = 1'b0;
      lead_of[i*4+:4] = i[3:0];
      for (j = i - 1; j >= 0; j = j - 1) begin
        if (s_req_valid[j] && s_req_handle[j*AW+:AW] == s_req_handle[i*AW+:AW]) begin
          dup[i] = 1'b1;
          lead_of[i*4+:4] = j[3:0];
        end
      end
    end
    for (i = 0; i < NR; i = i + 1) begin
      miss_lead[i] = s_req_valid[i] && !hit[i] && !dup[i];
      rank[i*4+:4] = 4'd0;
      for (j = 0; j < i; j = j + 1) begin
        rank[i*4+:4] = rank[i*4+:4] + {3'd0, miss_lead[j]};
      end
    end
    for (e = 0; e < E; e = e + 1) begin
      pinned[e] = ent_valid_reg[e] && (!ent_ready_reg[e] || ent_hint_time_reg[e] != 4'd0 || s_pin[e]);
    end
  end

  // =========================================================================
  // Victims
  // =========================================================================
  // One candidate per group of eight entries is chosen a cycle ahead and
  // checked again here against the pins and hits of this cycle. Clean
  // candidates are used first, and a dirty one only while the write-back
  // buffer has a place for it.
  reg     [   NA-1:0] cand_valid_reg;
  reg     [NA*EW-1:0] cand_entry_reg;
  reg     [   NA-1:0] cand_ok;
  reg     [   NA-1:0] cand_dirty;
  reg     [    WBW:0] wb_free;
  reg     [   NA-1:0] slot_valid;
  reg     [NA*EW-1:0] slot_entry;
  reg     [   NA-1:0] slot_dirty;
  reg     [      2:0] clean_count;
  reg     [      2:0] dirty_before;
  reg     [      2:0] position;
  integer             k;

  always @* begin
    wb_free = WB_SIZE;
    for (w = 0; w < WB; w = w + 1) begin
      wb_free = wb_free - {{WBW{1'b0}}, wb_valid_reg[w]};
    end
    clean_count = 3'd0;
    for (k = 0; k < NA; k = k + 1) begin
      cand_ok[k] = cand_valid_reg[k] && !pinned[cand_entry_reg[k*EW+:EW]] && !hit_now[cand_entry_reg[k*EW+:EW]];
      cand_dirty[k] = ent_valid_reg[cand_entry_reg[k*EW+:EW]] && ent_dirty_reg[cand_entry_reg[k*EW+:EW]];
      clean_count = clean_count + {2'd0, cand_ok[k] && !cand_dirty[k]};
    end
    slot_valid   = {NA{1'b0}};
    slot_entry   = {NA * EW{1'b0}};
    slot_dirty   = {NA{1'b0}};
    position     = 3'd0;
    dirty_before = 3'd0;
    for (k = 0; k < NA; k = k + 1) begin
      if (cand_ok[k] && !cand_dirty[k]) begin
        slot_valid[position[1:0]] = 1'b1;
        slot_entry[position[1:0]*EW+:EW] = cand_entry_reg[k*EW+:EW];
        position = position + 3'd1;
      end
    end
    for (k = 0; k < NA; k = k + 1) begin
      if (cand_ok[k] && cand_dirty[k] && {1'b0, dirty_before} < wb_free) begin
        slot_valid[position[1:0]] = 1'b1;
        slot_entry[position[1:0]*EW+:EW] = cand_entry_reg[k*EW+:EW];
        slot_dirty[position[1:0]] = 1'b1;
        position = position + 3'd1;
        dirty_before = dirty_before + 3'd1;
      end
    end
  end

  // Lookups that miss, by rank
  reg [    NA-1:0] rank_valid;
  reg [ NA*AW-1:0] rank_handle;
  reg [    NA-1:0] rank_wb_hit;
  reg [NA*WBW-1:0] rank_wb_slot;
  reg [    NA-1:0] rank_served;

  always @* begin
    rank_valid   = {NA{1'b0}};
    rank_handle  = {NA * AW{1'b0}};
    rank_wb_hit  = {NA{1'b0}};
    rank_wb_slot = {NA * WBW{1'b0}};
    for (i = 0; i < NR; i = i + 1) begin
      for (k = 0; k < NA; k = k + 1) begin
        if (miss_lead[i] && rank[i*4+:4] == k[3:0]) begin
          rank_valid[k] = 1'b1;
          rank_handle[k*AW+:AW] = s_req_handle[i*AW+:AW];
          rank_wb_hit[k] = wb_hit[i];
          rank_wb_slot[k*WBW+:WBW] = wb_slot[i*WBW+:WBW];
        end
      end
    end
    rank_served = rank_valid & slot_valid;
  end

  // =========================================================================
  // Read issue
  // =========================================================================
  // Every read is queued and issues from the head of the queue, at the
  // earliest in the cycle after its lookup. Issuing in the lookup cycle put
  // the whole lookup in front of the memory's address pins.
  wire [NA-1:0] rank_read = rank_served & ~rank_wb_hit;
  wire [QW-1:0] head_index = rdq_head_reg[QW-1:0];
  wire          issue = !rdq_empty;
  wire [EW-1:0] issue_entry = rdq_entry_reg[head_index];
  wire [AW-1:0] issue_handle = rdq_handle_reg[head_index];

  assign m_issue_valid = issue;
  assign m_issue_entry = issue_entry;

  // =========================================================================
  // Lookup results
  // =========================================================================
  reg [E-1:0] issued_now;
  reg [16-1:0] own_found;
  reg [16*EW-1:0] own_entry;
  reg [16-1:0] own_issued;

  always @* begin
    for (e = 0; e < E; e = e + 1) begin
      issued_now[e] = ent_ready_reg[e] || ent_issued_reg[e] || (issue && issue_entry == e[EW-1:0]);
    end
    own_found  = {16{1'b0}};
    own_entry  = {16 * EW{1'b0}};
    own_issued = {16{1'b0}};
    for (i = 0; i < NR; i = i + 1) begin
      own_found[i]        = hit[i];
      own_entry[i*EW+:EW] = hit_entry[i*EW+:EW];
      own_issued[i]       = hit[i] && issued_now[hit_entry[i*EW+:EW]];
      for (k = 0; k < NA; k = k + 1) begin
        if (miss_lead[i] && rank[i*4+:4] == k[3:0] && rank_served[k]) begin
          own_found[i]        = 1'b1;
          own_entry[i*EW+:EW] = slot_entry[k*EW+:EW];
          own_issued[i]       = rank_wb_hit[k];
        end
      end
    end
    for (i = 0; i < NR; i = i + 1) begin
      m_req_found[i]        = own_found[lead_of[i*4+:4]];
      m_req_entry[i*EW+:EW] = own_entry[lead_of[i*4+:4]*EW+:EW];
      m_req_issued[i]       = own_issued[lead_of[i*4+:4]];
    end
  end

  // =========================================================================
  // Write-back buffer
  // =========================================================================
  reg [NA-1:0] push_valid;
  reg [NA*WBW-1:0] push_slot;
  reg [WB-1:0] taken;
  reg [WB-1:0] claimed;
  reg drain;
  reg [WBW-1:0] drain_slot;

  always @* begin
    claimed    = wb_valid_reg;
    push_valid = {NA{1'b0}};
    push_slot  = {NA * WBW{1'b0}};
    for (k = 0; k < NA; k = k + 1) begin
      if (rank_valid[k] && slot_valid[k] && slot_dirty[k]) begin
        for (w = WB - 1; w >= 0; w = w - 1) begin
          if (!claimed[w]) begin
            push_slot[k*WBW+:WBW] = w[WBW-1:0];
          end
        end
        push_valid[k] = !(&claimed);
        claimed[push_slot[k*WBW+:WBW]] = 1'b1;
      end
    end
    taken = {WB{1'b0}};
    for (k = 0; k < NA; k = k + 1) begin
      if (rank_served[k] && rank_wb_hit[k]) begin
        taken[rank_wb_slot[k*WBW+:WBW]] = 1'b1;
      end
    end
    drain      = 1'b0;
    drain_slot = {WBW{1'b0}};
    for (w = WB - 1; w >= 0; w = w - 1) begin
      if (wb_valid_reg[w]) begin
        drain      = !issue && !m_walk;
        drain_slot = w[WBW-1:0];
      end
    end
  end

  // =========================================================================
  // State memory
  // =========================================================================
  reg [AW-1:0] walk_addr_reg;
  wire mem_en = issue || drain || m_walk;
  wire mem_we = !issue;
  wire [ AW-1:0] mem_addr = issue ? issue_handle : (m_walk ? walk_addr_reg : wb_handle_reg[drain_slot]);
  wire [STW-1:0] mem_wdata = m_walk ? CLEARED_ROW : wb_row_reg[drain_slot];
  wire [STW-1:0] mem_rdata;

  isl_ram_sp #(
      .DEPTH (`ISL_FRER_STREAMS),
      .WIDTH (STW),
      .ADDR_W(AW)
  ) u_state_ram (
      .clk  (clk),
      .en   (mem_en),
      .we   (mem_we),
      .addr (mem_addr),
      .wdata(mem_wdata),
      .rdata(mem_rdata)
  );

  reg          rd_valid_reg;
  reg [EW-1:0] rd_entry_reg;
  reg [AW-1:0] rd_handle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= issue;
    end
    rd_entry_reg  <= issue_entry;
    rd_handle_reg <= issue_handle;
  end

  // =========================================================================
  // Walk
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      m_walk    <= 1'b1;
      walk_addr_reg <= {AW{1'b0}};
    end else if (m_walk) begin
      walk_addr_reg <= walk_addr_reg + {{(AW - 1) {1'b0}}, 1'b1};
      if (&walk_addr_reg) begin
        m_walk <= 1'b0;
      end
    end
  end

  // =========================================================================
  // Read queue
  // =========================================================================
  reg [   QW:0] push_count;
  reg [NA*QW-1:0] push_at;
  reg [   NA-1:0] push_read;

  always @* begin
    push_count = {(QW + 1) {1'b0}};
    push_at    = {NA * QW{1'b0}};
    push_read  = rank_read;
    for (k = 0; k < NA; k = k + 1) begin
      push_at[k*QW+:QW] = rdq_tail_reg[QW-1:0] + push_count[QW-1:0];
      push_count = push_count + {{QW{1'b0}}, push_read[k]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdq_head_reg <= {(QW + 1) {1'b0}};
      rdq_tail_reg <= {(QW + 1) {1'b0}};
    end else begin
      rdq_tail_reg <= rdq_tail_reg + push_count;
      if (issue) begin
        rdq_head_reg <= rdq_head_reg + {{QW{1'b0}}, 1'b1};
      end
    end
    for (k = 0; k < NA; k = k + 1) begin
      if (push_read[k]) begin
        rdq_entry_reg[push_at[k*QW+:QW]]  <= slot_entry[k*EW+:EW];
        rdq_handle_reg[push_at[k*QW+:QW]] <= rank_handle[k*AW+:AW];
      end
    end
  end

  // =========================================================================
  // Buffer update
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= {WB{1'b0}};
    end else begin
      for (w = 0; w < WB; w = w + 1) begin
        if (taken[w] || (drain && drain_slot == w[WBW-1:0])) begin
          wb_valid_reg[w] <= 1'b0;
        end
      end
      for (k = 0; k < NA; k = k + 1) begin
        if (push_valid[k]) begin
          wb_valid_reg[push_slot[k*WBW+:WBW]] <= 1'b1;
        end
      end
    end
    for (k = 0; k < NA; k = k + 1) begin
      if (push_valid[k]) begin
        wb_handle_reg[push_slot[k*WBW+:WBW]] <= ent_handle_reg[slot_entry[k*EW+:EW]];
        wb_row_reg[push_slot[k*WBW+:WBW]]    <= ent_rows_reg[slot_entry[k*EW+:EW]*STW+:STW];
        wb_tmo_zero_reg[push_slot[k*WBW+:WBW]] <= ent_tmo_zero_reg[slot_entry[k*EW+:EW]];
      end
    end
  end

  // =========================================================================
  // Table update
  // =========================================================================
  reg [E-1:0] alloc_now;
  reg [E-1:0] used_next;

  always @* begin
    alloc_now = {E{1'b0}};
    for (k = 0; k < NA; k = k + 1) begin
      if (rank_served[k]) begin
        alloc_now[slot_entry[k*EW+:EW]] = 1'b1;
      end
    end
    used_next = ent_used_reg | hit_now | alloc_now;
    if (&(used_next | ~ent_valid_reg)) begin
      used_next = hit_now | alloc_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ent_valid_reg  <= {E{1'b0}};
      ent_ready_reg  <= {E{1'b0}};
      ent_issued_reg <= {E{1'b0}};
      ent_dirty_reg  <= {E{1'b0}};
      ent_used_reg   <= {E{1'b0}};
      for (e = 0; e < E; e = e + 1) begin
        ent_hint_time_reg[e] <= 4'd0;
      end
    end else begin
      ent_used_reg <= used_next;
      for (e = 0; e < E; e = e + 1) begin
        if (ent_hint_time_reg[e] != 4'd0) begin
          ent_hint_time_reg[e] <= ent_hint_time_reg[e] - 4'd1;
        end
      end
      if (issue) begin
        ent_issued_reg[issue_entry] <= 1'b1;
      end
      if (rd_valid_reg && ent_valid_reg[rd_entry_reg] && !ent_ready_reg[rd_entry_reg] &&
          ent_handle_reg[rd_entry_reg] == rd_handle_reg) begin
        ent_ready_reg[rd_entry_reg] <= 1'b1;
      end
      for (k = 0; k < 6; k = k + 1) begin
        if (s_wr_valid[k]) begin
          ent_dirty_reg[s_wr_entry[k*EW+:EW]] <= 1'b1;
        end
      end
      for (k = 0; k < NA; k = k + 1) begin
        if (rank_served[k]) begin
          ent_valid_reg[slot_entry[k*EW+:EW]]     <= 1'b1;
          ent_ready_reg[slot_entry[k*EW+:EW]]     <= rank_wb_hit[k];
          ent_dirty_reg[slot_entry[k*EW+:EW]]     <= rank_wb_hit[k];
          ent_issued_reg[slot_entry[k*EW+:EW]]    <= 1'b0;
          ent_hint_time_reg[slot_entry[k*EW+:EW]] <= 4'd0;
        end
      end
      for (i = 0; i < NR; i = i + 1) begin
        if (s_req_hint[i] && m_req_found[i]) begin
          ent_hint_time_reg[m_req_entry[i*EW+:EW]] <= HOLD;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rd_valid_reg && ent_valid_reg[rd_entry_reg] && !ent_ready_reg[rd_entry_reg] &&
        ent_handle_reg[rd_entry_reg] == rd_handle_reg) begin
      ent_rows_reg[rd_entry_reg*STW+:STW] <= mem_rdata;
      ent_tmo_zero_reg[rd_entry_reg] <= tmo_zero(mem_rdata[`ISL_FRER_ST_TMO]);
    end
    for (k = 0; k < 6; k = k + 1) begin
      if (s_wr_valid[k]) begin
        ent_rows_reg[s_wr_entry[k*EW+:EW]*STW+:STW] <= s_wr_row[k*STW+:STW];
        ent_tmo_zero_reg[s_wr_entry[k*EW+:EW]] <= tmo_zero(
            s_wr_row[k*STW+`ISL_FRER_ST_TMO_LSB+:`ISL_FRER_TMO_W]
        );
      end
    end
    for (k = 0; k < NA; k = k + 1) begin
      if (rank_served[k]) begin
        ent_handle_reg[slot_entry[k*EW+:EW]] <= rank_handle[k*AW+:AW];
        if (rank_wb_hit[k]) begin
          ent_rows_reg[slot_entry[k*EW+:EW]*STW+:STW] <= wb_row_reg[rank_wb_slot[k*WBW+:WBW]];
          ent_tmo_zero_reg[slot_entry[k*EW+:EW]] <= wb_tmo_zero_reg[rank_wb_slot[k*WBW+:WBW]];
        end
      end
    end
  end

  // =========================================================================
  // Candidates for the next cycle
  // =========================================================================
  // Free entries first, then clean before dirty and not recently used before
  // used, the lowest index on a tie. This cycle's candidates are left out,
  // used or not, and the lookups of this cycle are not looked at, so that the
  // pick starts from flops. The next cycle checks its pins and hits again.
  reg [    E-1:0] offered;
  reg [   NA-1:0] pick_valid;
  reg [NA*EW-1:0] pick_entry;
  reg [      2:0] best_class;
  reg [      2:0] entry_class;

  always @* begin
    offered = {E{1'b0}};
    for (k = 0; k < NA; k = k + 1) begin
      if (cand_valid_reg[k]) begin
        offered[cand_entry_reg[k*EW+:EW]] = 1'b1;
      end
    end
    pick_valid = {NA{1'b0}};
    pick_entry = {NA * EW{1'b0}};
    for (k = 0; k < NA; k = k + 1) begin
      best_class = 3'd7;
      for (e = k * GROUP + GROUP - 1; e >= k * GROUP; e = e - 1) begin
        entry_class = ent_valid_reg[e] ? ({1'b0, ent_dirty_reg[e], ent_used_reg[e]} + 3'd1) : 3'd0;
        if (!(pinned[e] || offered[e]) && entry_class <= best_class) begin
          best_class = entry_class;
          pick_valid[k] = 1'b1;
          pick_entry[k*EW+:EW] = e[EW-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= {NA{1'b0}};
    end else begin
      cand_valid_reg <= pick_valid;
    end
    cand_entry_reg <= pick_entry;
  end

  // =========================================================================
  // Occupancy
  // =========================================================================
  reg [ EW:0] used_count;
  reg [WBW:0] wb_count;

  always @* begin
    used_count = {(EW + 1) {1'b0}};
    for (e = 0; e < E; e = e + 1) begin
      used_count = used_count + {{EW{1'b0}}, ent_valid_reg[e]};
    end
    wb_count = {(WBW + 1) {1'b0}};
    for (w = 0; w < WB; w = w + 1) begin
      wb_count = wb_count + {{WBW{1'b0}}, wb_valid_reg[w]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_used    <= {(EW + 1) {1'b0}};
      m_wb_used <= {(WBW + 1) {1'b0}};
    end else begin
      m_used    <= used_count;
      m_wb_used <= wb_count;
    end
  end

endmodule
