// =============================================================================
// tb.sv : DMA testbench with packer, host memory and software models
// =============================================================================

`timescale 1ns / 1ps

module tb;

  localparam int MIN_CHECKS = 20000;
  localparam int MIN_ENTRIES = 400;
  localparam longint WATCHDOG = 1500000;
  localparam real CYCLE_NS = 2.56;
  localparam int LAT_2US = 782;
  localparam int STG_LINES = 4096;

  // Register offsets
  localparam [19:0] R_CTRL = 20'h02000;
  localparam [19:0] R_STATUS = 20'h02004;
  localparam [19:0] R_BUF_SIZE = 20'h02008;
  localparam [19:0] R_INDEX = 20'h02010;
  localparam [19:0] R_ADDR_LO = 20'h02014;
  localparam [19:0] R_ADDR_HI = 20'h02018;
  localparam [19:0] R_CMD = 20'h0201C;
  localparam [19:0] R_PROD = 20'h02020;
  localparam [19:0] R_CONS = 20'h02024;
  localparam [19:0] R_BASE_LO = 20'h02030;
  localparam [19:0] R_BASE_HI = 20'h02034;
  localparam [19:0] R_CSIZE = 20'h02038;
  localparam [19:0] R_CPROD = 20'h0203C;
  localparam [19:0] R_CCONS = 20'h02040;
  localparam [19:0] R_IRQ_ST = 20'h02050;
  localparam [19:0] R_IRQ_EN = 20'h02054;
  localparam [19:0] R_IRQ_COUNT = 20'h02058;
  localparam [19:0] R_IRQ_TIMER = 20'h0205C;

  // =========================================================================
  // Clock, reset and time
  // =========================================================================
  reg            clk = 1'b0;
  reg            rst_n = 1'b0;
  reg     [79:0] core_time = 80'd0;
  longint        cycle = 0;

  always #1.28 clk = ~clk;

  always @(posedge clk) begin
    core_time <= core_time + 80'd167772;
    cycle     <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  int            checks = 0;
  int            errors = 0;
  bit            model_error = 1'b0;
  longint        free_ptr_lines = 0;
  reg     [12:0] free_prev = 13'd0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
      if (errors > 20) $fatal(1, "too many mismatches");
    end
  endtask

  // =========================================================================
  // Device
  // =========================================================================
  reg          rb_valid = 1'b0;
  reg          rb_write = 1'b0;
  reg  [ 19:0] rb_addr = 20'd0;
  reg  [ 31:0] rb_wdata = 32'd0;
  wire         rb_ack;
  wire [ 31:0] rb_rdata;
  wire [  8:0] cfg_buf_size;
  wire         stg_rd_valid;
  reg          stg_rd_ready = 1'b0;
  wire [ 11:0] stg_rd_line;
  reg          stg_rdata_valid = 1'b0;
  reg  [511:0] stg_rdata = '0;
  reg  [ 12:0] commit_ptr = 13'd0;
  wire [ 12:0] free_ptr;
  reg          buf_valid = 1'b0;
  wire         buf_ready;
  reg  [ 12:0] buf_lines = 13'd0;
  reg  [ 20:0] buf_bytes = 21'd0;
  reg  [ 31:0] buf_records = 32'd0;
  reg  [ 63:0] buf_first = 64'd0;
  reg  [ 63:0] buf_last = 64'd0;
  reg  [  3:0] buf_flags = 4'd0;
  reg          pk_model_open = 1'b0;
  reg          pk_direct_open = 1'b0;
  wire         pk_open = pk_model_open || pk_direct_open;
  wire         dma_running;
  wire         dma_buf_done;
  wire         dma_error;
  wire [  1:0] awid;
  wire [ 63:0] awaddr;
  wire [  7:0] awlen;
  wire [  2:0] awsize;
  wire [  1:0] awburst;
  wire         awlock;
  wire [  3:0] awcache;
  wire [  2:0] awprot;
  wire         awvalid;
  reg          awready = 1'b0;
  wire [511:0] wdata;
  wire [ 63:0] wstrb;
  wire         wlast;
  wire         wvalid;
  reg          wready = 1'b0;
  reg  [  1:0] bid = 2'd0;
  reg  [  1:0] bresp = 2'd0;
  reg          bvalid = 1'b0;
  wire         bready;
  wire         irq;

  isl_dma dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_time     (core_time),
      .rb_valid      (rb_valid),
      .rb_write      (rb_write),
      .rb_addr       (rb_addr),
      .rb_wdata      (rb_wdata),
      .rb_ack        (rb_ack),
      .rb_rdata      (rb_rdata),
      .cfg_buf_size  (cfg_buf_size),
      .m_stg_rd_valid(stg_rd_valid),
      .m_stg_rd_ready(stg_rd_ready),
      .m_stg_rd_line (stg_rd_line),
      .s_stg_rd_valid(stg_rdata_valid),
      .s_stg_rd_data (stg_rdata),
      .stg_commit_ptr(commit_ptr),
      .stg_free_ptr  (free_ptr),
      .s_buf_valid   (buf_valid),
      .s_buf_ready   (buf_ready),
      .s_buf_lines   (buf_lines),
      .s_buf_bytes   (buf_bytes),
      .s_buf_records (buf_records),
      .s_buf_first   (buf_first),
      .s_buf_last    (buf_last),
      .s_buf_flags   (buf_flags),
      .buf_open      (pk_open),
      .dma_running   (dma_running),
      .dma_buf_done  (dma_buf_done),
      .dma_error     (dma_error),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awlock  (awlock),
      .m_axi_awcache (awcache),
      .m_axi_awprot  (awprot),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_bid     (bid),
      .m_axi_bresp   (bresp),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .irq           (irq)
  );

  // =========================================================================
  // Settings changed by the test sequence
  // =========================================================================
  int     stg_pct = 100;
  int     aw_pct = 100;
  int     w_pct = 100;
  int     lat_min = 1;
  int     lat_max = 50;
  int     pk_rate = 100;
  int     pk_full_pct = 50;
  bit     pk_enable = 1'b0;
  int     buf_pages = 1;
  int     cmpl_size = 16;
  longint cmpl_base = 64'h0000_0040_0000_0040;
  bit     overwrite = 1'b0;
  int     err_data_at = -1;
  int     err_cmpl_at = -1;
  int     irq_count = 1;
  int     irq_timer = 0;
  bit     irq_check_en = 1'b0;

  // =========================================================================
  // Line contents
  // =========================================================================
  function automatic [511:0] line_data(input int seq, input int line);
    logic [511:0] value;
    for (int i = 0; i < 16; i++) begin
      value[32*i+:32] = (seq * 32'h9E3779B1) ^ (line * 32'h85EBCA6B) ^ (i * 32'hC2B2AE35)
                            ^ 32'h5BD1E995;
    end
    return value;
  endfunction

  // =========================================================================
  // Staging model
  // =========================================================================
  logic   [511:0] stg_mem  [0:STG_LINES-1];
  int             rd_line_q[            $];
  longint         rd_due_q [            $];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_line_q.delete();
      rd_due_q.delete();
      stg_rdata_valid <= 1'b0;
      stg_rd_ready    <= 1'b0;
    end else begin
      if (stg_rd_valid && stg_rd_ready) begin
        rd_line_q.push_back(stg_rd_line);
        rd_due_q.push_back(cycle + 2 + $urandom_range(0, 1));
      end
      if (rd_line_q.size() != 0 && rd_due_q[0] <= cycle) begin
        stg_rdata_valid <= 1'b1;
        stg_rdata       <= stg_mem[rd_line_q[0]];
        void'(rd_line_q.pop_front());
        void'(rd_due_q.pop_front());
      end else begin
        stg_rdata_valid <= 1'b0;
      end
      stg_rd_ready <= ($urandom_range(0, 99) < stg_pct);
    end
  end

  // =========================================================================
  // Buffer records of the reference model
  // =========================================================================
  int     b_lines                                 [int];
  int     b_bytes                                 [int];
  int     b_records                               [int];
  longint b_first                                 [int];
  longint b_last                                  [int];
  int     b_flags                                 [int];
  longint b_addr                                  [int];
  int     b_desc                                  [int];
  int     b_pages                                 [int];

  int     aw_order                                [    $];
  int     cmpl_order                              [    $];
  int     pmap_seq                                [longint];
  int     pmap_page                               [longint];

  longint desc_addr_model                         [0:255];
  int     desc_next = 0;
  int     sw_prod = 0;
  longint next_buf_addr = 64'h0000_0010_0000_0000;

  // =========================================================================
  // Packer model
  // =========================================================================
  int     pk_seq = 0;
  bit     pk_active = 1'b0;
  int     pk_target = 0;
  int     pk_done = 0;
  int     pk_pre = 0;
  bit     pk_shown = 1'b0;
  bit     pk_taken = 1'b0;
  longint stall_cycles = 0;
  longint lines_committed = 0;

  task automatic show_close(input int seq);
    b_bytes[seq]   = 64 * (b_lines[seq] - 1) + $urandom_range(1, 64);
    b_records[seq] = $urandom_range(1, 1000);
    b_first[seq]   = {$urandom(), $urandom()};
    b_last[seq]    = {$urandom(), $urandom()};
    b_flags[seq]   = $urandom_range(0, 15);
    buf_valid   <= 1'b1;
    buf_lines   <= b_lines[seq][12:0];
    buf_bytes   <= b_bytes[seq][20:0];
    buf_records <= b_records[seq];
    buf_first   <= b_first[seq];
    buf_last    <= b_last[seq];
    buf_flags   <= b_flags[seq][3:0];
  endtask

  always @(posedge clk) begin
    bit [12:0] used;
    if (!rst_n) begin
      commit_ptr    <= 13'd0;
      buf_valid     <= 1'b0;
      pk_model_open <= 1'b0;
      pk_active = 1'b0;
      pk_shown  = 1'b0;
      pk_taken  = 1'b0;
    end else begin
      if (buf_valid && buf_ready) begin
        buf_valid <= 1'b0;
        pk_taken = 1'b1;
      end
      if (pk_active && pk_taken && pk_done == b_lines[pk_seq]) begin
        pk_active = 1'b0;
      end

      used = commit_ptr - free_ptr;

      // Stopped: the open buffer closes at its last committed line
      if (pk_active && !pk_shown && (!dma_running || !pk_enable)) begin
        if (pk_done == 0) begin
          pk_active = 1'b0;
          void'(aw_order.pop_back());
          void'(cmpl_order.pop_back());
        end else begin
          b_lines[pk_seq] = pk_done;
          show_close(pk_seq);
          pk_shown = 1'b1;
        end
      end

      // After the error stop the open buffer is abandoned
      if (dma_error) begin
        pk_active = 1'b0;
      end

      if (((dma_running && pk_enable) || (pk_active && pk_shown && !model_error)) && $urandom_range(
              0, 99
          ) < pk_rate) begin
        if (used >= STG_LINES) begin
          stall_cycles++;
        end else begin
          if (!pk_active && dma_running && pk_enable) begin
            // New buffer
            pk_seq++;
            pk_active = 1'b1;
            pk_shown  = 1'b0;
            pk_taken  = 1'b0;
            pk_done   = 0;
            pk_pre    = $urandom_range(0, 2);
            if ($urandom_range(0, 99) < pk_full_pct) pk_target = 64 * buf_pages;
            else pk_target = $urandom_range(1, 64 * buf_pages);
            b_lines[pk_seq] = pk_target;
            b_pages[pk_seq] = 0;
            aw_order.push_back(pk_seq);
            cmpl_order.push_back(pk_seq);
          end
          if (pk_active && pk_done < b_lines[pk_seq]
                        && (pk_done < b_lines[pk_seq] - 1 || pk_shown)) begin
            stg_mem[commit_ptr[11:0]] = line_data(pk_seq, pk_done);
            commit_ptr <= commit_ptr + 13'd1;
            pk_done++;
            lines_committed++;
          end
        end
      end
      if (pk_active && !pk_shown && pk_done >= b_lines[pk_seq] - 1 - pk_pre) begin
        show_close(pk_seq);
        pk_shown = 1'b1;
      end

      // Open buffer flag as the packer drives it: from the buffer's start
      // until its close is taken
      pk_model_open <= (pk_active && !pk_shown) || (pk_shown && !pk_taken);
    end
  end

  // =========================================================================
  // Write address monitor: expected bursts of every buffer
  // =========================================================================
  int data_aw_count = 0;
  int multi_page = 0;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && awid == 2'd0) begin
      int seq;
      int page;
      int lines;
      data_aw_count++;
      if (aw_order.size() == 0) begin
        check(0, "data burst with no buffer expected");
      end else begin
        seq  = aw_order[0];
        page = b_pages[seq];
        if (page == 0) begin
          b_desc[seq] = desc_next;
          b_addr[seq] = desc_addr_model[desc_next%256];
          desc_next   = (desc_next + 1) % 512;
        end
        lines = b_lines[seq] - 64 * page;
        if (lines > 64) lines = 64;
        check(awaddr == b_addr[seq] + 4096 * page, $sformatf(
              "burst address %h, expected %h", awaddr, b_addr[seq] + 4096 * page));
        check(awlen == lines - 1, $sformatf("burst length %0d, expected %0d", awlen + 1, lines));
        if ($test$plusargs("trace"))
          $display(
              "AW %0d seq %0d page %0d addr %h len %0d lines %0d",
              cycle,
              seq,
              page,
              awaddr,
              awlen + 1,
              b_lines[seq]
          );
        pmap_seq[awaddr>>12] = seq;
        pmap_page[awaddr>>12] = page;
        b_pages[seq] = page + 1;
        if (page == 1) multi_page++;
        if (64 * (page + 1) >= b_lines[seq]) void'(aw_order.pop_front());
      end
    end
  end

  // =========================================================================
  // Host memory and AXI slave model
  // =========================================================================
  logic   [511:0] mem                  [longint];

  bit     [  1:0] awq_id               [$];
  longint         awq_addr             [$];
  int             awq_len              [$];
  logic   [511:0] wq_data              [$];
  logic   [ 63:0] wq_strb              [$];
  bit             wq_last              [$];
  longint         wq_shown             [$];
  longint         w_shown_cycle = 0;
  longint         err_cycle = -1;
  bit             w_new = 1'b1;
  int             beat_index = 0;
  int             burst_entries = 0;

  // Pending responses per ID
  longint         rsp_due              [2]       [$];
  int             rsp_resp             [2]       [$];
  int             rsp_n                [2]       [$];
  int             rsp_g                [2]       [$];
  longint         last_due             [2];
  int             cur_b_n = 0;
  int             cur_b_g = 0;
  int             burst_good = 0;

  int             data_bursts_done = 0;
  int             cmpl_bursts_done = 0;
  int             coalesced = 0;
  int             data_out = 0;
  int             data_out_max = 0;
  int             err_seq = -1;
  int             err_octets = 0;
  bit             cmpl_failed = 1'b0;
  bit             reused_addr = 1'b0;

  // Completion reference
  int             cmpl_count = 0;
  int             sw_ccons = 0;
  bit             consume_en = 1'b1;
  int             ring_waits = 0;
  int             entries_seen = 0;
  int             entries_ok = 0;
  int             done_expected = 0;
  int             done_seen = 0;

  task automatic write_mem(input longint addr, input logic [511:0] data, input logic [63:0] strb);
    logic [511:0] old;
    old = mem.exists(addr) ? mem[addr] : '0;
    for (int i = 0; i < 64; i++) if (strb[i]) old[8*i+:8] = data[8*i+:8];
    mem[addr] = old;
  endtask

  task automatic check_entry(input int index, input logic [255:0] entry);
    int seq;
    bit phase;
    entries_seen++;
    if (cmpl_order.size() == 0) begin
      check(0, "completion entry with no buffer expected");
      return;
    end
    seq   = cmpl_order.pop_front();
    phase = ((cmpl_count / cmpl_size) % 2) == 0;
    if (!overwrite) begin
      check(((cmpl_count - sw_ccons + 2 * cmpl_size) % (2 * cmpl_size)) < cmpl_size,
            "entry written into a full completion ring");
    end
    check(index == cmpl_count % cmpl_size, $sformatf(
          "entry at index %0d, expected %0d", index, cmpl_count % cmpl_size));
    cmpl_count = (cmpl_count + 1) % (2 * cmpl_size);
    check(entry[223] == phase, "entry phase");
    check(entry[199:192] == b_desc[seq][7:0], $sformatf(
          "entry descriptor %0d, expected %0d", entry[199:192], b_desc[seq] % 256));
    check(entry[255:224] == 0 && entry[222:205] == 0 && entry[31:21] == 0, "entry reserved bits");
    if (seq == err_seq) begin
      check(entry[200] == 1'b1, "error flag of the failed buffer");
      check(entry[20:0] == err_octets, $sformatf(
            "failed buffer octets %0d, expected %0d", entry[20:0], err_octets));
      check(entry[63:32] == 0 && entry[191:64] == 0 && entry[204:201] == 0,
            "failed buffer fields zero");
    end else begin
      check(entry[200] == 1'b0, "error flag clear");
      check(entry[20:0] == b_bytes[seq], "entry octets");
      check(entry[63:32] == b_records[seq], "entry records");
      check(entry[127:64] == b_first[seq], "entry first time");
      check(entry[191:128] == b_last[seq], "entry last time");
      check(entry[204:201] == b_flags[seq], "entry close flags");
      for (int i = 0; i < b_lines[seq]; i++) begin
        longint a = b_addr[seq] + 64 * i;
        check(mem.exists(a) && mem[a] === line_data(seq, i), $sformatf(
              "host line %0d of buffer %0d", i, seq));
      end
      if (!reused_addr && b_lines[seq] < 64 * buf_pages) begin
        check(!mem.exists(b_addr[seq] + 64 * b_lines[seq]), "line after the buffer end written");
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      awq_id.delete();
      awq_addr.delete();
      awq_len.delete();
      wq_data.delete();
      wq_strb.delete();
      wq_last.delete();
      wq_shown.delete();
      w_new = 1'b1;
      for (int i = 0; i < 2; i++) begin
        rsp_due[i].delete();
        rsp_resp[i].delete();
        rsp_n[i].delete();
        rsp_g[i].delete();
        last_due[i] = 0;
      end
      beat_index = 0;
      burst_entries = 0;
      burst_good = 0;
      data_out = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        awq_id.push_back(awid);
        awq_addr.push_back(awaddr);
        awq_len.push_back(awlen);
        if (awid == 2'd0) begin
          data_out++;
          if (data_out > data_out_max) data_out_max = data_out;
        end
      end
      if (wvalid && w_new) w_shown_cycle = cycle;
      w_new = !wvalid || wready;
      if (wvalid && wready) begin
        wq_shown.push_back(w_shown_cycle);
        wq_data.push_back(wdata);
        wq_strb.push_back(wstrb);
        wq_last.push_back(wlast);
      end

      // Beats matched to their bursts in address order
      while (awq_id.size() != 0 && wq_data.size() != 0) begin
        longint a;
        longint shown;
        logic [511:0] d;
        logic [63:0] s;
        a = awq_addr[0] + 64 * beat_index;
        d = wq_data.pop_front();
        s = wq_strb.pop_front();
        shown = wq_shown.pop_front();
        check(wq_last.pop_front() == (beat_index == awq_len[0]), "wlast position");
        if (awq_id[0] == 2'd0) begin
          check(s == '1 || s == '0, "data strobes all or none");
          if (err_cycle >= 0 && shown > err_cycle)
            check(s == '0, "data beat after the error cycle with strobes");
          else check(s == '1, "data beat before the error cycle without strobes");
          if (s == '1) begin
            check(pmap_seq.exists(a >> 12), "data beat in a known buffer");
            if (pmap_seq.exists(a >> 12)) begin
              check(d === line_data(pmap_seq[a>>12], 64 * pmap_page[a>>12] + beat_index), $sformatf(
                    "data beat at %h", a));
            end
          end
        end else begin
          for (int h = 0; h < 2; h++) begin
            automatic logic [31:0] half = s[32*h+:32];
            check(half == '1 || half == '0, "entry strobes per half");
            if (half == '1) begin
              check_entry(int'((a + 32 * h - cmpl_base) / 32), d[256*h+:256]);
              burst_entries++;
              if (!d[256*h+200]) burst_good++;
            end
          end
        end
        write_mem(a, d, s);
        if (beat_index == awq_len[0]) begin
          automatic int id = awq_id[0];
          longint due;
          automatic int resp = 0;
          due = cycle + $urandom_range(lat_min, lat_max);
          if (due <= last_due[id]) due = last_due[id] + 1;
          last_due[id] = due;
          if (id == 0) begin
            if (data_bursts_done == err_data_at) begin
              resp = 2;
              if (!model_error && !cmpl_failed) begin
                err_seq    = pmap_seq[awq_addr[0] >> 12];
                err_octets = 4096 * pmap_page[awq_addr[0] >> 12];
              end
            end
            data_bursts_done++;
          end else begin
            if (cmpl_bursts_done == err_cmpl_at) resp = 2;
            cmpl_bursts_done++;
            if (burst_entries > 1) coalesced++;
          end
          rsp_due[id].push_back(due);
          rsp_resp[id].push_back(resp);
          rsp_n[id].push_back(burst_entries);
          rsp_g[id].push_back(burst_good);
          burst_entries = 0;
          burst_good = 0;
          beat_index = 0;
          void'(awq_id.pop_front());
          void'(awq_addr.pop_front());
          void'(awq_len.pop_front());
        end else begin
          beat_index++;
        end
      end

      // Response channel
      if (bvalid && bready) begin
        on_response(bid, bresp, cur_b_n, cur_b_g);
      end
      if (!bvalid || bready) begin
        automatic int pick = -1;
        for (int i = 0; i < 2; i++) begin
          if (rsp_due[i].size() != 0 && rsp_due[i][0] <= cycle) begin
            if (pick < 0 || rsp_due[i][0] < rsp_due[pick][0]) pick = i;
          end
        end
        if (pick >= 0) begin
          bvalid <= 1'b1;
          bid    <= pick[1:0];
          bresp  <= rsp_resp[pick][0][1:0];
          cur_b_n = rsp_n[pick][0];
          cur_b_g = rsp_g[pick][0];
          void'(rsp_g[pick].pop_front());
          void'(rsp_due[pick].pop_front());
          void'(rsp_resp[pick].pop_front());
          void'(rsp_n[pick].pop_front());
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= ($urandom_range(0, 99) < aw_pct);
      wready  <= ($urandom_range(0, 99) < w_pct);
    end
  end

  // =========================================================================
  // Responses in the reference model: errors, moderation, done pulses
  // =========================================================================
  int     mod_count = 0;
  bit     mod_armed = 1'b0;
  longint mod_start_ns = 0;
  bit     irq_expected = 1'b0;
  longint irq_exp_cycle = 0;
  int     irq_rises = 0;
  longint now_ns;

  assign now_ns = core_time[79:16];

  task automatic moderation_fire();
    irq_expected  = 1'b1;
    irq_exp_cycle = cycle;
    mod_count     = 0;
    mod_armed     = 1'b0;
  endtask

  task automatic on_response(input int id, input int resp, input int entries, input int good);
    if (id == 0) begin
      data_out--;
      if (resp != 0 && !model_error && !cmpl_failed) begin
        // Buffers after the failed one get no entry
        model_error = 1'b1;
        err_cycle   = cycle;
        while (cmpl_order.size() != 0 && cmpl_order[$] != err_seq) void'(cmpl_order.pop_back());
      end
    end else begin
      if (resp != 0 && !cmpl_failed) begin
        cmpl_failed = 1'b1;
        if (!model_error) err_cycle = cycle;
        if (!model_error) model_error = 1'b1;
      end else if (!cmpl_failed) begin
        entries_ok += entries;
        done_expected += good;
        if (mod_count == 0 && entries > 0) begin
          mod_armed    = 1'b1;
          mod_start_ns = now_ns;
        end
        mod_count += entries;
        if (mod_count >= (irq_count == 0 ? 1 : irq_count)) moderation_fire();
      end
    end
  endtask

  bit irq_prev = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mod_count = 0;
      mod_armed = 1'b0;
      irq_expected = 1'b0;
      irq_prev <= 1'b0;
    end else begin
      if (mod_armed && irq_timer != 0 && now_ns - mod_start_ns >= irq_timer) moderation_fire();
      if (dma_buf_done) done_seen++;
      if (irq_check_en) begin
        if (irq && !irq_prev) begin
          irq_rises++;
          check(
              irq_expected && cycle - irq_exp_cycle >= -1 && cycle - irq_exp_cycle <= 6, $sformatf(
              "interrupt at cycle %0d, expected at %0d (%0d)", cycle, irq_exp_cycle, irq_expected));
          irq_expected = 1'b0;
        end else if (irq_expected && !irq && cycle - irq_exp_cycle > 6) begin
          check(0, "interrupt expected but not raised");
          irq_expected = 1'b0;
        end
      end else begin
        irq_expected = 1'b0;
      end
      irq_prev <= irq;
    end
  end

  // =========================================================================
  // Register access
  // =========================================================================
  task automatic rb_wr(input [19:0] addr, input [31:0] data);
    rb_valid <= 1'b1;
    rb_write <= 1'b1;
    rb_addr  <= addr;
    rb_wdata <= data;
    do @(posedge clk); while (!rb_ack);
    rb_valid <= 1'b0;
    rb_write <= 1'b0;
    @(posedge clk);
  endtask

  task automatic rb_rd(input [19:0] addr, output [31:0] data);
    rb_valid <= 1'b1;
    rb_write <= 1'b0;
    rb_addr  <= addr;
    do @(posedge clk); while (!rb_ack);
    data = rb_rdata;
    rb_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_reg(input [19:0] addr, input [31:0] mask, input [31:0] value,
                            input string what);
    logic [31:0] data;
    rb_rd(addr, data);
    check((data & mask) == (value & mask), $sformatf(
          "%s: read %h, expected %h", what, data & mask, value & mask));
  endtask

  task automatic write_desc(input int index, input longint addr);
    logic [31:0] data;
    rb_wr(R_INDEX, index);
    rb_wr(R_ADDR_LO, addr[31:0]);
    rb_wr(R_ADDR_HI, addr[63:32]);
    rb_wr(R_CMD, 32'h1);
    do rb_rd(R_CMD, data); while (data[31]);
    desc_addr_model[index] = addr;
  endtask

  // Keep a number of descriptors posted ahead of the ones taken
  task automatic post_descriptors(input int ahead);
    int posted = (sw_prod - desc_next + 512) % 512;
    int added = 0;
    while (posted < ahead && added < 16) begin
      write_desc(sw_prod % 256, next_buf_addr);
      next_buf_addr += 4096 * (256 + $urandom_range(0, 2));
      sw_prod = (sw_prod + 1) % 512;
      posted++;
      added++;
    end
    if (added != 0) rb_wr(R_PROD, sw_prod);
  endtask

  task automatic consume_completions();
    logic [31:0] data;
    if (!consume_en) return;
    rb_rd(R_CPROD, data);
    rb_wr(R_CCONS, data);
    sw_ccons = data;
  endtask

  task automatic configure(input int pages, input int size, input longint base);
    buf_pages = pages;
    cmpl_size = size;
    cmpl_base = base;
    rb_wr(R_BUF_SIZE, pages);
    rb_wr(R_BASE_LO, base[31:0]);
    rb_wr(R_BASE_HI, base[63:32]);
    rb_wr(R_CSIZE, size);
    expect_reg(R_BUF_SIZE, 32'hFFFF_FFFF, pages, "BUF_SIZE");
    check(cfg_buf_size == pages, "cfg_buf_size follows BUF_SIZE");
    expect_reg(R_CSIZE, 32'hFFFF_FFFF, size, "CMPL_SIZE");
  endtask

  // Run until a number of entries has been acknowledged
  task automatic run_entries(input int count, input int ahead, input int limit);
    int     start = entries_ok;
    longint begin_cycle = cycle;
    while (entries_ok - start < count) begin
      if (!overwrite) post_descriptors(ahead);
      consume_completions();
      repeat ($urandom_range(20, 120)) @(posedge clk);
      if (cycle - begin_cycle > limit) begin
        check(0, $sformatf("traffic stalled: %0d of %0d entries", entries_ok - start, count));
        return;
      end
    end
  endtask

  // Stop the packer and let the DMA drain
  task automatic drain(input int limit);
    logic [31:0] data;
    longint begin_cycle = cycle;
    pk_enable = 1'b0;
    do begin
      if (!overwrite) post_descriptors(8);
      consume_completions();
      repeat (50) @(posedge clk);
      rb_rd(R_STATUS, data);
    end while (!(data[5] && !pk_active && cmpl_order.size() == 0) && cycle - begin_cycle < limit);
    check(data[5] == 1'b1, "DMA idle after drain");
    check(cmpl_order.size() == 0, "every expected entry written");
  endtask

  task automatic reset_models();
    aw_order.delete();
    cmpl_order.delete();
    desc_next     = 0;
    sw_prod       = 0;
    cmpl_count    = 0;
    sw_ccons      = 0;
    model_error   = 1'b0;
    cmpl_failed   = 1'b0;
    err_seq       = -1;
    err_data_at   = -1;
    err_cmpl_at   = -1;
    err_cycle     = -1;
    irq_count     = 1;
    irq_timer     = 0;
    done_expected = 0;
    done_seen     = 0;
    overwrite     = 1'b0;
  endtask

  // Error response on one data burst, checks at the stop, then restart
  task automatic data_error_round(input int latency_min, input int latency_max, input int full_pct,
                                  input int rate, input int burst_offset);
    longint start_cycle;
    int     pulses;
    pulses = error_pulses;
    rb_wr(R_CTRL, 0);
    configure(4, 64, 64'h0000_0040_0002_0000);
    rb_wr(R_CTRL, 1);
    stg_pct = 90;
    aw_pct = 80;
    w_pct = 80;
    lat_min = latency_min;
    lat_max = latency_max;
    pk_rate = rate;
    pk_full_pct = full_pct;
    err_data_at = data_bursts_done + burst_offset;
    pk_enable = 1'b1;
    start_cycle = cycle;
    while (error_pulses == pulses && cycle - start_cycle < 200000) begin
      post_descriptors(40);
      consume_completions();
      repeat (30) @(posedge clk);
    end
    check(error_pulses == pulses + 1, "dma_error pulsed once");
    check(err_seq >= 0 && err_octets >= 0, "failed buffer known");
    $display("INFO failed buffer %0d, octets known good %0d", err_seq, err_octets);
    repeat (50) @(posedge clk);
    check(error_pulses == pulses + 1, "no second dma_error pulse");
    expect_reg(R_STATUS, 32'h5F, 32'h4A, "STATUS after a data error");
    expect_reg(R_IRQ_ST, 32'h2, 32'h2, "error interrupt status");
    expect_reg(R_CONS, '1, cons_expected, "DESC_CONS after the error");
    check(free_ptr == commit_ptr, "committed lines freed after the error");
    repeat (500) @(posedge clk);
    check(free_ptr == commit_ptr, "lines freed while halted");
    check(!dma_running, "stopped after the error");
    err_data_at = -1;
    model_error = 1'b0;
    err_cycle = -1;
    err_seq = -1;
    done_expected = done_seen;
    sw_prod = desc_next;
    rb_wr(R_PROD, sw_prod);
    rb_wr(R_CTRL, 32'h101);
    repeat (2) @(posedge clk);
    check(dma_running, "running again after restart");
    expect_reg(R_STATUS, 32'h5F, 32'h01, "STATUS after restart");
    rb_wr(R_IRQ_ST, 2);
    run_entries(30, 40, 300000);
    drain(100000);
  endtask

  // RUN cleared while the packer holds records that fill no staging line.
  // The records are placed lead cycles before the CTRL write is taken (0: in
  // its access cycle), and the close of their buffer, one line, is presented
  // close_delay cycles after the write. Until the buffer's completion is
  // written, STATUS reads RUNNING 0 and IDLE 0 and a CLEAR has no effect.
  // Once IDLE reads 1, the entry has been acknowledged and its done pulse
  // given, and a CLEAR is obeyed.
  task automatic stop_open_round(input int lead, input int close_delay);
    logic [31:0] data;
    longint      t0;
    int          entries0;
    int          seq;
    int          reads;
    bit          shown;
    bit          cleared;

    rb_wr(R_CTRL, 1);
    post_descriptors(4);
    expect_reg(R_STATUS, 32'h7F, 32'h21, "STATUS running and idle before the stop");
    entries0 = entries_ok;

    if (lead > 0) begin
      pk_direct_open <= 1'b1;
      repeat (lead) @(posedge clk);
      if (lead >= 8) begin
        expect_reg(R_STATUS, 32'h7F, 32'h21, "IDLE with RUN set while records fill no line");
      end
    end
    rb_valid <= 1'b1;
    rb_write <= 1'b1;
    rb_addr  <= R_CTRL;
    rb_wdata <= 32'd0;
    @(posedge clk);
    pk_direct_open <= 1'b1;
    while (!rb_ack) @(posedge clk);
    rb_valid <= 1'b0;
    rb_write <= 1'b0;

    shown   = 1'b0;
    cleared = 1'b0;
    reads   = 0;
    t0      = cycle;
    fork
      begin
        // The packer's close and its line
        repeat (close_delay) @(posedge clk);
        pk_seq++;
        seq = pk_seq;
        b_lines[seq] = 1;
        b_pages[seq] = 0;
        aw_order.push_back(seq);
        cmpl_order.push_back(seq);
        stg_mem[commit_ptr[11:0]] = line_data(seq, 0);
        commit_ptr <= commit_ptr + 13'd1;
        lines_committed++;
        show_close(seq);
        shown = 1'b1;
        do @(posedge clk); while (!(buf_valid && buf_ready));
        pk_direct_open <= 1'b0;
      end
      begin
        // Software waits for the stop
        @(posedge clk);
        do begin
          rb_rd(R_STATUS, data);
          reads++;
          check(data[0] == 1'b0, "RUNNING clear after the stop");
          if (!data[5] && !shown && !cleared) begin
            rb_wr(R_CTRL, 32'h200);
            expect_reg(R_PROD, '1, sw_prod, "CLEAR ignored while a close is on its way");
            cleared = 1'b1;
          end
        end while (!data[5] && cycle - t0 < 20000);
      end
    join
    check(reads > 1, "IDLE 0 on the first STATUS read after the stop");
    check(data[5], "IDLE after the stopped buffer's completion");
    check(entries_ok == entries0 + 1 && cmpl_order.size() == 0,
          "IDLE only after the stopped buffer's entry was acknowledged");
    check(done_seen == done_expected, "IDLE only after the stopped buffer's done pulse");

    rb_wr(R_CTRL, 32'h200);
    expect_reg(R_PROD, '1, 0, "DESC_PROD after CLEAR once stopped");
    expect_reg(R_CONS, '1, 0, "DESC_CONS after CLEAR once stopped");
    expect_reg(R_CPROD, '1, 0, "CMPL_PROD after CLEAR once stopped");
    reset_models();
  endtask

  // =========================================================================
  // Error accounting at the stop pulse
  // =========================================================================
  int error_pulses = 0;
  int cons_expected = 0;

  always @(posedge clk) begin
    if (rst_n && dma_error) begin
      error_pulses++;
      if (!cmpl_failed) begin
        check(cmpl_order.size() == 0, "failed buffer entry written before dma_error");
        cons_expected = (b_desc[err_seq] + 1) % 512;
      end
      check(done_seen == done_expected, $sformatf(
            "dma_buf_done pulses %0d, expected %0d", done_seen, done_expected));
      aw_order.delete();
      cmpl_order.delete();
      desc_next = cons_expected;
    end
  end

  // =========================================================================
  // Sequence
  // =========================================================================
  initial begin
    logic   [31:0] data;
    longint        t0;
    longint        lines0;
    longint        stalls0;
    int            entries0;
    real           gbps;

    for (int i = 0; i < STG_LINES; i++) stg_mem[i] = '0;

    // ---------------------------------------------------------------------
    // Reset values and an access in the first cycle after reset
    // ---------------------------------------------------------------------
    repeat (5) @(posedge clk);
    rst_n    <= 1'b1;
    rb_valid <= 1'b1;
    rb_write <= 1'b0;
    rb_addr  <= R_STATUS;
    do @(posedge clk); while (!rb_ack);
    check(rb_rdata == 32'h20, $sformatf("STATUS in the first cycle after reset: %h", rb_rdata));
    rb_valid <= 1'b0;

    expect_reg(R_CTRL, '1, 32'h0, "CTRL reset");
    expect_reg(R_BUF_SIZE, '1, 32'h1, "BUF_SIZE reset");
    expect_reg(R_CSIZE, '1, 32'h100, "CMPL_SIZE reset");
    expect_reg(R_IRQ_COUNT, '1, 32'h1, "IRQ_COUNT reset");
    expect_reg(R_IRQ_TIMER, '1, 32'h0, "IRQ_TIMER reset");
    expect_reg(R_CONS, '1, 32'h0, "DESC_CONS reset");
    expect_reg(R_CPROD, '1, 32'h0, "CMPL_PROD reset");
    expect_reg(20'h02060, '1, 32'h0, "empty address");

    // Refused values
    rb_wr(R_BUF_SIZE, 257);
    expect_reg(R_BUF_SIZE, '1, 32'h1, "BUF_SIZE above 256 ignored");
    rb_wr(R_BUF_SIZE, 0);
    expect_reg(R_BUF_SIZE, '1, 32'h1, "BUF_SIZE 0 ignored");
    rb_wr(R_CSIZE, 24);
    expect_reg(R_CSIZE, '1, 32'h100, "CMPL_SIZE not a power of two ignored");
    rb_wr(R_CSIZE, 1);
    expect_reg(R_CSIZE, '1, 32'h100, "CMPL_SIZE 1 ignored");

    // Descriptor window write and read back
    write_desc(7, 64'h1234_5678_9ABC_D000);
    write_desc(8, 64'h0000_0001_0000_1000);
    rb_wr(R_INDEX, 7);
    rb_wr(R_ADDR_LO, 0);
    rb_wr(R_ADDR_HI, 0);
    rb_wr(R_CMD, 32'h2);
    do rb_rd(R_CMD, data); while (data[31]);
    expect_reg(R_ADDR_LO, '1, 32'h9ABC_D000, "descriptor read low");
    expect_reg(R_ADDR_HI, '1, 32'h1234_5678, "descriptor read high");

    // ---------------------------------------------------------------------
    // Descriptors posted late: data waits in staging
    // ---------------------------------------------------------------------
    $display("INFO phase late descriptors");
    configure(2, 16, 64'h0000_0040_0000_0040);
    stg_pct = 80;
    aw_pct = 80;
    w_pct = 80;
    lat_min = 1;
    lat_max = 400;
    pk_rate = 70;
    pk_full_pct = 30;
    rb_wr(R_CTRL, 1);
    pk_enable = 1'b1;
    repeat (3000) @(posedge clk);
    check(data_aw_count == 0, "no data burst without a descriptor");
    check(commit_ptr - free_ptr != 0, "data waits in staging");
    run_entries(40, 12, 200000);

    // ---------------------------------------------------------------------
    // Random traffic with early closes and a small completion ring
    // ---------------------------------------------------------------------
    $display("INFO phase random traffic");
    drain(100000);
    rb_wr(R_CTRL, 0);
    configure(4, 8, 64'h0000_0040_000F_FFC0);
    rb_wr(R_CTRL, 1);
    stg_pct = 60;
    aw_pct = 70;
    w_pct = 80;
    lat_min = 1;
    lat_max = LAT_2US;
    pk_rate = 60;
    pk_full_pct = 30;
    pk_enable = 1'b1;
    run_entries(150, 40, 400000);

    // Accesses refused while running
    rb_wr(R_BUF_SIZE, 1);
    expect_reg(R_BUF_SIZE, '1, 32'd4, "BUF_SIZE write ignored while running");
    rb_wr(R_CSIZE, 64);
    expect_reg(R_CSIZE, '1, 32'd8, "CMPL_SIZE write ignored while running");
    rb_wr(R_CTRL, 32'h201);
    expect_reg(R_CONS, 32'h0, 32'h0, "CLEAR ignored while running");
    check(dma_running, "CLEAR while running keeps the DMA running");
    rb_wr(R_CTRL, 32'h101);
    expect_reg(R_STATUS, 32'h43, 32'h01, "RESTART ignored while not halted");

    // Completion ring full: entries wait for software
    consume_en = 1'b0;
    t0 = cycle;
    entries0 = entries_seen;
    while (cycle - t0 < 20000) begin
      post_descriptors(40);
      repeat (50) @(posedge clk);
    end
    check(entries_seen - entries0 <= cmpl_size, "no entry beyond a full ring");
    check(((cmpl_count - sw_ccons + 2 * cmpl_size) % (2 * cmpl_size)) == cmpl_size,
          "ring filled up");
    consume_en = 1'b1;
    run_entries(40, 40, 400000);
    drain(100000);
    check(done_seen == done_expected, $sformatf(
          "dma_buf_done pulses %0d, expected %0d", done_seen, done_expected));

    // ---------------------------------------------------------------------
    // Moderation by count, then by timer
    // ---------------------------------------------------------------------
    $display("INFO phase moderation");
    irq_count = 3;
    rb_wr(R_IRQ_COUNT, 3);
    rb_wr(R_IRQ_ST, 3);
    rb_wr(R_IRQ_EN, 1);
    irq_check_en = 1'b1;
    pk_rate = 5;
    pk_full_pct = 0;
    lat_max = 200;
    pk_enable = 1'b1;
    t0 = cycle;
    while (irq_rises < 4 && cycle - t0 < 100000) begin
      post_descriptors(8);
      consume_completions();
      if (irq) rb_wr(R_IRQ_ST, 1);
      repeat (10) @(posedge clk);
    end
    check(irq_rises >= 4, "count moderation raised the interrupt");
    drain(100000);
    if (irq) rb_wr(R_IRQ_ST, 1);
    irq_count = 1000;
    irq_timer = 1500;
    rb_wr(R_IRQ_COUNT, 1000);
    rb_wr(R_IRQ_TIMER, 1500);
    repeat (2000) @(posedge clk);
    if (irq) rb_wr(R_IRQ_ST, 1);
    irq_rises = 0;
    pk_enable = 1'b1;
    t0 = cycle;
    while (irq_rises < 3 && cycle - t0 < 200000) begin
      post_descriptors(8);
      consume_completions();
      if (irq) rb_wr(R_IRQ_ST, 1);
      repeat (10) @(posedge clk);
    end
    check(irq_rises >= 3, "timer moderation raised the interrupt");
    drain(100000);
    irq_check_en = 1'b0;
    irq_count = 1;
    irq_timer = 0;
    rb_wr(R_IRQ_COUNT, 1);
    rb_wr(R_IRQ_TIMER, 0);
    rb_wr(R_IRQ_EN, 0);
    rb_wr(R_IRQ_ST, 3);

    // ---------------------------------------------------------------------
    // Error response on a middle burst under load, then restart
    // ---------------------------------------------------------------------
    $display("INFO phase data error");
    data_error_round(100, LAT_2US, 70, 100, 25);
    data_error_round(1, 8, 100, 25, 9);

    // ---------------------------------------------------------------------
    // Error response on a completion burst
    // ---------------------------------------------------------------------
    $display("INFO phase completion error");
    err_cmpl_at = cmpl_bursts_done + 6;
    pk_rate = 60;
    pk_enable = 1'b1;
    t0 = cycle;
    while (error_pulses == 2 && cycle - t0 < 200000) begin
      post_descriptors(40);
      consume_completions();
      repeat (30) @(posedge clk);
    end
    check(error_pulses == 3, "dma_error after a completion error");
    repeat (50) @(posedge clk);
    expect_reg(R_STATUS, 32'h5F, 32'h5A, "STATUS after a completion error");
    pk_enable = 1'b0;
    rb_wr(R_CTRL, 32'h200);
    expect_reg(R_CONS, '1, 0, "DESC_CONS after CLEAR");
    expect_reg(R_CPROD, '1, 0, "CMPL_PROD after CLEAR");
    reset_models();
    configure(2, 32, 64'h0000_0040_0003_0000);
    rb_wr(R_CTRL, 32'h101);
    rb_wr(R_IRQ_ST, 3);
    pk_enable = 1'b1;
    run_entries(30, 20, 200000);
    drain(100000);

    // ---------------------------------------------------------------------
    // Overwrite mode: descriptors and entries reused without software
    // ---------------------------------------------------------------------
    $display("INFO phase overwrite");
    rb_wr(R_CTRL, 0);
    repeat (10) @(posedge clk);
    rb_wr(R_CTRL, 32'h200);
    reset_models();
    configure(1, 8, 64'h0000_0040_0004_0000);
    for (int i = 0; i < 256; i++) begin
      write_desc(i, next_buf_addr);
      next_buf_addr += 4096;
    end
    overwrite   = 1'b1;
    reused_addr = 1'b1;
    rb_wr(R_CTRL, 3);
    pk_rate = 90;
    pk_full_pct = 60;
    lat_max = 300;
    pk_enable = 1'b1;
    run_entries(300, 0, 300000);
    drain(100000);
    rb_wr(R_CTRL, 0);
    overwrite   = 1'b0;
    reused_addr = 1'b0;
    repeat (10) @(posedge clk);
    rb_wr(R_CTRL, 32'h200);
    reset_models();

    // ---------------------------------------------------------------------
    // Stop with records that fill no line
    // ---------------------------------------------------------------------
    $display("INFO phase stop with an open buffer");
    configure(1, 16, 64'h0000_0040_0008_0000);
    stg_pct = 100;
    aw_pct = 100;
    w_pct = 100;
    lat_min = 1;
    lat_max = 30;
    stop_open_round(0, 8);
    stop_open_round(1, 0);
    stop_open_round(0, 1);
    stop_open_round(12, 40);
    aw_pct = 50;
    w_pct = 60;
    lat_max = 200;
    stop_open_round(0, 25);

    // ---------------------------------------------------------------------
    // Core reset in mid-traffic
    // ---------------------------------------------------------------------
    $display("INFO phase core reset");
    configure(2, 16, 64'h0000_0040_0005_0000);
    rb_wr(R_CTRL, 1);
    pk_rate = 80;
    pk_full_pct = 50;
    lat_max = LAT_2US;
    pk_enable = 1'b1;
    run_entries(10, 20, 200000);
    check(data_out > 0 || awq_id.size() > 0 || commit_ptr != free_ptr,
          "traffic in flight at reset");
    rst_n <= 1'b0;
    pk_enable = 1'b0;
    repeat (4) @(posedge clk);
    reset_models();
    rst_n    <= 1'b1;
    rb_valid <= 1'b1;
    rb_write <= 1'b1;
    rb_addr  <= R_BUF_SIZE;
    rb_wdata <= 32'd2;
    do @(posedge clk); while (!rb_ack);
    rb_valid <= 1'b0;
    rb_write <= 1'b0;
    expect_reg(R_BUF_SIZE, '1, 32'd2, "write in the first cycle after reset");
    expect_reg(R_STATUS, '1, 32'h20, "STATUS after core reset");
    configure(2, 16, 64'h0000_0040_0006_0000);
    rb_wr(R_CTRL, 1);
    pk_enable = 1'b1;
    run_entries(30, 20, 200000);
    drain(100000);

    // ---------------------------------------------------------------------
    // Buffers above 8,191 lines, whose close line count wraps
    // ---------------------------------------------------------------------
    $display("INFO phase large buffers");
    rb_wr(R_CTRL, 0);
    configure(200, 16, 64'h0000_0040_0007_0000);
    rb_wr(R_CTRL, 1);
    stg_pct = 100;
    aw_pct = 90;
    w_pct = 90;
    lat_min = 1;
    lat_max = 300;
    pk_rate = 100;
    pk_full_pct = 50;
    pk_enable = 1'b1;
    run_entries(6, 8, 400000);
    drain(200000);

    // ---------------------------------------------------------------------
    // Throughput: 4 KiB buffers, 80% acceptance, 2 us responses
    // ---------------------------------------------------------------------
    $display("INFO phase throughput");
    rb_wr(R_CTRL, 0);
    configure(1, 4096, 64'h0000_0041_0000_0000);
    rb_wr(R_CTRL, 1);
    stg_pct = 100;
    aw_pct = 80;
    w_pct = 80;
    lat_min = LAT_2US;
    lat_max = LAT_2US;
    pk_rate = 100;
    pk_full_pct = 100;
    data_out_max = 0;
    pk_enable = 1'b1;
    t0 = cycle;
    while (cycle - t0 < 6000) begin
      post_descriptors(120);
      consume_completions();
    end
    t0 = cycle;
    lines0 = free_ptr_lines;
    entries0 = entries_ok;
    while (cycle - t0 < 30000) begin
      post_descriptors(120);
      consume_completions();
    end
    gbps = (free_ptr_lines - lines0) * 512.0 / ((cycle - t0) * CYCLE_NS);
    $display("MEASURE dma_throughput_80pct_2us_gbps %0.1f", gbps);
    $display("MEASURE dma_buffers_per_s_millions %0.2f",
             (entries_ok - entries0) * 1000.0 / ((cycle - t0) * CYCLE_NS));
    $display("MEASURE dma_data_bursts_outstanding_max %0d", data_out_max);
    check(data_out_max == 16, "16 data bursts outstanding reached");
    check(gbps > 114.0, "throughput above the 114 Gb/s record load");

    // Record load of the line-rate case: no staging stall
    pk_rate = 57;
    t0 = cycle;
    while (cycle - t0 < 6000) begin
      post_descriptors(120);
      consume_completions();
    end
    t0 = cycle;
    stalls0 = stall_cycles;
    lines0 = lines_committed;
    while (cycle - t0 < 30000) begin
      post_descriptors(120);
      consume_completions();
    end
    $display("MEASURE dma_offered_load_gbps %0.1f",
             (lines_committed - lines0) * 512.0 / ((cycle - t0) * CYCLE_NS));
    $display("MEASURE dma_staging_full_cycles_at_114gbps %0d", stall_cycles - stalls0);
    check(stall_cycles == stalls0, "no staging stall at the line-rate record load");
    drain(200000);

    // ---------------------------------------------------------------------
    // Result
    // ---------------------------------------------------------------------
    $display("RESULT checks %0d entries %0d coalesced bursts %0d multi-page buffers %0d", checks,
             entries_seen, coalesced, multi_page);
    check(coalesced > 0, "coalesced completion bursts seen");
    check(multi_page > 0, "buffers split into several bursts");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    if (checks < MIN_CHECKS || entries_seen < MIN_ENTRIES)
      $fatal(1, "too few checks ran: %0d checks, %0d entries", checks, entries_seen);
    $display("TEST PASSED");
    $finish;
  end

  // Lines written, counted from the free pointer

  always @(posedge clk) begin
    if (!rst_n) begin
      free_prev <= 13'd0;
    end else begin
      free_ptr_lines <= free_ptr_lines + ((free_ptr - free_prev) & 13'h1FFF);
      free_prev      <= free_ptr;
    end
  end

endmodule
