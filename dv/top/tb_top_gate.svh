// =============================================================================
// tb_top_gate.svh : gate list, comparator and preemption tests of tb_top
// =============================================================================

  import "DPI-C" function void isl_model_gate_entry(int port, int index, int gates,
                                                    real interval_ns);
  import "DPI-C" function void isl_model_gate_commit(int port, int entries, real cycle_ns,
                                                     real extension_ns, real base_ns,
                                                     real change_ns, real commit_ns,
                                                     real armed_ns);
  import "DPI-C" function void isl_model_gate_step(real instant_ns, real offset_ns,
                                                   real request_ns);
  import "DPI-C" function real isl_model_gate_change_time(real base_ns, real change_ns,
                                                          real cycle_ns);
  import "DPI-C" function int isl_model_gate_verdict(int port, real base_ns, real change_ns,
                                                     real cycle_ns, real write_from_ns,
                                                     real write_to_ns);
  import "DPI-C" function real isl_model_gate_departure(int port, real e_ns);
  import "DPI-C" function int isl_model_pt_gate_count(int port, int which);
  import "DPI-C" function void isl_model_parse_class(int port, int value);
  import "DPI-C" function void isl_model_parse_ip_types(int port, int value);
  import "DPI-C" function void isl_model_parse_cmp(int port, int index, int enable, int anchor,
                                                   int offset, int mask, int value);

  // ---------------------------------------------------------------------------
  // Gate model statistics (isl_model_stat)
  // ---------------------------------------------------------------------------
  localparam int GSTAT_CHECKED   = 13;
  localparam int GSTAT_UNCERTAIN = 14;
  localparam int GSTAT_FIRST_OFF = 15;
  localparam int GSTAT_CLOSED    = 16;
  localparam int GSTAT_GUARD     = 17;
  localparam int GSTAT_PT_GATE   = 18;
  localparam int GSTAT_CUT       = 19;
  localparam int GSTAT_RELOADED  = 20;
  localparam int GSTAT_HELD      = 21;

  // ---------------------------------------------------------------------------
  // Time on the design's scale
  // ---------------------------------------------------------------------------
  longint gate_offset_ns;

  function automatic real mono_now_ns();
    return ($realtime - core_release_fs) / 1.0e6;
  endfunction

  function automatic longint linear_now_ns();
    return longint'(mono_now_ns()) + gate_offset_ns;
  endfunction

  function automatic real fs_of_mono(real mono_ns);
    return core_release_fs + mono_ns * 1.0e6;
  endfunction

  function automatic real linear_of_fs(real t_fs);
    return (t_fs - core_release_fs) / 1.0e6 + real'(gate_offset_ns);
  endfunction

  // Step by delta_ns, lead_ns ahead, with the instant given exactly to the
  // model from the offset the testbench keeps
  task automatic gate_step(longint delta_ns, longint lead_ns);
    longint step_ptp = linear_now_ns() + lead_ns;
    real instant_ns = real'(step_ptp - gate_offset_ns);
    real request_ns = mono_now_ns();
    reg_write(`SW_ISL_TB_STEP_NS, step_ptp % 1000000000);
    reg_write(`SW_ISL_TB_STEP_SEC_LO, step_ptp / 1000000000);
    reg_write(`SW_ISL_TB_STEP_SEC_HI, 0);
    reg_write(`SW_ISL_TB_STEP_OFFSET_LO, delta_ns[31:0]);
    reg_write(`SW_ISL_TB_STEP_OFFSET_HI, delta_ns[63:32]);
    reg_write(`SW_ISL_TB_COMMAND, `SW_ISL_TB_COMMAND_STEP);
    isl_model_step(instant_ns, delta_ns, 0);
    gate_offset_ns += delta_ns;
    isl_model_gate_step(instant_ns, real'(gate_offset_ns), request_ns);
    $display("INFO step by %0d ns at monotonic %0.0f ns", delta_ns, instant_ns);
  endtask

  // ---------------------------------------------------------------------------
  // Gate lists
  // ---------------------------------------------------------------------------
  `include "tb_gate_regs.svh"

  // Random list: intervals from below a minimum frame to whole long frames,
  // cycles above and below the sum of the intervals. Long lists take short
  // intervals, so that their cycle stays within a test.
  function automatic void gate_random_list(output gate_list_t list, input int max_entries);
    longint sum = 0;
    list.entries = $urandom_range(0, 3) == 0 ? $urandom_range(1, max_entries) :
                   $urandom_range(1, max_entries < 12 ? max_entries : 12);
    list.gates = new[list.entries];
    list.interval = new[list.entries];
    for (int k = 0; k < list.entries; k++) begin
      int draw = $urandom_range(0, 9);
      list.gates[k] = draw < 3 ? 8'hFF : draw < 6 ? 8'hFF & ~(1 << $urandom_range(0, 7)) :
                      draw < 8 ? 8'h00 : $urandom_range(0, 255);
      list.interval[k] = list.entries > 24 || $urandom_range(0, 3) == 0 ? $urandom_range(64, 400) :
                         $urandom_range(150, 6000);
      sum += list.interval[k];
    end
    case ($urandom_range(0, 2))
      0: list.cycle = int'(sum);
      1: list.cycle = int'(sum) + $urandom_range(64, 3000);
      default: list.cycle = $urandom_range(64, int'(sum) > 64 ? int'(sum) : 64);
    endcase

    // A cut entry keeps at least 64 ns, so every run stays within the rules
    sum = 0;
    for (int k = 0; k < list.entries && sum < list.cycle; k++) begin
      if (sum + list.interval[k] > list.cycle && list.cycle - sum < 64) list.cycle = sum + 64;
      sum += list.interval[k];
    end
    list.extension = $urandom_range(0, 1) ? 0 : $urandom_range(0, list.cycle - 1);
    list.base = 0;
  endfunction

  // Base and change time for a change time E: the base is E itself, ahead
  // of the change time, or a cycle start of the list long before it
  function automatic longint gate_aim(inout gate_list_t list, input longint e_ns);
    longint cycles;
    if ($urandom_range(0, 2) == 0) begin
      list.base = e_ns;
      return e_ns - $urandom_range(0, 4000);
    end
    cycles = (e_ns - linear_now_ns()) / list.cycle + 1 + $urandom_range(0, 200);
    if (cycles > e_ns / list.cycle) cycles = e_ns / list.cycle;
    list.base = e_ns - cycles * list.cycle;
    return e_ns - $urandom_range(0, list.cycle - 1);
  endfunction

  function automatic void gate_fixed_list(output gate_list_t list, input int unsigned cycle,
                                          input int gates[], input int unsigned interval[],
                                          input longint base);
    list.entries = gates.size();
    list.gates = new[list.entries];
    list.interval = new[list.entries];
    foreach (gates[k]) begin
      list.gates[k] = gates[k];
      list.interval[k] = interval[k];
    end
    list.cycle = cycle;
    list.extension = 0;
    list.base = base;
  endfunction

  // Outcome a test asks of a commit, and the model's verdict. GATE_BY_RULE
  // leaves the outcome to the lead rule, which must agree with the other
  // two, and a verdict of GATE_EITHER within its margin accepts both.
  localparam int GATE_REFUSE  = 0;
  localparam int GATE_ACCEPT  = 1;
  localparam int GATE_BY_RULE = 2;
  localparam int GATE_EITHER  = 2;

  // From the call of gate_commit to its COMMIT write
  localparam longint GATE_WRITE_NS = 40;

  // Commit with change time T; accepted tells the result, and the model
  // takes the list only then
  task automatic gate_commit(int port, gate_list_t list, longint change, int expected,
                             output bit accepted);
    int unsigned earlier;
    int unsigned value;
    int unsigned high;
    int verdict;
    real departure;
    real commit_ns = mono_now_ns();
    longint expected_e = longint'(isl_model_gate_change_time(real'(list.base), real'(change),
                                                             real'(list.cycle)));
    departure = isl_model_gate_departure(port, real'(expected_e));
    gate_go(port, change, earlier, value);
    verdict = isl_model_gate_verdict(port, real'(list.base), real'(change), real'(list.cycle),
                                     linear_of_fs(gate_commit_from_fs),
                                     linear_of_fs(gate_commit_to_fs));
    check((earlier & (`SW_ISL_GM_STATUS_PENDING | `SW_ISL_GM_STATUS_REFUSED)) == 0,
          $sformatf("port %0d: STATUS %h before a commit", port, earlier));
    check(expected == GATE_BY_RULE || verdict == expected,
          $sformatf("port %0d: the lead rule gives outcome %0d to a commit the test meant as %0d (departure %0.0f ns after the write)",
                    port, verdict, expected, departure - linear_of_fs(gate_commit_to_fs)));
    accepted = !(value & `SW_ISL_GM_STATUS_REFUSED);
    check((verdict == GATE_EITHER || accepted == verdict) &&
          accepted == ((value & `SW_ISL_GM_STATUS_PENDING) != 0),
          $sformatf("port %0d: commit with change time %0d ns (E %0d ns, old list departs %0.0f ns after the write) gave STATUS %h",
                    port, change, expected_e, departure - linear_of_fs(gate_commit_to_fs),
                    value));
    if (!accepted) begin
      check(`SW_ISL_GM_STATUS_REFUSALS(value) == 1,
            $sformatf("port %0d: REFUSALS %0d after one refusal", port,
                      `SW_ISL_GM_STATUS_REFUSALS(value)));
      return;
    end
    for (int k = 0; k < list.entries; k++)
      isl_model_gate_entry(port, k, list.gates[k], real'(list.interval[k]));
    isl_model_gate_commit(port, list.entries, real'(list.cycle), real'(list.extension),
                          real'(list.base), real'(change), commit_ns, mono_now_ns());
    reg_read(gm_addr(port, `SW_ISL_GM_CHANGE_LO), value);
    reg_read(gm_addr(port, `SW_ISL_GM_CHANGE_HI), high);
    check({high, value} == expected_e, $sformatf("port %0d: CHANGE reads %0d ns, expected %0d ns",
                                                 port, {high, value}, expected_e));
  endtask

  function automatic longint gate_change_ahead(int unsigned lead_ns);
    return linear_now_ns() + lead_ns;
  endfunction

  // Wait until the armed change of a port has been made
  task automatic gate_wait_swap(int port);
    int unsigned value;
    do begin
      repeat (40) @(posedge core_clk);
      reg_read(gm_addr(port, `SW_ISL_GM_STATUS), value);
    end while (value & `SW_ISL_GM_STATUS_PENDING);
    check((value & `SW_ISL_GM_STATUS_RUNNING) != 0,
          $sformatf("port %0d: list not running after its change, STATUS %h", port, value));
  endtask

  // Operational list registers against the list that took over at E
  task automatic gate_check_oper(int port, gate_list_t list, longint e_ns);
    int unsigned value;
    int unsigned high;
    reg_read(gm_addr(port, `SW_ISL_GM_OPER_LEN), value);
    check(value == list.entries, $sformatf("port %0d: OPER_LEN %0d, committed %0d", port, value,
                                           list.entries));
    reg_read(gm_addr(port, `SW_ISL_GM_OPER_CYCLE), value);
    check(value == list.cycle, $sformatf("port %0d: OPER_CYCLE %0d, committed %0d", port, value,
                                         list.cycle));
    reg_read(gm_addr(port, `SW_ISL_GM_OPER_EXT), value);
    check(value == list.extension, $sformatf("port %0d: OPER_EXT %0d, committed %0d", port, value,
                                             list.extension));
    reg_read(gm_addr(port, `SW_ISL_GM_OPER_BASE_LO), value);
    reg_read(gm_addr(port, `SW_ISL_GM_OPER_BASE_HI), high);
    check({high, value} == e_ns, $sformatf("port %0d: OPER_BASE %0d ns, change time %0d ns", port,
                                           {high, value}, e_ns));
    for (int k = 0; k < list.entries; k++) begin
      int unsigned gates;
      reg_write(gm_addr(port, `SW_ISL_GM_INDEX), k | `SW_ISL_GM_INDEX_OPER);
      reg_read(gm_addr(port, `SW_ISL_GM_GATES), gates);
      reg_read(gm_addr(port, `SW_ISL_GM_INTERVAL), value);
      check(gates == list.gates[k] && value == list.interval[k],
            $sformatf("port %0d: operational entry %0d reads %h and %0d ns, committed %h and %0d ns",
                      port, k, gates, value, list.gates[k], list.interval[k]));
    end
  endtask

  // Random list on every port with its change time E between lead_ns and
  // lead_ns + span_ns ahead; one port takes a long list
  task automatic gate_random_all(int max_entries, int unsigned lead_ns, int unsigned span_ns);
    bit accepted;
    int long_port = $urandom_range(0, PORTS - 1);
    for (int p = 0; p < PORTS; p++) begin
      gate_list_t list;
      longint change;
      gate_random_list(list, p == long_port ? max_entries : 16);
      gate_write(p, list);
      change = gate_aim(list, gate_change_ahead(lead_ns + $urandom_range(0, span_ns)));
      gate_write_base(p, list.base);
      $display("INFO port %0d: gate list of %0d entries, cycle %0d ns, extension %0d ns, base %0d ns, change time %0d ns",
               p, list.entries, list.cycle, list.extension, list.base, change);
      gate_commit(p, list, change, GATE_BY_RULE, accepted);
    end
  endtask

  task automatic gate_wait_swaps();
    for (int p = 0; p < PORTS; p++) gate_wait_swap(p);
    repeat (2000) @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Comparators
  // ---------------------------------------------------------------------------
  // Random settings, class map and IP EtherTypes on every port, most
  // comparator values taken from template headers so that some match;
  // applied before traffic. Moved, swapped and shared IP EtherTypes leave
  // the templates' IP headers unrecognized, or only their IPv6 ones.
  task automatic cmp_random_all();
    int unsigned ip_types[4] = '{`SW_ISL_PARSE_IP_TYPES_RESET, 32'h88B6_88B5, 32'h0800_86DD,
                                 32'h86DD_86DD};
    for (int p = 0; p < PORTS; p++) begin
      int unsigned class_map = $urandom & 32'h07FF_FFFF;
      int unsigned types = ip_types[$urandom_range(0, 5) < 3 ? 0 : $urandom_range(1, 3)];
      reg_write(`SW_ISL_PARSE_PORT(p) + `SW_ISL_PARSE_CLASS, class_map);
      reg_write(`SW_ISL_PARSE_PORT(p) + `SW_ISL_PARSE_IP_TYPES, types);
      isl_model_parse_class(p, int'(class_map));
      isl_model_parse_ip_types(p, int'(types));
    end
    for (int p = 0; p < PORTS; p++)
      for (int i = 0; i < `SW_ISL_PARSE_CMPS; i++) begin
        int enable = $urandom_range(0, 4) != 0;
        int anchor = $urandom_range(0, 3);
        int offset = $urandom_range(0, 3) == 0 ? $urandom_range(0, 200) : $urandom_range(0, 40);
        int unsigned mask = $urandom_range(0, 2) == 0 ? 32'hFFFF_FFFF : $urandom;
        int unsigned value = $urandom;
        if (templates.size() != 0 && $urandom_range(0, 1)) begin
          template_t t = templates[$urandom_range(0, templates.size() - 1)];
          int at = (anchor == 0 ? 0 : anchor == 1 ? 14 : anchor == 2 ? 34 : 42) + offset;
          if (at + 3 < t.octet.size())
            value = {t.octet[at], t.octet[at+1], t.octet[at+2], t.octet[at+3]};
        end
        reg_write(`SW_ISL_PARSE_PORT(p) + `SW_ISL_PARSE_CMP_CTRL(i),
                  offset | (anchor << `SW_ISL_PARSE_CMP_ANCHOR_SHIFT) |
                  (enable ? `SW_ISL_PARSE_CMP_ENABLE : 0));
        reg_write(`SW_ISL_PARSE_PORT(p) + `SW_ISL_PARSE_CMP_MASK(i), mask);
        reg_write(`SW_ISL_PARSE_PORT(p) + `SW_ISL_PARSE_CMP_VALUE(i), value);
        isl_model_parse_cmp(p, i, enable, anchor, offset, int'(mask), int'(value));
      end
    configure_ports();
  endtask

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  task automatic gate_report();
    $display("MEASURE %s: gate bits checked on %0.0f records (%0.0f near an edge), %0.0f closed at the first octet, %0.0f closing inside, %0.0f guard, %0.0f with PT_GATE, %0.0f cut, %0.0f over a step or change, %0.0f in a held entry",
             test_name, isl_model_stat(GSTAT_CHECKED), isl_model_stat(GSTAT_UNCERTAIN),
             isl_model_stat(GSTAT_FIRST_OFF), isl_model_stat(GSTAT_CLOSED),
             isl_model_stat(GSTAT_GUARD), isl_model_stat(GSTAT_PT_GATE), isl_model_stat(GSTAT_CUT),
             isl_model_stat(GSTAT_RELOADED), isl_model_stat(GSTAT_HELD));
  endtask

  // The tracker's GATE_CLOSE and GATE_RESUME counters against the checked
  // continuations, within those whose gates could go either way
  task automatic check_gate_counters();
    int unsigned value;
    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < 2; k++) begin
        int expected = isl_model_pt_gate_count(p, k);
        int either = isl_model_pt_gate_count(p, 2);
        reg_read(`SW_ISL_PT_CNT(p, `SW_ISL_PT_CNT_GATE_CLOSE + k), value);
        check(value >= expected && value <= expected + either,
              $sformatf("port %0d: tracker counter %0d reads %0d, %0d decided and %0d either way",
                        p, `SW_ISL_PT_CNT_GATE_CLOSE + k, value, expected, either));
        $display("MEASURE %s: port %0d %s %0d", test_name, p, k ? "GATE_RESUME" : "GATE_CLOSE",
                 value);
      end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Line rate with preemption on every port, random lists and comparators,
  // and a second list committed on every port while the traffic runs
  task automatic test_gate();
    real traffic_ns = 40000.0;
    default_clocks();
    port_preempt = '{1, 1, 1, 1};
    preempt_percent = 40;
    bring_up();
    cmp_random_all();
    gate_random_all(1024, 20000, 10000);
    wait_locked(60000.0);
    gate_wait_swaps();
    fork
      traffic_all(traffic_ns, 4'b1111);
      gate_random_all(64, 18000, 12000);
    join
    drain();
    gate_report();
    check(isl_model_stat(GSTAT_CHECKED) > 1000, "fewer than 1,000 records with gate bits checked");
    check(isl_model_stat(GSTAT_FIRST_OFF) > 0, "no frame started in a closed gate");
    check(isl_model_stat(GSTAT_GUARD) > 0, "no frame ran into a close");
    check(isl_model_stat(GSTAT_PT_GATE) > 0, "no preempted frame saw its gate close");
    check_gate_counters();
    check_no_drops();
    finish_test(2000);
  endtask

  // One frame on every port whose first octet precedes mono_ns by lead_ns
  task automatic frames_across(real mono_ns, real lead_ns, int length);
    for (int p = 0; p < PORTS; p++) while (pcs_backlog(p) != 0) @(posedge core_clk);
    check(mono_now_ns() < mono_ns - lead_ns - 500.0,
          $sformatf("traffic ran until %0.0f ns, past the frames at %0.0f ns", mono_now_ns(),
                    mono_ns - lead_ns));
    for (int p = 0; p < PORTS; p++) begin
      byte unsigned frame[];
      make_frame(length, frame);
      send_express_at(p, fs_of_mono(mono_ns - lead_ns), length, frame);
    end
  endtask

  // Traffic on every port until a monotonic time
  task automatic traffic_until(real mono_ns);
    if (mono_ns > mono_now_ns()) traffic_all(mono_ns - mono_now_ns(), 4'b1111);
  endtask

  // Fixed lists: class 0 closed in A for 300 ns of 2,000, every class closed
  // in B for 500 ns and in E for 300 ns
  int          gates_a[] = '{8'hFF, 8'hFE, 8'hFF, 8'h7F};
  int unsigned ivl_a[]   = '{700, 300, 600, 400};
  int          gates_b[] = '{8'h00, 8'hFF};
  int unsigned ivl_b[]   = '{500, 1500};
  int          gates_e[] = '{8'h00, 8'hFF};
  int unsigned ivl_e[]   = '{300, 1700};

  task automatic gate_change_setup();
    default_clocks();
    port_preempt = '{1, 1, 1, 1};
    preempt_percent = 30;
    bring_up();
    cmp_random_all();
    wait_locked(60000.0);
  endtask

  // List on every port from the change time T, base and cycle as given
  task automatic gate_fixed_all(int gates[], int unsigned interval[], longint base,
                                int unsigned extension, longint change);
    bit accepted;
    for (int p = 0; p < PORTS; p++) begin
      gate_list_t list;
      gate_fixed_list(list, 2000, gates, interval, base);
      list.extension = extension;
      gate_write(p, list);
      gate_commit(p, list, change, GATE_ACCEPT, accepted);
    end
  endtask

  // Changes inside frames, refusals, admin writes while a change is pending
  // and an extended last cycle, every record's gate bits checked
  task automatic test_gate_change();
    gate_list_t lists[PORTS];
    gate_list_t list;
    bit accepted;
    int unsigned value;
    int unsigned longest;
    real e_mono;
    longint change;
    gate_change_setup();

    // List A on every port, then list B whose change time falls inside a
    // 1,518-octet frame on every port at once
    gate_fixed_all(gates_a, ivl_a, 0, 0, gate_change_ahead(20000));
    gate_wait_swaps();
    change = (gate_change_ahead(30000) / 2000) * 2000 + 700;
    gate_fixed_all(gates_b, ivl_b, change, 0, change);
    e_mono = real'(change - gate_offset_ns);
    traffic_until(e_mono - 6000.0);
    frames_across(e_mono, 200.0, 1518);
    gate_wait_swaps();
    traffic_all(3000.0, 4'b1111);

    // Refused: the change leaves less than the lead, so the old list stays
    for (int p = 0; p < PORTS; p++) begin
      gate_fixed_list(list, 2000, gates_a, ivl_a, 0);
      gate_write(p, list);
      gate_commit(p, list, gate_change_ahead(6000), GATE_REFUSE, accepted);
    end
    traffic_all(8000.0, 4'b1111);
    for (int p = 0; p < PORTS; p++) begin
      gate_fixed_list(list, 2000, gates_b, ivl_b, change);
      gate_check_oper(p, list, change);
    end

    // Admin writes while a change is pending are refused and leave the list
    for (int p = 0; p < PORTS; p++) begin
      gate_random_list(lists[p], 16);
      gate_write(p, lists[p]);
      change = gate_aim(lists[p], gate_change_ahead(25000));
      gate_write_base(p, lists[p].base);
      gate_commit(p, lists[p], change, GATE_ACCEPT, accepted);
    end
    for (int p = 0; p < PORTS; p++) begin
      int unsigned gates;
      int unsigned interval;
      reg_write(gm_addr(p, `SW_ISL_GM_STATUS), `SW_ISL_GM_STATUS_REFUSED);
      reg_write(gm_addr(p, `SW_ISL_GM_INDEX), 0);
      reg_write(gm_addr(p, `SW_ISL_GM_GATES), ~lists[p].gates[0] & 8'hFF);
      reg_write(gm_addr(p, `SW_ISL_GM_INTERVAL), lists[p].interval[0] + 100);
      reg_read(gm_addr(p, `SW_ISL_GM_STATUS), value);
      check((value & `SW_ISL_GM_STATUS_REFUSED) != 0 && (value & `SW_ISL_GM_STATUS_PENDING) != 0,
            $sformatf("port %0d: admin write while pending gave STATUS %h", p, value));
      reg_write(gm_addr(p, `SW_ISL_GM_INDEX), 0);
      reg_read(gm_addr(p, `SW_ISL_GM_GATES), gates);
      reg_read(gm_addr(p, `SW_ISL_GM_INTERVAL), interval);
      check(gates == lists[p].gates[0] && interval == lists[p].interval[0],
            $sformatf("port %0d: admin entry 0 reads %h and %0d ns after a refused write, committed %h and %0d ns",
                      p, gates, interval, lists[p].gates[0], lists[p].interval[0]));
    end
    traffic_all(20000.0, 4'b1111);
    gate_wait_swaps();

    // An extended last cycle: list E with an extension of 1,500 ns, then a
    // change 1,000 ns into its cycle, which holds entry 1 from S + 2,000 to E.
    // The random lists before it may hold their own last entry for up to a
    // cycle before E, and the lead counts from that hold, so E is placed
    // their longest cycle further ahead.
    longest = 0;
    for (int p = 0; p < PORTS; p++) if (lists[p].cycle > longest) longest = lists[p].cycle;
    gate_fixed_all(gates_e, ivl_e, 0, 1500, gate_change_ahead(20000 + longest));
    gate_wait_swaps();
    gate_fixed_all(gates_a, ivl_a, 1000, 0, gate_change_ahead(20000));
    traffic_all(23000.0, 4'b1111);
    gate_wait_swaps();
    drain();
    gate_report();
    check(isl_model_stat(GSTAT_RELOADED) >= PORTS, $sformatf(
          "%0.0f records span a change, fewer than the ports", isl_model_stat(GSTAT_RELOADED)));
    check(isl_model_stat(GSTAT_CUT) > 0, "no time left cut at a change");
    check(isl_model_stat(GSTAT_HELD) > 0, "no frame in the held entry of an extended cycle");
    finish_test(2000);
  endtask

  // A backward step 500 ns before a change time and a forward step past it
  // under traffic, then a port reset alone while its list runs
  task automatic test_gate_step();
    longint change;
    gate_change_setup();
    gate_fixed_all(gates_e, ivl_e, 0, 0, gate_change_ahead(20000));
    gate_wait_swaps();
    change = gate_change_ahead(24000);
    gate_fixed_all(gates_a, ivl_a, 0, 0, change);
    change = longint'(isl_model_gate_change_time(0.0, real'(change), 2000.0));
    fork
      traffic_all(26000.0, 4'b1111);
      begin
        gate_step(-2500, change - 500 - linear_now_ns());
        wait_step_done();
        gate_step(5000, 1500);
        wait_step_done();
      end
    join
    gate_wait_swaps();

    fork
      traffic_all(12000.0, 4'b1111);
      begin
        repeat (1500) @(posedge core_clk);
        isl_model_allow_unlocked(1);
        port_reset(2);
      end
    join
    drain();
    gate_report();
    check(isl_model_stat(6) == 2, $sformatf("%0.0f step markers", isl_model_stat(6)));
    check(isl_model_stat(GSTAT_RELOADED) >= PORTS, $sformatf(
          "%0.0f records span a change or step, fewer than the ports", isl_model_stat(GSTAT_RELOADED)));
    check(isl_model_stat(GSTAT_CUT) > 0, "no time left cut at a change or step");
    finish_test(2000);
  endtask

  // List from a case file: a line of cycle, extension and the lead of the
  // base time over the change time, then a line of gates and interval per entry
  task automatic gate_read_list(string path, output gate_list_t list, output int unsigned lead);
    int fd = $fopen(path, "r");
    int unsigned gates;
    int unsigned interval;
    int gates_q[$];
    int unsigned interval_q[$];
    if (fd == 0) $fatal(1, "cannot open gate list %s", path);
    if ($fscanf(fd, "%d %d %d", list.cycle, list.extension, lead) != 3)
      $fatal(1, "gate list %s has no cycle line", path);
    while ($fscanf(fd, "%h %d", gates, interval) == 2) begin
      gates_q.push_back(int'(gates));
      interval_q.push_back(interval);
    end
    $fclose(fd);
    list.entries = gates_q.size();
    list.gates = new[list.entries];
    list.interval = new[list.entries];
    foreach (gates_q[k]) begin
      list.gates[k] = gates_q[k];
      list.interval[k] = interval_q[k];
    end
    list.base = 0;
  endtask

  // A long list on port 3 whose base time is its change time, given ahead of
  // it, with a long extension, then a one-entry list committed under traffic.
  // The second change falls in the long list's first cycle with r below the
  // extension, so the held entry of its extended last cycle would start
  // before that commit, and the commit is refused. The long list must then
  // run its normal cycles on every record.
  task automatic test_gate_late_base();
    gate_list_t list;
    gate_list_t case_list;
    string path;
    int unsigned lead;
    longint change;
    longint case_e;
    bit accepted;
    if (!$value$plusargs("gate_list=%s", path)) path = "dv/tests/cases/gate_late_base.txt";
    gate_change_setup();
    preempt_percent = 40;

    // Fixed list A on ports 0 to 2, the case list on port 3
    for (int p = 0; p < PORTS - 1; p++) begin
      gate_fixed_list(list, 2000, gates_a, ivl_a, 0);
      gate_write(p, list);
      gate_commit(p, list, gate_change_ahead(20000), GATE_ACCEPT, accepted);
    end
    gate_read_list(path, case_list, lead);
    gate_write(PORTS - 1, case_list);
    case_list.base = gate_change_ahead(20000);
    change = case_list.base - lead;
    case_e = case_list.base;
    gate_write_base(PORTS - 1, case_list.base);
    $display("INFO port %0d: gate list of %0d entries, cycle %0d ns, extension %0d ns, base %0d ns, change time %0d ns",
             PORTS - 1, case_list.entries, case_list.cycle, case_list.extension, case_list.base,
             change);
    gate_commit(PORTS - 1, case_list, change, GATE_ACCEPT, accepted);
    gate_wait_swaps();

    fork
      traffic_all(40000.0, 4'b1111);
      begin
        repeat (2000) @(posedge core_clk);
        gate_fixed_list(list, 5550, '{8'hFE}, '{5550}, 3555);
        list.extension = 710;
        gate_write(PORTS - 1, list);
        change = gate_change_ahead(25000);
        $display("INFO port %0d: gate list of 1 entries, cycle 5550 ns, extension 710 ns, base 3555 ns, change time %0d ns",
                 PORTS - 1, change);
        gate_commit(PORTS - 1, list, change, GATE_REFUSE, accepted);
      end
    join
    drain();
    gate_check_oper(PORTS - 1, case_list, case_e);
    gate_report();
    check(isl_model_stat(GSTAT_CHECKED) > 1000, "fewer than 1,000 records with gate bits checked");
    check(isl_model_stat(GSTAT_FIRST_OFF) > 0, "no frame started in a closed gate");
    check(isl_model_stat(GSTAT_HELD) == 0, $sformatf("%0.0f records in a held entry after a refusal",
                                                    isl_model_stat(GSTAT_HELD)));
    check_gate_counters();
    check_no_drops();
    finish_test(2000);
  endtask

  // Commit list E on a port at a change time r = 1,000 ns after the start of
  // an old cycle, so that the hold of the extended last cycle starts at that
  // cycle start. The COMMIT write is timed to leave lead_ns before the hold.
  // The list's cycles start at multiples of 2,000 ns.
  task automatic gate_commit_before_hold(int port, longint lead_ns, int expected,
                                         output longint e_ns);
    gate_list_t list;
    longint hold;
    bit accepted;
    hold = ((linear_now_ns() + 16384 + lead_ns + 1000) / 2000 + 1) * 2000;
    e_ns = hold + 1000;
    gate_fixed_list(list, 2000, gates_e, ivl_e, e_ns);
    gate_write(port, list);
    while (linear_now_ns() < hold - 16384 - lead_ns - GATE_WRITE_NS) @(posedge core_clk);
    gate_commit(port, list, e_ns - 500, expected, accepted);
    $display("INFO port %0d: hold from %0d ns, change time %0d ns, COMMIT written %0.0f ns ahead of the hold, %s",
             port, hold, e_ns, real'(hold) - linear_of_fs(gate_commit_to_fs),
             accepted ? "accepted" : "refused");
  endtask

  // List A with an extension of 1,800 ns on every port. Each port first asks
  // for a change whose hold would start 300 ns inside the lead, which is
  // refused, and then for one whose hold starts 200 to 1,400 ns after it,
  // which is accepted. Every record through each hold is checked.
  task automatic test_gate_late_accept();
    gate_list_t list;
    longint e_ns[PORTS];
    gate_change_setup();
    gate_fixed_all(gates_a, ivl_a, 0, 1800, gate_change_ahead(20000));
    gate_wait_swaps();

    fork
      traffic_all(45000.0, 4'b1111);
      for (int p = 0; p < PORTS; p++) begin
        gate_commit_before_hold(p, -300, GATE_REFUSE, e_ns[p]);
        gate_commit_before_hold(p, 200 + 400 * p, GATE_ACCEPT, e_ns[p]);
      end
    join
    drain();
    for (int p = 0; p < PORTS; p++) begin
      gate_fixed_list(list, 2000, gates_e, ivl_e, e_ns[p]);
      gate_check_oper(p, list, e_ns[p]);
    end
    gate_report();
    check(isl_model_stat(GSTAT_CHECKED) > 1000, "fewer than 1,000 records with gate bits checked");
    check(isl_model_stat(GSTAT_HELD) > 0, "no frame in the held entry of an extended cycle");
    check(isl_model_stat(GSTAT_RELOADED) > 0, "no record spans a change");
    check_gate_counters();
    check_no_drops();
    finish_test(2000);
  endtask
