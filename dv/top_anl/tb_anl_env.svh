// =============================================================================
// tb_anl_env.svh : stimulus, register access and host of the analysis testbench
// =============================================================================

  // ---------------------------------------------------------------------------
  // PCS access by port
  // ---------------------------------------------------------------------------
  function automatic void pcs_configure(int port, real ppm, real phase_fs);
    case (port)
      0: u_pcs0.configure(ppm, phase_fs);
      1: u_pcs1.configure(ppm, phase_fs);
      2: u_pcs2.configure(ppm, phase_fs);
      default: u_pcs3.configure(ppm, phase_fs);
    endcase
  endfunction

  function automatic void pcs_start(int port);
    case (port)
      0: u_pcs0.running = 1'b1;
      1: u_pcs1.running = 1'b1;
      2: u_pcs2.running = 1'b1;
      default: u_pcs3.running = 1'b1;
    endcase
  endfunction

  function automatic real pcs_slot_time(int port, longint slot);
    case (port)
      0: return u_pcs0.slot_time(slot);
      1: return u_pcs1.slot_time(slot);
      2: return u_pcs2.slot_time(slot);
      default: return u_pcs3.slot_time(slot);
    endcase
  endfunction

  function automatic longint pcs_slot_nearest(int port, real t_fs);
    case (port)
      0: return u_pcs0.slot_nearest(t_fs);
      1: return u_pcs1.slot_nearest(t_fs);
      2: return u_pcs2.slot_nearest(t_fs);
      default: return u_pcs3.slot_nearest(t_fs);
    endcase
  endfunction

  function automatic longint pcs_word_index(int port);
    case (port)
      0: return u_pcs0.word_index;
      1: return u_pcs1.word_index;
      2: return u_pcs2.word_index;
      default: return u_pcs3.word_index;
    endcase
  endfunction

  function automatic longint pcs_next_free(int port);
    case (port)
      0: return u_pcs0.next_free_slot();
      1: return u_pcs1.next_free_slot();
      2: return u_pcs2.next_free_slot();
      default: return u_pcs3.next_free_slot();
    endcase
  endfunction

  function automatic int pcs_backlog(int port);
    case (port)
      0: return u_pcs0.bursts.size();
      1: return u_pcs1.bursts.size();
      2: return u_pcs2.bursts.size();
      default: return u_pcs3.bursts.size();
    endcase
  endfunction

  function automatic void pcs_queue(int port, longint slot, input byte unsigned octet[],
                                    input bit is_ctrl[]);
    case (port)
      0: u_pcs0.queue_burst(slot, octet, is_ctrl);
      1: u_pcs1.queue_burst(slot, octet, is_ctrl);
      2: u_pcs2.queue_burst(slot, octet, is_ctrl);
      default: u_pcs3.queue_burst(slot, octet, is_ctrl);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------
  function automatic real mono_ns(real t_fs);
    return (t_fs - core_release_fs) / 1.0e6;
  endfunction

  function automatic real now_ns();
    return mono_ns($realtime);
  endfunction

  task automatic wait_until_ns(real t_ns);
    while (now_ns() < t_ns) @(posedge core_clk);
  endtask

  task automatic wait_ns(real span_ns);
    wait_until_ns(now_ns() + span_ns);
  endtask

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  byte unsigned code_table[16] = '{8'hD5, 8'hE6, 8'h4C, 8'h7F, 8'hB3, 8'h61, 8'h52, 8'h9E,
                                   8'h2A, 8'h07, 8'h19, 8'hE6, 8'h4C, 8'h7F, 8'hB3, 8'h00};

  typedef struct {
    int           kind;
    int           frame_number;
    int           frag;
    bit           final_fragment;
    bit           bad_check;
    bit           exact;
    int           lo;
    int           hi;
    byte unsigned frame[];
    real          at_ns;
    int           id;
  } mpacket_t;

  mpacket_t     jobs[PORTS][$];
  byte unsigned sym_octet[$];
  bit           sym_ctrl[$];
  longint       mpackets_sent[PORTS];
  real          sent_first_ns[int];
  real          sent_last_ns[int];
  int           sent_index[int];
  real          sent_first_by_port[PORTS][$];
  int           job_ids;

  function automatic int unsigned crc_of(input byte unsigned frame[], input int count);
    int unsigned crc = 0;
    for (int i = 0; i < count; i += 8) begin
      longint chunk = 0;
      int n = (count - i < 8) ? count - i : 8;
      for (int j = 0; j < n; j++) chunk |= longint'(frame[i+j]) << (8 * j);
      crc = isl_anl_crc32(crc, chunk, n);
    end
    return crc;
  endfunction

  function automatic void put_symbol(byte unsigned value, bit is_ctrl);
    sym_octet.push_back(value);
    sym_ctrl.push_back(is_ctrl);
  endfunction

  // Frame without its FCS: tag with VID and PCP, optional R-TAG, random payload
  function automatic void make_frame(int length, bit with_tag, int vid, int pcp, bit rtag,
                                     int seq, output byte unsigned frame[]);
    int at = 12;
    frame = new[length - 4];
    for (int i = 0; i < length - 4; i++) frame[i] = byte'($urandom);
    frame[0] = 8'h02;
    frame[6] = 8'h02;
    if (with_tag) begin
      frame[12] = 8'h81;
      frame[13] = 8'h00;
      frame[14] = byte'((pcp << 5) | ((vid >> 8) & 8'h0F));
      frame[15] = byte'(vid & 8'hFF);
      at = 16;
    end
    if (rtag) begin
      frame[at]   = 8'hF1;
      frame[at+1] = 8'hC1;
      frame[at+2] = 8'h00;
      frame[at+3] = 8'h00;
      frame[at+4] = byte'((seq >> 8) & 8'hFF);
      frame[at+5] = byte'(seq & 8'hFF);
      at += 6;
    end
    frame[at]   = 8'h88;
    frame[at+1] = 8'hB5;
  endfunction

  function automatic mpacket_t express(int length, bit with_tag, int vid, int pcp, bit rtag,
                                       int seq, real at_ns = 0.0);
    mpacket_t m;
    make_frame(length, with_tag, vid, pcp, rtag, seq, m.frame);
    m.kind = MP_EXPRESS;
    m.final_fragment = 1;
    m.bad_check = 0;
    m.exact = 0;
    m.lo = 0;
    m.hi = length - 4;
    m.at_ns = at_ns;
    m.id = 0;
    return m;
  endfunction

  // Stream frame of this testbench: VID = stream, R-TAG with its sequence number
  function automatic mpacket_t stream_frame(int stream, int seq, real at_ns = 0.0,
                                            int length = 64);
    return express(length, 1, stream, stream % 8, 1, seq & 16'hFFFF, at_ns);
  endfunction

  // Symbols of one mPacket; the model is told its data octets and result
  function automatic int send_mpacket(int port, mpacket_t m);
    int unsigned crc;
    int unsigned check_value;
    longint slot;
    real first_ns;
    real last_ns;
    byte unsigned octet[];
    bit is_ctrl[];
    byte unsigned data[$];
    int check_kind;
    int index;

    sym_octet.delete();
    sym_ctrl.delete();
    put_symbol(`ISL_CC_START, 1'b1);
    for (int i = 0; i < ((m.kind == MP_CONT) ? 5 : 6); i++) put_symbol(`ISL_PREAMBLE, 1'b0);
    case (m.kind)
      MP_EXPRESS: put_symbol(code_table[0], 1'b0);
      MP_START:   put_symbol(code_table[1+m.frame_number], 1'b0);
      default: begin
        put_symbol(code_table[5+m.frame_number], 1'b0);
        put_symbol(code_table[11+m.frag], 1'b0);
      end
    endcase
    for (int i = m.lo; i < m.hi; i++) begin
      put_symbol(m.frame[i], 1'b0);
      data.push_back(m.frame[i]);
    end
    crc = crc_of(m.frame, m.hi);
    check_value = m.final_fragment ? crc : crc ^ 32'h0000FFFF;
    if (m.bad_check) check_value ^= 32'h0100_0000;
    for (int i = 0; i < 4; i++) begin
      put_symbol(check_value[8*i+:8], 1'b0);
      data.push_back(check_value[8*i+:8]);
    end
    put_symbol(`ISL_CC_TERM, 1'b1);

    slot = pcs_next_free(port) + IFG_SLOTS;
    if (m.at_ns > 0.0) begin
      longint wanted = pcs_slot_nearest(port, core_release_fs + m.at_ns * 1.0e6) - 8;
      if (wanted > slot || m.exact) slot = wanted;
    end
    octet = new[sym_octet.size()];
    is_ctrl = new[sym_ctrl.size()];
    foreach (octet[i]) begin
      octet[i]   = sym_octet[i];
      is_ctrl[i] = sym_ctrl[i];
    end
    pcs_queue(port, slot, octet, is_ctrl);
    mpackets_sent[port]++;

    first_ns = mono_ns(pcs_slot_time(port, slot + 8));
    last_ns = mono_ns(pcs_slot_time(port, slot + 8 + data.size() - 1));
    if (m.bad_check) check_kind = CHECK_BAD;
    else check_kind = m.final_fragment ? CHECK_FCS : CHECK_MCRC;
    isl_frame_begin(port, first_ns, last_ns, m.kind, check_kind);
    for (int i = 0; i < data.size(); i += 8) begin
      longint chunk = 0;
      int n = (data.size() - i < 8) ? data.size() - i : 8;
      for (int j = 0; j < n; j++) chunk |= longint'(data[i+j]) << (8 * j);
      isl_frame_octets(chunk, n);
    end
    index = isl_frame_end();
    sent_first_by_port[port].push_back(first_ns);
    if (m.id > 0) begin
      sent_first_ns[m.id] = first_ns;
      sent_last_ns[m.id] = last_ns;
      sent_index[m.id] = index;
    end
    return index;
  endfunction

  function automatic int queue_job(int port, mpacket_t m);
    job_ids++;
    m.id = job_ids;
    jobs[port].push_back(m);
    return job_ids;
  endfunction

  task automatic wait_job(int id);
    while (!sent_last_ns.exists(id)) @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic: each port sends its queued jobs, at their times or back to back
  // ---------------------------------------------------------------------------
  bit traffic_on[PORTS];

  task automatic traffic(int port);
    while (traffic_on[port]) begin
      while (pcs_backlog(port) > 3) @(posedge core_clk);
      if (jobs[port].size() != 0) begin
        mpacket_t m = jobs[port][0];
        // Hold a timed job until it is near, so the PCS queue stays short
        if (m.at_ns > 0.0 && m.at_ns > now_ns() + 400.0) begin
          @(posedge core_clk);
          continue;
        end
        void'(jobs[port].pop_front());
        void'(send_mpacket(port, m));
      end else begin
        @(posedge core_clk);
      end
    end
  endtask

  task automatic start_traffic();
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      if (!traffic_on[p]) begin
        traffic_on[p] = 1;
        fork
          traffic(port);
        join_none
      end
    end
  endtask

  task automatic drain_ports(real settle_ns = 2000.0);
    for (int p = 0; p < PORTS; p++)
      while (pcs_backlog(p) != 0 || jobs[p].size() != 0) @(posedge core_clk);
    wait_ns(settle_ns);
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------
  `include "tb_axil.svh"

  int  unknown_read_count;
  // The cycle in which the last write was acknowledged
  real last_write_ack_ns;

  task automatic reg_write(input int unsigned addr, input int unsigned data);
    logic [1:0] resp;
    reg_write_resp(addr, data, resp);
    last_write_ack_ns = now_ns();
    check(resp == 2'b00, $sformatf("write of %h to %h answered %0d", data, addr, resp));
  endtask

  task automatic reg_read(input int unsigned addr, output int unsigned data);
    logic [`ISL_AXIL_DATA_W-1:0] value;
    logic [1:0] resp;
    reg_read_resp(addr, value, resp);
    data = value;
    if ($isunknown(value)) begin
      unknown_read_count++;
      error($sformatf("read of %h returned %h", addr, value));
    end
    check(resp == 2'b00, $sformatf("read of %h answered %0d", addr, resp));
  endtask

  task automatic reg_read64(input int unsigned addr, output longint unsigned data);
    int unsigned lo;
    int unsigned hi;
    reg_read(addr, lo);
    reg_read(addr + 4, hi);
    data = {hi, lo};
  endtask

  // ---------------------------------------------------------------------------
  // Host: buffers, completions and the ring as software reads it
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned word[4];
  } record_t;

  record_t         ring[$];
  int              cmpl_cons;
  int              desc_prod;
  longint unsigned desc_addr[DESCRIPTORS];
  int              buffers_seen;
  int              buffers_error;
  bit              host_stop;

  task automatic desc_write(int index, longint unsigned addr);
    int unsigned value;
    reg_write(`SW_ISL_DMA_DESC_INDEX, index);
    reg_write(`SW_ISL_DMA_DESC_ADDR_LO, addr[31:0]);
    reg_write(`SW_ISL_DMA_DESC_ADDR_HI, addr[63:32]);
    reg_write(`SW_ISL_DMA_DESC_CMD, `SW_ISL_DMA_DESC_CMD_WRITE);
    do reg_read(`SW_ISL_DMA_DESC_CMD, value); while (value & `SW_ISL_DMA_DESC_CMD_BUSY);
  endtask

  task automatic dma_setup();
    cmpl_cons = 0;
    u_mem.clear_range(CMPL_BASE, 32 * CMPL_ENTRIES);
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_CLEAR);
    reg_write(`SW_ISL_DMA_BUF_SIZE, 1);
    reg_write(`SW_ISL_DMA_CMPL_BASE_LO, CMPL_BASE[31:0]);
    reg_write(`SW_ISL_DMA_CMPL_BASE_HI, CMPL_BASE[63:32]);
    reg_write(`SW_ISL_DMA_CMPL_SIZE, CMPL_ENTRIES);
    for (int i = 0; i < DESCRIPTORS; i++) begin
      desc_addr[i] = BUFFER_BASE + longint'(i) * 64'h10_0000;
      desc_write(i, desc_addr[i]);
    end
    desc_prod = DESCRIPTORS;
    reg_write(`SW_ISL_DMA_DESC_PROD, desc_prod);
  endtask

  function automatic void take_buffer(int desc, int octets, int records);
    longint unsigned base = desc_addr[desc];
    int offset = 0;
    int count = 0;
    while (offset < octets) begin
      record_t r;
      int length;
      for (int i = 0; i < 4; i++) r.word[i] = u_mem.read_word(base + offset + 8 * i);
      length = int'(r.word[0][15:0]);
      if (length < 8 || length % 8 != 0 || offset + length > octets) begin
        error($sformatf("buffer %0d: record at %0d has length %0d", buffers_seen, offset, length));
        break;
      end
      if (r.word[0][19:16] != `ISL_REC_PAD) begin
        ring.push_back(r);
        count++;
      end
      offset += length;
    end
    check(count == records, $sformatf("buffer %0d: %0d records, RECORDS %0d", buffers_seen, count,
                                      records));
    u_mem.clear_range(base, 4096);
  endfunction

  task automatic host_loop();
    while (!host_stop) begin
      int consumed = 0;
      forever begin
        longint unsigned entry = CMPL_BASE + 32 * (cmpl_cons % CMPL_ENTRIES);
        longint unsigned w0 = u_mem.read_word(entry);
        longint unsigned w3 = u_mem.read_word(entry + 24);
        bit phase = ((cmpl_cons % (2 * CMPL_ENTRIES)) < CMPL_ENTRIES);
        if (w3[31] != phase) break;
        if (w3[8]) buffers_error++;
        else take_buffer(int'(w3[7:0]), int'(w0[20:0]), int'(w0[63:32]));
        buffers_seen++;
        cmpl_cons = (cmpl_cons + 1) % (2 * CMPL_ENTRIES);
        desc_prod = (desc_prod + 1) % 512;
        consumed++;
        if (consumed >= 16) break;
      end
      if (consumed != 0) begin
        reg_write(`SW_ISL_DMA_CMPL_CONS, cmpl_cons);
        reg_write(`SW_ISL_DMA_DESC_PROD, desc_prod);
      end else begin
        repeat (40) @(posedge core_clk);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trigger outputs
  // ---------------------------------------------------------------------------
  real pulse_edge[SEQS][$];
  bit  out_prev[SEQS];

  always @(negedge core_clk) begin
    for (int q = 0; q < SEQS; q++) begin
      if (trig_out[q] === 1'b1 && !out_prev[q])
        pulse_edge[q].push_back(mono_ns($realtime - CORE_PERIOD / 2.0));
      out_prev[q] = (trig_out[q] === 1'b1);
    end
  end
