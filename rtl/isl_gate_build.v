// =============================================================================
// isl_gate_build.v : start phases and close table of the admin list
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module isl_gate_build (
    input wire clk,
    input wire rst_n,

    input  wire                     start,
    input  wire                     abort,
    input  wire [`ISL_GM_LEN_W-1:0] len,
    input  wire [             31:0] cycle,
    output wire                     done,
    output wire                     err,
    output wire [              7:0] gates0,

    // Admin list; the pass has priority on the admin bank
    output wire                     list_en,
    output wire                     list_we,
    output wire [`ISL_GM_IDX_W-1:0] list_addr,
    output wire [`ISL_GM_ROW_W-1:0] list_wdata,
    input  wire [`ISL_GM_ROW_W-1:0] list_rdata,

    // Admin close table
    output wire                     ct_en,
    output wire [`ISL_GM_IDX_W-1:0] ct_addr,
    output wire [ `ISL_GM_CT_W-1:0] ct_wdata
);

  localparam IW = `ISL_GM_IDX_W;
  localparam LW = `ISL_GM_LEN_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FWD_READ = 3'd1;
  localparam [2:0] ST_FWD_DATA = 3'd2;
  localparam [2:0] ST_FWD_LAST = 3'd3;
  localparam [2:0] ST_BACK_READ = 3'd4;
  localparam [2:0] ST_BACK_RUN = 3'd5;
  localparam [2:0] ST_BACK_DRAIN = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;

  reg     [   2:0] state_reg;
  reg     [LW-1:0] len_reg;
  reg     [  31:0] cycle_reg;
  reg     [IW-1:0] idx_reg;
  reg     [  33:0] sum_reg;
  reg     [  33:0] prev_start_reg;
  reg     [  33:0] prev_floor_reg;
  reg              prev_eff_reg;
  reg     [   7:0] first_valid_reg;
  reg     [  32:0] first_close_reg [0:7];
  reg     [   7:0] next_inf_reg;
  reg     [  32:0] next_close_reg  [0:7];
  reg              err_reg;
  reg     [   7:0] gates0_reg;
  reg              done_reg;
  reg              back_valid_reg;
  reg     [IW-1:0] back_idx_reg;
  reg     [  31:0] ivl_reg;
  reg              row_valid_reg;
  reg     [IW-1:0] row_idx_reg;
  reg     [  31:0] row_start_reg;
  reg     [   7:0] row_open_reg;
  reg     [   7:0] row_close_reg;
  reg              ct_valid_reg;
  reg     [IW-1:0] ct_idx_reg;
  reg     [ 127:0] ct_low_reg;
  reg     [   7:0] ct_borrow_reg;
  reg     [ 127:0] ct_keep_reg;
  reg     [ 127:0] ct_less_reg;
  reg     [   7:0] ct_open_reg;
  reg     [   7:0] ct_never_reg;

  wire    [  31:0] row_ivl;
  wire    [   7:0] row_gates;
  wire    [  31:0] row_start;
  wire    [  31:0] sum_sat;
  wire    [  33:0] sum_next;
  wire             sum_short;
  wire             cycle_short;
  wire             row_eff;
  wire             back_eff;
  wire             list_empty;
  integer          c;

  assign row_ivl    = list_rdata[`ISL_GM_ROW_IVL];
  assign row_gates  = list_rdata[`ISL_GM_ROW_GATES];
  assign row_start  = list_rdata[`ISL_GM_ROW_START];
  assign sum_sat    = (sum_reg[33:32] != 2'b00) ? 32'hFFFFFFFF : sum_reg[31:0];
  assign sum_next   = sum_reg + {2'b00, ivl_reg};
  assign row_eff    = (sum_reg < {2'b00, cycle_reg});
  assign sum_short   = (sum_reg < prev_floor_reg);
  assign cycle_short = ({2'b00, cycle_reg} < prev_floor_reg);
  assign back_eff    = (row_start < cycle_reg);
  assign list_empty  = (len_reg == {LW{1'b0}});

  // =========================================================================
  // Forward pass: start phases, first close per class, interval rules
  // =========================================================================
  // Backward pass: the close table, one row per cycle
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      done_reg       <= 1'b0;
      back_valid_reg <= 1'b0;
    end else begin
      done_reg       <= 1'b0;
      back_valid_reg <= 1'b0;
      if (abort) begin
        state_reg <= ST_IDLE;
      end else begin
        case (state_reg)
          ST_IDLE: begin
            if (start) begin
              len_reg         <= len;
              cycle_reg       <= cycle;
              idx_reg         <= {IW{1'b0}};
              sum_reg         <= 34'd0;
              ivl_reg         <= 32'd0;
              prev_eff_reg    <= 1'b0;
              first_valid_reg <= 8'd0;
              err_reg         <= 1'b0;
              state_reg       <= ST_FWD_READ;
            end
          end

          // The interval of the entry before is added here, one cycle after
          // its read, to keep the RAM output off the adder
          ST_FWD_READ: begin
            sum_reg   <= sum_next;
            state_reg <= ST_FWD_DATA;
          end

          ST_FWD_DATA: begin
            if (idx_reg == {IW{1'b0}}) begin
              gates0_reg <= row_gates;
            end
            for (c = 0; c < 8; c = c + 1) begin
              if (row_eff && !row_gates[c] && !first_valid_reg[c]) begin
                first_valid_reg[c] <= 1'b1;
                first_close_reg[c] <= {1'b0, sum_reg[31:0]};
              end
            end
            if (prev_eff_reg && (row_eff ? sum_short : cycle_short)) begin
              err_reg <= 1'b1;
            end
            prev_eff_reg   <= row_eff;
            prev_start_reg <= sum_reg;
            prev_floor_reg <= sum_reg + {2'b00, `ISL_GM_MIN_IVL};
            ivl_reg        <= row_ivl;
            if ({1'b0, idx_reg} == len_reg - 1'b1) begin
              state_reg <= ST_FWD_LAST;
            end else begin
              idx_reg   <= idx_reg + 1'b1;
              state_reg <= ST_FWD_READ;
            end
          end

          // The last entry is held or cut at the cycle end
          ST_FWD_LAST: begin
            if (prev_eff_reg && cycle_short) begin
              err_reg <= 1'b1;
            end
            for (c = 0; c < 8; c = c + 1) begin
              next_inf_reg[c] <= !first_valid_reg[c];
              next_close_reg[c][16:0] <= {1'b0, cycle_reg[15:0]} + {1'b0, first_close_reg[c][15:0]};
            end
            state_reg <= ST_BACK_READ;
          end

          // The first close of the next cycle is added in two halves, and the
          // upper half is ready before the first row reaches the distances
          ST_BACK_READ: begin
            for (c = 0; c < 8; c = c + 1) begin
              next_close_reg[c][32:16] <= {1'b0, cycle_reg[31:16]} + first_close_reg[c][32:16] +
                                          {16'd0, next_close_reg[c][16]};
            end
            back_valid_reg <= 1'b1;
            back_idx_reg   <= idx_reg;
            state_reg      <= ST_BACK_RUN;
            if (idx_reg != {IW{1'b0}}) begin
              idx_reg <= idx_reg - 1'b1;
            end
          end

          ST_BACK_RUN: begin
            if (back_idx_reg == {IW{1'b0}}) begin
              state_reg <= ST_BACK_DRAIN;
            end else begin
              back_valid_reg <= 1'b1;
              back_idx_reg   <= idx_reg;
              if (idx_reg != {IW{1'b0}}) begin
                idx_reg <= idx_reg - 1'b1;
              end
            end
          end

          ST_BACK_DRAIN: begin
            state_reg <= ST_DONE;
          end

          ST_DONE: begin
            done_reg  <= 1'b1;
            state_reg <= ST_IDLE;
          end

          default: begin
            state_reg <= ST_IDLE;
          end
        endcase

        // Nearest close so far, from the rows behind the one being written
        if (row_valid_reg) begin
          for (c = 0; c < 8; c = c + 1) begin
            if (row_close_reg[c]) begin
              next_inf_reg[c]   <= 1'b0;
              next_close_reg[c] <= {1'b0, row_start_reg};
            end
          end
        end
      end
    end
  end

  // Backward pass pipeline: row register, distances, table write. The
  // distance is split at bit 16 with the upper half formed for both borrows,
  // and all parts are registered before the select, the clear and the
  // never code, so that no borrow reaches a 32-bit fanout. A distance of all
  // ones is never already.
  reg [            16:0] ct_low [0:7];
  reg [            16:0] ct_keep[0:7];
  reg [            16:0] ct_less[0:7];
  reg [            31:0] ct_diff[0:7];
  reg [`ISL_GM_CT_W-1:0] ct_row;

  always @* begin
    for (c = 0; c < 8; c = c + 1) begin
      ct_low[c]  = {1'b0, next_close_reg[c][15:0]} - {1'b0, row_start_reg[15:0]};
      ct_keep[c] = next_close_reg[c][32:16] - {1'b0, row_start_reg[31:16]};
      ct_less[c] = next_close_reg[c][32:16] + ~{1'b0, row_start_reg[31:16]};
    end
  end

  always @* begin
    for (c = 0; c < 8; c = c + 1) begin
      ct_diff[c] = {
        ct_borrow_reg[c] ? ct_less_reg[c*16+:16] : ct_keep_reg[c*16+:16], ct_low_reg[c*16+:16]
      };
      ct_row[c*32+:32] = {32{ct_open_reg[c]}} & (ct_diff[c] | {32{ct_never_reg[c]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_valid_reg <= 1'b0;
      ct_valid_reg  <= 1'b0;
    end else begin
      row_valid_reg <= (state_reg == ST_BACK_RUN) && back_valid_reg && !abort;
      ct_valid_reg  <= row_valid_reg && !abort;
    end
  end

  always @(posedge clk) begin
    row_idx_reg   <= back_idx_reg;
    row_start_reg <= row_start;
    for (c = 0; c < 8; c = c + 1) begin
      row_open_reg[c]  <= back_eff && row_gates[c];
      row_close_reg[c] <= back_eff && !row_gates[c];
    end

    ct_idx_reg <= row_idx_reg;
    for (c = 0; c < 8; c = c + 1) begin
      ct_low_reg[c*16+:16]  <= ct_low[c][15:0];
      ct_borrow_reg[c]      <= ct_low[c][16];
      ct_keep_reg[c*16+:16] <= ct_keep[c][15:0];
      ct_less_reg[c*16+:16] <= ct_less[c][15:0];
      ct_open_reg[c]        <= row_open_reg[c];
      ct_never_reg[c]       <= next_inf_reg[c] || (ct_low[c][16] ? ct_less[c][16] : ct_keep[c][16]);
    end
  end

  assign list_en    = (state_reg == ST_FWD_READ) || (state_reg == ST_FWD_DATA) ||
                      (state_reg == ST_BACK_READ) ||
                      ((state_reg == ST_BACK_RUN) && (back_idx_reg != {IW{1'b0}}));
  assign list_we = (state_reg == ST_FWD_DATA);
  assign list_addr = idx_reg;
  assign list_wdata = {sum_sat, row_ivl, row_gates};

  assign ct_en = ct_valid_reg && !abort;
  assign ct_addr = ct_idx_reg;
  assign ct_wdata = ct_row;

  assign done = done_reg;
  assign err = err_reg || list_empty;
  assign gates0 = gates0_reg;

  wire unused_bits = ^{prev_start_reg};

endmodule
