// =============================================================================
// isl_gate_mirror.v : per-port gate control list mirror
// =============================================================================

`include "isl_defs.vh"
`include "isl_gate_mirror.vh"

module isl_gate_mirror #(
    parameter PORT = 0
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ISL_TIME_W-1:0] core_time,

    // Step hand-over
    input wire                    step_pending,
    input wire [ `ISL_TIME_W-1:0] step_time,
    input wire [`ISL_EPOCH_W-1:0] step_epoch,
    input wire [ `ISL_TIME_W-1:0] step_offset,

    // Configuration apply
    input wire                 cfg_apply,
    input wire [`ISL_NS_W-1:0] cfg_key,

    // Register bus
    input  wire                       rb_valid,
    input  wire                       rb_write,
    input  wire [`ISL_REG_ADDR_W-1:0] rb_addr,
    input  wire [`ISL_REG_DATA_W-1:0] rb_wdata,
    output wire                       rb_ack,
    output wire [`ISL_REG_DATA_W-1:0] rb_rdata,

    // Receive entries and the parser's early class
    input wire                  s_rx_valid,
    input wire [`ISL_RXE_W-1:0] s_rx_entry,
    input wire                  pe_valid,
    input wire [ `ISL_TC_W-1:0] pe_class,

    // Results
    output wire [          7:0] gw_open,
    output wire [          7:0] gw_gap,
    output wire [`ISL_GK_W-1:0] gw_kind,
    output wire [          2:0] gw_oct,
    output wire                 pg_valid,
    output wire [`ISL_PG_W-1:0] pg_data
);

  localparam W = `ISL_NS_W;
  localparam IW = `ISL_GM_IDX_W;
  localparam LW = `ISL_GM_LEN_W;
  localparam RW = `ISL_GM_ROW_W;
  localparam CW = `ISL_GM_CT_W;
  localparam RECW = `ISL_GM_REC_W;

  wire [W-1:0] core_ns;

  assign core_ns = core_time[`ISL_TIME_W-1:16];

  // =========================================================================
  // Registers
  // =========================================================================
  reg                   enable_reg;
  reg  [        LW-1:0] len_reg;
  reg  [          31:0] base_ns_reg;
  reg  [`ISL_SEC_W-1:0] base_sec_reg;
  reg  [          31:0] cycle_reg;
  reg  [          31:0] ext_reg;
  reg  [          31:0] change_ns_reg;
  reg  [`ISL_SEC_W-1:0] change_sec_reg;
  reg  [        IW-1:0] index_reg;
  reg                   view_oper_reg;
  reg  [           7:0] gates_stage_reg;
  reg                   refused_reg;
  reg  [          15:0] refusals_reg;
  reg                   overrun_reg;
  reg                   late_reg;
  reg                   ack_reg;
  reg  [          31:0] rdata_reg;
  reg                   commit_reg;

  wire [          11:0] offset;
  wire                  access;
  wire                  wr;
  wire                  rd;
  wire                  win_row;
  wire                  sw_row_write;
  wire                  sw_row_read;
  wire                  sw_gnt;
  wire                  commit_ok;
  wire [          32:0] cycle_sum;
  wire                  refuse_now;
  wire [          15:0] refusals_seen;
  wire                  sw_admin_frozen;

  // Phase engine and tracker signals
  wire                  busy;
  wire                  holdoff;
  wire                  pend;
  wire                  running;
  wire                  op_bank;
  wire                  adm_bank;
  wire                  phase_refused;
  wire                  admin_err;
  wire [           1:0] bank_err;
  wire [      2*LW-1:0] bank_len;
  wire [          63:0] bank_cycle;
  wire [          15:0] bank_gates0;
  wire [          31:0] op_cycle;
  wire [          31:0] op_ext;
  wire [         W-1:0] op_anchor;
  wire [         W-1:0] change_linear;
  wire                  cur_list;
  wire                  cur_bank;
  wire [        IW-1:0] cur_idx;
  wire                  track_late;
  wire                  frame_overrun;

  assign offset = rb_addr[11:0];
  assign access = rb_valid && !ack_reg;
  assign wr = access && rb_write;
  assign rd = access && !rb_write;
  assign win_row         = (offset == `ISL_GM_GATES) || (offset == `ISL_GM_INTERVAL) ||
                           (offset == `ISL_GM_START);
  assign sw_admin_frozen = busy || pend;
  assign sw_row_write = wr && (offset == `ISL_GM_INTERVAL) && !sw_admin_frozen;
  assign sw_row_read = rd && win_row;
  assign cycle_sum = {1'b0, cycle_reg} + {1'b0, ext_reg};
  assign commit_ok       = enable_reg && !busy && !pend && !step_pending && !holdoff &&
                           (len_reg != {LW{1'b0}}) && (len_reg <= `ISL_GM_ENTRIES) &&
                           (cycle_reg != 32'd0) && (ext_reg < cycle_reg) && !cycle_sum[32];
  assign refuse_now      = (wr && (offset == `ISL_GM_COMMIT) && rb_wdata[0] && !commit_ok) ||
                           (wr && (offset == `ISL_GM_INTERVAL) && sw_admin_frozen);

  // A refusal at the end of a commit lands in the cycle that BUSY falls. A
  // STATUS read in that cycle shows it in REFUSALS as well as in REFUSED.
  assign refusals_seen = refusals_reg + {15'd0, phase_refused && (refusals_reg != 16'hFFFF)};

  // Row accesses wait for their RAM slot; everything else acks at once
  reg           row_wait_reg;
  reg           row_bank_reg;
  reg  [  11:0] row_offset_reg;
  wire          row_bank;
  wire [RW-1:0] list_rdata0;
  wire [RW-1:0] list_rdata1;
  wire [RW-1:0] row_rdata;

  assign row_bank  = (sw_row_read && view_oper_reg) ? op_bank : adm_bank;
  assign row_rdata = row_bank_reg ? list_rdata1 : list_rdata0;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg      <= 1'b0;
      len_reg         <= {LW{1'b0}};
      base_ns_reg     <= 32'd0;
      base_sec_reg    <= {`ISL_SEC_W{1'b0}};
      cycle_reg       <= 32'd0;
      ext_reg         <= 32'd0;
      change_ns_reg   <= 32'd0;
      change_sec_reg  <= {`ISL_SEC_W{1'b0}};
      index_reg       <= {IW{1'b0}};
      view_oper_reg   <= 1'b0;
      gates_stage_reg <= 8'hFF;
      refused_reg     <= 1'b0;
      refusals_reg    <= 16'd0;
      overrun_reg     <= 1'b0;
      late_reg        <= 1'b0;
      ack_reg         <= 1'b0;
      rdata_reg       <= 32'd0;
      commit_reg      <= 1'b0;
      row_wait_reg    <= 1'b0;
    end else begin
      ack_reg    <= 1'b0;
      commit_reg <= 1'b0;

      if (frame_overrun) begin
        overrun_reg <= 1'b1;
      end
      if (track_late) begin
        late_reg <= 1'b1;
      end
      if (refuse_now || phase_refused) begin
        refused_reg <= 1'b1;
        if (refusals_reg != 16'hFFFF) begin
          refusals_reg <= refusals_reg + 1'b1;
        end
      end

      if (row_wait_reg) begin
        // Read data of a granted row access
        row_wait_reg <= 1'b0;
        ack_reg      <= 1'b1;
        case (row_offset_reg)
          `ISL_GM_GATES:    rdata_reg <= {24'd0, row_rdata[`ISL_GM_ROW_GATES]};
          `ISL_GM_INTERVAL: rdata_reg <= row_rdata[`ISL_GM_ROW_IVL];
          default:          rdata_reg <= row_rdata[`ISL_GM_ROW_START];
        endcase
      end else if ((sw_row_read || sw_row_write) && !sw_gnt) begin
        // Held until the list RAM is free
      end else if (sw_row_read) begin
        row_wait_reg   <= 1'b1;
        row_bank_reg   <= row_bank;
        row_offset_reg <= offset;
      end else if (wr) begin
        ack_reg <= 1'b1;
        case (offset)
          `ISL_GM_CTRL:          enable_reg <= rb_wdata[`ISL_GM_CTRL_ENABLE];
          `ISL_GM_STATUS: begin
            if (rb_wdata[`ISL_GM_ST_REFUSED]) begin
              refused_reg  <= 1'b0;
              refusals_reg <= 16'd0;
            end
            if (rb_wdata[`ISL_GM_ST_OVERRUN]) begin
              overrun_reg <= 1'b0;
            end
            if (rb_wdata[`ISL_GM_ST_LATE]) begin
              late_reg <= 1'b0;
            end
          end
          `ISL_GM_COMMIT:        commit_reg <= rb_wdata[0] && commit_ok;
          `ISL_GM_LIST_LEN:      len_reg <= rb_wdata[LW-1:0];
          `ISL_GM_BASE_NS:       base_ns_reg <= rb_wdata;
          `ISL_GM_BASE_SEC_LO:   base_sec_reg[31:0] <= rb_wdata;
          `ISL_GM_BASE_SEC_HI:   base_sec_reg[47:32] <= rb_wdata[15:0];
          `ISL_GM_CYCLE:         cycle_reg <= rb_wdata;
          `ISL_GM_EXTENSION:     ext_reg <= rb_wdata;
          `ISL_GM_CHANGE_NS:     change_ns_reg <= rb_wdata;
          `ISL_GM_CHANGE_SEC_LO: change_sec_reg[31:0] <= rb_wdata;
          `ISL_GM_CHANGE_SEC_HI: change_sec_reg[47:32] <= rb_wdata[15:0];
          `ISL_GM_INDEX: begin
            index_reg     <= rb_wdata[`ISL_GM_IX_INDEX];
            view_oper_reg <= rb_wdata[`ISL_GM_IX_OPER];
          end
          `ISL_GM_GATES:         gates_stage_reg <= rb_wdata[7:0];
          `ISL_GM_INTERVAL: begin
            if (!sw_admin_frozen) begin
              index_reg <= index_reg + 1'b1;
            end
          end
          default: begin
          end
        endcase
      end else if (rd) begin
        ack_reg <= 1'b1;
        case (offset)
          `ISL_GM_CTRL: rdata_reg <= {31'd0, enable_reg};
          `ISL_GM_STATUS:
          rdata_reg <= {
            refusals_seen,
            7'd0,
            late_reg,
            overrun_reg,
            admin_err,
            running,
            refused_reg || phase_refused,
            running && bank_err[op_bank],
            busy,
            pend,
            op_bank
          };
          `ISL_GM_LIST_LEN: rdata_reg <= {{(32 - LW) {1'b0}}, len_reg};
          `ISL_GM_BASE_NS: rdata_reg <= base_ns_reg;
          `ISL_GM_BASE_SEC_LO: rdata_reg <= base_sec_reg[31:0];
          `ISL_GM_BASE_SEC_HI: rdata_reg <= {16'd0, base_sec_reg[47:32]};
          `ISL_GM_CYCLE: rdata_reg <= cycle_reg;
          `ISL_GM_EXTENSION: rdata_reg <= ext_reg;
          `ISL_GM_CHANGE_NS: rdata_reg <= change_ns_reg;
          `ISL_GM_CHANGE_SEC_LO: rdata_reg <= change_sec_reg[31:0];
          `ISL_GM_CHANGE_SEC_HI: rdata_reg <= {16'd0, change_sec_reg[47:32]};
          `ISL_GM_INDEX: rdata_reg <= {15'd0, view_oper_reg, 6'd0, index_reg};
          `ISL_GM_OPER_LEN:
          rdata_reg <= {{(32 - LW) {1'b0}}, op_bank ? bank_len[2*LW-1:LW] : bank_len[LW-1:0]};
          `ISL_GM_OPER_CYCLE: rdata_reg <= op_cycle;
          `ISL_GM_OPER_EXT: rdata_reg <= op_ext;
          `ISL_GM_OPER_BASE_LO: rdata_reg <= op_anchor[31:0];
          `ISL_GM_OPER_BASE_HI: rdata_reg <= op_anchor[63:32];
          `ISL_GM_CHANGE_LO: rdata_reg <= change_linear[31:0];
          `ISL_GM_CHANGE_HI: rdata_reg <= change_linear[63:32];
          `ISL_GM_CURRENT: rdata_reg <= {14'd0, cur_list, cur_bank, 6'd0, cur_idx};
          default: rdata_reg <= 32'd0;
        endcase
      end
    end
  end

  assign rb_ack   = ack_reg;
  assign rb_rdata = rdata_reg;

  // =========================================================================
  // Phase engine, build pass and tracker
  // =========================================================================
  wire            build_start;
  wire            build_abort;
  wire            build_done;
  wire            build_err;
  wire [     7:0] build_gates0;
  wire            build_list_en;
  wire            build_list_we;
  wire [  IW-1:0] build_list_addr;
  wire [  RW-1:0] build_list_wdata;
  wire            build_ct_en;
  wire [  IW-1:0] build_ct_addr;
  wire [  CW-1:0] build_ct_wdata;
  wire [  RW-1:0] build_rdata;
  wire            srch_req;
  wire            srch_bank;
  wire [  IW-1:0] srch_addr;
  wire            srch_gnt;
  wire [  RW-1:0] srch_rdata;
  wire            load_valid;
  wire [   W-1:0] load_time;
  wire            load_list;
  wire            load_swap;
  wire            load_bank;
  wire [  IW-1:0] load_idx;
  wire [    31:0] load_delta;
  wire [     7:0] load_gates;
  wire [   W-1:0] load_cycle_start;
  wire            load_take;
  wire            swap;
  wire            stop;
  wire            refresh;
  wire [   W-1:0] pend_e;
  wire            pend_final;
  wire [   W-1:0] pend_sf;
  wire            chg_valid;
  wire [   W-1:0] chg_e;
  wire [   W-1:0] chg_lim;
  wire [   W-1:0] chg_pre_e;
  wire [   W-1:0] chg_pre_lim;
  wire            step_loaded;
  wire            trk_req;
  wire            trk_bank;
  wire [  IW-1:0] trk_addr;
  wire            trk_gnt;
  wire [  RW-1:0] trk_rdata;
  wire            hist_wr_valid;
  wire [RECW-1:0] hist_wr_rec;

  isl_gate_phase u_phase (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_ns         (core_ns),
      .enable          (enable_reg),
      .commit          (commit_reg),
      .adm_len         (len_reg),
      .adm_cycle       (cycle_reg),
      .adm_ext         (ext_reg),
      .base_sec        (base_sec_reg),
      .base_ns         (base_ns_reg),
      .change_sec      (change_sec_reg),
      .change_ns       (change_ns_reg),
      .step_pending    (step_pending),
      .step_time       (step_time[`ISL_TIME_W-1:16]),
      .step_offset     (step_offset[`ISL_TIME_W-1:16]),
      .build_start     (build_start),
      .build_abort     (build_abort),
      .build_done      (build_done),
      .build_err       (build_err),
      .build_gates0    (build_gates0),
      .srch_req        (srch_req),
      .srch_bank       (srch_bank),
      .srch_addr       (srch_addr),
      .srch_gnt        (srch_gnt),
      .srch_rdata      (srch_rdata),
      .load_valid      (load_valid),
      .load_time       (load_time),
      .load_list       (load_list),
      .load_swap       (load_swap),
      .load_bank       (load_bank),
      .load_idx        (load_idx),
      .load_delta      (load_delta),
      .load_gates      (load_gates),
      .load_cycle_start(load_cycle_start),
      .load_take       (load_take),
      .swap            (swap),
      .stop            (stop),
      .refresh         (refresh),
      .bank_len        (bank_len),
      .bank_cycle      (bank_cycle),
      .bank_err        (bank_err),
      .bank_gates0     (bank_gates0),
      .op_bank         (op_bank),
      .adm_bank        (adm_bank),
      .running         (running),
      .pend            (pend),
      .pend_e          (pend_e),
      .pend_final      (pend_final),
      .pend_sf         (pend_sf),
      .chg_valid       (chg_valid),
      .chg_e           (chg_e),
      .chg_lim         (chg_lim),
      .chg_pre_e       (chg_pre_e),
      .chg_pre_lim     (chg_pre_lim),
      .step_loaded     (step_loaded),
      .busy            (busy),
      .holdoff         (holdoff),
      .refused         (phase_refused),
      .admin_err       (admin_err),
      .op_cycle        (op_cycle),
      .op_ext          (op_ext),
      .op_anchor       (op_anchor),
      .change_linear   (change_linear)
  );

  isl_gate_build u_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (build_start),
      .abort     (build_abort),
      .len       (len_reg),
      .cycle     (cycle_reg),
      .done      (build_done),
      .err       (build_err),
      .gates0    (build_gates0),
      .list_en   (build_list_en),
      .list_we   (build_list_we),
      .list_addr (build_list_addr),
      .list_wdata(build_list_wdata),
      .list_rdata(build_rdata),
      .ct_en     (build_ct_en),
      .ct_addr   (build_ct_addr),
      .ct_wdata  (build_ct_wdata)
  );

  isl_gate_track u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_ns         (core_ns),
      .enable          (enable_reg),
      .bank_len        (bank_len),
      .bank_cycle      (bank_cycle),
      .bank_err        (bank_err),
      .bank_gates0     (bank_gates0),
      .adm_bank        (adm_bank),
      .pend            (pend),
      .pend_e          (pend_e),
      .pend_final      (pend_final),
      .pend_sf         (pend_sf),
      .refresh         (refresh),
      .load_valid      (load_valid),
      .load_time       (load_time),
      .load_list       (load_list),
      .load_swap       (load_swap),
      .load_bank       (load_bank),
      .load_idx        (load_idx),
      .load_delta      (load_delta),
      .load_gates      (load_gates),
      .load_cycle_start(load_cycle_start),
      .load_take       (load_take),
      .swap            (swap),
      .stop            (stop),
      .ram_req         (trk_req),
      .ram_bank        (trk_bank),
      .ram_addr        (trk_addr),
      .ram_gnt         (trk_gnt),
      .ram_rdata       (trk_rdata),
      .wr_valid        (hist_wr_valid),
      .wr_rec          (hist_wr_rec),
      .cur_list        (cur_list),
      .cur_bank        (cur_bank),
      .cur_idx         (cur_idx),
      .late            (track_late)
  );

  // =========================================================================
  // List banks: build pass, tracker, phase search, then software
  // =========================================================================
  reg     [   1:0] list_en;
  reg     [   1:0] list_we;
  reg     [IW-1:0] list_addr [0:1];
  reg     [RW-1:0] list_wdata[0:1];
  wire    [   1:0] build_on;
  wire    [   1:0] trk_on;
  wire    [   1:0] srch_on;
  wire    [   1:0] sw_on;
  wire             sw_req;
  integer          b;

  assign sw_req   = sw_row_read || sw_row_write;
  assign build_on = {build_list_en && adm_bank, build_list_en && !adm_bank};
  assign trk_on   = {trk_req && trk_bank, trk_req && !trk_bank} & ~build_on;
  assign srch_on  = {srch_req && srch_bank, srch_req && !srch_bank} & ~build_on & ~trk_on;
  assign sw_on    = {sw_req && row_bank, sw_req && !row_bank} & ~build_on & ~trk_on & ~srch_on;
  assign trk_gnt  = |trk_on;
  assign srch_gnt = |srch_on;
  assign sw_gnt   = |sw_on;

  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      list_en[b] = build_on[b] || trk_on[b] || srch_on[b] || sw_on[b];
      list_we[b] = build_on[b] ? build_list_we : (sw_on[b] && sw_row_write);
      list_addr[b]  = build_on[b] ? build_list_addr : trk_on[b] ? trk_addr :
                      srch_on[b] ? srch_addr : index_reg;
      list_wdata[b] = build_on[b] ? build_list_wdata : {32'd0, rb_wdata, gates_stage_reg};
    end
  end

  isl_ram_sp #(
      .DEPTH (`ISL_GM_ENTRIES),
      .WIDTH (RW),
      .ADDR_W(IW)
  ) u_list0 (
      .clk  (clk),
      .en   (list_en[0]),
      .we   (list_we[0]),
      .addr (list_addr[0]),
      .wdata(list_wdata[0]),
      .rdata(list_rdata0)
  );

  isl_ram_sp #(
      .DEPTH (`ISL_GM_ENTRIES),
      .WIDTH (RW),
      .ADDR_W(IW)
  ) u_list1 (
      .clk  (clk),
      .en   (list_en[1]),
      .we   (list_we[1]),
      .addr (list_addr[1]),
      .wdata(list_wdata[1]),
      .rdata(list_rdata1)
  );

  reg adm_bank_d_reg;

  always @(posedge clk) begin
    adm_bank_d_reg <= adm_bank;
  end

  assign build_rdata = adm_bank_d_reg ? list_rdata1 : list_rdata0;
  assign trk_rdata   = trk_bank ? list_rdata1 : list_rdata0;
  assign srch_rdata  = srch_bank ? list_rdata1 : list_rdata0;

  // =========================================================================
  // Close tables: lookups first; the pass never writes a bank in use
  // =========================================================================
  wire          ct_req;
  wire          ct_bank;
  wire [IW-1:0] ct_addr;
  wire [CW-1:0] ct_rdata0;
  wire [CW-1:0] ct_rdata1;
  reg           ct_bank_reg;
  wire [   1:0] ct_rd_on;
  wire [   1:0] ct_wr_on;

  assign ct_rd_on = {ct_req && ct_bank, ct_req && !ct_bank};
  assign ct_wr_on = {build_ct_en && adm_bank, build_ct_en && !adm_bank} & ~ct_rd_on;

  always @(posedge clk) begin
    ct_bank_reg <= ct_bank;
  end

  isl_ram_sp #(
      .DEPTH (`ISL_GM_ENTRIES),
      .WIDTH (CW),
      .ADDR_W(IW)
  ) u_close0 (
      .clk  (clk),
      .en   (ct_rd_on[0] || ct_wr_on[0]),
      .we   (ct_wr_on[0]),
      .addr (ct_rd_on[0] ? ct_addr : build_ct_addr),
      .wdata(build_ct_wdata),
      .rdata(ct_rdata0)
  );

  isl_ram_sp #(
      .DEPTH (`ISL_GM_ENTRIES),
      .WIDTH (CW),
      .ADDR_W(IW)
  ) u_close1 (
      .clk  (clk),
      .en   (ct_rd_on[1] || ct_wr_on[1]),
      .we   (ct_wr_on[1]),
      .addr (ct_rd_on[1] ? ct_addr : build_ct_addr),
      .wdata(build_ct_wdata),
      .rdata(ct_rdata1)
  );

  // =========================================================================
  // History and per-entry results
  // =========================================================================
  wire [                         W-1:0] a_time;
  wire [                      RECW-1:0] a_sel;
  wire [                      RECW-1:0] a_succ;
  wire                                  a_succ_valid;
  wire                                  a_miss;
  wire [                         W-1:0] s_time;
  wire [                      RECW-1:0] s_sel;
  wire                                  s_miss;
  wire [`ISL_GM_HIST*`ISL_GM_SER_W-1:0] slot_ser;
  wire [            `ISL_GM_HIST*8-1:0] slot_gates;
  wire [              `ISL_GM_HIST-1:0] slot_valid;
  wire                                  age_valid;
  wire [             `ISL_GM_SER_W-1:0] age_ser;
  wire [                           7:0] age_gates;

  isl_gate_hist u_hist (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (hist_wr_valid),
      .wr_rec      (hist_wr_rec),
      .age_valid   (age_valid),
      .age_ser     (age_ser),
      .age_gates   (age_gates),
      .a_time      (a_time),
      .a_sel       (a_sel),
      .a_succ      (a_succ),
      .a_succ_valid(a_succ_valid),
      .a_miss      (a_miss),
      .s_time      (s_time),
      .s_sel       (s_sel),
      .s_miss      (s_miss),
      .slot_ser    (slot_ser),
      .slot_gates  (slot_gates),
      .slot_valid  (slot_valid)
  );

  isl_gate_frame u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_rx_valid  (s_rx_valid),
      .s_rx_entry  (s_rx_entry),
      .pe_valid    (pe_valid),
      .pe_class    (pe_class),
      .a_time      (a_time),
      .a_sel       (a_sel),
      .a_succ      (a_succ),
      .a_succ_valid(a_succ_valid),
      .a_miss      (a_miss),
      .s_time      (s_time),
      .s_sel       (s_sel),
      .s_miss      (s_miss),
      .slot_ser    (slot_ser),
      .slot_gates  (slot_gates),
      .slot_valid  (slot_valid),
      .age_valid   (age_valid),
      .age_ser     (age_ser),
      .age_gates   (age_gates),
      .ct_req      (ct_req),
      .ct_bank     (ct_bank),
      .ct_addr     (ct_addr),
      .ct_rdata    (ct_bank_reg ? ct_rdata1 : ct_rdata0),
      .step_pending(step_pending),
      .step_time   (step_time[`ISL_TIME_W-1:16]),
      .step_loaded (step_loaded),
      .chg_valid   (chg_valid),
      .chg_e       (chg_e),
      .chg_lim     (chg_lim),
      .chg_pre_e   (chg_pre_e),
      .chg_pre_lim (chg_pre_lim),
      .gw_open     (gw_open),
      .gw_gap      (gw_gap),
      .gw_kind     (gw_kind),
      .gw_oct      (gw_oct),
      .pg_valid    (pg_valid),
      .pg_data     (pg_data),
      .overrun     (frame_overrun)
  );

  // The epoch, the apply key and the fractions of step times play no part
  wire unused_inputs = ^{step_epoch, cfg_apply, cfg_key, step_time[15:0], step_offset[15:0],
                         core_time[15:0], rb_addr[19:12], PORT[0], cycle_sum[31:0]};

endmodule
