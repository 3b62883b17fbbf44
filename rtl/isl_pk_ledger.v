// =============================================================================
// isl_pk_ledger.v : counts of host buffers not yet done
// =============================================================================

`include "isl_defs.vh"
`include "isl_capture_packer.vh"

module isl_pk_ledger (
    input  wire                         clk,
    input  wire                         rst_n,
    // records placed in the open buffer
    input  wire                         place_valid,
    input  wire                         place_own,
    input  wire [       `ISL_CNT_W-1:0] place_marker_records,
    input  wire [       `ISL_CNT_W-1:0] place_marker_octets,
    input  wire [       `ISL_CNT_W-1:0] place_item_octets,
    input  wire                         close_valid,
    input  wire [        `ISL_NS_W-1:0] close_first,
    // builder marker counts, one report per placed marker
    input  wire                         s_kept_valid,
    input  wire [`ISL_PK_BUF_TAG_W-1:0] s_kept_tag,
    input  wire [       `ISL_CNT_W-1:0] s_kept_records,
    input  wire [       `ISL_CNT_W-1:0] s_kept_octets,
    // DMA
    input  wire                         dma_buf_done,
    input  wire                         error_start,
    // status
    output wire [`ISL_PK_BUF_TAG_W-1:0] open_tag,
    output wire                         full,
    output wire                         lost_any,
    output wire [       `ISL_CNT_W-1:0] lost_records,
    output wire [       `ISL_CNT_W-1:0] lost_octets,
    output wire [       `ISL_CNT_W-1:0] lost_new_records,
    output wire [       `ISL_CNT_W-1:0] lost_new_octets,
    output wire                         lost_closed,
    output wire [        `ISL_NS_W-1:0] lost_first
);

  // =========================================================================
  // Widths
  // =========================================================================
  localparam CW = `ISL_CNT_W;
  localparam NSW = `ISL_NS_W;
  localparam NB = `ISL_PK_OPEN_BUFS;
  localparam AW = `ISL_PK_OPEN_BUFS_AW;

  // =========================================================================
  // Closed buffers
  // =========================================================================
  // Each entry holds what a DMA error would count for its buffer: every
  // record as one record of its octets, and every drop marker as the records
  // and octets it counts. What the packer's own markers count is also kept
  // apart, because those records are in the drop counters already.
  reg  [2*CW-1:0] weight_mem                            [0:NB-1];
  reg  [2*CW-1:0] own_mem                               [0:NB-1];
  reg  [ NSW-1:0] first_mem                             [0:NB-1];
  reg  [    AW:0] wr_reg;
  reg  [    AW:0] rd_reg;
  reg  [    AW:0] rd_next_reg;
  reg             empty_reg;

  // Sums over the closed buffers not yet done, in full and less what the
  // packer's own markers count
  reg  [  CW-1:0] closed_records_reg;
  reg  [  CW-1:0] closed_octets_reg;
  reg  [  CW-1:0] closed_new_records_reg;
  reg  [  CW-1:0] closed_new_octets_reg;

  // copy of the oldest closed entry
  reg  [2*CW-1:0] head_weight_reg;
  reg  [2*CW-1:0] head_own_reg;

  reg  [  CW-1:0] open_records_reg;
  reg  [  CW-1:0] open_octets_reg;
  reg  [  CW-1:0] open_own_records_reg;
  reg  [  CW-1:0] open_own_octets_reg;
  reg  [  CW-1:0] open_new_records_reg;
  reg  [  CW-1:0] open_new_octets_reg;

  wire [  AW-1:0] wr_index = wr_reg[AW-1:0];
  wire [  AW-1:0] rd_index = rd_reg[AW-1:0];
  wire [  AW-1:0] rd_next_index = rd_next_reg[AW-1:0];
  wire [  AW-1:0] kept_index = s_kept_tag[AW-1:0];

  // The empty flag is also kept in a flop of its own, which keeps the
  // pointer compare out of the pop's path to the counts.
  wire            empty = (wr_reg == rd_reg);
  wire            done_pop = dma_buf_done && !empty_reg;

  assign full     = (wr_reg[AW] != rd_reg[AW]) && (wr_reg[AW-1:0] == rd_reg[AW-1:0]);
  assign open_tag = wr_reg;

  // =========================================================================
  // Reports and closes
  // =========================================================================
  // A report for the open buffer can meet its close, and then goes into the
  // entry the close writes. A buffer is reported done only after the copier
  // has passed its close, so no report meets the pop of its own entry.
  wire kept_open = s_kept_valid && (s_kept_tag == wr_reg);
  wire kept_closed = s_kept_valid && !kept_open;
  wire [CW-1:0] kept_open_records = kept_open ? s_kept_records : {CW{1'b0}};
  wire [CW-1:0] kept_open_octets = kept_open ? s_kept_octets : {CW{1'b0}};
  wire [CW-1:0] kept_records = s_kept_valid ? s_kept_records : {CW{1'b0}};
  wire [CW-1:0] kept_octets = s_kept_valid ? s_kept_octets : {CW{1'b0}};
  wire [CW-1:0] kept_closed_records = kept_closed ? s_kept_records : {CW{1'b0}};
  wire [CW-1:0] kept_closed_octets = kept_closed ? s_kept_octets : {CW{1'b0}};
  wire [2*CW-1:0] kept_weight = {
    weight_mem[kept_index][2*CW-1:CW] + s_kept_octets,
    weight_mem[kept_index][CW-1:0] + s_kept_records
  };

  wire [CW-1:0] open_records = open_records_reg + kept_open_records;
  wire [CW-1:0] open_octets = open_octets_reg + kept_open_octets;
  wire [CW-1:0] open_new_records = open_new_records_reg + kept_open_records;
  wire [CW-1:0] open_new_octets = open_new_octets_reg + kept_open_octets;
  wire [2*CW-1:0] close_weight = {open_octets, open_records};
  wire [2*CW-1:0] close_own = {open_own_octets_reg, open_own_records_reg};

  // Both outcomes of a place are summed ahead of the planner's choice, which
  // arrives late in the cycle.
  wire [CW-1:0] open_marker_records = open_records + place_marker_records;
  wire [CW-1:0] open_marker_octets = open_octets + place_marker_octets;
  wire [CW-1:0] open_item_records = open_records + {{(CW - 1) {1'b0}}, 1'b1};
  wire [CW-1:0] open_item_octets = open_octets + place_item_octets;
  wire [CW-1:0] open_own_marker_records = open_own_records_reg + place_marker_records;
  wire [CW-1:0] open_own_marker_octets = open_own_octets_reg + place_marker_octets;
  wire [CW-1:0] open_new_item_records = open_new_records + {{(CW - 1) {1'b0}}, 1'b1};
  wire [CW-1:0] open_new_item_octets = open_new_octets + place_item_octets;

  // =========================================================================
  // Head entry
  // =========================================================================
  // The oldest entry is kept in flops, which takes the 64-way read out of the
  // pop's path to the error counts. The copy follows every write of the
  // entry that is the head in the next cycle, and holds no meaning while the
  // ledger is empty, because the close that ends that state writes the head.
  wire [AW-1:0] head_index_next = done_pop ? rd_next_index : rd_index;
  wire head_closed = close_valid && (wr_index == head_index_next);
  wire head_reported = kept_closed && (kept_index == head_index_next);

  reg [2*CW-1:0] head_weight_next;
  reg [2*CW-1:0] head_own_next;

  always @(*) begin
    if (head_reported) begin
      head_weight_next = kept_weight;
    end else if (head_closed) begin
      head_weight_next = close_weight;
    end else if (done_pop) begin
      head_weight_next = weight_mem[rd_next_index];
    end else begin
      head_weight_next = head_weight_reg;
    end

    if (head_closed) begin
      head_own_next = close_own;
    end else if (done_pop) begin
      head_own_next = own_mem[rd_next_index];
    end else begin
      head_own_next = head_own_reg;
    end
  end

  // =========================================================================
  // Counts of an error
  // =========================================================================
  // An error loses the sums less the buffer done in the same cycle. A report
  // must not arrive with the error, and is not counted here.
  wire [CW-1:0] pop_records = done_pop ? head_weight_reg[CW-1:0] : {CW{1'b0}};
  wire [CW-1:0] pop_octets = done_pop ? head_weight_reg[2*CW-1:CW] : {CW{1'b0}};
  wire [CW-1:0] pop_own_records = done_pop ? head_own_reg[CW-1:0] : {CW{1'b0}};
  wire [CW-1:0] pop_own_octets = done_pop ? head_own_reg[2*CW-1:CW] : {CW{1'b0}};

  wire [CW-1:0] closed_records = closed_records_reg - pop_records;
  wire [CW-1:0] closed_octets = closed_octets_reg - pop_octets;
  wire [CW-1:0] closed_new_records = closed_new_records_reg - pop_records + pop_own_records;
  wire [CW-1:0] closed_new_octets = closed_new_octets_reg - pop_octets + pop_own_octets;

  // closed sums with and without a close, chosen late
  wire [CW-1:0] closed_kept_records = closed_records + kept_closed_records;
  wire [CW-1:0] closed_kept_octets = closed_octets + kept_closed_octets;
  wire [CW-1:0] closed_kept_new_records = closed_new_records + kept_closed_records;
  wire [CW-1:0] closed_kept_new_octets = closed_new_octets + kept_closed_octets;
  wire [CW-1:0] closed_all_records = lost_records + kept_records;
  wire [CW-1:0] closed_all_octets = lost_octets + kept_octets;
  wire [CW-1:0] closed_all_new_records = lost_new_records + kept_records;
  wire [CW-1:0] closed_all_new_octets = lost_new_octets + kept_octets;

  assign lost_records     = closed_records + open_records_reg;
  assign lost_octets      = closed_octets + open_octets_reg;
  // Both terms are sums of whole counts, so the total is zero only when
  // both are.
  assign lost_any         = (closed_records_reg != pop_records) || (open_records_reg != {CW{1'b0}});
  assign lost_new_records = closed_new_records + open_new_records_reg;
  assign lost_new_octets  = closed_new_octets + open_new_octets_reg;
  assign lost_closed      = !empty && !(done_pop && (wr_reg == rd_next_reg));
  assign lost_first       = done_pop ? first_mem[rd_next_index] : first_mem[rd_index];

  // =========================================================================
  // Table update
  // =========================================================================
  always @(posedge clk) begin
    if (close_valid) begin
      weight_mem[wr_index] <= close_weight;
      own_mem[wr_index]    <= close_own;
      first_mem[wr_index]  <= close_first;
    end
    if (kept_closed) begin
      weight_mem[kept_index] <= kept_weight;
    end
  end

  always @(posedge clk) begin
    head_weight_reg <= head_weight_next;
    head_own_reg    <= head_own_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg      <= {(AW + 1) {1'b0}};
      rd_reg      <= {(AW + 1) {1'b0}};
      rd_next_reg <= {{AW{1'b0}}, 1'b1};
      empty_reg   <= 1'b1;
    end else if (error_start) begin
      rd_reg      <= wr_reg;
      rd_next_reg <= wr_reg + 1'b1;
      empty_reg   <= 1'b1;
    end else begin
      if (close_valid) begin
        wr_reg <= wr_reg + 1'b1;
      end
      if (done_pop) begin
        rd_reg      <= rd_next_reg;
        rd_next_reg <= rd_next_reg + 1'b1;
      end
      if (close_valid) begin
        empty_reg <= 1'b0;
      end else if (done_pop) begin
        empty_reg <= (wr_reg == rd_next_reg);
      end
    end
  end

  // =========================================================================
  // Sums
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n || error_start) begin
      closed_records_reg     <= {CW{1'b0}};
      closed_octets_reg      <= {CW{1'b0}};
      closed_new_records_reg <= {CW{1'b0}};
      closed_new_octets_reg  <= {CW{1'b0}};
      open_records_reg       <= {CW{1'b0}};
      open_octets_reg        <= {CW{1'b0}};
      open_own_records_reg   <= {CW{1'b0}};
      open_own_octets_reg    <= {CW{1'b0}};
      open_new_records_reg   <= {CW{1'b0}};
      open_new_octets_reg    <= {CW{1'b0}};
    end else begin
      if (close_valid) begin
        closed_records_reg     <= closed_all_records;
        closed_octets_reg      <= closed_all_octets;
        closed_new_records_reg <= closed_all_new_records;
        closed_new_octets_reg  <= closed_all_new_octets;
      end else begin
        closed_records_reg     <= closed_kept_records;
        closed_octets_reg      <= closed_kept_octets;
        closed_new_records_reg <= closed_kept_new_records;
        closed_new_octets_reg  <= closed_kept_new_octets;
      end

      // open buffer
      if (close_valid) begin
        open_records_reg     <= {CW{1'b0}};
        open_octets_reg      <= {CW{1'b0}};
        open_own_records_reg <= {CW{1'b0}};
        open_own_octets_reg  <= {CW{1'b0}};
        open_new_records_reg <= {CW{1'b0}};
        open_new_octets_reg  <= {CW{1'b0}};
      end else if (place_valid && place_own) begin
        open_records_reg     <= open_marker_records;
        open_octets_reg      <= open_marker_octets;
        open_own_records_reg <= open_own_marker_records;
        open_own_octets_reg  <= open_own_marker_octets;
        open_new_records_reg <= open_new_records;
        open_new_octets_reg  <= open_new_octets;
      end else if (place_valid) begin
        open_records_reg     <= open_item_records;
        open_octets_reg      <= open_item_octets;
        open_new_records_reg <= open_new_item_records;
        open_new_octets_reg  <= open_new_item_octets;
      end else begin
        open_records_reg     <= open_records;
        open_octets_reg      <= open_octets;
        open_new_records_reg <= open_new_records;
        open_new_octets_reg  <= open_new_octets;
      end
    end
  end

endmodule
