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
    input  wire [       `ISL_CNT_W-1:0] place_records,
    input  wire [       `ISL_CNT_W-1:0] place_octets,
    input  wire                         place_own,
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
    output wire [       `ISL_CNT_W-1:0] lost_records,
    output wire [       `ISL_CNT_W-1:0] lost_octets,
    output wire [       `ISL_CNT_W-1:0] lost_own_records,
    output wire [       `ISL_CNT_W-1:0] lost_own_octets,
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

  reg  [  CW-1:0] out_records_reg;
  reg  [  CW-1:0] out_octets_reg;
  reg  [  CW-1:0] out_own_records_reg;
  reg  [  CW-1:0] out_own_octets_reg;

  reg  [  CW-1:0] open_records_reg;
  reg  [  CW-1:0] open_octets_reg;
  reg  [  CW-1:0] open_own_records_reg;
  reg  [  CW-1:0] open_own_octets_reg;

  wire [  AW-1:0] rd_index = rd_reg[AW-1:0];
  wire [  AW-1:0] rd_next_index = rd_reg[AW-1:0] + 1'b1;
  wire [  AW-1:0] kept_index = s_kept_tag[AW-1:0];

  wire            empty = (wr_reg == rd_reg);
  wire            done_pop = dma_buf_done && !empty;

  assign full     = (wr_reg[AW] != rd_reg[AW]) && (wr_reg[AW-1:0] == rd_reg[AW-1:0]);
  assign open_tag = wr_reg;

  // =========================================================================
  // Reports and pops
  // =========================================================================
  // A report for the open buffer can meet its close, and then goes into the
  // entry the close writes. A buffer is reported done only after the copier
  // has passed its close, so no report meets the pop of its own entry.
  wire            kept_open = s_kept_valid && (s_kept_tag == wr_reg);
  wire            kept_closed = s_kept_valid && !kept_open;
  wire [  CW-1:0] kept_open_records = kept_open ? s_kept_records : {CW{1'b0}};
  wire [  CW-1:0] kept_open_octets = kept_open ? s_kept_octets : {CW{1'b0}};
  wire [  CW-1:0] kept_closed_records = kept_closed ? s_kept_records : {CW{1'b0}};
  wire [  CW-1:0] kept_closed_octets = kept_closed ? s_kept_octets : {CW{1'b0}};

  wire [  CW-1:0] place_own_records = place_own ? place_records : {CW{1'b0}};
  wire [  CW-1:0] place_own_octets = place_own ? place_octets : {CW{1'b0}};
  wire [  CW-1:0] open_records = open_records_reg + kept_open_records;
  wire [  CW-1:0] open_octets = open_octets_reg + kept_open_octets;

  wire [2*CW-1:0] head_weight = weight_mem[rd_index];
  wire [2*CW-1:0] head_own = own_mem[rd_index];
  wire [  CW-1:0] pop_records = done_pop ? head_weight[CW-1:0] : {CW{1'b0}};
  wire [  CW-1:0] pop_octets = done_pop ? head_weight[2*CW-1:CW] : {CW{1'b0}};
  wire [  CW-1:0] pop_own_records = done_pop ? head_own[CW-1:0] : {CW{1'b0}};
  wire [  CW-1:0] pop_own_octets = done_pop ? head_own[2*CW-1:CW] : {CW{1'b0}};

  wire [  CW-1:0] out_records_now = out_records_reg - pop_records;
  wire [  CW-1:0] out_octets_now = out_octets_reg - pop_octets;
  wire [  CW-1:0] out_own_records_now = out_own_records_reg - pop_own_records;
  wire [  CW-1:0] out_own_octets_now = out_own_octets_reg - pop_own_octets;

  // =========================================================================
  // Table update
  // =========================================================================
  always @(posedge clk) begin
    if (close_valid) begin
      weight_mem[wr_reg[AW-1:0]] <= {open_octets, open_records};
      own_mem[wr_reg[AW-1:0]]    <= {open_own_octets_reg, open_own_records_reg};
      first_mem[wr_reg[AW-1:0]]  <= close_first;
    end
    if (kept_closed) begin
      weight_mem[kept_index] <= {
        weight_mem[kept_index][2*CW-1:CW] + s_kept_octets,
        weight_mem[kept_index][CW-1:0] + s_kept_records
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg <= {(AW + 1) {1'b0}};
      rd_reg <= {(AW + 1) {1'b0}};
    end else if (error_start) begin
      rd_reg <= wr_reg;
    end else begin
      if (close_valid) begin
        wr_reg <= wr_reg + 1'b1;
      end
      if (done_pop) begin
        rd_reg <= rd_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || error_start) begin
      out_records_reg      <= {CW{1'b0}};
      out_octets_reg       <= {CW{1'b0}};
      out_own_records_reg  <= {CW{1'b0}};
      out_own_octets_reg   <= {CW{1'b0}};
      open_records_reg     <= {CW{1'b0}};
      open_octets_reg      <= {CW{1'b0}};
      open_own_records_reg <= {CW{1'b0}};
      open_own_octets_reg  <= {CW{1'b0}};
    end else begin
      // closed buffers
      if (close_valid) begin
        out_records_reg     <= out_records_now + kept_closed_records + open_records;
        out_octets_reg      <= out_octets_now + kept_closed_octets + open_octets;
        out_own_records_reg <= out_own_records_now + open_own_records_reg;
        out_own_octets_reg  <= out_own_octets_now + open_own_octets_reg;
      end else begin
        out_records_reg     <= out_records_now + kept_closed_records;
        out_octets_reg      <= out_octets_now + kept_closed_octets;
        out_own_records_reg <= out_own_records_now;
        out_own_octets_reg  <= out_own_octets_now;
      end

      // open buffer
      if (close_valid) begin
        open_records_reg     <= {CW{1'b0}};
        open_octets_reg      <= {CW{1'b0}};
        open_own_records_reg <= {CW{1'b0}};
        open_own_octets_reg  <= {CW{1'b0}};
      end else if (place_valid) begin
        open_records_reg     <= open_records + place_records;
        open_octets_reg      <= open_octets + place_octets;
        open_own_records_reg <= open_own_records_reg + place_own_records;
        open_own_octets_reg  <= open_own_octets_reg + place_own_octets;
      end else begin
        open_records_reg <= open_records;
        open_octets_reg  <= open_octets;
      end
    end
  end

  // =========================================================================
  // Counts of an error
  // =========================================================================
  assign lost_records     = out_records_now + open_records;
  assign lost_octets      = out_octets_now + open_octets;
  assign lost_own_records = out_own_records_now + open_own_records_reg;
  assign lost_own_octets  = out_own_octets_now + open_own_octets_reg;
  assign lost_closed      = !empty && !(done_pop && (wr_reg == rd_reg + 1'b1));
  assign lost_first       = done_pop ? first_mem[rd_next_index] : first_mem[rd_index];

endmodule
