// =============================================================================
// isl_frer_take.v : FRER stage G, rows and timeouts of a batch
// =============================================================================

`include "isl_defs.vh"
`include "isl_frer.vh"

module isl_frer_take (
    input wire clk,
    input wire rst_n,

    // Released slots and their side array codes
    input wire [`ISL_FRER_SLOTS*`ISL_FRER_SIDE_W-1:0] s_code,
    input wire [ `ISL_FRER_SLOTS*`ISL_FRER_RT_AW-1:0] s_entry,

    // Command entering this cycle
    input wire                       s_cmd_valid,
    input wire [              2-1:0] s_cmd_code,
    input wire [   `ISL_FRER_AW-1:0] s_cmd_handle,
    input wire [`ISL_FRER_TMO_W-1:0] s_cmd_arg,
    input wire [`ISL_FRER_RT_AW-1:0] s_cmd_entry,

    // Row table, the rows that are written into it in this cycle, and the
    // streams of the batch in V2
    input wire [`ISL_FRER_RT*`ISL_FRER_ST_W-1:0] s_rows,
    input wire [               `ISL_FRER_RT-1:0] s_tmo_zero,
    input wire [                          6-1:0] s_fw_valid,
    input wire [          6*`ISL_FRER_RT_AW-1:0] s_fw_entry,
    input wire [           6*`ISL_FRER_ST_W-1:0] s_fw_row,
    input wire [                          6-1:0] s_v2_write,
    input wire [          6*`ISL_FRER_RT_AW-1:0] s_v2_entry,

    // Global timeout
    input wire [`ISL_FRER_TMO_W-1:0] global_tmo,

    // Stage V1
    output reg [                 `ISL_FRER_SLOTS-1:0] m_valid,
    output reg [`ISL_FRER_SLOTS*`ISL_FRER_SIDE_W-1:0] m_code,
    output reg [ `ISL_FRER_SLOTS*`ISL_FRER_RT_AW-1:0] m_entry,
    output reg [  `ISL_FRER_SLOTS*`ISL_FRER_ST_W-1:0] m_row,
    output reg [ `ISL_FRER_SLOTS*`ISL_FRER_TMO_W-1:0] m_tmo,
    output reg                                        m_cmd_valid,
    output reg [                               2-1:0] m_cmd_code,
    output reg [                    `ISL_FRER_AW-1:0] m_cmd_handle,
    output reg [                 `ISL_FRER_TMO_W-1:0] m_cmd_arg,
    output reg [                 `ISL_FRER_RT_AW-1:0] m_cmd_entry,
    output reg [                  `ISL_FRER_ST_W-1:0] m_cmd_row,
    output reg [                 `ISL_FRER_TMO_W-1:0] m_cmd_tmo,
    output reg [                 `ISL_FRER_TMO_W-1:0] m_tmo_cmd_ahead,

    // Rows that V1 takes from V2's row register instead, one-hot per slot
    output reg [(`ISL_FRER_SLOTS+1)*6-1:0] m_forward
);

  localparam S = `ISL_FRER_SLOTS;
  localparam CW = `ISL_FRER_SIDE_W;
  localparam EW = `ISL_FRER_RT_AW;
  localparam STW = `ISL_FRER_ST_W;
  localparam TW = `ISL_FRER_TMO_W;

  function [TW-1:0] effective;
    input [TW-1:0] value;
    input [TW-1:0] fallback;
    begin
      effective = (value != {TW{1'b0}}) ? value : fallback;
    end
  endfunction

  // =========================================================================
  // Rows, from V2's row register when it writes the entry in this cycle
  // =========================================================================
  reg [(S+1)*EW-1:0] take_entry;
  reg [(S+1)*STW-1:0] take_row;
  reg [S:0] take_zero;
  reg [(S+1)*TW-1:0] take_tmo;
  reg [STW-1:0] fw_row;
  reg fw_hit;
  reg fw_zero;
  integer j, w;

  always @* begin
    take_entry = {s_cmd_entry, s_entry};
    for (j = 0; j <= S; j = j + 1) begin
      fw_hit  = 1'b0;
      fw_row  = {STW{1'b0}};
      fw_zero = 1'b0;
      for (w = 0; w < 6; w = w + 1) begin
        if (s_fw_valid[w] && s_fw_entry[w*EW+:EW] == take_entry[j*EW+:EW]) begin
          fw_hit  = 1'b1;
          fw_row  = fw_row | s_fw_row[w*STW+:STW];
          fw_zero = fw_zero | (s_fw_row[w*STW+`ISL_FRER_ST_TMO_LSB+:TW] == {TW{1'b0}});
        end
      end
      take_row[j*STW+:STW] = fw_hit ? fw_row : s_rows[take_entry[j*EW+:EW]*STW+:STW];
      take_zero[j] = fw_hit ? fw_zero : s_tmo_zero[take_entry[j*EW+:EW]];
      take_tmo[j*TW+:TW] = take_zero[j] ? global_tmo : take_row[j*STW+`ISL_FRER_ST_TMO_LSB+:TW];
    end
  end

  // The batch in V2 writes its rows one cycle after this batch's G, so V1
  // takes them from V2's row register.
  reg [(S+1)*6-1:0] forward;

  always @* begin
    for (j = 0; j <= S; j = j + 1) begin
      for (w = 0; w < 6; w = w + 1) begin
        forward[j*6+w] = s_v2_write[w] && s_v2_entry[w*EW+:EW] == take_entry[j*EW+:EW];
      end
    end
  end

  // =========================================================================
  // Stage register
  // =========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid     <= {S{1'b0}};
      m_cmd_valid <= 1'b0;
      m_forward   <= {(S + 1) * 6{1'b0}};
    end else begin
      for (j = 0; j < S; j = j + 1) begin
        m_valid[j] <= (s_code[j*CW+:CW] == `ISL_FRER_SIDE_ROW);
      end
      m_cmd_valid <= s_cmd_valid;
      m_forward   <= forward;
    end
    m_code          <= s_code;
    m_entry         <= s_entry;
    m_row           <= take_row[0+:S*STW];
    m_tmo           <= take_tmo[0+:S*TW];
    m_cmd_code      <= s_cmd_code;
    m_cmd_handle    <= s_cmd_handle;
    m_cmd_arg       <= s_cmd_arg;
    m_cmd_entry     <= s_cmd_entry;
    m_cmd_row       <= take_row[S*STW+:STW];
    m_cmd_tmo       <= take_tmo[S*TW+:TW];
    // The command now in V1 is the one ahead of the batch taken here
    m_tmo_cmd_ahead <= effective(m_cmd_valid ? m_cmd_arg : {TW{1'b0}}, global_tmo);
  end

endmodule
