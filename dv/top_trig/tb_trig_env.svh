// =============================================================================
// tb_trig_env.svh : stimulus, host and monitors of the trigger testbench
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
  // Monotonic time of an instant, with the latency compensation of none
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
  // mPackets
  // ---------------------------------------------------------------------------
  byte unsigned code_table[16] = '{8'hD5, 8'hE6, 8'h4C, 8'h7F, 8'hB3, 8'h61, 8'h52, 8'h9E,
                                   8'h2A, 8'h07, 8'h19, 8'hE6, 8'h4C, 8'h7F, 8'hB3, 8'h00};

  typedef struct {
    int           kind;
    int           frame_number;
    int           frag;
    bit           final_fragment;
    bit           bad_check;
    int           code_at;
    int           lo;
    int           hi;
    byte unsigned frame[];
    real          at_ns;
    int           id;
  } mpacket_t;

  mpacket_t     special[PORTS][$];
  bit           gate_on[PORTS];
  real          special_time[int];
  int           special_ids;
  byte unsigned sym_octet[$];
  bit           sym_ctrl[$];
  longint       mpackets_sent[PORTS];

  function automatic int unsigned crc_of(input byte unsigned frame[], input int count);
    int unsigned crc = 0;
    for (int i = 0; i < count; i += 8) begin
      longint chunk = 0;
      int n = (count - i < 8) ? count - i : 8;
      for (int j = 0; j < n; j++) chunk |= longint'(frame[i+j]) << (8 * j);
      crc = isl_trig_crc32(crc, chunk, n);
    end
    return crc;
  endfunction

  function automatic void put_symbol(byte unsigned value, bit is_ctrl);
    sym_octet.push_back(value);
    sym_ctrl.push_back(is_ctrl);
  endfunction

  // Random body with an EtherType of no tag, and no marker value
  function automatic void make_frame(int length, output byte unsigned frame[]);
    frame = new[length - 4];
    for (int i = 0; i < length - 4; i++) frame[i] = byte'($urandom);
    frame[0]  = 8'h02;
    frame[6]  = 8'h02;
    frame[12] = 8'h88;
    frame[13] = 8'hB5;
    if (length - 4 > MARKER_OFFSET + 3) frame[MARKER_OFFSET] = ~MARKER_VALUE[31:24];
  endfunction

  function automatic void put_field(ref byte unsigned frame[], input int offset,
                                    input int unsigned value);
    for (int i = 0; i < 4; i++) frame[offset+i] = value[31-8*i-:8];
  endfunction

  // Symbols of one mPacket; the model is told its data octets and result
  function automatic real send_mpacket(int port, mpacket_t m, int gap = IFG_SLOTS);
    int unsigned crc;
    int unsigned check_value;
    longint slot;
    real first_ns;
    byte unsigned octet[];
    bit is_ctrl[];
    byte unsigned data[$];
    int check_kind;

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
      if (i - m.lo == m.code_at) begin
        put_symbol(`ISL_CC_ERROR, 1'b1);
        data.push_back(`ISL_CC_ERROR);
      end else begin
        put_symbol(m.frame[i], 1'b0);
        data.push_back(m.frame[i]);
      end
    end
    crc = crc_of(m.frame, m.hi);
    check_value = m.final_fragment ? crc : crc ^ 32'h0000FFFF;
    if (m.bad_check) check_value ^= 32'h0100_0000;
    for (int i = 0; i < 4; i++) begin
      put_symbol(check_value[8*i+:8], 1'b0);
      data.push_back(check_value[8*i+:8]);
    end
    put_symbol(`ISL_CC_TERM, 1'b1);

    // Place it clear of the gate edges of a gated port
    slot = pcs_next_free(port) + gap;
    if (m.at_ns > 0.0) begin
      longint wanted = pcs_slot_nearest(port, core_release_fs + m.at_ns * 1.0e6) - 8;
      if (wanted > slot) slot = wanted;
    end
    if (gate_on[port])
      while (near_gate_edge(mono_ns(pcs_slot_time(port, slot + 8)))) slot += 8;
    octet = new[sym_octet.size()];
    is_ctrl = new[sym_ctrl.size()];
    foreach (octet[i]) begin
      octet[i]   = sym_octet[i];
      is_ctrl[i] = sym_ctrl[i];
    end
    pcs_queue(port, slot, octet, is_ctrl);
    mpackets_sent[port]++;

    // The model
    first_ns = mono_ns(pcs_slot_time(port, slot + 8)) - latcomp_ns[port];
    if (m.bad_check || m.code_at >= 0) check_kind = CHECK_BAD;
    else check_kind = m.final_fragment ? CHECK_FCS : CHECK_MCRC;
    isl_trig_frame_begin(port, first_ns, m.kind, m.frame_number, m.frag, check_kind);
    for (int i = 0; i < data.size(); i += 8) begin
      longint chunk = 0;
      int n = (data.size() - i < 8) ? data.size() - i : 8;
      for (int j = 0; j < n; j++) chunk |= longint'(data[i+j]) << (8 * j);
      isl_trig_frame_octets(chunk, n);
    end
    if (m.code_at >= 0) isl_trig_frame_code_error(m.code_at);
    isl_trig_frame_end();

    // The FRER model gives the verdict of its end event
    isl_frame_begin(port, first_ns, first_ns + 0.32 * (data.size() - 1), m.kind, check_kind);
    for (int i = 0; i < data.size(); i += 8) begin
      longint chunk = 0;
      int n = (data.size() - i < 8) ? data.size() - i : 8;
      for (int j = 0; j < n; j++) chunk |= longint'(data[i+j]) << (8 * j);
      isl_frame_octets(chunk, n);
    end
    isl_trig_frame_frer(isl_frame_end());
    if (m.id > 0) special_time[m.id] = first_ns;
    return first_ns;
  endfunction

  function automatic mpacket_t express(int length);
    mpacket_t m;
    make_frame(length, m.frame);
    m.kind = MP_EXPRESS;
    m.final_fragment = 1;
    m.bad_check = 0;
    m.code_at = -1;
    m.lo = 0;
    m.hi = length - 4;
    m.at_ns = 0.0;
    m.id = 0;
    return m;
  endfunction

  // Queue special mPackets ahead of the port's background traffic
  function automatic int queue_special(int port, mpacket_t m);
    special_ids++;
    m.id = special_ids;
    special[port].push_back(m);
    return special_ids;
  endfunction

  task automatic wait_special(int id);
    while (!special_time.exists(id)) @(posedge core_clk);
  endtask

  function automatic int send_marker(int port, int length = 64, real at_ns = 0.0);
    mpacket_t m = express(length);
    put_field(m.frame, MARKER_OFFSET, MARKER_VALUE);
    m.at_ns = at_ns;
    return queue_special(port, m);
  endfunction

  // Start fragment of one frame, a start fragment of another (START_OPEN at its
  // first octet), and the final fragment that closes it again
  int frame_number[PORTS];

  function automatic int send_start_open(int port);
    mpacket_t a = express(64);
    mpacket_t b = express(200);
    int id;
    a.kind = MP_START;
    a.frame_number = frame_number[port];
    a.final_fragment = 0;
    void'(queue_special(port, a));
    frame_number[port] = (frame_number[port] + 1) & 3;
    b.kind = MP_START;
    b.frame_number = frame_number[port];
    b.final_fragment = 0;
    b.hi = 100;
    id = queue_special(port, b);
    b.kind = MP_CONT;
    b.frag = 0;
    b.final_fragment = 1;
    b.lo = 100;
    b.hi = 196;
    void'(queue_special(port, b));
    frame_number[port] = (frame_number[port] + 1) & 3;
    return id;
  endfunction

  // Frame of stream s: VLAN tag with VID s and PCP 0, so class 0 as the
  // model's gates take it, R-TAG with its sequence number
  function automatic mpacket_t stream_mpacket(int stream, int seq, int length = 64);
    mpacket_t m = express(length);
    byte unsigned head[12] = '{8'h81, 8'h00, 8'h00, 8'h00, 8'hF1, 8'hC1, 8'h00, 8'h00,
                               8'h00, 8'h00, 8'h88, 8'hB5};
    head[2] = byte'((stream >> 8) & 4'hF);
    head[3] = byte'(stream & 8'hFF);
    head[8] = byte'((seq >> 8) & 8'hFF);
    head[9] = byte'(seq & 8'hFF);
    foreach (head[i]) m.frame[12+i] = head[i];
    return m;
  endfunction

  // Streams first to first + count - 1 on every port, identified by VID
  task automatic stream_setup(int first, int count);
    int unsigned status;
    do reg_read(`SW_ISL_SID_STATUS, status); while (status & `SW_ISL_SID_STATUS_BUSY);
    do reg_read(`SW_ISL_FRER_STATUS, status); while (status & `SW_ISL_FRER_STATUS_INIT);
    for (int s = first; s < first + count; s++)
      for (int p = 0; p < PORTS; p++) begin
        int want;
        reg_write(`SW_ISL_SID_KEY0, s);
        reg_write(`SW_ISL_SID_KEY1, 0);
        reg_write(`SW_ISL_SID_KEY2, 0);
        reg_write(`SW_ISL_SID_KEY_CTRL, p << 4);
        reg_write(`SW_ISL_SID_HANDLE, s);
        reg_write(`SW_ISL_SID_CMD, `SW_ISL_SID_CMD_INSERT);
        do reg_read(`SW_ISL_SID_STATUS, status); while (status & `SW_ISL_SID_STATUS_BUSY);
        want = isl_sid_insert(p, 0, s, 0, 0, s);
        check(status == want, $sformatf("INSERT of stream %0d on port %0d: STATUS %h, model %h",
                                        s, p, status, want));
      end
  endtask

  function automatic int send_code_error(int port, int length, int octet);
    mpacket_t m = express(length);
    if (m.frame[octet] == `ISL_CC_ERROR) m.frame[octet] = 8'h00;
    m.code_at = octet;
    m.bad_check = 1;
    return queue_special(port, m);
  endfunction

  // ---------------------------------------------------------------------------
  // Background traffic
  // ---------------------------------------------------------------------------
  bit  traffic_on[PORTS];
  bit  background[PORTS];
  bit  mixed_lengths;
  bit  traffic_running[PORTS];

  task automatic traffic(int port);
    traffic_running[port] = 1;
    while (traffic_on[port]) begin
      while (pcs_backlog(port) > 3) @(posedge core_clk);
      if (special[port].size() != 0) begin
        void'(send_mpacket(port, special[port].pop_front()));
      end else if (background[port]) begin
        int length = 64;
        if (mixed_lengths) begin
          int draw = $urandom_range(0, 999);
          if (draw < 400) length = 64;
          else if (draw < 995) length = $urandom_range(65, 1518);
          else length = 9216;
        end
        void'(send_mpacket(port, express(length)));
      end else begin
        @(posedge core_clk);
      end
    end
    traffic_running[port] = 0;
  endtask

  task automatic start_traffic(bit [PORTS-1:0] load);
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      background[p] = load[p];
      if (!traffic_on[p]) begin
        traffic_on[p] = 1;
        fork
          traffic(port);
        join_none
      end
    end
  endtask

  task automatic quiet_ports();
    for (int p = 0; p < PORTS; p++) background[p] = 0;
    for (int p = 0; p < PORTS; p++)
      while (pcs_backlog(p) != 0 || special[p].size() != 0) @(posedge core_clk);
    wait_ns(500.0);
  endtask

  // ---------------------------------------------------------------------------
  // Gate list of one or more ports
  // ---------------------------------------------------------------------------
  int  gate_port = -1;
  real gate_anchor_ns;
  real gate_cycle_ns;
  real gate_close_ns;
  real gate_open_ns;

  // Step of PTP time at a monotonic instant, which moves the gates' phase
  real gate_step_at_ns = 1.0e18;
  real gate_step_offset_ns;

  function automatic real gate_phase(real t_ns);
    real phase = t_ns - gate_anchor_ns;
    if (t_ns >= gate_step_at_ns) phase += gate_step_offset_ns;
    return phase - $floor(phase / gate_cycle_ns) * gate_cycle_ns;
  endfunction

  function automatic bit near_gate_edge(real t_ns);
    real phase;
    if (gate_port < 0 || t_ns < gate_anchor_ns - 2.0) return 0;
    phase = gate_phase(t_ns);
    return (phase < 1.5 || phase > gate_cycle_ns - 1.5 ||
            (phase > gate_close_ns - 1.5 && phase < gate_close_ns + 1.5));
  endfunction

  `include "tb_gate_regs.svh"

  // Class 0 open from the cycle start to close_ns, closed to the cycle end,
  // on every port of the mask from one anchor
  task automatic gate_setup(int port, real cycle_ns, real close_ns, bit [PORTS-1:0] more = 0);
    gate_list_t list;
    int unsigned earlier;
    int unsigned value;
    longint start_ns;
    bit [PORTS-1:0] ports = more;
    ports[port] = 1'b1;
    gate_port = port;
    gate_cycle_ns = cycle_ns;
    gate_close_ns = close_ns;
    start_ns = longint'((now_ns() + 30000.0) / cycle_ns) * longint'(cycle_ns);
    gate_anchor_ns = real'(start_ns);
    list.entries = 2;
    list.gates = '{8'hFF, 8'hFE};
    list.interval = '{int'(close_ns), int'(cycle_ns - close_ns)};
    list.cycle = int'(cycle_ns);
    list.extension = 0;
    list.base = start_ns;
    for (int p = 0; p < PORTS; p++)
      if (ports[p]) begin
        real commit_ns;
        gate_on[p] = 1;
        gate_write(p, list);
        commit_ns = now_ns();
        gate_go(p, start_ns, earlier, value);
        check((value & `SW_ISL_GM_STATUS_PENDING) != 0 && (value & `SW_ISL_GM_STATUS_REFUSED) == 0,
              $sformatf("gate commit on port %0d: STATUS %h", p, value));
        isl_trig_gate_list(p, gate_anchor_ns, cycle_ns);
        isl_trig_gate_entry(p, 32'hFF, close_ns);
        isl_trig_gate_entry(p, 32'hFE, cycle_ns - close_ns);
        isl_rec_gate_entry(p, 0, 32'hFF, close_ns);
        isl_rec_gate_entry(p, 1, 32'hFE, cycle_ns - close_ns);
        isl_rec_gate_commit(p, 2, cycle_ns, 0.0, real'(start_ns), real'(start_ns), commit_ns,
                            now_ns());
      end
    wait_until_ns(gate_anchor_ns + 200.0);
    reg_read(gm_addr(port, `SW_ISL_GM_STATUS), value);
    check((value & `SW_ISL_GM_STATUS_RUNNING) != 0,
          $sformatf("gate list of port %0d not running, STATUS %h", port, value));
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------
  `include "tb_axil.svh"

  bit unknown_reads[int unsigned];
  int unknown_read_count;

  task automatic reg_write(input int unsigned addr, input int unsigned data);
    logic [1:0] resp;
    reg_write_resp(addr, data, resp);
    check(resp == 2'b00, $sformatf("write of %h to %h answered %0d", data, addr, resp));
  endtask

  task automatic reg_read(input int unsigned addr, output int unsigned data);
    logic [`ISL_AXIL_DATA_W-1:0] value;
    logic [1:0] resp;
    reg_read_resp(addr, value, resp);
    data = value;
    if ($isunknown(value)) begin
      if (!unknown_reads.exists(addr))
        $display("ERROR %0.3f ns: read of %h returned %h", mono_ns($realtime), addr, value);
      unknown_reads[addr] = 1;
      unknown_read_count++;
    end
    check(resp == 2'b00, $sformatf("read of %h answered %0d", addr, resp));
  endtask

  // ---------------------------------------------------------------------------
  // Host: buffers, completions and the ring as software reads it
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned word[4];
    int              buffer;
    int              position;
    bit              last_in_buffer;
    int unsigned     close_flags;
    int              session;
  } record_t;

  record_t         ring[$];
  int              buf_units = 1;
  int              cmpl_cons;
  int              desc_prod;
  longint unsigned desc_addr[DESCRIPTORS];
  int              buffers_seen;
  int              buffers_error;
  bit              host_stop;
  bit              restart_after_error = 1;
  int              restarts;

  task automatic desc_write(int index, longint unsigned addr);
    int unsigned value;
    reg_write(`SW_ISL_DMA_DESC_INDEX, index);
    reg_write(`SW_ISL_DMA_DESC_ADDR_LO, addr[31:0]);
    reg_write(`SW_ISL_DMA_DESC_ADDR_HI, addr[63:32]);
    reg_write(`SW_ISL_DMA_DESC_CMD, `SW_ISL_DMA_DESC_CMD_WRITE);
    do reg_read(`SW_ISL_DMA_DESC_CMD, value); while (value & `SW_ISL_DMA_DESC_CMD_BUSY);
  endtask

  task automatic dma_setup(int units);
    buf_units = units;
    cmpl_cons = 0;
    u_mem.clear_range(CMPL_BASE, 32 * CMPL_ENTRIES);
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_CLEAR);
    reg_write(`SW_ISL_DMA_BUF_SIZE, units);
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

  function automatic void take_buffer(int desc, int octets, int records, int unsigned flags);
    longint unsigned base = desc_addr[desc];
    int offset = 0;
    int count = 0;
    int first = ring.size();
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
        r.buffer = buffers_seen;
        r.position = count;
        r.close_flags = flags;
        r.session = buffers_error;
        r.last_in_buffer = 0;
        ring.push_back(r);
        count++;
      end
      offset += length;
    end
    if (ring.size() > first) ring[ring.size()-1].last_in_buffer = 1;
    check(count == records, $sformatf("buffer %0d: %0d records, RECORDS %0d", buffers_seen, count,
                                      records));
    u_mem.clear_range(base, buf_units * 4096);
  endfunction

  task automatic dma_restart();
    int unsigned value;
    do begin
      repeat (20) @(posedge core_clk);
      reg_read(`SW_ISL_DMA_STATUS, value);
    end while (!(value & `SW_ISL_DMA_STATUS_HALTED));
    for (int i = 0; i < DESCRIPTORS; i++) u_mem.clear_range(desc_addr[i], buf_units * 4096);
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN | `SW_ISL_DMA_CTRL_RESTART);
    restarts++;
  endtask

  task automatic host_loop();
    while (!host_stop) begin
      int consumed = 0;
      bit saw_error = 0;
      forever begin
        longint unsigned entry = CMPL_BASE + 32 * (cmpl_cons % CMPL_ENTRIES);
        longint unsigned w0 = u_mem.read_word(entry);
        longint unsigned w3 = u_mem.read_word(entry + 24);
        bit phase = ((cmpl_cons % (2 * CMPL_ENTRIES)) < CMPL_ENTRIES);
        if (w3[31] != phase) break;
        if (w3[8]) begin
          buffers_error++;
          saw_error = 1;
        end else begin
          take_buffer(int'(w3[7:0]), int'(w0[20:0]), int'(w0[63:32]), int'(w3[12:9]));
        end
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
      if (saw_error && restart_after_error) dma_restart();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trigger outputs
  // ---------------------------------------------------------------------------
  typedef struct {
    real edge_ns;
    int  width;
  } pulse_t;

  pulse_t pulses[SEQS][$];
  bit     out_prev[SEQS];

  // Sampled in the middle of each cycle; a pulse starts at the edge before
  always @(negedge core_clk) begin
    for (int q = 0; q < SEQS; q++) begin
      if ($isunknown(trig_out[q]))
        if (core_rst_n === 1'b1) error($sformatf("trig_out[%0d] unknown", q));
      if (trig_out[q] === 1'b1 && !out_prev[q]) begin
        pulse_t p;
        p.edge_ns = mono_ns($realtime - CORE_PERIOD / 2.0);
        p.width = 1;
        pulses[q].push_back(p);
        if (verbose) $display("INFO trig_out[%0d] rises at %0.3f ns", q, p.edge_ns);
      end else if (trig_out[q] === 1'b1) begin
        pulses[q][pulses[q].size()-1].width++;
      end
      out_prev[q] = (trig_out[q] === 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger inputs
  // ---------------------------------------------------------------------------
  int tin_pulses[4];

  // Rising edge inside a cycle, away from both clock edges; the model takes
  // the start of that cycle
  task automatic tin_pulse(bit [3:0] inputs, int high_cycles = 3);
    real edge_fs;
    real offset_fs = real'($urandom_range(200, 2300)) * 1000.0;
    @(posedge core_clk);
    edge_fs = $realtime;
    #(offset_fs);
    trig_in = trig_in | inputs;
    isl_trig_tin(inputs, mono_ns(edge_fs));
    for (int i = 0; i < 4; i++) if (inputs[i]) tin_pulses[i]++;
    tin_time.push_back(mono_ns(edge_fs));
    repeat (high_cycles) @(posedge core_clk);
    #(offset_fs);
    trig_in = trig_in & ~inputs;
    repeat (3) @(posedge core_clk);
  endtask
