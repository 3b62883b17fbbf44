// =============================================================================
// tb.sv : receive FIFO testbench, two clocks and one-sided resets
// =============================================================================

`timescale 1ns / 1fs

module tb;

  localparam WIDTH = 106;
  localparam ADDR_W = 4;
  localparam MIN_READS = 20000;
  localparam MIN_RESETS = 20;
  localparam RUN_CYCLES = 150000;
  localparam GEN_W = 16;
  localparam TAG_W = 32;

  // -------------------------------------------------------------------------
  // Clocks 100 ppm above and below nominal, swapped halfway through
  // -------------------------------------------------------------------------
  reg  wr_clk = 0;
  reg  rd_clk = 0;
  real wr_half;
  real rd_half;

  // The write clock can stop low, as a receive clock does in a cut
  bit wr_hold = 0;

  initial begin
    wr_half = 1.28 * (1.0 + 100e-6);
    rd_half = 1.28 * (1.0 - 100e-6);
    forever begin
      #(wr_half);
      if (wr_clk || !wr_hold) wr_clk = ~wr_clk;
    end
  end

  initial begin
    #0.37;
    forever #(rd_half) rd_clk = ~rd_clk;
  end

  longint wr_edges = 0;
  longint rd_edges = 0;
  longint wr_edges_half = 0;
  longint rd_edges_half = 0;
  always @(posedge wr_clk) wr_edges++;
  always @(posedge rd_clk) rd_edges++;

  reg              wr_rst_n = 0;
  reg              rd_rst_n = 0;
  reg              s_valid = 0;
  reg  [WIDTH-1:0] s_data = '0;
  wire             wr_open;
  wire             wr_overflow;
  wire             m_valid;
  reg              m_ready = 0;
  wire [WIDTH-1:0] m_data;
  wire             m_src_reset;

  isl_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .s_valid    (s_valid),
      .s_data     (s_data),
      .wr_open    (wr_open),
      .wr_overflow(wr_overflow),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_data),
      .m_src_reset(m_src_reset)
  );

  // -------------------------------------------------------------------------
  // Scoreboard
  // -------------------------------------------------------------------------
  // Every word carries a unique tag and the reset generation it was written
  // in. A reset of either side starts a new generation, which the writer
  // takes up once it sees its side closed. Words of an older generation may
  // be lost but never read once the read side has seen the flush, and every
  // word of the newest generation is read exactly once.
  typedef struct {
    int unsigned tag;
    int unsigned gen;
  } word_t;

  word_t       accepted                [$];
  // Words of the last edge before a cut, read before the writer scores them
  int unsigned read_early              [$];
  int unsigned generation = 0;
  int unsigned min_gen = 0;
  int unsigned next_tag = 1;
  int          reads = 0;
  int          errors = 0;
  int          overflows = 0;
  int          resets_wr = 0;
  int          resets_rd = 0;
  int          first_cycle_writes = 0;
  int          first_cycle_reads = 0;
  int          first_cycle_alone = 0;
  bit          wr_reopen_on = 0;
  int          wr_reopen_edges = 0;
  int          wr_reopen_min = 1000;
  int          wr_reopen_max = 0;
  int          rd_up_cycles = 0;
  bit          traffic_on = 1;
  bit          pending_valid = 0;
  word_t       pending_word;
  int          fill_mode = 0;
  int unsigned writer_gen = 0;
  int unsigned last_read_tag = 0;
  int          cuts = 0;

  function automatic [WIDTH-1:0] make_word(int unsigned tag, int unsigned gen);
    logic [WIDTH-1:0] word;
    word = {$urandom(), $urandom(), $urandom(), $urandom()};
    word[TAG_W-1:0] = tag;
    word[TAG_W+GEN_W-1:TAG_W] = GEN_W'(gen);
    // Check field over the tag so a corrupted word is caught
    word[WIDTH-1:WIDTH-TAG_W] = tag ^ 32'hA5A5_5A5A;
    return word;
  endfunction

  // Writer: presents a word in most cycles, and in every cycle while its
  // side is closed, so also in the first cycle after it opens again.
  always @(posedge wr_clk) begin
    if (pending_valid) begin
      if (wr_overflow) overflows++;
      else if (read_early.size() != 0 && read_early[0] == pending_word.tag) void'(read_early.pop_front());
      else accepted.push_back(pending_word);
      pending_valid <= 0;
    end
    if (s_valid && wr_open && wr_rst_n) begin
      pending_valid <= 1;
      pending_word  <= '{tag: s_data[TAG_W-1:0], gen: s_data[TAG_W+GEN_W-1:TAG_W]};
    end
    if (!wr_open) writer_gen = generation;
    if (traffic_on && (!wr_open || $urandom_range(0, 99) < 92)) begin
      s_valid  <= 1;
      s_data   <= make_word(next_tag, writer_gen);
      next_tag <= next_tag + 1;
    end else begin
      s_valid <= 0;
    end
  end

  // First access after each reset. The first word written in the first
  // cycle the write side is open again is followed to its read.
  reg          wr_rst_d = 0;
  reg          rd_rst_d = 0;
  reg          wr_open_d = 0;
  int unsigned first_tags          [$];
  int          reopens = 0;
  int          first_words = 0;
  int          first_reads = 0;
  bit          reopen_wait = 0;
  bit          reopen_count_on = 0;
  int          reopen_edges = 0;
  bit          reopen_closed = 0;
  int          reset_events = 0;
  int          reopen_min = 1000;
  int          reopen_max = 0;

  // Reader with phases of backpressure that fill the FIFO
  always @(posedge rd_clk) begin
    if (m_src_reset || !rd_rst_n) min_gen = generation;
    if (!rd_rst_n) m_ready <= 1;
    if (m_valid && m_ready && rd_rst_n) begin
      int unsigned tag;
      int unsigned gen;
      bit found;
      tag = m_data[TAG_W-1:0];
      gen = m_data[TAG_W+GEN_W-1:TAG_W];
      last_read_tag = tag;
      reads++;
      if (m_data[WIDTH-1:WIDTH-TAG_W] != (tag ^ 32'hA5A5_5A5A)) begin
        errors++;
        $display("ERROR %0t: corrupted word, tag %0d", $time, tag);
      end
      if (gen < min_gen) begin
        errors++;
        $display("ERROR %0t: stale word tag %0d of generation %0d read after flush", $time, tag,
                 gen);
      end
      found = 0;
      while (accepted.size() > 0 && !found) begin
        if (accepted[0].tag == tag) begin
          found = 1;
        end else if (accepted[0].gen < gen) begin
          // Lost to a reset, allowed
        end else begin
          errors++;
          $display("ERROR %0t: word tag %0d lost, read tag %0d", $time, accepted[0].tag, tag);
        end
        void'(accepted.pop_front());
      end
      if (!found && wr_hold && pending_valid && pending_word.tag == tag) begin
        read_early.push_back(tag);
        found = 1;
      end
      if (!found) begin
        errors++;
        $display("ERROR %0t: word tag %0d read but never accepted", $time, tag);
      end
      foreach (first_tags[i])
      if (first_tags[i] == tag) begin
        first_reads++;
        first_tags.delete(i);
        break;
      end
    end
    if (rd_rst_n)
      case (fill_mode)
        0: m_ready <= 1;
        1: m_ready <= ($urandom_range(0, 3) == 0);
        default: m_ready <= ($urandom_range(0, 1) == 0);
      endcase
  end

  always @(posedge wr_clk) begin
    wr_rst_d  <= wr_rst_n;
    wr_open_d <= wr_open;
    if (wr_open && !wr_open_d && traffic_on) begin
      reopens++;
      if (s_valid) begin
        first_words++;
        first_tags.push_back(s_data[TAG_W-1:0]);
      end
    end
    if (wr_rst_n && !wr_rst_d && s_valid) first_cycle_writes++;

    // Write edges from the first one that reads the read-side reset released
    // to the first edge that takes a word. The release is sampled here
    // rather than timed from the read edge, because a write edge that meets
    // the read edge still reads the reset asserted.
    if (reopen_wait && rd_rst_n) begin
      reopen_wait     = 0;
      reopen_edges    = 0;
      reopen_closed   = 0;
      reopen_count_on = 1;
    end
    if (reopen_count_on) begin
      reopen_edges++;
      if (!wr_open) reopen_closed = 1;
      if (wr_open && reopen_closed) begin
        reopen_count_on = 0;
        if (reopen_edges < reopen_min) reopen_min = reopen_edges;
        if (reopen_edges > reopen_max) reopen_max = reopen_edges;
      end
    end

    // After a write-side reset alone, write edges from the first one with the
    // reset released to the first one that takes a word
    if (wr_rst_n && !wr_rst_d && rd_up_cycles > 8) begin
      wr_reopen_on    = 1;
      wr_reopen_edges = 0;
    end
    if (wr_reopen_on) begin
      wr_reopen_edges++;
      if (wr_open) begin
        wr_reopen_on = 0;
        first_cycle_alone++;
        if (wr_reopen_edges < wr_reopen_min) wr_reopen_min = wr_reopen_edges;
        if (wr_reopen_edges > wr_reopen_max) wr_reopen_max = wr_reopen_edges;
      end
    end
  end
  always @(posedge rd_clk) begin
    rd_rst_d <= rd_rst_n;
    rd_up_cycles <= rd_rst_n ? rd_up_cycles + 1 : 0;
    if (rd_rst_n && !rd_rst_d && m_ready) first_cycle_reads++;
  end

  // -------------------------------------------------------------------------
  // Write clock cut
  // -------------------------------------------------------------------------
  // The write clock stops with words in the FIFO. Every word written before
  // the stop must reach the read side with no further write edge, and the
  // words after the clock returns follow them in order.
  task automatic cut_write_clock();
    int unsigned expect_tag;
    int saved_mode = fill_mode;
    fill_mode = 2;
    repeat (40) @(posedge rd_clk);
    @(negedge wr_clk);
    wr_hold = 1;
    fill_mode = 0;
    repeat ($urandom_range(40, 400)) @(posedge rd_clk);
    if (pending_valid && !wr_overflow) expect_tag = pending_word.tag;
    else if (accepted.size() != 0) expect_tag = accepted[$].tag;
    else expect_tag = last_read_tag;
    if (m_valid || last_read_tag != expect_tag) begin
      errors++;
      $display("ERROR %0t: write clock stopped after tag %0d, read side holds %0d and read up to %0d",
               $time, expect_tag, m_valid, last_read_tag);
    end
    wr_hold = 0;
    fill_mode = saved_mode;
    cuts++;
  endtask

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  task automatic reset_write_side();
    @(posedge wr_clk);
    reopen_wait     = 0;
    reopen_count_on = 0;
    generation++;
    wr_rst_n <= 0;
    // A reset synchronizer holds every reset for at least three edges
    repeat ($urandom_range(3, 6)) @(posedge wr_clk);
    wr_rst_n <= 1;
    resets_wr++;
  endtask

  task automatic reset_read_side(input bit alone);
    @(posedge rd_clk);
    generation++;
    rd_rst_n <= 0;
    repeat ($urandom_range(3, 6)) @(posedge rd_clk);
    rd_rst_n <= 1;
    resets_rd++;
    if (alone) reopen_wait = 1;
  endtask

  initial begin
    repeat (4) @(posedge wr_clk);
    wr_rst_n = 1;
    rd_rst_n = 1;

    for (int round = 0; round < 24; round++) begin
      fill_mode = round % 3;
      if (round == 12) begin
        $display("MEASURE async_fifo: write clock %0.0f ppm from the read clock in the first half",
                 1.0e6 * (real'(wr_edges) - real'(rd_edges)) / real'(rd_edges));
        wr_edges_half = wr_edges;
        rd_edges_half = rd_edges;
        wr_half = 1.28 * (1.0 - 100e-6);
        rd_half = 1.28 * (1.0 + 100e-6);
      end
      repeat ($urandom_range(1000, 3000)) @(posedge rd_clk);
      if (round % 3 == 1) begin
        cut_write_clock();
        repeat ($urandom_range(20, 200)) @(posedge rd_clk);
      end
      if (round % 2 == 0) reset_write_side();
      else reset_read_side(1);
      reset_events++;
    end

    // Both at once, then drain
    fork
      reset_write_side();
      reset_read_side(0);
    join
    reset_events++;
    fill_mode = 0;
    repeat (3000) @(posedge rd_clk);
    traffic_on = 0;
    repeat (200) @(posedge rd_clk);

    while (accepted.size() > 0 && accepted[0].gen < generation) void'(accepted.pop_front());
    if (accepted.size() != 0) begin
      errors++;
      $display("ERROR: %0d accepted words never read", accepted.size());
    end

    $display("RESULT async_fifo: %0d reads, %0d overflows, %0d write resets, %0d read resets, %0d write clock cuts",
             reads, overflows, resets_wr, resets_rd, cuts);
    $display(
        "MEASURE async_fifo: write clock %0.0f ppm from the read clock in the second half",
        1.0e6 * (real'(wr_edges - wr_edges_half) - real'(rd_edges - rd_edges_half)) / real'(rd_edges - rd_edges_half));
    $display("RESULT async_fifo: writes in the first cycle after reset %0d, reads %0d",
             first_cycle_writes, first_cycle_reads);
    $display(
        "MEASURE async_fifo: a write-side reset alone reopens the write side at write edge %0d to %0d after it ends, %0d times",
        wr_reopen_min, wr_reopen_max, first_cycle_alone);
    $display(
        "RESULT async_fifo: %0d reopenings, %0d words written in the first open cycle, %0d of them read",
        reopens, first_words, first_reads);
    $display(
        "MEASURE async_fifo: a read-side reset alone reopens the write side at write edge %0d to %0d after it ends",
        reopen_min, reopen_max);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    if (reads < MIN_READS) $fatal(1, "TEST FAILED: %0d reads, minimum %0d", reads, MIN_READS);
    if (resets_wr + resets_rd < MIN_RESETS) $fatal(1, "TEST FAILED: too few resets");
    if (cuts < 8) $fatal(1, "TEST FAILED: %0d write clock cuts, minimum 8", cuts);
    if (overflows == 0) $fatal(1, "TEST FAILED: full FIFO never reached");
    if (first_cycle_writes < resets_wr) $fatal(1, "TEST FAILED: missing first-cycle writes");
    if (reopens < reset_events || first_words != reopens || first_reads != first_words)
      $fatal(
          1,
          "TEST FAILED: %0d reopenings, %0d first words, %0d read",
          reopens,
          first_words,
          first_reads
      );
    if (reopen_min != 6 || reopen_max != 6)
      $fatal(
          1,
          "TEST FAILED: write side reopened at edge %0d to %0d after a read-side reset",
          reopen_min,
          reopen_max
      );
    if (first_cycle_alone < 4 || wr_reopen_min != 3 || wr_reopen_max != 3)
      $fatal(
          1,
          "TEST FAILED: write side reopened at edge %0d to %0d after %0d write resets alone",
          wr_reopen_min,
          wr_reopen_max,
          first_cycle_alone
      );
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(RUN_CYCLES * 2.56 * 2);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
