// =============================================================================
// isl_trg_segs.v : batch outcome from every stage entry point
// =============================================================================

`include "isl_defs.vh"
`include "isl_trigger_seq.vh"

module isl_trg_segs (
    // batch in the chain stage
    input  wire [                               `ISL_TRG_SLOTS-1:0] slot_valid,
    input  wire                                                     wm_valid,
    // precomputed terms
    input  wire [               `ISL_TRG_SLOTS*`ISL_TRG_STAGES-1:0] match,
    input  wire [             `ISL_TRG_SLOTS*`ISL_TRG_STAGES*3-1:0] jump,
    input  wire [                             `ISL_TRG_SLOTS*3-1:0] last,
    input  wire [`ISL_TRG_SLOTS*`ISL_TRG_STAGES*`ISL_TRG_SLOTS-1:0] thr_view,
    input  wire [               `ISL_TRG_PAIRS*`ISL_TRG_STAGES-1:0] expire,
    input  wire [               `ISL_TRG_PAIRS*`ISL_TRG_STAGES-1:0] block,
    input  wire [               `ISL_TRG_SLOTS*`ISL_TRG_STAGES-1:0] wm_expire,
    // outcome of stage s entered at slot j by a completion
    output wire [`ISL_TRG_SLOTS*`ISL_TRG_STAGES*`ISL_TRG_SEG_W-1:0] seg_slot,
    // outcome of a timeout at slot j in stage s, through the jump target
    output wire [`ISL_TRG_SLOTS*`ISL_TRG_STAGES*`ISL_TRG_SEG_W-1:0] seg_timeout
);

  localparam N = `ISL_TRG_SLOTS;
  localparam S = `ISL_TRG_STAGES;
  localparam SW = `ISL_TRG_SEG_W;

  localparam SLOT_TERMS = N * 2;

  // outcome of stage s entered at slot j by a jump
  wire [N*S*SW-1:0] seg_jump;

  // slot 0 is never later than an entry
  wire unused_valid = &{1'b0, slot_valid[0]};

  // OR of the terms of one outcome, at most one of which is set
  function [SW-1:0] merge;
    input [SLOT_TERMS*SW-1:0] terms;
    integer m;
    begin
      merge = {SW{1'b0}};
      for (m = 0; m < SLOT_TERMS; m = m + 1) begin
        merge = merge | terms[m*SW+:SW];
      end
    end
  endfunction

  // A stage entered at slot j judges the later slots until one of them
  // completes it or times it out. The outcome then is that of the stage entered
  // there, which lies at a later slot or, for a completion after a jump, at
  // the same slot. Every outcome is built from the last slot backwards, so the
  // sequencer state only has to pick one at the end of the cycle.
  genvar j;
  genvar s;
  genvar k;
  generate
    for (j = 0; j < N; j = j + 1) begin : g_entry
      for (s = 0; s < S; s = s + 1) begin : g_stage
        localparam [2:0] STAGE = s;
        localparam integer NEXT = (s + 1) % S;
        localparam [2:0] ENTRY = j;

        wire [            N-1:0] reach_at = thr_view[(j*S+s)*N+:N];

        // entered by a completion, reference at slot j
        wire [            N-1:0] slot_timeout;
        wire [            N-1:0] slot_hit;
        wire [            N-1:0] slot_timeout_first;
        wire [            N-1:0] slot_reach_first;
        wire [            N-1:0] slot_last;
        wire [              2:0] slot_count_end;
        wire [              2:0] slot_count_total;
        wire [SLOT_TERMS*SW-1:0] slot_terms;

        // entered by a jump at slot j, which is judged again, no reference
        wire [            N-1:0] jump_hit;
        wire [            N-1:0] jump_timeout_first;
        wire [            N-1:0] jump_reach_first;
        wire [              2:0] jump_count_end;
        wire [              2:0] jump_count_total;
        wire [SLOT_TERMS*SW-1:0] jump_terms;

        for (k = 0; k < N; k = k + 1) begin : g_slot
          assign slot_last[k] = last[k*3+:3] == STAGE;
          if (k > j) begin : g_later
            assign slot_timeout[k] = slot_valid[k] && expire[(j*N+k)*S+s];
            assign slot_hit[k] = slot_valid[k] && !expire[(j*N+k)*S+s] && !block[(j*N+k)*S+s] && match[k*S+s];
            assign jump_hit[k] = slot_valid[k] && match[k*S+s];
          end else if (k == j) begin : g_entry_slot
            assign slot_timeout[k] = 1'b0;
            assign slot_hit[k] = 1'b0;
            assign jump_hit[k] = match[k*S+s];
          end else begin : g_earlier
            assign slot_timeout[k] = 1'b0;
            assign slot_hit[k] = 1'b0;
            assign jump_hit[k] = 1'b0;
          end

          // a completion, or a timeout into each jump target
          if (k > j) begin : g_slot_terms
            assign slot_terms[(k*2)*SW+:SW] = {SW{slot_reach_first[k] && !slot_last[k]}}
                                              & seg_slot[(k*S+NEXT)*SW+:SW];
            assign slot_terms[(k*2+1)*SW+:SW] = {SW{slot_timeout_first[k]}} & seg_timeout[(k*S+s)*SW+:SW];
          end else begin : g_slot_none
            assign slot_terms[(k*2)*SW+:2*SW] = {(2 * SW) {1'b0}};
          end

          if (k >= j) begin : g_jump_terms
            assign jump_terms[(k*2)*SW+:SW] = {SW{jump_reach_first[k] && !slot_last[k]}}
                                              & seg_slot[(k*S+NEXT)*SW+:SW];
          end else begin : g_jump_none
            assign jump_terms[(k*2)*SW+:SW] = {SW{1'b0}};
          end
          assign jump_terms[(k*2+1)*SW+:SW] = {SW{1'b0}};
        end

        // a timeout here leads through the jump target of slot j's view
        reg     [SW-1:0] timeout_value;
        integer          target;

        always @* begin
          timeout_value = {SW{1'b0}};
          for (target = 0; target < S; target = target + 1) begin
            if (jump[(j*S+s)*3+:3] == target[2:0]) begin
              timeout_value = timeout_value | seg_jump[(j*S+target)*SW+:SW];
            end
          end
        end

        assign seg_timeout[(j*S+s)*SW+:SW] = timeout_value;

        isl_trg_first u_slot_first (
            .timeout      (slot_timeout),
            .hit          (slot_hit),
            .reach_at     (reach_at),
            .timeout_first(slot_timeout_first),
            .reach_first  (slot_reach_first),
            .count_end    (slot_count_end),
            .count_total  (slot_count_total)
        );

        isl_trg_first u_jump_first (
            .timeout      ({N{1'b0}}),
            .hit          (jump_hit),
            .reach_at     (reach_at),
            .timeout_first(jump_timeout_first),
            .reach_first  (jump_reach_first),
            .count_end    (jump_count_end),
            .count_total  (jump_count_total)
        );

        // runs that end in the batch without a later entry
        reg     [SW-1:0] slot_own;
        reg     [SW-1:0] jump_own;
        integer          f;

        always @* begin
          slot_own = {SW{1'b0}};
          jump_own = {SW{1'b0}};
          if (slot_timeout_first == {N{1'b0}} && slot_reach_first == {N{1'b0}}) begin
            if (wm_valid && wm_expire[j*S+s]) begin
              slot_own = {3'd0, 3'd4, 1'b0, jump[((N-1)*S+s)*3+:3], 3'd0, 1'b0};
            end else begin
              slot_own = {slot_count_total, ENTRY, 1'b1, STAGE, 3'd0, 1'b0};
            end
          end
          if (jump_reach_first == {N{1'b0}}) begin
            jump_own = {jump_count_total, ENTRY, 1'b0, STAGE, 3'd0, 1'b0};
          end
          for (f = 0; f < N; f = f + 1) begin
            if (slot_reach_first[f] && slot_last[f]) begin
              slot_own = {slot_count_end, ENTRY, 1'b1, STAGE, f[2:0], 1'b1};
            end
            if (jump_reach_first[f] && slot_last[f]) begin
              jump_own = {jump_count_end, ENTRY, 1'b0, STAGE, f[2:0], 1'b1};
            end
          end
        end

        assign seg_slot[(j*S+s)*SW+:SW] = slot_own | merge(slot_terms);
        assign seg_jump[(j*S+s)*SW+:SW] = jump_own | merge(jump_terms);

        wire unused_jump = &{1'b0, jump_timeout_first};
      end
    end
  endgenerate

endmodule
