// =============================================================================
// isl_record_join.v : analysis results aligned to the builder's END
// =============================================================================

`include "isl_defs.vh"
`include "isl_record_builder.vh"

module isl_record_join (
    input wire clk,
    input wire rst_n,

    // Results of one mPacket at their own latencies after its END
    input wire                 ph_valid,
    input wire [`ISL_PH_W-1:0] ph_data,
    input wire                 pg_valid,
    input wire [`ISL_PG_W-1:0] pg_data,
    input wire                 pt_valid,
    input wire [`ISL_PT_W-1:0] pt_data,

    // Fields for the END that the builder handles in this cycle
    output wire [                2:0] word2_bits,
    output wire [               63:0] word3,
    output wire [      `ISL_CMPS-1:0] cmp,
    output wire [`ISL_LEFT_EXP_W-1:0] left_exp,
    output wire [`ISL_LEFT_MAN_W-1:0] left_man
);

  localparam GATE_WAIT = `ISL_ANL_LAT - `ISL_GATE_LAT;
  localparam PT_WAIT = `ISL_ANL_LAT - `ISL_PT_LAT;
  localparam FLAGS_W = 4;
  localparam CODE_W = `ISL_LEFT_EXP_W + `ISL_LEFT_MAN_W;
  localparam GATE_W = FLAGS_W + CODE_W;
  localparam PT_OUT_W = 4;
  localparam UNITS_W = 32 - `ISL_LEFT_UNIT_SHIFT;
  localparam EXP_LOOP_W = `ISL_LEFT_EXP_W + 1;
  localparam [EXP_LOOP_W-1:0] TOP_EXP = 1 << `ISL_LEFT_EXP_W;
  localparam TOP_BIT = TOP_EXP;

  // =========================================================================
  // Time left code
  // =========================================================================
  wire [          31:0] left_ns;
  wire [   UNITS_W-1:0] left_units;
  reg  [    CODE_W-1:0] left_code;
  reg  [EXP_LOOP_W-1:0] exponent;

  assign left_ns = pg_data[`ISL_PG_LEFT];
  assign left_units = left_ns[31:`ISL_LEFT_UNIT_SHIFT];

  // Exponent from the leading one, mantissa from the two bits below it
  always @* begin
    left_code = {{`ISL_LEFT_EXP_W{1'b0}}, left_units[1:0]};
    for (exponent = 1; exponent < TOP_EXP; exponent = exponent + 1'b1) begin
      if (left_units[exponent+1'b1]) begin
        left_code = {exponent[`ISL_LEFT_EXP_W-1:0], left_units[exponent-:2]};
      end
    end
    if (left_units[UNITS_W-1:TOP_BIT+1] != {(UNITS_W - TOP_BIT - 1) {1'b0}}) begin
      left_code = {CODE_W{1'b1}};
    end
  end

  // =========================================================================
  // Gate and tracker results, delayed to the parser result
  // =========================================================================
  wire [GATE_W-1:0] gate_now;
  wire [PT_OUT_W-1:0] pt_now;
  wire [`ISL_PK_W-1:0] kinds;

  assign kinds = pt_data[`ISL_PT_KINDS];

  assign gate_now = pg_valid ? {
    left_code,
    pg_data[`ISL_PG_GUARD],
    pg_data[`ISL_PG_CLOSED],
    pg_data[`ISL_PG_LAST],
    pg_data[`ISL_PG_FIRST]
  } : {GATE_W{1'b0}};

  assign pt_now = pt_valid ? {
    kinds[`ISL_PK_GATE_CLOSE] || kinds[`ISL_PK_GATE_RESUME],
    pt_data[`ISL_PT_FRAME_END],
    kinds[`ISL_PK_SHORT] || kinds[`ISL_PK_SHORT_FINAL],
    kinds[`ISL_PK_START_OPEN] || kinds[`ISL_PK_CONT_NO_OPEN] || kinds[`ISL_PK_CONT_FRAME]
  } : {PT_OUT_W{1'b0}};

  reg     [  GATE_W-1:0] gate_line_reg[0:GATE_WAIT-1];
  reg     [PT_OUT_W-1:0] pt_line_reg  [  0:PT_WAIT-1];
  integer                stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < GATE_WAIT; stage = stage + 1) begin
        gate_line_reg[stage] <= {GATE_W{1'b0}};
      end
      for (stage = 0; stage < PT_WAIT; stage = stage + 1) begin
        pt_line_reg[stage] <= {PT_OUT_W{1'b0}};
      end
    end else begin
      gate_line_reg[0] <= gate_now;
      for (stage = 1; stage < GATE_WAIT; stage = stage + 1) begin
        gate_line_reg[stage] <= gate_line_reg[stage-1];
      end
      pt_line_reg[0] <= pt_now;
      for (stage = 1; stage < PT_WAIT; stage = stage + 1) begin
        pt_line_reg[stage] <= pt_line_reg[stage-1];
      end
    end
  end

  // =========================================================================
  // Header fields
  // =========================================================================
  wire [     GATE_W-1:0] gate_line;
  wire [    FLAGS_W-1:0] gate;
  wire [   PT_OUT_W-1:0] pt;
  wire [`ISL_CKEY_W-1:0] ckey;
  wire [`ISL_RSEQ_W-1:0] rseq;

  assign gate_line = gate_line_reg[GATE_WAIT-1];
  assign gate = gate_line[FLAGS_W-1:0];
  assign {left_exp, left_man} = gate_line[GATE_W-1:FLAGS_W];
  assign pt = pt_line_reg[PT_WAIT-1];
  assign ckey = ph_valid ? ph_data[`ISL_PH_CKEY] : {`ISL_CKEY_W{1'b0}};

  // The R-TAG sequence wins over the PTP sequence id
  assign rseq = !ph_valid ? {`ISL_RSEQ_W{1'b0}} :
                ckey[`ISL_CKEY_RTAG] ? ph_data[`ISL_PH_RSEQ] :
                ckey[`ISL_CKEY_PTP] ? ph_data[`ISL_PH_PTP_SEQ] : {`ISL_RSEQ_W{1'b0}};

  assign cmp = ph_valid ? ph_data[`ISL_PH_CMP] : {`ISL_CMPS{1'b0}};

  assign word2_bits = pt[2:0];

  assign word3 = {
    pt[3],
    gate,
    ckey[`ISL_CKEY_PTP_TYPE],
    ckey[`ISL_CKEY_PTP],
    ckey[`ISL_CKEY_UDP],
    ckey[`ISL_CKEY_L3],
    ckey[`ISL_CKEY_VLANS],
    ckey[`ISL_CKEY_RTAG],
    rseq,
    ckey[`ISL_CKEY_TC],
    ph_valid && ph_data[`ISL_PH_HIT],
    ph_valid ? ph_data[`ISL_PH_HANDLE] : {`ISL_HANDLE_W{1'b0}},
    cmp
  };

  // Result fields that records do not carry
  wire unused_inputs = &{
    1'b0,
    ph_data[`ISL_PH_PTP_DOMAIN],
    ph_data[`ISL_PH_SIG],
    ph_data[`ISL_PH_SIG_VALID],
    ph_data[`ISL_PH_KEY_VALID],
    ph_data[`ISL_PH_RSV],
    pg_data[`ISL_PG_CUT],
    pg_data[`ISL_PG_LIST_ERR],
    pg_data[`ISL_PG_IDLE],
    pg_data[`ISL_PG_RSV],
    left_ns[`ISL_LEFT_UNIT_SHIFT-1:0],
    pg_data[`ISL_PG_OPEN_FIRST],
    pg_data[`ISL_PG_OPEN_LAST],
    pg_data[`ISL_PG_CLOSED_IN],
    pg_data[`ISL_PG_CLOSED_GAP],
    pt_data[`ISL_PT_RSV],
    pt_data[`ISL_PT_FIRST_TIME],
    kinds[`ISL_PK_FRAG_COUNT]
  };

endmodule
