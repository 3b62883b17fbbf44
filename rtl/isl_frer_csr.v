// =============================================================================
// isl_frer_csr.v : FRER registers beside the lane
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_csr (
    input wire clk,
    input wire rst_n,

    // Register bus
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output reg                        rb_ack,
    output reg  [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Command register
    output wire                    cmd_accept,
    output wire [           2-1:0] cmd_code,
    output wire [`ISL_FRER_AW-1:0] cmd_handle,
    output wire                    cmd_snap,
    input  wire                    cmd_idle,

    // Command results
    input wire                                       res_done,
    input wire [                   `ISL_FRER_AW-1:0] res_handle,
    input wire [                 `ISL_FRER_ST_W-1:0] res_state,
    input wire                                       res_read,
    input wire [                      `ISL_NS_W-1:0] res_updated,
    input wire [`ISL_FRER_CNT_N*`ISL_FRER_CNT_W-1:0] res_view,

    // Settings
    output reg  [`ISL_FRER_TMO_W-1:0] global_timeout,
    output reg  [`ISL_FRER_TMO_W-1:0] timeout_arg,
    input  wire                       key_valid,
    input  wire [      `ISL_NS_W-1:0] key,

    // Status and counts
    input wire                        init_busy,
    input wire [`ISL_FRER_SLOT_W-1:0] count_events,
    input wire [`ISL_FRER_SLOT_W-1:0] count_frames,
    input wire [`ISL_FRER_SLOT_W-1:0] count_untagged,
    input wire [`ISL_FRER_SLOT_W-1:0] count_bad_check,
    input wire [`ISL_FRER_SLOT_W-1:0] count_skipped,
    input wire [`ISL_FRER_SLOT_W-1:0] count_overflow,
    input wire [               8-1:0] table_occupancy,
    input wire [               8-1:0] request_occupancy,
    input wire [               8-1:0] state_wb_occupancy,
    input wire [               8-1:0] counter_wb_occupancy
);

  localparam DW = `ISL_REG_DATA_W;
  localparam N = `ISL_FRER_CNT_N;
  localparam CW = `ISL_FRER_CNT_W;
  localparam STW = `ISL_FRER_ST_W;
  localparam NW = `ISL_NS_W;
  localparam AW = `ISL_FRER_AW;
  localparam SLW = `ISL_FRER_SLOT_W;

  // =========================================================================
  // Access decode
  // =========================================================================
  // An access executes in the cycle it is first seen and is acknowledged in
  // the next one.
  wire        execute = rb_valid && !rb_ack;
  wire        do_write = execute && rb_write;
  wire [11:0] offset = {rb_addr[11:2], 2'b00};
  wire        unused_addr = &{1'b0, rb_addr[`ISL_REG_ADDR_W-1:12], rb_addr[1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_ack <= 1'b0;
    end else begin
      rb_ack <= execute;
    end
  end

  // =========================================================================
  // Commands
  // =========================================================================
  reg  done_reg;
  reg  refused_reg;

  wire cmd_write = do_write && (offset == `ISL_FRER_REG_CMD);
  wire cmd_known = (rb_wdata[`ISL_FRER_CMD_OP] != 2'd0);
  wire cmd_open = cmd_idle && !init_busy;

  assign cmd_accept = cmd_write && cmd_known && cmd_open;
  assign cmd_code   = rb_wdata[`ISL_FRER_CMD_OP];
  assign cmd_handle = rb_wdata[`ISL_FRER_CMD_STREAM];
  assign cmd_snap   = rb_wdata[`ISL_FRER_CMD_SNAP];

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg    <= 1'b0;
      refused_reg <= 1'b0;
    end else begin
      if (res_done) begin
        done_reg <= 1'b1;
      end
      if (cmd_write && cmd_known) begin
        if (cmd_open) begin
          done_reg    <= 1'b0;
          refused_reg <= 1'b0;
        end else begin
          refused_reg <= 1'b1;
        end
      end
    end
  end

  // Results of the last READ
  reg [  AW-1:0] res_handle_reg;
  reg            res_snap_reg;
  reg [ STW-1:0] res_state_reg;
  reg [  NW-1:0] res_updated_reg;
  reg [N*CW-1:0] res_view_reg;
  reg            cmd_snap_reg;

  always @(posedge clk) begin
    if (cmd_accept) begin
      cmd_snap_reg <= cmd_snap;
    end
    if (res_done && res_read) begin
      res_handle_reg  <= res_handle;
      res_snap_reg    <= cmd_snap_reg;
      res_state_reg   <= res_state;
      res_updated_reg <= res_updated;
      res_view_reg    <= res_view;
    end
  end

  // =========================================================================
  // Settings and snapshot key
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      global_timeout <= `ISL_FRER_TMO_RESET;
      timeout_arg    <= {`ISL_FRER_TMO_W{1'b0}};
    end else begin
      if (do_write && (offset == `ISL_FRER_REG_TMO_GLOBAL)) begin
        global_timeout <= rb_wdata;
      end
      if (do_write && (offset == `ISL_FRER_REG_TMO_ARG)) begin
        timeout_arg <= rb_wdata;
      end
    end
  end

  // =========================================================================
  // Global counts
  // =========================================================================
  reg  [DW-1:0] events_reg;
  reg  [DW-1:0] frames_reg;
  reg  [DW-1:0] untagged_reg;
  reg  [DW-1:0] bad_check_reg;
  reg  [DW-1:0] skipped_reg;
  reg  [DW-1:0] overflow_reg;
  reg  [   7:0] table_peak_reg;
  reg  [   7:0] request_peak_reg;
  reg  [   7:0] state_wb_peak_reg;
  reg  [   7:0] counter_wb_peak_reg;

  wire          peak_clear = do_write && (offset == `ISL_FRER_REG_PEAK);

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg          <= {DW{1'b0}};
      frames_reg          <= {DW{1'b0}};
      untagged_reg        <= {DW{1'b0}};
      bad_check_reg       <= {DW{1'b0}};
      skipped_reg         <= {DW{1'b0}};
      overflow_reg        <= {DW{1'b0}};
      table_peak_reg      <= 8'd0;
      request_peak_reg    <= 8'd0;
      state_wb_peak_reg   <= 8'd0;
      counter_wb_peak_reg <= 8'd0;
    end else begin
      events_reg    <= events_reg + {{(DW - SLW) {1'b0}}, count_events};
      frames_reg    <= frames_reg + {{(DW - SLW) {1'b0}}, count_frames};
      untagged_reg  <= untagged_reg + {{(DW - SLW) {1'b0}}, count_untagged};
      bad_check_reg <= bad_check_reg + {{(DW - SLW) {1'b0}}, count_bad_check};
      skipped_reg   <= skipped_reg + {{(DW - SLW) {1'b0}}, count_skipped};
      overflow_reg  <= overflow_reg + {{(DW - SLW) {1'b0}}, count_overflow};
      if (peak_clear) begin
        table_peak_reg      <= 8'd0;
        request_peak_reg    <= 8'd0;
        state_wb_peak_reg   <= 8'd0;
        counter_wb_peak_reg <= 8'd0;
      end else begin
        if (table_occupancy > table_peak_reg) begin
          table_peak_reg <= table_occupancy;
        end
        if (request_occupancy > request_peak_reg) begin
          request_peak_reg <= request_occupancy;
        end
        if (state_wb_occupancy > state_wb_peak_reg) begin
          state_wb_peak_reg <= state_wb_occupancy;
        end
        if (counter_wb_occupancy > counter_wb_peak_reg) begin
          counter_wb_peak_reg <= counter_wb_occupancy;
        end
      end
    end
  end

  // =========================================================================
  // Read data
  // =========================================================================
  reg [DW-1:0] read_word;
  integer k;

  always @* begin
    read_word = {DW{1'b0}};
    case (offset)
      `ISL_FRER_REG_STATUS: begin
        read_word[`ISL_FRER_ST_BUSY]      = !cmd_idle;
        read_word[`ISL_FRER_ST_DONE]      = done_reg && cmd_idle;
        read_word[`ISL_FRER_ST_REFUSED]   = refused_reg;
        read_word[`ISL_FRER_ST_INIT]      = init_busy;
        read_word[`ISL_FRER_ST_KEY_VALID] = key_valid;
      end
      `ISL_FRER_REG_TMO_ARG: read_word = timeout_arg;
      `ISL_FRER_REG_TMO_GLOBAL: read_word = global_timeout;
      `ISL_FRER_REG_KEY_LO: read_word = key[31:0];
      `ISL_FRER_REG_KEY_HI: read_word = key[63:32];
      `ISL_FRER_REG_RES_STREAM: read_word = {15'd0, res_snap_reg, 4'd0, res_handle_reg};
      `ISL_FRER_REG_RES_SEQ: begin
        read_word[15:0]  = res_state_reg[`ISL_FRER_ST_SEQ];
        read_word[16]    = res_state_reg[`ISL_FRER_ST_TAKE_ANY];
        read_word[31:24] = res_state_reg[`ISL_FRER_ST_FILL];
      end
      `ISL_FRER_REG_RES_TMO: read_word = res_state_reg[`ISL_FRER_ST_TMO];
      `ISL_FRER_REG_EVENTS: read_word = events_reg;
      `ISL_FRER_REG_FRAMES: read_word = frames_reg;
      `ISL_FRER_REG_UNTAGGED: read_word = untagged_reg;
      `ISL_FRER_REG_BAD_CHECK: read_word = bad_check_reg;
      `ISL_FRER_REG_SKIPPED: read_word = skipped_reg;
      `ISL_FRER_REG_OVERFLOW: read_word = overflow_reg;
      `ISL_FRER_REG_PEAK:
      read_word = {counter_wb_peak_reg, state_wb_peak_reg, request_peak_reg, table_peak_reg};
      default: begin
      end
    endcase

    // History, last time, update time and counters
    for (k = 0; k < 4; k = k + 1) begin
      if (offset == (`ISL_FRER_REG_RES_HIST0 + 12'd4 * k[11:0])) begin
        read_word = res_state_reg[`ISL_FRER_ST_HIST_LSB+32*k+:32];
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (offset == (`ISL_FRER_REG_RES_LAST + 12'd4 * k[11:0])) begin
        read_word = res_state_reg[`ISL_FRER_ST_LAST_LSB+32*k+:32];
      end
      if (offset == (`ISL_FRER_REG_RES_UPD + 12'd4 * k[11:0])) begin
        read_word = res_updated_reg[32*k+:32];
      end
    end
    for (k = 0; k < 2 * N; k = k + 1) begin
      if (offset == (`ISL_FRER_REG_RES_CNT0 + 12'd4 * k[11:0])) begin
        read_word = res_view_reg[32*k+:32];
      end
    end
  end

  always @(posedge clk) begin
    if (execute && !rb_write) begin
      rb_rdata <= read_word;
    end
  end

endmodule
