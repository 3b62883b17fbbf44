// =============================================================================
// isl_pcs_model.sv : 25GMII receive PCS model, one port
// =============================================================================

`timescale 1fs / 1fs

module isl_pcs_model (
    output logic        clk,
    output logic [63:0] data,
    output logic [7:0]  ctrl
);

  // ---------------------------------------------------------------------------
  // Clock settings
  // ---------------------------------------------------------------------------
  localparam real NOMINAL_PERIOD_FS = 2560000.0;
  localparam int  LANES             = 8;

  real     period_fs = NOMINAL_PERIOD_FS;
  real     origin_fs = 0.0;
  bit      running   = 1'b0;
  bit      halted    = 1'b0;
  longint  word_index;

  // Queued bursts, each a run of lane symbols from a start slot on
  typedef struct {
    longint   slot;
    byte unsigned octet[];
    bit       is_ctrl[];
  } burst_t;

  burst_t  bursts[$];
  longint  last_slot = -1;
  int      burst_pos;
  longint  words_sent;
  longint  bursts_sent;

  // ---------------------------------------------------------------------------
  // Set-up and slot arithmetic
  // ---------------------------------------------------------------------------
  function automatic void configure(real ppm, real phase_fs);
    period_fs = NOMINAL_PERIOD_FS / (1.0 + ppm * 1.0e-6);
    origin_fs = phase_fs;
  endfunction

  // A slot is one lane of one word. Slot 8w+i is lane i of the word sampled
  // at rising edge w, and its time is the edge time plus i eighths of a period.
  function automatic real slot_time(longint slot);
    longint w = slot / LANES;
    int     lane = int'(slot % LANES);
    return origin_fs + real'(w) * period_fs + real'(lane) * period_fs / 8.0;
  endfunction

  function automatic longint slot_nearest(real t_fs);
    real s = (t_fs - origin_fs) / (period_fs / 8.0);
    return longint'(s);
  endfunction

  function automatic longint slot_now();
    return (word_index + 2) * LANES;
  endfunction

  function automatic longint next_free_slot();
    longint now_slot = slot_now() + 4 * LANES;
    return (last_slot + 1 > now_slot) ? last_slot + 1 : now_slot;
  endfunction

  function automatic void queue_burst(longint slot, input byte unsigned octet[],
                                      input bit is_ctrl[]);
    burst_t b;
    if (slot <= last_slot) $fatal(1, "pcs: burst at slot %0d overlaps slot %0d", slot, last_slot);
    if (slot < slot_now()) $fatal(1, "pcs: burst at slot %0d is in the past (%0d)", slot, slot_now());
    b.slot    = slot;
    b.octet   = octet;
    b.is_ctrl = is_ctrl;
    bursts.push_back(b);
    last_slot = slot + octet.size() - 1;
  endfunction

  // Bursts that have not reached the pins are withdrawn, and the count is
  // returned
  function automatic int withdraw_unstarted();
    int withdrawn = 0;
    longint base = (word_index + 1) * LANES;
    while (bursts.size() > 1 || (bursts.size() == 1 && bursts[0].slot >= base)) begin
      void'(bursts.pop_back());
      withdrawn++;
    end
    last_slot = (bursts.size() != 0) ? bursts[0].slot + bursts[0].octet.size() - 1 : base - 1;
    return withdrawn;
  endfunction

  function automatic bit idle();
    return bursts.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock and word output
  // ---------------------------------------------------------------------------
  function automatic void next_word();
    longint base = (word_index + 1) * LANES;
    logic [63:0] d;
    logic [7:0] c;
    // Bursts that fell into a clock stop are cut where the clock stopped
    while (bursts.size() != 0 && bursts[0].slot + bursts[0].octet.size() <= base) begin
      void'(bursts.pop_front());
      bursts_sent++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      longint slot = base + lane;
      d[lane*8+:8] = 8'h07;
      c[lane]      = 1'b1;
      if (bursts.size() != 0 && slot >= bursts[0].slot) begin
        int index = int'(slot - bursts[0].slot);
        d[lane*8+:8] = bursts[0].octet[index];
        c[lane]      = bursts[0].is_ctrl[index];
        if (index == bursts[0].octet.size() - 1) begin
          void'(bursts.pop_front());
          bursts_sent++;
        end
      end
    end
    data <= d;
    ctrl <= c;
    words_sent++;
  endfunction

  initial begin
    real next_edge;
    clk        = 1'b0;
    data       = {8{8'h07}};
    ctrl       = 8'hFF;
    word_index = -1;
    wait (running);
    forever begin
      next_edge = origin_fs + real'(word_index + 1) * period_fs;
      if (next_edge > $realtime) #(next_edge - $realtime);
      if (halted) begin
        word_index++;
        continue;
      end
      clk = 1'b1;
      word_index++;
      next_word();
      #(period_fs / 2.0) clk = 1'b0;
    end
  end

endmodule
