// =============================================================================
// isl_shadow_regs.v : shadowed port registers and apply control
// =============================================================================

`include "isl_defs.vh"
`include "isl_regs.vh"

module isl_shadow_regs (
    input wire clk,
    input wire rst_n,

    // Local register access
    input  wire                         loc_valid,
    input  wire                         loc_write,
    input  wire [                 11:0] loc_addr,
    input  wire [  `ISL_REG_DATA_W-1:0] loc_wdata,
    input  wire [`ISL_REG_DATA_W/8-1:0] loc_wstrb,
    output reg  [  `ISL_REG_DATA_W-1:0] rd_data,
    output reg                          rd_hit,

    // Scheduling through the time base
    input  wire [ `ISL_TIME_W-1:0] core_time,
    output wire                    sched_valid,
    output wire                    sched_now,
    output wire [  `ISL_SEC_W-1:0] sched_sec,
    output wire [`ISL_PTPNS_W-1:0] sched_ns,
    input  wire                    act_valid,
    input  wire [ `ISL_TIME_W-1:0] act_key,
    output wire                    apply_done,

    // Applied configuration
    output wire                                 pcfg_apply,
    output wire [   `ISL_PORTS*`ISL_PCFG_W-1:0] pcfg_data,
    output wire                                 cfg_apply,
    output wire [                `ISL_NS_W-1:0] cfg_key,
    output wire [               `ISL_TAG_W-1:0] cfg_tag,
    output wire [    `ISL_PORTS*`ISL_LEN_W-1:0] cfg_snap_len,
    output wire [               `ISL_PORTS-1:0] cfg_filter_en,
    output wire [   `ISL_PORTS*`ISL_FILT_W-1:0] cfg_filter_mask,
    output wire [`ISL_PORTS*`ISL_LATCOMP_W-1:0] cfg_latcomp,
    output wire [               `ISL_PORTS-1:0] cfg_preempt,
    output wire [     `ISL_PORTS*`ISL_CMPS-1:0] cfg_filter_cmp,
    output wire [             `ISL_PORTS*2-1:0] cfg_role,
    output wire [               `ISL_PORTS-1:0] cfg_pair
);

  localparam P = `ISL_PORTS;
  localparam DW = `ISL_REG_DATA_W;
  localparam LW = `ISL_LEN_W;
  localparam FW = `ISL_FILT_W;
  localparam CW = `ISL_LATCOMP_W;
  localparam TW = `ISL_CT_W;
  localparam NW = `ISL_NS_W;
  localparam FRAC = `ISL_FRAC_W;
  localparam SETTLE = `ISL_SETTLE_SHIFT;

  // One port's configuration, packed
  localparam CTRL_W = `ISL_PCTRL_W;
  localparam MW = `ISL_CMPS;
  localparam CTRL_LO = 0;
  localparam MAX_LO = CTRL_LO + CTRL_W;
  localparam LAT_LO = MAX_LO + LW;
  localparam SNAP_LO = LAT_LO + CW;
  localparam FILT_LO = SNAP_LO + LW;
  localparam CODE_LO = FILT_LO + FW;
  localparam CMP_LO = CODE_LO + TW;
  localparam CFG_W = CMP_LO + MW;

  localparam [CFG_W-1:0] CFG_RESET = {
    {MW{1'b0}},
    `ISL_CT_RESET,
    {FW{1'b0}},
    `ISL_SNAP_LEN_RESET,
    {CW{1'b0}},
    `ISL_MAX_LEN_RESET,
    {CTRL_W{1'b0}}
  };

  // =========================================================================
  // State
  // =========================================================================
  reg [P*CFG_W-1:0] shadow_reg;
  reg [P*CFG_W-1:0] shadow_next;
  reg [P*CFG_W-1:0] applied_reg;
  reg [P*CFG_W-1:0] applied_next;

  reg [`ISL_PTPNS_W-1:0] apply_ns_reg;
  reg [`ISL_PTPNS_W-1:0] apply_ns_next;
  reg [`ISL_SEC_W-1:0] apply_sec_reg;
  reg [`ISL_SEC_W-1:0] apply_sec_next;
  reg [NW-1:0] key_reg;
  reg [NW-1:0] key_next;
  reg [NW-1:0] deadline_reg;
  reg [NW-1:0] deadline_next;
  reg [NW-1:0] act_deadline_reg;
  reg [NW-1:0] act_deadline_next;
  reg [`ISL_TAG_W-1:0] tag_reg;
  reg [P*CW-1:0] lag_latcomp_reg;
  reg [P*CW-1:0] lag_latcomp_next;

  reg pending_reg;
  reg pending_next;
  reg settling_reg;
  reg settling_next;
  reg fresh_reg;
  reg fresh_next;
  reg refused_reg;
  reg refused_next;
  reg sched_valid_reg;
  reg sched_valid_next;
  reg sched_now_reg;
  reg sched_now_next;
  reg [`ISL_SEC_W-1:0] sched_sec_reg;
  reg [`ISL_SEC_W-1:0] sched_sec_next;
  reg [`ISL_PTPNS_W-1:0] sched_ns_reg;
  reg [`ISL_PTPNS_W-1:0] sched_ns_next;
  reg apply_reg;
  reg apply_next;
  reg initial_reg;
  reg done_reg;
  reg done_next;

  reg [NW-1:0] core_ns_reg;
  reg high_greater_reg;
  reg high_equal_reg;
  reg low_reached_reg;
  reg act_high_greater_reg;
  reg act_high_equal_reg;
  reg act_low_reached_reg;

  // Sub-nanosecond time is not needed for the key or the deadline
  wire unused_frac = &{1'b0, core_time[FRAC-1:0], act_key[FRAC-1:0]};

  // =========================================================================
  // Decode
  // =========================================================================
  wire [DW-1:0] strobe_mask = {
    {8{loc_wstrb[3]}}, {8{loc_wstrb[2]}}, {8{loc_wstrb[1]}}, {8{loc_wstrb[0]}}
  };

  wire write = loc_valid && loc_write;
  wire area_shadow = (loc_addr[11:8] == 4'h1);
  wire area_applied = (loc_addr[11:8] == 4'h9);
  wire [1:0] port_sel = loc_addr[7:6];
  wire [5:0] port_offset = loc_addr[5:0];

  wire busy = pending_reg || settling_reg;
  wire       go_write = write && (loc_addr == `ISL_REG_APPLY_CMD) && loc_wstrb[0] && loc_wdata[`ISL_APPLY_GO];
  wire go_accept = go_write && !busy;
  wire activate = act_valid && pending_reg;

  function [DW-1:0] merge;
    input [DW-1:0] old_value;
    input [DW-1:0] new_value;
    input [DW-1:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  function [CW-1:0] larger;
    input [CW-1:0] first;
    input [CW-1:0] second;
    begin
      larger = (first > second) ? first : second;
    end
  endfunction

  // Word view of one port's configuration
  function [DW-1:0] port_word;
    input [CFG_W-1:0] cfg;
    input [5:0] offset;
    begin
      port_word = {DW{1'b0}};
      case (offset)
        `ISL_PREG_CTRL:      port_word[CTRL_W-1:0] = cfg[CTRL_LO+:CTRL_W];
        `ISL_PREG_MAX_LEN:   port_word[LW-1:0] = cfg[MAX_LO+:LW];
        `ISL_PREG_LATCOMP:   port_word[CW-1:0] = cfg[LAT_LO+:CW];
        `ISL_PREG_SNAP_LEN:  port_word[LW-1:0] = cfg[SNAP_LO+:LW];
        `ISL_PREG_FILT_MASK: port_word[FW-1:0] = cfg[FILT_LO+:FW];
        `ISL_PREG_CODE0:     port_word = cfg[CODE_LO+:DW];
        `ISL_PREG_CODE1:     port_word = cfg[CODE_LO+DW+:DW];
        `ISL_PREG_CODE2:     port_word = cfg[CODE_LO+2*DW+:DW];
        `ISL_PREG_CODE3:     port_word = cfg[CODE_LO+3*DW+:DW];
        `ISL_PREG_FILT_CMP:  port_word[MW-1:0] = cfg[CMP_LO+:MW];
        default:             port_word = {DW{1'b0}};
      endcase
    end
  endfunction

  function offset_mapped;
    input [5:0] offset;
    begin
      case (offset)
        `ISL_PREG_CTRL, `ISL_PREG_MAX_LEN, `ISL_PREG_LATCOMP, `ISL_PREG_SNAP_LEN,
                `ISL_PREG_FILT_MASK, `ISL_PREG_CODE0, `ISL_PREG_CODE1, `ISL_PREG_CODE2,
                `ISL_PREG_CODE3, `ISL_PREG_FILT_CMP:
        offset_mapped = 1'b1;
        default: offset_mapped = 1'b0;
      endcase
    end
  endfunction

  // Write of one word into one port's configuration
  function [CFG_W-1:0] port_write;
    input [CFG_W-1:0] cfg;
    input [5:0] offset;
    input [DW-1:0] wdata;
    input [DW-1:0] mask;
    reg [DW-1:0] word;
    begin
      port_write = cfg;
      word = merge(port_word(cfg, offset), wdata, mask);
      case (offset)
        `ISL_PREG_CTRL:      port_write[CTRL_LO+:CTRL_W] = word[CTRL_W-1:0] & `ISL_PCTRL_FIELDS;
        `ISL_PREG_MAX_LEN:   port_write[MAX_LO+:LW] = word[LW-1:0];
        `ISL_PREG_LATCOMP:   port_write[LAT_LO+:CW] = word[CW-1:0];
        `ISL_PREG_SNAP_LEN:  port_write[SNAP_LO+:LW] = word[LW-1:0];
        `ISL_PREG_FILT_MASK: port_write[FILT_LO+:FW] = word[FW-1:0];
        `ISL_PREG_CODE0:     port_write[CODE_LO+:DW] = word;
        `ISL_PREG_CODE1:     port_write[CODE_LO+DW+:DW] = word;
        `ISL_PREG_CODE2:     port_write[CODE_LO+2*DW+:DW] = word;
        `ISL_PREG_CODE3:     port_write[CODE_LO+3*DW+:DW] = word;
        `ISL_PREG_FILT_CMP:  port_write[CMP_LO+:MW] = word[MW-1:0];
        default:             port_write = cfg;
      endcase
    end
  endfunction

  // =========================================================================
  // Read
  // =========================================================================
  always @* begin
    rd_data = {DW{1'b0}};
    rd_hit  = 1'b0;
    if (area_shadow || area_applied) begin
      rd_hit = offset_mapped(port_offset);
      if (area_shadow) begin
        rd_data = port_word(shadow_reg[port_sel*CFG_W+:CFG_W], port_offset);
      end else begin
        rd_data = port_word(applied_reg[port_sel*CFG_W+:CFG_W], port_offset);
      end
    end else begin
      rd_hit = 1'b1;
      case (loc_addr)
        `ISL_REG_APPLY_CMD:    rd_data = {DW{1'b0}};
        `ISL_REG_APPLY_STATUS: rd_data[2:0] = {refused_reg, pending_reg, busy};
        `ISL_REG_APPLY_NS:     rd_data = apply_ns_reg;
        `ISL_REG_APPLY_SEC_LO: rd_data = apply_sec_reg[31:0];
        `ISL_REG_APPLY_SEC_HI: rd_data[`ISL_SEC_W-33:0] = apply_sec_reg[`ISL_SEC_W-1:32];
        `ISL_REG_APPLY_KEY_LO: rd_data = key_reg[31:0];
        `ISL_REG_APPLY_KEY_HI: rd_data = key_reg[NW-1:32];
        default:               rd_hit = 1'b0;
      endcase
    end
  end

  // =========================================================================
  // Shadow, applied and apply control
  // =========================================================================
  integer port;

  always @* begin
    shadow_next       = shadow_reg;
    applied_next      = applied_reg;
    apply_ns_next     = apply_ns_reg;
    apply_sec_next    = apply_sec_reg;
    key_next          = key_reg;
    deadline_next     = deadline_reg;
    act_deadline_next = act_deadline_reg;
    lag_latcomp_next  = lag_latcomp_reg;
    pending_next      = pending_reg;
    settling_next     = settling_reg;
    fresh_next        = 1'b0;
    refused_next      = refused_reg;
    sched_valid_next  = 1'b0;
    sched_now_next    = sched_now_reg;
    sched_sec_next    = sched_sec_reg;
    sched_ns_next     = sched_ns_reg;
    apply_next        = initial_reg;
    done_next         = 1'b0;

    // Register writes
    if (write && area_shadow) begin
      for (port = 0; port < P; port = port + 1) begin
        if (port_sel == port[1:0]) begin
          shadow_next[port*CFG_W+:CFG_W] =
              port_write(shadow_reg[port*CFG_W+:CFG_W], port_offset, loc_wdata, strobe_mask);
        end
      end
    end
    if (write && (loc_addr == `ISL_REG_APPLY_NS)) begin
      apply_ns_next = merge(apply_ns_reg, loc_wdata, strobe_mask);
    end
    if (write && (loc_addr == `ISL_REG_APPLY_SEC_LO)) begin
      apply_sec_next[31:0] = merge(apply_sec_reg[31:0], loc_wdata, strobe_mask);
    end
    if (write && (loc_addr == `ISL_REG_APPLY_SEC_HI)) begin
      apply_sec_next[`ISL_SEC_W-1:32] = loc_wdata[`ISL_SEC_W-33:0] & strobe_mask[`ISL_SEC_W-33:0]
                | apply_sec_reg[`ISL_SEC_W-1:32] & ~strobe_mask[`ISL_SEC_W-33:0];
    end
    if (write && (loc_addr == `ISL_REG_APPLY_STATUS) && loc_wstrb[0] && loc_wdata[`ISL_APPLY_REFUSED]) begin
      refused_next = 1'b0;
    end

    // Command
    if (go_write && busy) begin
      refused_next = 1'b1;
    end
    if (go_accept) begin
      pending_next     = 1'b1;
      sched_valid_next = 1'b1;
      sched_now_next   = !loc_wdata[`ISL_APPLY_AT_TIME];
      sched_sec_next   = apply_sec_reg;
      sched_ns_next    = apply_ns_reg;
    end

    // Activation
    if (activate) begin
      applied_next      = shadow_reg;
      key_next          = act_key[FRAC+:NW];
      deadline_next     = {act_key[FRAC+SETTLE+:NW-SETTLE] + 1'b1, act_key[FRAC+:SETTLE]};
      act_deadline_next = {core_ns_reg[NW-1:SETTLE] + 1'b1, core_ns_reg[SETTLE-1:0]};
      for (port = 0; port < P; port = port + 1) begin
        lag_latcomp_next[port*CW+:CW] =
            larger(applied_reg[port*CFG_W+LAT_LO+:CW], shadow_reg[port*CFG_W+LAT_LO+:CW]);
      end
      pending_next  = 1'b0;
      settling_next = 1'b1;
      fresh_next    = 1'b1;
      apply_next    = 1'b1;
      done_next     = 1'b1;
    end

    // Settling ends once core time reaches both deadlines, from the key and
    // from the activation, because a key can lie in the past. The compare
    // registers lag the deadlines by one cycle, so a fresh pair is skipped.
    if (settling_reg && !fresh_reg && (high_greater_reg || (high_equal_reg && low_reached_reg)) &&
        (act_high_greater_reg || (act_high_equal_reg && act_low_reached_reg))) begin
      settling_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg      <= {P{CFG_RESET}};
      applied_reg     <= {P{CFG_RESET}};
      apply_ns_reg    <= {`ISL_PTPNS_W{1'b0}};
      apply_sec_reg   <= {`ISL_SEC_W{1'b0}};
      key_reg         <= {NW{1'b0}};
      pending_reg     <= 1'b0;
      settling_reg    <= 1'b0;
      fresh_reg       <= 1'b0;
      refused_reg     <= 1'b0;
      sched_valid_reg <= 1'b0;
      apply_reg       <= 1'b0;
      tag_reg         <= {`ISL_TAG_W{1'b0}};
      initial_reg     <= 1'b1;
      done_reg        <= 1'b0;
    end else begin
      shadow_reg      <= shadow_next;
      applied_reg     <= applied_next;
      apply_ns_reg    <= apply_ns_next;
      apply_sec_reg   <= apply_sec_next;
      key_reg         <= key_next;
      pending_reg     <= pending_next;
      settling_reg    <= settling_next;
      fresh_reg       <= fresh_next;
      refused_reg     <= refused_next;
      sched_valid_reg <= sched_valid_next;
      apply_reg       <= apply_next;
      tag_reg         <= tag_reg + {{(`ISL_TAG_W - 1) {1'b0}}, apply_next};
      initial_reg     <= 1'b0;
      done_reg        <= done_next;
    end
  end

  // Data held under the flags above
  always @(posedge clk) begin
    deadline_reg    <= deadline_next;
    act_deadline_reg <= act_deadline_next;
    lag_latcomp_reg <= lag_latcomp_next;
    sched_now_reg   <= sched_now_next;
    sched_sec_reg   <= sched_sec_next;
    sched_ns_reg    <= sched_ns_next;
  end

  // Deadline compare, split in halves
  wire high_greater_next = core_ns_reg[NW-1:32] > deadline_reg[NW-1:32];
  wire high_equal_next = core_ns_reg[NW-1:32] == deadline_reg[NW-1:32];
  wire low_reached_next = core_ns_reg[31:0] >= deadline_reg[31:0];

  wire act_high_greater_next = core_ns_reg[NW-1:32] > act_deadline_reg[NW-1:32];
  wire act_high_equal_next = core_ns_reg[NW-1:32] == act_deadline_reg[NW-1:32];
  wire act_low_reached_next = core_ns_reg[31:0] >= act_deadline_reg[31:0];

  always @(posedge clk) begin
    core_ns_reg          <= core_time[FRAC+:NW];
    high_greater_reg     <= high_greater_next;
    high_equal_reg       <= high_equal_next;
    low_reached_reg      <= low_reached_next;
    act_high_greater_reg <= act_high_greater_next;
    act_high_equal_reg   <= act_high_equal_next;
    act_low_reached_reg  <= act_low_reached_next;
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign sched_valid = sched_valid_reg;
  assign sched_now   = sched_now_reg;
  assign sched_sec   = sched_sec_reg;
  assign sched_ns    = sched_ns_reg;
  assign apply_done  = done_reg;
  assign cfg_apply   = apply_reg;
  assign pcfg_apply  = apply_reg;
  assign cfg_key     = key_reg;
  assign cfg_tag     = tag_reg;

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_port
      wire [CFG_W-1:0] cfg = applied_reg[g*CFG_W+:CFG_W];

      assign pcfg_data[g*`ISL_PCFG_W+:`ISL_PCFG_W] = {
        tag_reg,
        key_reg,
        cfg[CODE_LO+:TW],
        cfg[LAT_LO+:CW],
        cfg[MAX_LO+:LW],
        cfg[CTRL_LO+`ISL_PCTRL_PREEMPT],
        cfg[CTRL_LO+`ISL_PCTRL_ENABLE]
      };
      assign cfg_snap_len[g*LW+:LW] = cfg[SNAP_LO+:LW];
      assign cfg_filter_en[g] = cfg[CTRL_LO+`ISL_PCTRL_FILTER_EN];
      assign cfg_filter_mask[g*FW+:FW] = cfg[FILT_LO+:FW];
      assign cfg_preempt[g] = cfg[CTRL_LO+`ISL_PCTRL_PREEMPT];
      assign cfg_filter_cmp[g*MW+:MW] = cfg[CMP_LO+:MW];
      assign cfg_role[g*2+:2] = cfg[CTRL_LO+`ISL_PCTRL_ROLE_LO+:2];
      assign cfg_pair[g] = cfg[CTRL_LO+`ISL_PCTRL_PAIR];

      // Receivers stamp with the old LATCOMP until the key, so the lane
      // lag keeps the larger of both values until settling ends.
      assign cfg_latcomp[g*CW+:CW] = settling_reg ? lag_latcomp_reg[g*CW+:CW] : cfg[LAT_LO+:CW];
    end
  endgenerate

endmodule
