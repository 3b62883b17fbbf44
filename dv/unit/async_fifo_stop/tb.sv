// =============================================================================
// tb.sv : receive FIFO with a clock stopped across a reset
// =============================================================================

`timescale 1ns / 1fs

module tb;

  localparam WIDTH = 106;
  localparam ADDR_W = 4;
  localparam TAG_W = 32;
  localparam GEN_W = 16;
  localparam ROUNDS = 12;

  // Edges of a side after a reset asserts in which it may still move a word
  // of before the reset (interface specification, section 3.3)
  localparam LATE_EDGES = 3;

  // Write edges from the return of a stopped write clock in which the write
  // side may still take entries that the pending reset then discards
  localparam RETURN_EDGES = 3;

  // -------------------------------------------------------------------------
  // Clocks 100 ppm apart, each able to stop low
  // -------------------------------------------------------------------------
  reg wr_clk = 0;
  reg rd_clk = 0;
  bit wr_hold = 0;
  bit rd_hold = 0;

  initial begin
    forever begin
      #(1.28 * (1.0 + 100e-6));
      if (wr_clk || !wr_hold) wr_clk = ~wr_clk;
    end
  end

  initial begin
    #0.53;
    forever begin
      #(1.28 * (1.0 - 100e-6));
      if (rd_clk || !rd_hold) rd_clk = ~rd_clk;
    end
  end

  // -------------------------------------------------------------------------
  // Unit and its reset synchronizers, wired as in the block
  // -------------------------------------------------------------------------
  reg              rx_rst_n = 0;
  reg              core_rst_n = 0;
  wire             wr_rst_n;
  wire             rd_rst_n;
  reg              s_valid = 0;
  reg  [WIDTH-1:0] s_data = '0;
  wire             wr_open;
  wire             wr_overflow;
  wire             m_valid;
  reg              m_ready = 0;
  wire [WIDTH-1:0] m_data;
  wire             m_src_reset;

  isl_reset_sync u_rx_rst_sync (
      .clk      (wr_clk),
      .rst_in_n (rx_rst_n),
      .rst_out_n(wr_rst_n)
  );

  isl_reset_sync u_core_rst_sync (
      .clk      (rd_clk),
      .rst_in_n (core_rst_n),
      .rst_out_n(rd_rst_n)
  );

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
  // Every word carries a unique, rising tag and the reset generation that the
  // writer saw last while its side was closed. A reset of either side starts
  // a new generation. A word of an older generation may be lost, and it may
  // be read only in the first read edges after the reset asserts. Every word
  // of the newest generation is read exactly once, in tag order.
  int unsigned generation = 0;
  int unsigned writer_gen = 0;
  int unsigned next_tag = 1;
  int unsigned last_read_tag = 0;
  int          rd_edges_since_reset = 1000;
  bit          traffic_on = 0;
  bit          pending_valid = 0;
  int unsigned pending_tag;
  int unsigned offered_gen                 [int unsigned];
  bit          read_tags                   [int unsigned];
  int          errors = 0;
  int          reads = 0;
  int          late_reads = 0;
  int          stale_writes = 0;

  function automatic [WIDTH-1:0] make_word(int unsigned tag, int unsigned gen);
    logic [WIDTH-1:0] word;
    word = {$urandom(), $urandom(), $urandom(), $urandom()};
    word[TAG_W-1:0] = tag;
    word[TAG_W+GEN_W-1:TAG_W] = GEN_W'(gen);
    word[WIDTH-1:WIDTH-TAG_W] = tag ^ 32'h5A5A_A5A5;
    return word;
  endfunction

  // Writer: a word offered while the side is open is taken unless
  // wr_overflow refuses it at the next edge.
  always @(posedge wr_clk) begin
    if (pending_valid) begin
      if (wr_overflow) begin
        if (read_tags.exists(pending_tag)) begin
          errors++;
          $display("ERROR %0t: word tag %0d refused but read", $time, pending_tag);
        end
        offered_gen.delete(pending_tag);
      end
      pending_valid <= 0;
    end
    if (s_valid && wr_open) begin
      offered_gen[s_data[TAG_W-1:0]] = s_data[TAG_W+GEN_W-1:TAG_W];
      pending_valid <= 1;
      pending_tag   <= s_data[TAG_W-1:0];
    end
    if (!wr_open) writer_gen = generation;
    if (traffic_on && $urandom_range(0, 99) < 70) begin
      s_valid  <= 1;
      s_data   <= make_word(next_tag, writer_gen);
      next_tag <= next_tag + 1;
    end else begin
      s_valid <= 0;
    end
  end

  // Reader
  always @(posedge rd_clk) begin
    if (rd_edges_since_reset < 1000) rd_edges_since_reset++;
    if (m_valid && m_ready) begin
      int unsigned tag;
      int unsigned gen;
      tag = m_data[TAG_W-1:0];
      gen = m_data[TAG_W+GEN_W-1:TAG_W];
      reads++;
      if (m_data[WIDTH-1:WIDTH-TAG_W] != (tag ^ 32'h5A5A_A5A5)) begin
        errors++;
        $display("ERROR %0t: corrupted word, tag %0d", $time, tag);
      end else if (!offered_gen.exists(tag)) begin
        errors++;
        $display("ERROR %0t: word tag %0d read but never written", $time, tag);
      end else if (tag <= last_read_tag) begin
        errors++;
        $display("ERROR %0t: word tag %0d read after tag %0d", $time, tag, last_read_tag);
      end else if (gen < generation) begin
        if (rd_edges_since_reset > LATE_EDGES) begin
          errors++;
          $display("ERROR %0t: word tag %0d of generation %0d read %0d read edges into reset %0d",
                   $time, tag, gen, rd_edges_since_reset, generation);
        end else begin
          late_reads++;
        end
      end
      read_tags[tag] = 1;
      if (tag > last_read_tag) last_read_tag = tag;
    end
    m_ready <= $urandom_range(0, 99) < 85;
  end

  // Every word of the newest generation has been read, and none is left over
  task automatic check_drained(input string what);
    int missing = 0;
    foreach (offered_gen[tag]) begin
      if (offered_gen[tag] == generation && !read_tags.exists(tag)) begin
        if (missing < 4) $display("ERROR %0t: word tag %0d never read (%s)", $time, tag, what);
        missing++;
      end
    end
    if (missing != 0) errors += missing;
    offered_gen.delete();
    read_tags.delete();
  endtask

  // -------------------------------------------------------------------------
  // Reset pulses, asynchronous to both clocks
  // -------------------------------------------------------------------------
  task automatic pulse_core_reset(input int cycles);
    #($urandom_range(0, 2559) * 1ps);
    generation++;
    rd_edges_since_reset = 0;
    core_rst_n = 0;
    #(cycles * 2.56ns);
    core_rst_n = 1;
  endtask

  task automatic pulse_rx_reset(input int cycles);
    #($urandom_range(0, 2559) * 1ps);
    generation++;
    rd_edges_since_reset = 0;
    rx_rst_n = 0;
    #(cycles * 2.56ns);
    rx_rst_n = 1;
  endtask

  // -------------------------------------------------------------------------
  // Case 1: core reset while the receive clock is stopped
  // -------------------------------------------------------------------------
  // The write clock stops with words in the FIFO, the core reset is pulsed
  // and the clock returns much later. The read side must present nothing
  // from the reset until the write side has cleared, and the words written
  // after the write side opens again must each be read once.
  int wr_opens_after_return[$];
  int rd_closed_cycles = 0;

  task automatic core_reset_in_write_cut();
    int edges;
    repeat ($urandom_range(200, 600)) @(posedge rd_clk);
    @(negedge wr_clk);
    wr_hold = 1;
    repeat ($urandom_range(300, 800)) @(posedge rd_clk);
    pulse_core_reset($urandom_range(3, 23));

    // Port closed while its clock is stopped
    fork
      begin : watch_closed
        forever begin
          @(posedge rd_clk);
          if (rd_edges_since_reset > LATE_EDGES) begin
            rd_closed_cycles++;
            if (m_valid) begin
              errors++;
              $display("ERROR %0t: read side presents a word while the write clock is stopped",
                       $time);
            end
          end
        end
      end
      repeat ($urandom_range(1000, 3000)) @(posedge rd_clk);
    join_any
    disable watch_closed;

    // The clock returns. Words taken in its first edges go with the reset.
    @(negedge rd_clk);
    wr_hold = 0;
    edges   = 0;
    while (!wr_open || edges < RETURN_EDGES) begin
      @(posedge wr_clk);
      edges++;
      if (edges <= RETURN_EDGES && s_valid && wr_open) stale_writes++;
      if (edges > 40) begin
        errors++;
        $display("ERROR %0t: write side still closed 40 edges after its clock returned", $time);
        break;
      end
    end
    wr_opens_after_return.push_back(edges);
  endtask

  // -------------------------------------------------------------------------
  // Case 2: receive reset while the core clock is stopped
  // -------------------------------------------------------------------------
  // The mirror case: the write side must not fill the FIFO against a read
  // pointer from before the reset, which it would then overrun.
  task automatic rx_reset_in_read_cut();
    repeat ($urandom_range(200, 600)) @(posedge rd_clk);
    @(negedge rd_clk);
    rd_hold = 1;
    repeat ($urandom_range(30, 80)) @(posedge wr_clk);
    pulse_rx_reset($urandom_range(3, 23));
    repeat ($urandom_range(1000, 3000)) @(posedge wr_clk);
    if (wr_open) begin
      errors++;
      $display("ERROR %0t: write side open while the read clock is stopped", $time);
    end
    @(negedge wr_clk);
    rd_hold = 0;
  endtask

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------
  task automatic drain(input string what);
    repeat (200) @(posedge rd_clk);
    traffic_on = 0;
    repeat (100) @(posedge rd_clk);
    check_drained(what);
    traffic_on = 1;
  endtask

  int open_min;
  int open_max;

  initial begin
    repeat (5) @(posedge rd_clk);
    rx_rst_n   = 1;
    core_rst_n = 1;
    traffic_on = 1;

    for (int round = 0; round < ROUNDS; round++) begin
      if (round % 2 == 0) begin
        core_reset_in_write_cut();
        drain("after a core reset in a receive clock cut");
      end else begin
        rx_reset_in_read_cut();
        drain("after a receive reset in a core clock cut");
      end
    end

    $display("RESULT async_fifo_stop: %0d reads, %0d late reads of words before a reset", reads,
             late_reads);
    $display(
        "RESULT async_fifo_stop: %0d words taken in the first write edges after a clock returned",
        stale_writes);
    open_min = 1000;
    open_max = 0;
    foreach (wr_opens_after_return[i]) begin
      if (wr_opens_after_return[i] < open_min) open_min = wr_opens_after_return[i];
      if (wr_opens_after_return[i] > open_max) open_max = wr_opens_after_return[i];
    end
    $display(
        "MEASURE async_fifo_stop: write side open %0d to %0d write edges after its clock returned",
        open_min, open_max);
    $display("RESULT async_fifo_stop: read side closed for %0d read edges of stopped write clock",
             rd_closed_cycles);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    if (reads < 2000) $fatal(1, "TEST FAILED: only %0d reads", reads);
    if (rd_closed_cycles < ROUNDS / 2 * 900) $fatal(1, "TEST FAILED: stopped clock too short");
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(ROUNDS * 6000 * 2.56ns);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
