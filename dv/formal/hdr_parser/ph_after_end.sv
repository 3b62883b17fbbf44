// =============================================================================
// ph_after_end.sv : parser result exactly ISL_ANL_LAT after every END
// =============================================================================

`default_nettype none

`include "isl_defs.vh"

module ph_after_end (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  cfg_apply,
    input wire                  rb_valid,
    input wire                  rb_write,
    input wire [          19:0] rb_addr,
    input wire [          31:0] rb_wdata,
    input wire                  s_rx_valid,
    input wire [`ISL_RXE_W-1:0] s_rx_entry,
    input wire                  s_sid_valid,
    input wire                  s_sid_hit,
    input wire [          11:0] s_sid_handle
);

  localparam LAT = `ISL_ANL_LAT;

  // Reset in the first cycle, every input free after it
  reg init_reg = 1'b1;

  always @(posedge clk) init_reg <= 1'b0;

  always @* begin
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  // -------------------------------------------------------------------------
  // Unit under proof
  // -------------------------------------------------------------------------
  wire                   rb_ack;
  wire [           31:0] rb_rdata;
  wire [           15:0] pw_cmp;
  wire [            2:0] pw_oct;
  wire                   pe_valid;
  wire [            2:0] pe_class;
  wire                   pc_valid;
  wire [            2:0] pc_class;
  wire                   ph_valid;
  wire [  `ISL_PH_W-1:0] ph_data;
  wire                   m_sid_valid;
  wire [`ISL_SKEY_W-1:0] m_sid_key;

  isl_hdr_parser dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_apply   (cfg_apply),
      .rb_valid    (rb_valid),
      .rb_write    (rb_write),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_ack      (rb_ack),
      .rb_rdata    (rb_rdata),
      .s_rx_valid  (s_rx_valid),
      .s_rx_entry  (s_rx_entry),
      .pw_cmp      (pw_cmp),
      .pw_oct      (pw_oct),
      .pe_valid    (pe_valid),
      .pe_class    (pe_class),
      .pc_valid    (pc_valid),
      .pc_class    (pc_class),
      .ph_valid    (ph_valid),
      .ph_data     (ph_data),
      .m_sid_valid (m_sid_valid),
      .m_sid_key   (m_sid_key),
      .s_sid_valid (s_sid_valid),
      .s_sid_hit   (s_sid_hit),
      .s_sid_handle(s_sid_handle)
  );

  // -------------------------------------------------------------------------
  // Every END taken, delayed by ISL_ANL_LAT and cleared by the reset
  // -------------------------------------------------------------------------
  wire [   41:0] in_ctrl;
  wire           in_end;
  reg  [LAT-1:0] end_line_reg;

  assign in_ctrl = s_rx_entry[`ISL_RXE_CTRL];
  assign in_end  = s_rx_valid && s_rx_entry[`ISL_RXE_TYPE] == `ISL_RXT_DATA && in_ctrl[`ISL_RXD_LAST];

  always @(posedge clk) begin
    if (!rst_n) begin
      end_line_reg <= {LAT{1'b0}};
    end else begin
      end_line_reg <= {end_line_reg[LAT-2:0], in_end};
    end
  end

  // A result pulse in exactly the cycles that follow an END by ISL_ANL_LAT
  always @* begin
    if (!init_reg) begin
      a_ph_after_end : assert (ph_valid == end_line_reg[LAT-1]);
    end
  end

endmodule
