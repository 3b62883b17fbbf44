// =============================================================================
// tb_top_tbstatus.svh : time base STATUS flags under register traffic
// =============================================================================

  // ---------------------------------------------------------------------------
  // Expected state
  // ---------------------------------------------------------------------------
  localparam real STATUS_STEP_LEAD_NS = 40000.0;

  bit          status_refused;
  bit          status_pps;
  bit          status_apply_done;
  bit          status_busy;
  bit          status_busy_known;
  int          status_epoch;
  longint      status_offset;
  int unsigned status_irq_enable;
  int unsigned status_ctrl;
  int unsigned status_captures;
  int          status_expects;

  // ---------------------------------------------------------------------------
  // Interrupt watch
  // ---------------------------------------------------------------------------
  bit status_irq_watch;
  bit status_irq_want;
  int status_irq_wrong;

  always @(posedge core_clk)
    if (status_irq_watch && irq !== status_irq_want) status_irq_wrong++;

  function automatic bit status_irq_level();
    return (status_pps && (status_irq_enable & `SW_ISL_IRQ_TIME) != 0) ||
           (status_apply_done && (status_irq_enable & `SW_ISL_IRQ_APPLY_DONE) != 0);
  endfunction

  task automatic status_arm();
    repeat (4) @(posedge core_clk);
    status_irq_want  = status_irq_level();
    status_irq_wrong = 0;
    status_irq_watch = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic status_write(int unsigned addr, int unsigned data, bit refused, string where);
    logic [1:0] resp;
    reg_write_resp(addr, data, resp);
    check(resp == (refused ? 2'b10 : 2'b00),
          $sformatf("%s: write of %h to %h answered %0d", where, data, addr, resp));
  endtask

  task automatic status_read(int unsigned addr, output int unsigned data, input bit refused,
                             input string where);
    logic [`ISL_AXIL_DATA_W-1:0] value;
    logic [1:0] resp;
    reg_read_resp(addr, value, resp);
    data = value;
    check(resp == (refused ? 2'b10 : 2'b00),
          $sformatf("%s: read of %h answered %0d", where, addr, resp));
    if (refused) check(value === 0, $sformatf("%s: refused read of %h returned %h", where, addr, value));
  endtask

  // PTP time of a TIME_NS or PPS_IN_NS read, with the seconds read after it
  task automatic status_ptp(int unsigned ns_addr, output longint value);
    int unsigned ns;
    int unsigned seconds_low;
    int unsigned seconds_high;
    reg_read(ns_addr, ns);
    reg_read(ns_addr + 4, seconds_low);
    reg_read(ns_addr + 8, seconds_high);
    value = ((longint'(seconds_high & 32'hFFFF) << 32) | longint'(seconds_low)) * 64'd1000000000 +
            longint'(ns);
  endtask

  task automatic status_read_offset(output longint value);
    int unsigned low;
    int unsigned high;
    reg_read(`SW_ISL_TB_OFFSET_LO, low);
    reg_read(`SW_ISL_TB_OFFSET_HI, high);
    value = (longint'(high) << 32) | longint'(low);
  endtask

  // ---------------------------------------------------------------------------
  // Flag check
  // ---------------------------------------------------------------------------
  // irq first, before any further access can reach the time base
  task automatic status_expect(string where);
    int unsigned value;
    bit want = status_irq_level();
    status_expects++;
    repeat (2) @(posedge core_clk);
    check(irq === want, $sformatf("%s: irq is %b, expected %0d", where, irq, want));
    if (status_irq_watch) begin
      check(status_irq_wrong == 0, $sformatf("%s: irq left %0d for %0d cycles", where,
                                             status_irq_want, status_irq_wrong));
      status_irq_wrong = 0;
    end

    reg_read(`SW_ISL_IRQ_STATUS, value);
    check(value[0] == status_pps, $sformatf("%s: IRQ_STATUS %h, TIME expected %0d", where, value,
                                            status_pps));
    check(value[3] == status_apply_done,
          $sformatf("%s: IRQ_STATUS %h, APPLY_DONE expected %0d", where, value, status_apply_done));

    reg_read(`SW_ISL_TB_STATUS, value);
    check(value[1] == status_refused,
          $sformatf("%s: time STATUS %h, REFUSED expected %0d", where, value, status_refused));
    check(value[2] == status_pps,
          $sformatf("%s: time STATUS %h, PPS_IN expected %0d", where, value, status_pps));
    if (status_busy_known)
      check(value[0] == status_busy,
            $sformatf("%s: time STATUS %h, STEP_BUSY expected %0d", where, value, status_busy));
    check(value[11:8] == status_epoch[3:0],
          $sformatf("%s: time STATUS %h, EPOCH expected %0d", where, value, status_epoch[3:0]));
  endtask

  // ---------------------------------------------------------------------------
  // 1PPS input
  // ---------------------------------------------------------------------------
  // Both edges fall at a random point of the core period
  task automatic status_pps_edge();
    int high = $urandom_range(3, 12);
    int low = $urandom_range(4, 12);
    @(posedge core_clk);
    #($urandom_range(50000, 2500000));
    pps_in = 1'b1;
    repeat (high) @(posedge core_clk);
    #($urandom_range(50000, 2500000));
    pps_in = 1'b0;
    repeat (low + 8) @(posedge core_clk);
  endtask

  task automatic status_count_check(string where);
    int unsigned value;
    reg_read(`SW_ISL_TB_PPS_IN_COUNT, value);
    check(value == (status_captures & 32'hFFFF),
          $sformatf("%s: PPS_IN_COUNT %0d, expected %0d", where, value, status_captures & 32'hFFFF));
  endtask

  task automatic status_set_ctrl(int unsigned value);
    status_ctrl = value;
    reg_write(`SW_ISL_TB_CTRL, value);
  endtask

  // Edges with capture off, with capture but no flag, then with both enables
  task automatic status_pps_phase(int round);
    int unsigned out_enable = $urandom_range(0, 1);
    int edges = $urandom_range(1, 3);
    bit enable_late = ($urandom_range(0, 2) == 0);
    longint before_ns;
    longint after_ns;
    longint capture_ns;
    string where;

    if ($urandom_range(0, 1)) begin
      status_set_ctrl($urandom_range(0, 1) ? `SW_ISL_TB_CTRL_PPS_IN_IRQ_EN : 0);
      status_pps_edge();
      where = $sformatf("round %0d, 1PPS edge with CTRL %h", round, status_ctrl);
      status_count_check(where);
      status_expect(where);
    end
    if ($urandom_range(0, 1)) begin
      status_set_ctrl(`SW_ISL_TB_CTRL_PPS_IN_EN | out_enable);
      status_pps_edge();
      status_captures++;
      where = $sformatf("round %0d, 1PPS edge with CTRL %h", round, status_ctrl);
      status_count_check(where);
      status_expect(where);
    end

    status_irq_watch = 0;
    status_irq_enable = enable_late ? 0 : `SW_ISL_IRQ_TIME;
    reg_write(`SW_ISL_IRQ_ENABLE, status_irq_enable);
    status_set_ctrl(`SW_ISL_TB_CTRL_PPS_IN_EN | `SW_ISL_TB_CTRL_PPS_IN_IRQ_EN | out_enable);
    for (int n = 0; n < edges; n++) begin
      if (n == edges - 1) status_ptp(`SW_ISL_TB_TIME_NS, before_ns);
      status_pps_edge();
      status_captures++;
      status_pps = 1;
    end
    status_ptp(`SW_ISL_TB_TIME_NS, after_ns);
    where = $sformatf("round %0d, %0d 1PPS edges with CTRL %h", round, edges, status_ctrl);
    status_count_check(where);
    status_arm();
    status_expect(where);

    // The last capture lies between the time reads around its edge
    status_ptp(`SW_ISL_TB_PPS_IN_NS, capture_ns);
    check(capture_ns >= before_ns - 2 && capture_ns <= after_ns,
          $sformatf("%s: capture at PTP %0d ns, edge between %0d and %0d ns", where, capture_ns,
                    before_ns, after_ns));
    $display("INFO tb_status round %0d: 1PPS capture %0d ns after the time read before the edge, %0d ns before the one after",
             round, capture_ns - before_ns, after_ns - capture_ns);

    if (enable_late) begin
      status_irq_watch = 0;
      status_irq_enable = `SW_ISL_IRQ_TIME;
      reg_write(`SW_ISL_IRQ_ENABLE, status_irq_enable);
      status_arm();
      status_expect($sformatf("round %0d, TIME enabled after the capture", round));
    end
  endtask

  // ---------------------------------------------------------------------------
  // REFUSED
  // ---------------------------------------------------------------------------
  // A step far ahead keeps STEP_BUSY set for the round, and a SET or STEP
  // command meanwhile is refused
  task automatic status_refuse_phase(int round, longint step_offset);
    int unsigned value;
    int unsigned command;
    longint offset_now;
    string where;
    int polls = 0;

    schedule_step(step_offset, STATUS_STEP_LEAD_NS);
    do begin
      reg_read(`SW_ISL_TB_STATUS, value);
      polls++;
    end while (!value[0] && polls < 10);
    check(value[0], $sformatf("round %0d: time STATUS %h after a STEP command", round, value));
    status_busy = 1;
    status_busy_known = 1;
    status_expect($sformatf("round %0d, STEP command accepted", round));
    status_read_offset(offset_now);
    check(offset_now == status_offset,
          $sformatf("round %0d: OFFSET %0d before the step instant, expected %0d", round,
                    offset_now, status_offset));

    if ($urandom_range(0, 1)) begin
      reg_write(`SW_ISL_TB_SET_NS, $urandom_range(0, 999_999_999));
      reg_write(`SW_ISL_TB_SET_SEC_LO, $urandom_range(1, 100000));
      reg_write(`SW_ISL_TB_SET_SEC_HI, 0);
      command = `SW_ISL_TB_COMMAND_SET;
    end else begin
      longint step_ns;
      status_ptp(`SW_ISL_TB_TIME_NS, step_ns);
      step_ns += $urandom_range(5000, 20000);
      reg_write(`SW_ISL_TB_STEP_NS, step_ns % 1000000000);
      reg_write(`SW_ISL_TB_STEP_SEC_LO, step_ns / 1000000000);
      reg_write(`SW_ISL_TB_STEP_OFFSET_LO, $urandom_range(1000, 900000));
      reg_write(`SW_ISL_TB_STEP_OFFSET_HI, 0);
      command = `SW_ISL_TB_COMMAND_STEP;
    end
    reg_write(`SW_ISL_TB_COMMAND, command | ($urandom & 32'hFFFF_FFF0));
    status_refused = 1;
    where = $sformatf("round %0d, %s while STEP_BUSY", round,
                      command == `SW_ISL_TB_COMMAND_SET ? "SET" : "STEP");
    status_expect(where);
    status_read_offset(offset_now);
    check(offset_now == status_offset,
          $sformatf("%s: OFFSET %0d, expected %0d", where, offset_now, status_offset));
  endtask

  // ---------------------------------------------------------------------------
  // Register traffic with both flags set
  // ---------------------------------------------------------------------------
  typedef enum {
    STATUS_TB_RW,
    STATUS_TB_COMMAND,
    STATUS_TB_RO,
    STATUS_TB_READ,
    STATUS_UNIT_WRITE,
    STATUS_UNIT_READ
  } status_kind_e;

  typedef struct {
    status_kind_e kind;
    int unsigned  addr;
    int unsigned  mask;
  } status_action_t;

  // Writable time base registers and their fields
  function automatic void status_rw_list(ref status_action_t list[$]);
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_CTRL,           32'h0000_0007});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_SET_NS,         32'h3FFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_SET_SEC_LO,     32'hFFFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_SET_SEC_HI,     32'h0000_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_INC_FRAC,       32'hFFFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_INC_NS,         32'h0000_00FF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_STEP_NS,        32'h3FFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_STEP_SEC_LO,    32'hFFFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_STEP_SEC_HI,    32'h0000_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_STEP_OFFSET_LO, 32'hFFFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_STEP_OFFSET_HI, 32'hFFFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_SLEW_DELTA,     32'hFFFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_SLEW_CYCLES,    32'hFFFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_PPS_OFFSET,     32'h3FFF_FFFF});
    list.push_back('{STATUS_TB_RW, `SW_ISL_TB_PPS_WIDTH,      32'h3FFF_FFFF});
    list.push_back('{STATUS_TB_COMMAND, `SW_ISL_TB_COMMAND,   32'h0000_0000});
  endfunction

  // Read-only words and holes of the time base window
  function automatic int unsigned status_ro_address();
    int unsigned holes[10] = '{32'h0100C, 32'h0102C, 32'h0103C, 32'h0104C, 32'h01064, 32'h0107C,
                               32'h0108C, 32'h010AC, 32'h01140, 32'h01FFC};
    int unsigned named[10] = '{`SW_ISL_TB_TIME_NS, `SW_ISL_TB_TIME_SEC_LO, `SW_ISL_TB_TIME_MONO_HI,
                               `SW_ISL_TB_SLEW_REMAIN, `SW_ISL_TB_PPS_IN_NS,
                               `SW_ISL_TB_PPS_IN_COUNT, `SW_ISL_TB_OFFSET_LO,
                               `SW_ISL_TB_OFFSET_HI, 32'h01100, 32'h01108};
    int port = $urandom_range(0, PORTS - 1);
    case ($urandom_range(0, 2))
      0:       return holes[$urandom_range(0, 9)];
      1:       return named[$urandom_range(0, 9)];
      default: return `SW_ISL_TB_SRV_STATUS(port) + 4 * $urandom_range(0, 3);
    endcase
  endfunction

  function automatic bit status_is_hole(int unsigned addr);
    if (addr >= 32'h01140) return 1;
    case (addr)
      32'h0100C, 32'h0102C, 32'h0103C, 32'h0104C, 32'h01064, 32'h0107C, 32'h0108C,
      32'h010AC: return 1;
      default: return 0;
    endcase
  endfunction

  // Words whose low 12 bits are 0x004 outside the time base window
  function automatic bit status_reserved(int unsigned addr);
    return (addr >= 32'h0A000 && addr < 32'h10000) || addr >= 32'h14000;
  endfunction

  function automatic void status_unit_list(ref int unsigned list[$]);
    list.push_back(`SW_ISL_VERSION);
    list.push_back(`SW_ISL_DMA_STATUS);
    list.push_back(`SW_ISL_PARSE_PORT(0) + `SW_ISL_PARSE_RTAG_TYPE);
    list.push_back(`SW_ISL_SID_STATUS);
    list.push_back(`SW_ISL_PT_MIN_FINAL(0));
    list.push_back(`SW_ISL_EVL_DROPS);
    list.push_back(`SW_ISL_FRER_CMD);
    list.push_back(`SW_ISL_STATS_STATUS);
    list.push_back(`SW_ISL_CORR_CMD);
    for (int p = 0; p < PORTS; p++) list.push_back(`SW_ISL_GM_BASE(p) + `SW_ISL_GM_STATUS);
    list.push_back(32'h1000 * $urandom_range(32'h0A, 32'h0F) + 4);
    list.push_back(32'h1000 * $urandom_range(32'h14, 32'h7F) + 4);
    list.push_back(32'h1000 * $urandom_range(32'h80, 32'hFF) + 4);
  endfunction

  // Shadow registers that an apply would take, put back after the write
  function automatic bit status_unit_restore(int unsigned addr);
    return addr == `SW_ISL_PARSE_PORT(0) + `SW_ISL_PARSE_RTAG_TYPE || addr == `SW_ISL_PT_MIN_FINAL(0);
  endfunction

  // Data with bits 1 and 2 set, in the range the register allows
  function automatic int unsigned status_data(int unsigned addr);
    case (addr)
      `SW_ISL_TB_INC_NS:     return ($urandom & 32'hFFFF_FF00) | 32'h06;
      `SW_ISL_TB_PPS_OFFSET: return $urandom_range(0, 999_999_000) | 32'h6;
      `SW_ISL_TB_PPS_WIDTH:  return $urandom_range(16, 999_999_000) | 32'h6;
      `SW_ISL_FRER_CMD:      return ($urandom & `SW_ISL_FRER_CMD_STREAM_MASK) | 32'h6;
      default:               return $urandom | 32'h6;
    endcase
  endfunction

  // A read right after the access: STATUS, another time base word or a 0x004
  // word of another window
  task automatic status_follow_read(string where);
    int unsigned value;
    int unsigned units[$];
    int unsigned addr;
    case ($urandom_range(0, 3))
      0, 1: addr = `SW_ISL_TB_STATUS;
      2: begin
        status_action_t list[$];
        status_rw_list(list);
        addr = $urandom_range(0, 1) ? list[$urandom_range(0, list.size() - 1)].addr :
                                      status_ro_address();
      end
      default: begin
        status_unit_list(units);
        addr = units[$urandom_range(0, units.size() - 1)];
      end
    endcase
    status_read(addr, value, status_reserved(addr), $sformatf("%s, read of %h", where, addr));
    if (addr == `SW_ISL_VERSION)
      check(value == `SW_ISL_VERSION_RESET, $sformatf("%s: VERSION reads %h", where, value));
    if (addr >= `SW_ISL_WIN_TIME && addr < `SW_ISL_WIN_DMA && status_is_hole(addr))
      check(value == 0, $sformatf("%s: time base hole %h reads %h", where, addr, value));
  endtask

  task automatic status_action(int round, status_action_t action);
    int unsigned old_value;
    int unsigned data = status_data(action.addr);
    int unsigned value;
    longint offset_now;
    bit refused = status_reserved(action.addr);
    string where = $sformatf("round %0d, write of %h to %h", round, data, action.addr);

    case (action.kind)
      STATUS_TB_RW: begin
        reg_read(action.addr, old_value);
        if (action.addr == `SW_ISL_TB_CTRL)
          check(old_value == status_ctrl,
                $sformatf("round %0d: time CTRL reads %h, expected %h", round, old_value,
                          status_ctrl));
        reg_write(action.addr, data);
        reg_read(action.addr, value);
        check(value == (data & action.mask),
              $sformatf("%s: reads back %h, expected %h", where, value, data & action.mask));
        status_follow_read(where);
        status_expect(where);
        reg_write(action.addr, old_value);
        where = $sformatf("round %0d, %h put back into %h", round, old_value, action.addr);
        status_follow_read(where);
        status_expect(where);
      end

      // SET alone, or STEP and a SLEW of SLEW_DELTA 0, either refused while
      // the step is pending
      STATUS_TB_COMMAND: begin
        data = ($urandom & 32'hFFFF_FFF0) | 32'h6 | $urandom_range(0, 1);
        where = $sformatf("round %0d, write of %h to COMMAND", round, data);
        reg_write(action.addr, data);
        reg_read(action.addr, value);
        check(value == 0, $sformatf("%s: COMMAND reads %h", where, value));
        status_follow_read(where);
        status_expect(where);
        status_read_offset(offset_now);
        check(offset_now == status_offset,
              $sformatf("%s: OFFSET %0d, expected %0d", where, offset_now, status_offset));
      end

      STATUS_TB_RO: begin
        reg_read(action.addr, old_value);
        reg_write(action.addr, data);
        reg_read(action.addr, value);
        if (status_is_hole(action.addr))
          check(value == 0, $sformatf("%s: hole reads %h", where, value));
        if (action.addr inside {`SW_ISL_TB_PPS_IN_COUNT, `SW_ISL_TB_OFFSET_LO, `SW_ISL_TB_OFFSET_HI})
          check(value == old_value,
                $sformatf("%s: read-only word changed from %h to %h", where, old_value, value));
        status_follow_read(where);
        status_expect(where);
      end

      STATUS_TB_READ: begin
        where = $sformatf("round %0d, time base reads", round);
        status_follow_read(where);
        status_follow_read(where);
        status_expect(where);
      end

      STATUS_UNIT_WRITE: begin
        if (status_unit_restore(action.addr)) reg_read(action.addr, old_value);
        status_write(action.addr, data, refused, where);
        status_follow_read(where);
        status_expect(where);
        if (status_unit_restore(action.addr)) begin
          reg_write(action.addr, old_value);
          status_expect($sformatf("round %0d, %h put back into %h", round, old_value,
                                  action.addr));
        end
      end

      default: begin
        where = $sformatf("round %0d, read of %h", round, action.addr);
        status_read(action.addr, value, refused, where);
        if (action.addr == `SW_ISL_VERSION)
          check(value == `SW_ISL_VERSION_RESET, $sformatf("%s: VERSION reads %h", where, value));
        status_follow_read(where);
        status_expect(where);
      end
    endcase
  endtask

  task automatic status_traffic_phase(int round, output int actions);
    status_action_t list[$];
    int unsigned units[$];

    status_rw_list(list);
    for (int n = 0; n < 5; n++) list.push_back('{STATUS_TB_RO, status_ro_address(), 0});
    for (int n = 0; n < 4; n++) list.push_back('{STATUS_TB_READ, `SW_ISL_TB_STATUS, 0});
    status_unit_list(units);
    foreach (units[i]) begin
      list.push_back('{STATUS_UNIT_WRITE, units[i], 0});
      list.push_back('{STATUS_UNIT_READ, units[i], 0});
    end

    for (int i = list.size() - 1; i > 0; i--) begin
      int j = $urandom_range(0, i);
      status_action_t swap = list[i];
      list[i] = list[j];
      list[j] = swap;
    end

    status_arm();
    foreach (list[i]) status_action(round, list[i]);
    actions = list.size();
  endtask

  // ---------------------------------------------------------------------------
  // W1C clears
  // ---------------------------------------------------------------------------
  // A write of 0, of read-only bits only, or refused for its strobe
  task automatic status_quiet_write(int round);
    int unsigned data;
    logic [1:0] resp;
    string where;
    case ($urandom_range(0, 3))
      0: data = 0;
      1: begin
        int unsigned single[6] = '{32'h1, 32'h8, 32'h10, 32'hF00, 32'hF0000, 32'h1_0019};
        data = single[$urandom_range(0, 5)];
      end
      2: data = $urandom & ~32'h6;
      default: data = $urandom | 32'h6;
    endcase
    if (data & 32'h6) begin
      logic [3:0] strobe = 4'($urandom_range(0, 14));
      reg_write_resp(`SW_ISL_TB_STATUS, data, resp, strobe);
      where = $sformatf("round %0d, write of %h to STATUS with strobe %b", round, data, strobe);
      check(resp == 2'b10, $sformatf("%s: answered %0d", where, resp));
    end else begin
      where = $sformatf("round %0d, write of %h to STATUS", round, data);
      reg_write(`SW_ISL_TB_STATUS, data);
    end
    status_expect(where);
  endtask

  task automatic status_clear(int round, int unsigned bits);
    int unsigned data = $urandom_range(0, 1) ? bits : ($urandom & ~32'h6) | bits;
    status_irq_watch = 0;
    reg_write(`SW_ISL_TB_STATUS, data);
    if (bits & 32'h2) status_refused = 0;
    if (bits & 32'h4) status_pps = 0;
    status_arm();
    status_expect($sformatf("round %0d, W1C write of %h to STATUS", round, data));
  endtask

  task automatic status_clear_phase(int round, bit hold_by_apply, output string order);
    int pick = $urandom_range(0, 2);
    repeat ($urandom_range(1, 3)) status_quiet_write(round);

    // APPLY_DONE, still set from the apply of the bring-up, holds irq
    if (hold_by_apply) begin
      status_irq_enable = `SW_ISL_IRQ_TIME | `SW_ISL_IRQ_APPLY_DONE;
      reg_write(`SW_ISL_IRQ_ENABLE, status_irq_enable);
      status_expect($sformatf("round %0d, APPLY_DONE enabled", round));
    end

    case (pick)
      0: begin
        order = "REFUSED, PPS_IN";
        status_clear(round, `SW_ISL_TB_STATUS_REFUSED);
        repeat ($urandom_range(1, 2)) status_quiet_write(round);
        status_clear(round, `SW_ISL_TB_STATUS_PPS_IN);
      end
      1: begin
        order = "PPS_IN, REFUSED";
        status_clear(round, `SW_ISL_TB_STATUS_PPS_IN);
        repeat ($urandom_range(1, 2)) status_quiet_write(round);
        status_clear(round, `SW_ISL_TB_STATUS_REFUSED);
      end
      default: begin
        order = "both";
        status_clear(round, `SW_ISL_TB_STATUS_REFUSED | `SW_ISL_TB_STATUS_PPS_IN);
      end
    endcase
    repeat ($urandom_range(1, 2)) status_quiet_write(round);

    if (hold_by_apply) begin
      status_irq_watch = 0;
      reg_write(`SW_ISL_IRQ_STATUS, `SW_ISL_IRQ_APPLY_DONE);
      status_apply_done = 0;
      status_arm();
      status_expect($sformatf("round %0d, APPLY_DONE cleared", round));
      status_irq_enable = `SW_ISL_IRQ_TIME;
      reg_write(`SW_ISL_IRQ_ENABLE, status_irq_enable);
      status_expect($sformatf("round %0d, APPLY_DONE disabled", round));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  // Each round sets REFUSED and PPS_IN in random order, sends register traffic
  // that must leave both alone, and clears them by W1C writes
  task automatic test_tb_status();
    int rounds = 8;
    int apply_round;
    void'($value$plusargs("rounds=%d", rounds));
    apply_round = $urandom_range(0, rounds - 1);

    default_clocks();
    bring_up();
    status_apply_done = 1;
    status_irq_enable = 0;
    reg_write(`SW_ISL_IRQ_ENABLE, 0);
    status_busy_known = 1;
    status_arm();
    status_expect("after the bring-up");
    status_count_check("after the bring-up");

    for (int round = 0; round < rounds; round++) begin
      longint step_offset;
      bit     refuse_first;
      int     checks_before;
      int     expects_before;
      int     actions;
      real    start_fs;
      real    traffic_fs;
      longint offset_now;
      string  order;

      step_offset    = longint'($urandom_range(0, 4000)) - 2000;
      refuse_first   = $urandom_range(0, 1);
      checks_before  = checks;
      expects_before = status_expects;
      start_fs       = $realtime;

      if (refuse_first) begin
        status_refuse_phase(round, step_offset);
        status_pps_phase(round);
      end else begin
        status_pps_phase(round);
        status_refuse_phase(round, step_offset);
      end

      traffic_fs = $realtime;
      status_traffic_phase(round, actions);
      traffic_fs = $realtime - traffic_fs;
      status_clear_phase(round, round == apply_round, order);

      // The step takes effect and clears STEP_BUSY without a refusal
      status_irq_watch = 0;
      wait_step_done();
      status_busy = 0;
      status_epoch++;
      status_offset += step_offset;
      status_arm();
      status_expect($sformatf("round %0d, step done", round));
      status_read_offset(offset_now);
      check(offset_now == status_offset,
            $sformatf("round %0d: OFFSET %0d after a step by %0d, expected %0d", round,
                      offset_now, step_offset, status_offset));

      $display("MEASURE tb_status round %0d: %s first, %0d register actions in %0.0f ns, clears %s, %0d flag checks, %0d checks, %0.0f ns",
               round, refuse_first ? "REFUSED" : "PPS_IN", actions, traffic_fs / 1.0e6, order,
               status_expects - expects_before, checks - checks_before,
               ($realtime - start_fs) / 1.0e6);
    end

    status_irq_watch = 0;
    drain();
    check(isl_model_stat(6) == rounds,
          $sformatf("%0.0f step markers for %0d steps", isl_model_stat(6), rounds));
    finish_test(1000 * rounds);
  endtask
