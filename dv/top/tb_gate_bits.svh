// =============================================================================
// tb_gate_bits.svh : frame record gate bits against the gate model
// =============================================================================

  int gate_checked[PORTS];
  int gate_closed_seen[PORTS];
  int gate_guard_seen[PORTS];
  int gate_uncertain;

  // GATE_FIRST to GUARD and the time left of one FRAME record, at class tc and
  // the record's first-octet time, against the gate schedule of the record
  // model. A transition within 0.01 ns of a sampled octet can fall either way,
  // so such a record is counted and not compared.
  function automatic void check_gate_record(record_t r, int tc, real first);
    int port = int'(r.word[0][21:20]);
    int expected;
    int unsigned code;
    bit left_ok = 0;

    expected = isl_rec_gate_record(port, tc, first, int'(r.word[2][13:0]), 0.01);
    if (expected[4]) begin
      gate_uncertain++;
      return;
    end
    gate_checked[port]++;
    if (expected[2]) gate_closed_seen[port]++;
    if (expected[3]) gate_guard_seen[port]++;

    // Gate bits
    check(r.word[3][62:59] == expected[3:0],
          $sformatf("port %0d record at %0.3f ns (class %0d, epoch %0d, %0d octets): GUARD, CLOSED, LAST, FIRST %b, model %b",
                    port, first, tc, r.word[0][25:22], r.word[2][13:0], r.word[3][62:59],
                    expected[3:0]));

    // Time left, any of the model's four candidate codes
    code = {r.word[0][31:28], r.word[0][47:46]};
    for (int k = 0; k < 4; k++) if (code == ((expected >> (5 + 6 * k)) & 63)) left_ok = 1;
    check(left_ok, $sformatf("port %0d record at %0.3f ns: time left code %0d.%0d, model %0d.%0d",
                             port, first, code >> 2, code & 3, (expected >> 7) & 15,
                             (expected >> 5) & 3));
  endfunction

  function automatic void report_gate_bits();
    $display("MEASURE %s: gate bits of %0d %0d %0d %0d records checked by port, closed %0d %0d %0d %0d, guard %0d %0d %0d %0d, %0d near a transition",
             test_name, gate_checked[0], gate_checked[1], gate_checked[2], gate_checked[3],
             gate_closed_seen[0], gate_closed_seen[1], gate_closed_seen[2], gate_closed_seen[3],
             gate_guard_seen[0], gate_guard_seen[1], gate_guard_seen[2], gate_guard_seen[3],
             gate_uncertain);
  endfunction
