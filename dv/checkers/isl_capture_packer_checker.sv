// =============================================================================
// isl_capture_packer_checker.sv : capture packer assertions
// =============================================================================

module isl_capture_packer_checker (
    input wire        clk,
    input wire        rst_n,
    // record lane
    input wire        s_item_valid,
    input wire        s_item_ready,
    input wire [ 1:0] s_item_kind,
    input wire [ 1:0] s_item_port,
    input wire [79:0] s_item_time,
    input wire [11:0] s_item_addr,
    input wire [10:0] s_item_len,
    // record buffers
    input wire [ 3:0] m_rd_valid,
    input wire [ 3:0] m_rd_ready,
    input wire [35:0] m_rd_addr,
    input wire [ 3:0] s_rd_valid,
    input wire [ 3:0] m_rel_valid,
    input wire        step_ack,
    // trigger notices
    input wire        s_trig_valid,
    // DMA
    input wire        s_stg_rd_valid,
    input wire        s_stg_rd_ready,
    input wire [11:0] s_stg_rd_line,
    input wire        m_stg_rd_valid,
    input wire [12:0] stg_commit_ptr,
    input wire [12:0] stg_free_ptr,
    input wire        m_buf_valid,
    input wire        m_buf_ready,
    input wire [20:0] m_buf_bytes,
    input wire [31:0] m_buf_records,
    input wire [63:0] m_buf_first,
    input wire [63:0] m_buf_last,
    input wire [ 3:0] m_buf_flags,
    input wire        dma_buf_done,
    input wire        dma_error,
    input wire        buf_open
);

    // =========================================================================
    // Handshakes
    // =========================================================================
    a_item_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_item_valid));
    a_item_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_item_valid && !s_item_ready |=> s_item_valid && $stable(
        {s_item_kind, s_item_port, s_item_time, s_item_addr, s_item_len}
    ));
    a_item_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_item_valid && s_item_kind == 2'd0 |-> s_item_len != 11'd0);
    a_item_no_take_in_reset :
    assert property (@(posedge clk) !rst_n |-> !s_item_ready);

    a_buf_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_buf_valid));
    a_buf_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_buf_valid && !m_buf_ready |=> m_buf_valid && $stable(
        {m_buf_bytes, m_buf_records, m_buf_first, m_buf_last, m_buf_flags}
    ));
    a_buf_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_buf_valid |-> m_buf_bytes != 21'd0 || m_buf_records > 32'd16384);

    a_stg_req_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {s_stg_rd_valid, m_stg_rd_valid}
    ));
    a_stg_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_stg_rd_valid && !s_stg_rd_ready |=> s_stg_rd_valid && $stable(
        s_stg_rd_line
    ));
    a_stg_no_take_in_reset :
    assert property (@(posedge clk) !rst_n |-> !s_stg_rd_ready);

    genvar p;
    generate
        for (p = 0; p < 4; p = p + 1) begin : g_port
            a_rd_known :
            assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
                {m_rd_valid[p], m_rel_valid[p]}
            ));
            a_rd_stable :
            assert property (@(posedge clk) disable iff (!rst_n)
                m_rd_valid[p] && !m_rd_ready[p] |=> m_rd_valid[p] && $stable(
                m_rd_addr[p*9+:9]
            ));
        end
    endgenerate

    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_rd_valid));
    a_one_release :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_rel_valid));
    a_step_ack_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) step_ack |=> !step_ack);

    // =========================================================================
    // Queues
    // =========================================================================
    a_op_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) u_copier.op_push |-> !u_copier.op_full);
    a_op_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) u_copier.op_pop |-> !u_copier.op_empty);
    a_rq_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) u_copier.rq_push |-> !u_copier.rq_full);
    a_rq_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) u_copier.rq_pop |-> !u_copier.rq_empty);

    generate
        for (p = 0; p < 4; p = p + 1) begin : g_ret
            a_credit :
            assert property (@(posedge clk) disable iff (!rst_n) u_copier.credit_reg[p] <= 3'd4);
            a_ret_count :
            assert property (@(posedge clk) disable iff (!rst_n)
                u_copier.ret_cnt_reg[p] <= u_copier.credit_reg[p]);
            a_ret_expected :
            assert property (@(posedge clk) disable iff (!rst_n)
                s_rd_valid[p] |-> u_copier.credit_reg[p] > u_copier.ret_cnt_reg[p]);
            a_ret_underflow :
            assert property (@(posedge clk) disable iff (!rst_n)
                u_copier.fifo_pop[p] |-> u_copier.ret_cnt_reg[p] != 3'd0);
        end
    endgenerate

    a_trig_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) u_intake.trig_push |-> !u_intake.trig_full);
    a_trig_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) u_intake.trig_pop |-> u_intake.trig_any);
    a_trig_lost_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_trig_valid && u_intake.trig_full |=> u_intake.trig_lost);

    a_open_bufs_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.act_go && isl_capture_packer.action == 3'd2 |-> !isl_capture_packer.nb_full);
    a_done_expected :
    assert property (@(posedge clk) disable iff (!rst_n) dma_buf_done && !isl_capture_packer.err_reg |-> !u_ledger.empty);

    // =========================================================================
    // Invariants
    // =========================================================================
    wire [12:0] committed = stg_commit_ptr - stg_free_ptr;
    wire [11:0] request_offset = s_stg_rd_line - stg_free_ptr[11:0];
    wire [12:0] allocated = isl_capture_packer.alloc_line - stg_free_ptr;

    a_line_fill :
    assert property (@(posedge clk) disable iff (!rst_n) u_copier.wp_reg <= 4'd8);
    a_close_on_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_copier.close_load |-> u_copier.wp_reg == 4'd8);
    a_committed_range :
    assert property (@(posedge clk) disable iff (!rst_n) committed <= 13'd4096);
    a_allocated_range :
    assert property (@(posedge clk) disable iff (!rst_n) isl_capture_packer.err_reg || allocated <= 13'd4095);
    a_commit_forward :
    assert property (@(posedge clk) disable iff (!rst_n) 13'(stg_commit_ptr - $past(
        stg_free_ptr
    )) >= 13'($past(
        stg_commit_ptr
    ) - $past(
        stg_free_ptr
    )));
    a_request_committed :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_stg_rd_valid |-> {1'b0, request_offset} < committed || isl_capture_packer.err_reg);
    a_no_commit_after_error :
    assert property (@(posedge clk) disable iff (!rst_n) isl_capture_packer.err_reg |=> $stable(
        stg_commit_ptr
    ) || !isl_capture_packer.err_reg);

    wire [12:0] commit_past_end = stg_commit_ptr - u_staging.end_ptr_reg;

    a_hold_next_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_buf_valid |-> commit_past_end == 13'd0 || commit_past_end[12]);
    a_used_aligned_close :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.act_go && isl_capture_packer.action == 3'd2 |-> isl_capture_packer.used_reg[2:0] == 3'd0 && isl_capture_packer.used_reg != 18'd0);

    // host buffer bound
    a_used_in_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.used_reg <= isl_capture_packer.capacity);

    // close in flight and lane progress
    a_one_close_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.act_go && isl_capture_packer.action == 3'd2 |-> !isl_capture_packer.close_owed_reg);
    a_close_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_buf_valid |-> isl_capture_packer.close_owed_reg);

    // open buffer flag toward the DMA
    a_buf_open_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_open == (isl_capture_packer.used_reg != 18'd0 || isl_capture_packer.close_owed_reg));
    a_buf_open_close :
    assert property (@(posedge clk) disable iff (!rst_n) m_buf_valid |-> buf_open);
    a_buf_open_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(buf_open));

    a_copier_close_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_copier.op_empty && u_copier.op_kind == 2'd3 |-> !u_copier.close_busy);
    a_lane_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.c_valid && isl_capture_packer.action == 3'd0
        |-> (isl_capture_packer.close_owed_reg && !isl_capture_packer.close_stuck_reg)
            || isl_capture_packer.probe_busy);
    a_staging_marker_placed :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.act_go && isl_capture_packer.action == 3'd3 && !isl_capture_packer.mk_at_start
        |-> (isl_capture_packer.c_valid
             && (isl_capture_packer.can_close || !isl_capture_packer.item_needs_close))
            || (!isl_capture_packer.open && isl_capture_packer.marker_admit)
            || isl_capture_packer.timer_marker);
    a_marker_only_before_close :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.act_go && isl_capture_packer.action == 3'd3 && isl_capture_packer.close_due
        |-> isl_capture_packer.can_close);
    a_timer_close_takes_marker :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.act_go && (isl_capture_packer.action == 3'd1 || isl_capture_packer.action == 3'd2)
        && isl_capture_packer.close_flag_timer && isl_capture_packer.mk_staging
        |-> !isl_capture_packer.marker_fits || !isl_capture_packer.marker_line);

    // counts of dropped builder markers
    a_marker_after_probes :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.act_go && isl_capture_packer.action == 3'd3 |-> !isl_capture_packer.probe_busy);
    a_probe_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.probe_count_reg <= 3'd6
        && !(isl_capture_packer.probe_done && isl_capture_packer.probe_count_reg == 3'd0));
    // Every read of a dropped record of marker length ends within the
    // specification's 1,500 cycles, counted from the previous one's end.
    reg [10:0] probe_wait_reg;
    always @(posedge clk) begin
        if (!rst_n || !isl_capture_packer.probe_busy || isl_capture_packer.probe_done)
            probe_wait_reg <= 11'd0;
        else if (probe_wait_reg != 11'h7FF) probe_wait_reg <= probe_wait_reg + 11'd1;
    end
    a_probe_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) probe_wait_reg < 11'd1500);

    int probe_wait_max = 0;
    always @(posedge clk) if (probe_wait_reg > probe_wait_max) probe_wait_max = probe_wait_reg;
    final
        if (probe_wait_max != 0)
            $display("MEASURE packer: longest wait for a dropped record's read %0d cycles",
                     probe_wait_max);
    a_probe_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_copier.probe_step |-> u_copier.op_kind == 2'd2 || u_copier.op_kind == 2'd0);

    // counts of placed builder markers and the ledger
    a_kept_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.kept_count_reg <= 3'd6
        && !(isl_capture_packer.kept_done && isl_capture_packer.kept_count_reg == 3'd0));
    a_kept_not_popped :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_ledger.kept_closed && u_ledger.done_pop |-> u_ledger.kept_index != u_ledger.rd_index);
    a_kept_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_ledger.kept_closed |-> !u_ledger.empty
        && 7'(u_ledger.s_kept_tag - u_ledger.rd_reg) < 7'(u_ledger.wr_reg - u_ledger.rd_reg));
    a_kept_not_with_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_ledger.error_start |-> !u_ledger.s_kept_valid);
    a_head_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_ledger.empty |-> u_ledger.head_weight_reg == u_ledger.weight_mem[u_ledger.rd_index]
        && u_ledger.head_own_reg == u_ledger.own_mem[u_ledger.rd_index]);
    a_empty_copy :
    assert property (@(posedge clk) disable iff (!rst_n) u_ledger.empty_reg == u_ledger.empty);
    a_rd_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_ledger.rd_next_reg == 7'(u_ledger.rd_reg + 7'd1));

    // The running sums equal the sums over every closed entry not yet done,
    // and the open buffer's new counts leave out its own.
    logic [31:0] table_records;
    logic [31:0] table_octets;
    logic [31:0] table_new_records;
    logic [31:0] table_new_octets;
    logic [ 5:0] table_index;

    // The sums hold from the first reset on, not in a random start state
    // before it
    logic reset_seen = 1'b0;

    always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

    always @(posedge clk) begin
        if (rst_n && reset_seen) begin
            table_records     = 32'd0;
            table_octets      = 32'd0;
            table_new_records = 32'd0;
            table_new_octets  = 32'd0;
            for (int i = 0; i < 7'(u_ledger.wr_reg - u_ledger.rd_reg); i++) begin
                table_index = 6'(u_ledger.rd_reg + 7'(i));
                table_records += u_ledger.weight_mem[table_index][31:0];
                table_octets += u_ledger.weight_mem[table_index][63:32];
                table_new_records += 32'(u_ledger.weight_mem[table_index][31:0] -
                                         u_ledger.own_mem[table_index][31:0]);
                table_new_octets += 32'(u_ledger.weight_mem[table_index][63:32] -
                                        u_ledger.own_mem[table_index][63:32]);
            end
            a_ledger_sums :
            assert (u_ledger.closed_records_reg == table_records
                    && u_ledger.closed_octets_reg == table_octets
                    && u_ledger.closed_new_records_reg == table_new_records
                    && u_ledger.closed_new_octets_reg == table_new_octets);
            a_ledger_open_new :
            assert (u_ledger.open_new_records_reg ==
                        32'(u_ledger.open_records_reg - u_ledger.open_own_records_reg)
                    && u_ledger.open_new_octets_reg ==
                        32'(u_ledger.open_octets_reg - u_ledger.open_own_octets_reg));
        end
    end

    a_copier_writes :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_copier.writes_reg <= 3'(u_copier.op_wr_reg - u_copier.op_rd_reg));
    a_recover_after_writes :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.recovered |-> u_copier.writes_reg == 3'd0);
    a_recover_after_reports :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.recovered |-> isl_capture_packer.kept_count_reg == 3'd0);

    // A TRIGGER marker in its place gives its times in the epoch of that place.
    a_trigger_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_intake.b_mark && !u_intake.inject_stop && !u_intake.trig_behind
        |-> u_intake.event_epoch == u_intake.mark_epoch);

    a_stop_marker_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.act_go && isl_capture_packer.action == 3'd3
        && isl_capture_packer.mk_at_start |-> !isl_capture_packer.open);

    // =========================================================================
    // Records taken in lane order, each placed or dropped once
    // =========================================================================
    // The planner takes the lane's records in the order the lane gave them,
    // and places or drops each one it takes.
    logic [24:0] lane_records[$];
    logic [24:0] lane_head;
    wire         lane_record_in = s_item_valid && s_item_ready && s_item_kind == 2'd0;
    wire         plan_record = isl_capture_packer.c_take && isl_capture_packer.c_kind == 2'd0;

    always @(posedge clk) begin
        if (!rst_n) begin
            lane_records.delete();
        end else begin
            if (plan_record) begin
                a_record_expected : assert (lane_records.size() != 0);
                if (lane_records.size() != 0) begin
                    lane_head = lane_records.pop_front();
                    a_record_in_order :
                    assert (lane_head == {isl_capture_packer.c_port, isl_capture_packer.c_addr,
                                          isl_capture_packer.c_len});
                end
            end
            if (lane_record_in) lane_records.push_back({s_item_port, s_item_addr, s_item_len});
        end
    end

    a_take_placed_or_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        isl_capture_packer.c_take |-> isl_capture_packer.action == 3'd4 || isl_capture_packer.action == 3'd5);

    // =========================================================================
    // Drop ledger
    // =========================================================================
    // Every drop marker counts exactly what was dropped since the previous
    // one: one record of its own size for each dropped item, what a dropped
    // builder marker counted beyond that, the records that a DMA error took
    // from staging, and what builder markers copied before the error and read
    // after it counted beyond one record.
    logic [31:0] owed_records;
    logic [31:0] owed_octets;
    wire  [63:0] op_word0 = isl_capture_packer.op_data[27+:64];
    wire  [63:0] op_word2 = isl_capture_packer.op_data[27+128+:64];
    wire         marker_push = isl_capture_packer.op_push && isl_capture_packer.op_data[1:0] == 2'd1 &&
                               op_word0[19:16] == 4'd2;
    wire         item_dropped = isl_capture_packer.act_go && isl_capture_packer.action == 3'd5;
    wire         probe_counted = isl_capture_packer.probe_valid || isl_capture_packer.kept_lost;
    wire         err_counted = isl_capture_packer.err_start && isl_capture_packer.err_any;
    wire  [31:0] owed_records_now = marker_push ? 32'd0 : owed_records;
    wire  [31:0] owed_octets_now = marker_push ? 32'd0 : owed_octets;

    always @(posedge clk) begin
        if (!rst_n) begin
            owed_records <= 32'd0;
            owed_octets  <= 32'd0;
        end else begin
            owed_records <= owed_records_now + 32'(item_dropped) +
                (probe_counted ? isl_capture_packer.probe_records : 32'd0) +
                (err_counted ? isl_capture_packer.err_records : 32'd0);
            owed_octets <= owed_octets_now + (item_dropped ? isl_capture_packer.drop_octets : 32'd0) +
                (probe_counted ? isl_capture_packer.probe_octets : 32'd0) +
                (err_counted ? isl_capture_packer.err_octets : 32'd0);
        end
    end

    a_marker_counts_drops :
    assert property (@(posedge clk) disable iff (!rst_n)
        marker_push |-> op_word2 == {owed_octets, owed_records} && owed_records != 32'd0);

endmodule

bind isl_capture_packer isl_capture_packer_checker u_checker (.*);
