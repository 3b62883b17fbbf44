// =============================================================================
// isl_record_config.v : builder configuration of each START's apply
// =============================================================================

`include "isl_defs.vh"
`include "isl_record_builder.vh"

module isl_record_config (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   cfg_apply,
    input wire [ `ISL_LEN_W-1:0] cfg_snap_len,
    input wire                   cfg_filter_en,
    input wire [`ISL_FILT_W-1:0] cfg_filter_mask,
    input wire [  `ISL_CMPS-1:0] cfg_filter_cmp,

    // Entries as they are taken from the receive FIFO
    input wire [`ISL_RXE_W-1:0] take_entry,

    // START handled by the builder, ISL_ANL_LAT cycles after its take
    input wire item_start,

    // Configuration in effect
    output wire [    `ISL_LEN_W-1:0] snap_use,
    output reg  [`ISL_REC_LEN_W-1:0] need_next,
    output wire [`ISL_BLD_PTR_W-1:0] pre_keep_limit,
    output wire                      filter_en,
    output wire [   `ISL_FILT_W-1:0] filter_mask,
    output wire [     `ISL_CMPS-1:0] filter_cmp
);

  localparam PTR_W = `ISL_BLD_PTR_W;
  localparam LEN_W = `ISL_LEN_W;
  localparam RLEN_W = `ISL_REC_LEN_W;
  localparam CMP_W = `ISL_CMPS;
  localparam FILT_W = `ISL_FILT_W;

  // The bank is registered in the cycle after the take and reaches the builder
  // with the START it belongs to
  localparam LINE = `ISL_ANL_LAT - 1;

  localparam [RLEN_W-1:0] HDR_WORDS = `ISL_BLD_HDR_WORDS;
  localparam [PTR_W-1:0] KEEP_BASE = `ISL_BLD_BUF_WORDS - `ISL_BLD_RESERVE_WORDS;

  integer              b;

  // =========================================================================
  // Applied values, in two banks
  // =========================================================================
  // Each apply fills the bank that the previous one did not, so a START still
  // in the delay line keeps the values of its own apply. Applies are at least
  // the settling time apart, far more than the delay line.
  reg                  bank_reg;
  reg     [ LEN_W-1:0] bank_snap_reg [0:1];
  reg     [RLEN_W-1:0] bank_need_reg [0:1];
  reg     [ PTR_W-1:0] bank_keep_reg [0:1];
  reg                  bank_fen_reg  [0:1];
  reg     [FILT_W-1:0] bank_fmask_reg[0:1];
  reg     [ CMP_W-1:0] bank_fcmp_reg [0:1];
  wire    [ LEN_W-1:0] snap_clamped;
  reg     [ LEN_W-1:0] snap_round    [0:1];

  assign snap_clamped = (cfg_snap_len > `ISL_BLD_SNAP_MAX) ? `ISL_BLD_SNAP_MAX : cfg_snap_len;

  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      snap_round[b] = bank_snap_reg[b] + 14'd7;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || (cfg_apply && bank_reg)) begin
      bank_snap_reg[0]  <= snap_clamped;
      bank_fen_reg[0]   <= cfg_filter_en;
      bank_fmask_reg[0] <= cfg_filter_mask;
      bank_fcmp_reg[0]  <= cfg_filter_cmp;
    end
    if (rst_n && cfg_apply && !bank_reg) begin
      bank_snap_reg[1]  <= snap_clamped;
      bank_fen_reg[1]   <= cfg_filter_en;
      bank_fmask_reg[1] <= cfg_filter_mask;
      bank_fcmp_reg[1]  <= cfg_filter_cmp;
    end
    for (b = 0; b < 2; b = b + 1) begin
      bank_need_reg[b] <= HDR_WORDS + snap_round[b][LEN_W-1:3];
      bank_keep_reg[b] <= KEEP_BASE - {2'd0, bank_need_reg[b]};
    end
  end

  // =========================================================================
  // Bank of each START, carried beside the builder's delay line
  // =========================================================================
  reg            take_bank_reg;
  reg [LINE-1:0] line_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_reg      <= 1'b0;
      take_bank_reg <= 1'b0;
      line_bank_reg <= {LINE{1'b0}};
    end else begin
      if (cfg_apply) begin
        bank_reg <= !bank_reg;
      end
      take_bank_reg <= take_entry[`ISL_RXE_BANK];
      line_bank_reg <= {line_bank_reg[LINE-2:0], take_bank_reg};
    end
  end

  wire              use_bank = line_bank_reg[LINE-1];

  // =========================================================================
  // Values in effect
  // =========================================================================
  reg  [ LEN_W-1:0] snap_reg;
  reg  [RLEN_W-1:0] need_reg;
  reg               filter_en_reg;
  reg  [FILT_W-1:0] filter_mask_reg;
  reg  [ CMP_W-1:0] filter_cmp_reg;

  // Every START loads the values of its own bank
  assign snap_use       = item_start ? bank_snap_reg[use_bank] : snap_reg;
  assign pre_keep_limit = bank_keep_reg[use_bank];
  assign filter_en      = filter_en_reg;
  assign filter_mask    = filter_mask_reg;
  assign filter_cmp     = filter_cmp_reg;

  always @* begin
    need_next = item_start ? bank_need_reg[use_bank] : need_reg;
  end

  // During reset the values present then are in effect
  always @(posedge clk) begin
    if (!rst_n || item_start) begin
      snap_reg        <= bank_snap_reg[use_bank];
      need_reg        <= bank_need_reg[use_bank];
      filter_en_reg   <= bank_fen_reg[use_bank];
      filter_mask_reg <= bank_fmask_reg[use_bank];
      filter_cmp_reg  <= bank_fcmp_reg[use_bank];
    end
  end

  // Rounding bits kept only for their carry, and entry fields for other units
  wire unused_inputs = &{
    1'b0,
    snap_round[0][2:0],
    snap_round[1][2:0],
    take_entry[`ISL_RXE_STALE],
    take_entry[`ISL_RXE_TYPE],
    take_entry[`ISL_RXE_PAYLOAD],
    take_entry[`ISL_RXE_CTRL]
  };

endmodule
