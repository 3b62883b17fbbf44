// =============================================================================
// tb_top.sv : top-level testbench of the capture path
// =============================================================================

`timescale 1fs / 1fs

`include "isl_defs.vh"
`include "isl_tsn_regs.svh"

module tb_top;

  import "DPI-C" function void isl_model_init(int verbose);
  import "DPI-C" function void isl_model_port_config(int port, int enable, int preempt,
                                                     int max_len, int snap, longint latcomp_fs);
  import "DPI-C" function void isl_model_code_entry(int index, int value);
  import "DPI-C" function void isl_model_group(int group);
  import "DPI-C" function void isl_model_allow_unlocked(int allowed);
  import "DPI-C" function void isl_model_port_filter(int port, int enable, int mask);
  import "DPI-C" function void isl_model_absolute_check(int enable);
  import "DPI-C" function real isl_model_pair(int port_a, int port_b, int report);
  import "DPI-C" function real isl_model_port_error(int port);
  import "DPI-C" function void isl_model_time_origin(real origin_fs, real ns_per_ns);
  import "DPI-C" function void isl_model_tolerance(real tolerance_ns, real settle_ns);
  import "DPI-C" function void isl_model_burst_begin(int port, real first_slot_fs, real slot_fs);
  import "DPI-C" function void isl_model_burst_symbols(longint octets, int ctrl_mask, int count);
  import "DPI-C" function int isl_model_burst_end();
  import "DPI-C" function void isl_model_burst_slot(longint slot);
  import "DPI-C" function void isl_model_cut_end(int port, longint slot);
  import "DPI-C" function void isl_model_port_reset(int port, real assert_fs, real release_fs);
  import "DPI-C" function void isl_model_core_reset(real assert_fs, real key_ns);
  import "DPI-C" function void isl_model_clock_stop(int port, real stop_fs, real start_fs);
  import "DPI-C" function void isl_model_step(real at_mono_ns, longint offset_ns, int offset_frac);
  import "DPI-C" function void isl_model_record_word(longint word);
  import "DPI-C" function int isl_model_record_end();
  import "DPI-C" function int isl_model_finish(real cutoff_fs);
  import "DPI-C" function int isl_model_errors();
  import "DPI-C" function int isl_model_checks();
  import "DPI-C" function real isl_model_stat(int which);
  import "DPI-C" function void isl_model_strict_markers(int enable);
  import "DPI-C" function int unsigned isl_model_crc32(int unsigned crc, longint octets, int count);
  import "DPI-C" function void isl_model_host_time(real t_fs);
  import "DPI-C" function void isl_model_marker_bound(real bound_ns);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int  PORTS       = `ISL_PORTS;
  localparam real CORE_PERIOD = 2560000.0;
  localparam int  IFG_SLOTS   = 11;

  // ---------------------------------------------------------------------------
  // Clocks, resets and DUT signals
  // ---------------------------------------------------------------------------
  logic                          core_clk;
  logic                          core_rst_n;
  logic [PORTS-1:0]              rx_clk;
  logic [PORTS-1:0]              rx_rst_n;
  logic [PORTS*`ISL_RXD_W-1:0]   rx_data;
  logic [PORTS*`ISL_RXC_W-1:0]   rx_ctrl;

  logic [`ISL_AXI_ID_W-1:0]      m_axi_awid;
  logic [`ISL_AXI_ADDR_W-1:0]    m_axi_awaddr;
  logic [7:0]                    m_axi_awlen;
  logic [2:0]                    m_axi_awsize;
  logic [1:0]                    m_axi_awburst;
  logic                          m_axi_awlock;
  logic [3:0]                    m_axi_awcache;
  logic [2:0]                    m_axi_awprot;
  logic                          m_axi_awvalid;
  logic                          m_axi_awready;
  logic [`ISL_AXI_DATA_W-1:0]    m_axi_wdata;
  logic [`ISL_AXI_STRB_W-1:0]    m_axi_wstrb;
  logic                          m_axi_wlast;
  logic                          m_axi_wvalid;
  logic                          m_axi_wready;
  logic [`ISL_AXI_ID_W-1:0]      m_axi_bid;
  logic [1:0]                    m_axi_bresp;
  logic                          m_axi_bvalid;
  logic                          m_axi_bready;

  logic [`ISL_AXIL_ADDR_W-1:0]   s_axil_awaddr;
  logic [2:0]                    s_axil_awprot;
  logic                          s_axil_awvalid;
  logic                          s_axil_awready;
  logic [`ISL_AXIL_DATA_W-1:0]   s_axil_wdata;
  logic [`ISL_AXIL_DATA_W/8-1:0] s_axil_wstrb;
  logic                          s_axil_wvalid;
  logic                          s_axil_wready;
  logic [1:0]                    s_axil_bresp;
  logic                          s_axil_bvalid;
  logic                          s_axil_bready;
  logic [`ISL_AXIL_ADDR_W-1:0]   s_axil_araddr;
  logic [2:0]                    s_axil_arprot;
  logic                          s_axil_arvalid;
  logic                          s_axil_arready;
  logic [`ISL_AXIL_DATA_W-1:0]   s_axil_rdata;
  logic [1:0]                    s_axil_rresp;
  logic                          s_axil_rvalid;
  logic                          s_axil_rready;

  logic                          pps_in;
  logic                          pps_out;
  logic [3:0]                    trig_in;
  logic [3:0]                    trig_out;
  logic                          irq;

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD / 2.0) core_clk = ~core_clk;
  end

  // ---------------------------------------------------------------------------
  // Receive PCS models
  // ---------------------------------------------------------------------------
  isl_pcs_model u_pcs0 (.clk(rx_clk[0]), .data(rx_data[0*64+:64]), .ctrl(rx_ctrl[0*8+:8]));
  isl_pcs_model u_pcs1 (.clk(rx_clk[1]), .data(rx_data[1*64+:64]), .ctrl(rx_ctrl[1*8+:8]));
  isl_pcs_model u_pcs2 (.clk(rx_clk[2]), .data(rx_data[2*64+:64]), .ctrl(rx_ctrl[2*8+:8]));
  isl_pcs_model u_pcs3 (.clk(rx_clk[3]), .data(rx_data[3*64+:64]), .ctrl(rx_ctrl[3*8+:8]));

  // ---------------------------------------------------------------------------
  // Host memory
  // ---------------------------------------------------------------------------
  isl_axi_mem u_mem (
      .clk    (core_clk),
      .rst_n  (core_rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string   test_name;
  int      seed;
  int      errors;
  int      checks;
  int      verbose;
  longint  cycle_count;
  longint  max_cycles;
  bit      monitor_on;
  bit      unlocked_allowed;
  bit      absolute_check;
  bit      hold_traffic[PORTS];
  real     core_release_fs;

  function automatic void error(string text);
    errors++;
    if (errors <= 50) $display("ERROR %0t fs: %s", $realtime, text);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  // Cycle watchdog
  always @(posedge core_clk) begin
    cycle_count++;
    if (max_cycles > 0 && cycle_count > max_cycles) begin
      $display("ERROR: watchdog, %0d core cycles", cycle_count);
      $fatal(1, "watchdog");
    end
  end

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

  function automatic void pcs_halt(int port, bit halt);
    case (port)
      0: u_pcs0.halted = halt;
      1: u_pcs1.halted = halt;
      2: u_pcs2.halted = halt;
      default: u_pcs3.halted = halt;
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

  function automatic real pcs_period(int port);
    case (port)
      0: return u_pcs0.period_fs;
      1: return u_pcs1.period_fs;
      2: return u_pcs2.period_fs;
      default: return u_pcs3.period_fs;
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

  function automatic longint pcs_word_index(int port);
    case (port)
      0: return u_pcs0.word_index;
      1: return u_pcs1.word_index;
      2: return u_pcs2.word_index;
      default: return u_pcs3.word_index;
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
  // mPacket composition
  // ---------------------------------------------------------------------------
  localparam int ERR_BAD_CHECK = 1 << 0;
  localparam int ERR_CODE      = 1 << 1;
  localparam int ERR_E_END     = 1 << 2;
  localparam int ERR_BAD_PRE   = 1 << 3;
  localparam int ERR_NO_TERM   = 1 << 4;

  localparam int MP_EXPRESS = 0;
  localparam int MP_START   = 1;
  localparam int MP_CONT    = 2;
  localparam int MP_VERIFY  = 3;
  localparam int MP_RESPOND = 4;
  localparam int MP_BAD_SMD = 5;

  byte unsigned code_table[16] = '{8'hD5, 8'hE6, 8'h4C, 8'h7F, 8'hB3, 8'h61, 8'h52, 8'h9E,
                                   8'h2A, 8'h07, 8'h19, 8'hE6, 8'h4C, 8'h7F, 8'hB3, 8'h00};

  byte unsigned sym_octet[$];
  bit           sym_ctrl[$];
  longint       bursts_sent[PORTS];
  longint       octets_sent[PORTS];

  function automatic int unsigned crc_of(input byte unsigned frame[], input int count,
                                         input int unsigned crc = 0);
    for (int i = 0; i < count; i += 8) begin
      longint chunk = 0;
      int n = (count - i < 8) ? count - i : 8;
      for (int j = 0; j < n; j++) chunk |= longint'(frame[i+j]) << (8 * j);
      crc = isl_model_crc32(crc, chunk, n);
    end
    return crc;
  endfunction

  function automatic void put_data(byte unsigned value);
    sym_octet.push_back(value);
    sym_ctrl.push_back(1'b0);
  endfunction

  function automatic void put_ctrl(byte unsigned value);
    sym_octet.push_back(value);
    sym_ctrl.push_back(1'b1);
  endfunction

  // Header, data octets lo..hi-1 of the frame, check octets, terminate
  function automatic void compose(int kind, int frame_number, int frag,
                                  input byte unsigned frame[], input int lo, input int hi,
                                  input bit final_fragment, input int flags = 0,
                                  input int error_at = -1);
    int unsigned crc;
    int unsigned check_value;
    sym_octet.delete();
    sym_ctrl.delete();
    put_ctrl(`ISL_CC_START);
    for (int i = 0; i < ((kind == MP_CONT) ? 5 : 6); i++)
      put_data((flags & ERR_BAD_PRE) && i == 2 ? 8'h57 : `ISL_PREAMBLE);
    case (kind)
      MP_EXPRESS: put_data(code_table[0]);
      MP_START:   put_data(code_table[1+frame_number]);
      MP_VERIFY:  put_data(code_table[9]);
      MP_RESPOND: put_data(code_table[10]);
      MP_BAD_SMD: put_data(8'h5D);
      default: begin
        put_data(code_table[5+frame_number]);
        put_data(code_table[11+frag]);
      end
    endcase
    for (int i = lo; i < hi; i++) begin
      if ((flags & ERR_CODE) && i == error_at) put_ctrl(`ISL_CC_ERROR);
      else put_data(frame[i]);
    end
    crc = crc_of(frame, hi);
    check_value = final_fragment ? crc : crc ^ 32'h0000FFFF;
    if (flags & ERR_BAD_CHECK) check_value ^= 32'h0100_0000;
    for (int i = 0; i < 4; i++) put_data(check_value[8*i+:8]);
    if (flags & ERR_E_END) put_ctrl(`ISL_CC_ERROR);
    if (!(flags & ERR_NO_TERM)) put_ctrl(`ISL_CC_TERM);
  endfunction

  // Queue the composed symbols at a slot and tell the model
  function automatic void send_symbols(int port, longint slot);
    byte unsigned octet[] = new[sym_octet.size()];
    bit is_ctrl[] = new[sym_ctrl.size()];
    real slot_fs = pcs_period(port) / 8.0;
    foreach (octet[i]) begin
      octet[i]   = sym_octet[i];
      is_ctrl[i] = sym_ctrl[i];
    end
    pcs_queue(port, slot, octet, is_ctrl);
    if (monitor_on) note_sent(port, slot);
    isl_model_burst_begin(port, pcs_slot_time(port, slot), slot_fs);
    isl_model_burst_slot(slot);
    for (int i = 0; i < octet.size(); i += 8) begin
      longint chunk = 0;
      int mask = 0;
      int n = (octet.size() - i < 8) ? octet.size() - i : 8;
      for (int j = 0; j < n; j++) begin
        chunk |= longint'(octet[i+j]) << (8 * j);
        mask |= int'(is_ctrl[i+j]) << j;
      end
      isl_model_burst_symbols(chunk, mask, n);
    end
    void'(isl_model_burst_end());
    bursts_sent[port]++;
    octets_sent[port] += octet.size();
  endfunction

  // First data octet of an mPacket sent as close to t_fs as the lane grid allows
  function automatic longint slot_for_first_octet(int port, real t_fs);
    return pcs_slot_nearest(port, t_fs) - 8;
  endfunction

  function automatic longint send_next(int port, int gap = IFG_SLOTS);
    longint slot = pcs_next_free(port) + gap;
    send_symbols(port, slot);
    return slot;
  endfunction

  // Line events outside mPackets
  function automatic void compose_ordered_set(bit [23:0] os_data, int repeats);
    sym_octet.delete();
    sym_ctrl.delete();
    for (int r = 0; r < repeats; r++) begin
      put_ctrl(`ISL_CC_SEQ);
      put_data(os_data[7:0]);
      put_data(os_data[15:8]);
      put_data(os_data[23:16]);
    end
  endfunction

  function automatic void compose_error_run(int length);
    sym_octet.delete();
    sym_ctrl.delete();
    for (int i = 0; i < length; i++) put_ctrl(`ISL_CC_ERROR);
  endfunction

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  typedef struct {
    byte unsigned octet[];
    string        kind;
  } template_t;

  template_t templates[$];

  function automatic void load_templates(string path);
    int fd = $fopen(path, "r");
    string line;
    int count;
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fgets(line, fd));
    void'($fscanf(fd, "%d\n", count));
    for (int n = 0; n < count; n++) begin
      template_t t;
      int length;
      string kind;
      string hex;
      void'($fscanf(fd, "%d %s %s\n", length, kind, hex));
      t.octet = new[length];
      for (int i = 0; i < length; i++) t.octet[i] = byte'(hex.substr(2 * i, 2 * i + 1).atohex());
      t.kind = kind;
      templates.push_back(t);
    end
    $fclose(fd);
  endfunction

  // Frame of the given length with FCS, from a template when one is long enough
  function automatic void make_frame(int length, output byte unsigned frame[]);
    int body = length - 4;
    int pick = -1;
    frame = new[body];
    for (int tries = 0; tries < 8 && templates.size() != 0; tries++) begin
      int candidate = $urandom_range(0, templates.size() - 1);
      if (templates[candidate].octet.size() <= body) begin
        pick = candidate;
        break;
      end
    end
    for (int i = 0; i < body; i++) frame[i] = byte'($urandom);
    if (pick >= 0) begin
      foreach (templates[pick].octet[i]) frame[i] = templates[pick].octet[i];
    end else begin
      frame[0] = 8'h02;
      frame[6] = 8'h02;
      frame[12] = 8'h88;
      frame[13] = 8'hB5;
    end
  endfunction

  // Express frame with FCS at the next free slot
  function automatic longint send_express(int port, int length, int flags = 0,
                                          int gap = IFG_SLOTS);
    byte unsigned frame[];
    make_frame(length, frame);
    compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1, flags,
            $urandom_range(0, frame.size() - 1));
    return send_next(port, gap);
  endfunction

  function automatic void send_express_at(int port, real first_octet_fs, int length,
                                          input byte unsigned frame[]);
    compose(MP_EXPRESS, 0, 0, frame, 0, length - 4, 1'b1);
    send_symbols(port, slot_for_first_octet(port, first_octet_fs));
  endfunction

  // Preemptable frame cut into fragments with express frames between them
  int frame_number[PORTS];

  function automatic void send_preempted(int port, int length, int fragments,
                                         int express_length);
    byte unsigned frame[];
    int body = length - 4;
    int cut[$];
    int lo = 0;
    make_frame(length, frame);

    // Cuts leave at least 60 data octets in every fragment
    cut.push_back(0);
    for (int k = 1; k < fragments; k++) begin
      int room = body - 60 * (fragments - k) - cut[k-1];
      if (room < 60) break;
      cut.push_back(cut[k-1] + $urandom_range(60, room > 2000 ? 2000 : room));
    end
    cut.push_back(body);

    for (int k = 0; k + 1 < cut.size(); k++) begin
      bit last = (k + 2 == cut.size());
      compose(k == 0 ? MP_START : MP_CONT, frame_number[port], (k - 1) & 3, frame, cut[k],
              cut[k+1], last);
      void'(send_next(port));
      if (!last && express_length > 0) void'(send_express(port, express_length));
    end
    frame_number[port] = (frame_number[port] + 1) & 3;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------
  `include "tb_axil.svh"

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
    check(resp == 2'b00, $sformatf("read of %h answered %0d", addr, resp));
  endtask

  // ---------------------------------------------------------------------------
  // Host software: buffers, descriptors and completions
  // ---------------------------------------------------------------------------
  localparam longint unsigned CMPL_BASE   = 64'h0000_0001_0000_0000;
  localparam longint unsigned BUFFER_BASE = 64'h0000_0002_0000_0000;
  localparam int              DESCRIPTORS = 256;

  int              buf_units      = 1;
  int              cmpl_size      = 256;
  int              cmpl_cons;
  int              desc_prod;
  int              next_desc;
  longint unsigned desc_addr[DESCRIPTORS];
  bit              host_running;
  bit              host_stop;
  bit              host_pause;
  int              ring_fd;
  longint          buffers_seen;
  longint          buffers_error;
  longint          buffers_timer;
  longint          records_parsed;
  longint          record_octets;
  longint          frame_records;
  longint          port_frames[PORTS];
  int              line_records[PORTS];
  real             last_progress_fs;

  task automatic dma_setup(int units, int entries, int posted);
    buf_units = units;
    cmpl_size = entries;
    cmpl_cons = 0;
    desc_prod = 0;
    next_desc = 0;
    u_mem.clear_range(CMPL_BASE, 32 * entries);
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_CLEAR);
    reg_write(`SW_ISL_DMA_BUF_SIZE, units);
    reg_write(`SW_ISL_DMA_CMPL_BASE_LO, CMPL_BASE[31:0]);
    reg_write(`SW_ISL_DMA_CMPL_BASE_HI, CMPL_BASE[63:32]);
    reg_write(`SW_ISL_DMA_CMPL_SIZE, entries);
    for (int i = 0; i < DESCRIPTORS; i++) begin
      desc_addr[i] = BUFFER_BASE + longint'(i) * 64'h10_0000;
      desc_write(i, desc_addr[i]);
    end
    desc_prod   = posted;
    reg_write(`SW_ISL_DMA_DESC_PROD, desc_prod);
  endtask

  task automatic desc_write(int index, longint unsigned addr);
    int unsigned value;
    reg_write(`SW_ISL_DMA_DESC_INDEX, index);
    reg_write(`SW_ISL_DMA_DESC_ADDR_LO, addr[31:0]);
    reg_write(`SW_ISL_DMA_DESC_ADDR_HI, addr[63:32]);
    reg_write(`SW_ISL_DMA_DESC_CMD, `SW_ISL_DMA_DESC_CMD_WRITE);
    do reg_read(`SW_ISL_DMA_DESC_CMD, value); while (value & `SW_ISL_DMA_DESC_CMD_BUSY);
  endtask

  // Record words go to the model in ring order
  function automatic void take_record(longint unsigned addr, int octets);
    string line = "";
    for (int i = 0; i < octets; i += 8) begin
      longint unsigned word = u_mem.read_word(addr + i);
      isl_model_record_word(word);
      if (ring_fd != 0) line = {line, $sformatf("%016h", word)};
    end
    if (ring_fd != 0) $fdisplay(ring_fd, "%s", line);
    void'(isl_model_record_end());
  endfunction

  // Parse one completed buffer and check it against its completion entry
  longint last_record_ns;
  int     pad_lengths[8];
  bit     expect_marker_first;
  int     markers_after_restart;

  function automatic void take_buffer(int desc, int octets, int records, longint first_ns,
                                      longint last_ns);
    longint unsigned base = desc_addr[desc];
    int offset = 0;
    int count = 0;
    bit pad_seen = 0;
    longint unsigned word0;
    isl_model_host_time($realtime);
    while (offset < octets) begin
      int length;
      int kind;
      word0  = u_mem.read_word(base + offset);
      length = int'(word0[15:0]);
      kind   = int'(word0[19:16]);
      if (length < 8 || length % 8 != 0 || offset + length > octets) begin
        error($sformatf("buffer %0d: record at %0d has length %0d (used %0d)", desc, offset,
                        length, octets));
        break;
      end
      check(!pad_seen, $sformatf("buffer %0d: record at %0d after a pad", desc, offset));
      if (kind == `ISL_REC_PAD) begin
        pad_seen = 1;
        pad_lengths[length/8]++;
        check(length <= 56 && (offset + length) % 64 == 0 && word0 == 64'(length) | (64'(kind) << 16),
              $sformatf("buffer %0d: pad at %0d of %0d octets, word 0 %h", desc, offset, length,
                        word0));
        for (int i = 8; i < length; i += 8)
          check(u_mem.read_word(base + offset + i) == 0,
                $sformatf("buffer %0d: pad at %0d holds data", desc, offset));
      end else begin
        count++;
        records_parsed++;
        record_octets += length;
        last_record_ns = u_mem.read_word(base + offset + 8);
        if (kind == `ISL_REC_FRAME) frame_records++;
        if (kind == `ISL_REC_FRAME) port_frames[word0[21:20]]++;
        if (kind == `ISL_REC_LINE) line_records[word0[21:20]]++;
        if (count == 1 && expect_marker_first) begin
          check(kind == `ISL_REC_DROP && word0[31:28] == `ISL_DROP_DMA_ERROR,
                $sformatf("first record after the restart is of type %0d source %0d", kind,
                          word0[31:28]));
          expect_marker_first = 0;
          markers_after_restart++;
        end
        if (count == 1)
          check(last_record_ns == first_ns,
                $sformatf("buffer %0d: FIRST %0d, first record at %0d", desc, first_ns,
                          last_record_ns));
        take_record(base + offset, length);
      end
      offset += length;
    end
    if (!pad_seen) pad_lengths[0]++;
    check(last_record_ns == last_ns, $sformatf("buffer %0d: LAST %0d, last record at %0d", desc,
                                               last_ns, last_record_ns));
    check(offset == octets, $sformatf("buffer %0d: records end at %0d, OCTETS %0d", desc,
                                      offset, octets));
    check(octets % 64 == 0 && octets > 0 && octets <= buf_units * 4096,
          $sformatf("buffer %0d: OCTETS %0d", desc, octets));
    check(count == records, $sformatf("buffer %0d: %0d records, RECORDS %0d", desc, count,
                                      records));
    if (octets < buf_units * 4096)
      check(!u_mem.line_written(base + octets),
            $sformatf("buffer %0d: line after OCTETS %0d was written", desc, octets));
    u_mem.clear_range(base, buf_units * 4096);
  endfunction

  // Completion ring consumer, polling host memory as software would
  longint completion_gap_max_fs;
  real    last_completion_fs;
  bit     restart_after_error = 1;

  task automatic host_loop();
    int consumed;
    bit saw_error;
    host_running = 1;
    while (!host_stop) begin
      while (host_pause && !host_stop) @(posedge core_clk);
      consumed = 0;
      saw_error = 0;
      forever begin
        longint unsigned entry = CMPL_BASE + 32 * (cmpl_cons % cmpl_size);
        longint unsigned w0 = u_mem.read_word(entry);
        longint unsigned w3 = u_mem.read_word(entry + 24);
        bit phase = ((cmpl_cons % (2 * cmpl_size)) < cmpl_size);
        if (w3[31] != phase) break;
        buffers_seen++;
        if (last_completion_fs > 0.0 && $realtime - last_completion_fs > completion_gap_max_fs)
          completion_gap_max_fs = longint'($realtime - last_completion_fs);
        last_completion_fs = $realtime;
        check(w3[30:13] == 0 && w3[63:32] == 0, $sformatf("completion %0d flags %h", cmpl_cons, w3));
        check(w3[7:0] == next_desc, $sformatf("completion %0d for descriptor %0d, expected %0d",
                                              cmpl_cons, w3[7:0], next_desc));
        next_desc = (w3[7:0] + 1) % DESCRIPTORS;
        if (w3[8]) begin
          buffers_error++;
          saw_error = 1;
          check(w0[63:32] == 0 && u_mem.read_word(entry + 8) == 0 &&
                u_mem.read_word(entry + 16) == 0 && w3[12:9] == 0,
                "error completion with records, times or close flags");
          check(w0[20:0] % 4096 == 0, $sformatf("error completion OCTETS %0d", w0[20:0]));
        end else begin
          if (w3[9]) buffers_timer++;
          take_buffer(int'(w3[7:0]), int'(w0[20:0]), int'(w0[63:32]),
                      u_mem.read_word(entry + 8), u_mem.read_word(entry + 16));
        end
        cmpl_cons = (cmpl_cons + 1) % (2 * cmpl_size);
        desc_prod = (desc_prod + 1) % 512;
        consumed++;
        last_progress_fs = $realtime;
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
    host_running = 0;
  endtask

  // Wait for the error drain, then restart
  int restarts;

  task automatic dma_restart();
    int unsigned value;
    do begin
      repeat (20) @(posedge core_clk);
      reg_read(`SW_ISL_DMA_STATUS, value);
    end while (!(value & `SW_ISL_DMA_STATUS_HALTED));
    check((value & `SW_ISL_DMA_STATUS_ERROR) != 0, $sformatf("DMA STATUS %h after an error", value));

    // Buffers after the failed one were written in part and are taken again,
    // so their old lines are cleared
    for (int i = 0; i < DESCRIPTORS; i++) u_mem.clear_range(desc_addr[i], buf_units * 4096);
    check(((value & `SW_ISL_DMA_STATUS_ERROR_RESP_MASK) >> `SW_ISL_DMA_STATUS_ERROR_RESP_SHIFT) == 2,
          $sformatf("DMA STATUS %h, ERROR_RESP not SLVERR", value));
    expect_marker_first = 1;
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN | `SW_ISL_DMA_CTRL_RESTART);
    restarts++;
    $display("INFO DMA restarted at %0.0f ns", $realtime / 1.0e6);
  endtask

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------
  real port_ppm[PORTS] = '{0.0, 0.0, 0.0, 0.0};
  real port_phase[PORTS] = '{0.0, 0.0, 0.0, 0.0};
  int  port_enable[PORTS] = '{1, 1, 1, 1};
  int  port_preempt[PORTS] = '{1, 1, 1, 1};
  int  port_snap[PORTS] = '{128, 128, 128, 128};
  int unsigned port_latcomp[PORTS] = '{0, 0, 0, 0};
  int  port_filter[PORTS] = '{0, 0, 0, 0};
  int  port_filter_mask[PORTS] = '{0, 0, 0, 0};
  int  max_len = 9216;
  longint apply_key_ns;

  // The monotonic time is 0 at the seventh edge after the reset input rises
  task automatic core_reset_pulse(int cycles);
    core_rst_n <= 1'b0;
    repeat (cycles) @(posedge core_clk);
    core_rst_n <= 1'b1;
    core_release_fs = $realtime + 7.0 * CORE_PERIOD;
    repeat (3) @(posedge core_clk);
  endtask

  task automatic configure_ports();
    int unsigned value;
    for (int p = 0; p < PORTS; p++) begin
      reg_write(`SW_ISL_PORT_MAX_LEN(p), max_len);
      reg_write(`SW_ISL_PORT_SNAP_LEN(p), port_snap[p]);
      reg_write(`SW_ISL_PORT_LATCOMP(p), port_latcomp[p]);
      reg_write(`SW_ISL_PORT_FILTER_MASK(p), port_filter_mask[p]);
      reg_write(`SW_ISL_PORT_CTRL(p), (port_enable[p] ? `SW_ISL_PORT_CTRL_ENABLE : 0) |
                                      (port_preempt[p] ? `SW_ISL_PORT_CTRL_PREEMPT : 0) |
                                      (port_filter[p] ? `SW_ISL_PORT_CTRL_FILTER_EN : 0));
      isl_model_port_config(p, port_enable[p], port_preempt[p], max_len, port_snap[p],
                            (longint'(port_latcomp[p]) * 1000000) >>> 16);
      isl_model_port_filter(p, port_filter[p], port_filter_mask[p]);
    end
    do begin
      reg_read(`SW_ISL_APPLY_STATUS, value);
      if (value & `SW_ISL_APPLY_STATUS_BUSY) repeat (200) @(posedge core_clk);
    end while (value & `SW_ISL_APPLY_STATUS_BUSY);
    reg_write(`SW_ISL_APPLY_CMD, `SW_ISL_APPLY_CMD_GO);
    do reg_read(`SW_ISL_APPLY_STATUS, value); while (value & `SW_ISL_APPLY_STATUS_PENDING);
    check(!(value & `SW_ISL_APPLY_STATUS_REFUSED), $sformatf("apply refused, APPLY_STATUS %h", value));
    reg_read(`SW_ISL_APPLY_KEY_LO, value);
    apply_key_ns = value;
    reg_read(`SW_ISL_APPLY_KEY_HI, value);
    apply_key_ns |= longint'(value) << 32;
  endtask

  int close_timeout_cycles;

  task automatic bring_up(int units = 1, int close_cycles = 2000);
    int unsigned value;
    close_timeout_cycles = close_cycles;
    isl_model_init(verbose);
    isl_model_allow_unlocked(unlocked_allowed);
    isl_model_absolute_check(absolute_check);
    for (int p = 0; p < PORTS; p++) begin
      pcs_configure(p, port_ppm[p], port_phase[p]);
      pcs_start(p);
    end
    rx_rst_n = '0;
    core_rst_n = 1'b0;
    repeat (8) @(posedge core_clk);
    rx_rst_n = '1;
    core_reset_pulse(4);
    isl_model_time_origin(core_release_fs, 1.0);

    reg_read(`SW_ISL_ID, value);
    check(value == 32'h4953_4C54, $sformatf("ID reads %h", value));
    configure_ports();
    reg_write(`SW_ISL_CLOSE_TIMEOUT, close_cycles);
    dma_setup(units, 256, DESCRIPTORS);
    reg_write(`SW_ISL_DMA_IRQ_ENABLE, `SW_ISL_DMA_IRQ_CMPL | `SW_ISL_DMA_IRQ_ERROR);
    reg_write(`SW_ISL_IRQ_ENABLE, `SW_ISL_IRQ_DMA);
    reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN);
    reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN);
    fork
      host_loop();
    join_none
  endtask

  // First rise of the 1PPS output
  real pps_rise_fs;

  always @(posedge core_clk) if (pps_out === 1'b1 && pps_rise_fs == 0.0) pps_rise_fs = $realtime;

  // Interrupt seen after a completion
  bit irq_seen;

  always @(posedge core_clk) if (irq === 1'b1 && buffers_seen > 0) irq_seen <= 1'b1;

  task automatic wait_locked(real timeout_ns);
    int unsigned value;
    real limit = $realtime + timeout_ns * 1.0e6;
    int unsigned want = 0;
    real locked_ns[PORTS] = '{PORTS{0.0}};
    for (int p = 0; p < PORTS; p++)
      if (port_enable[p]) want |= 1 << (`SW_ISL_STATUS_PORT_LOCKED_SHIFT + p);
    do begin
      repeat (100) @(posedge core_clk);
      reg_read(`SW_ISL_STATUS, value);
      for (int p = 0; p < PORTS; p++)
        if (locked_ns[p] == 0.0 && value[`SW_ISL_STATUS_PORT_LOCKED_SHIFT+p])
          locked_ns[p] = ($realtime - core_release_fs) / 1.0e6;
    end while ((value & want) != want && $realtime < limit);
    check((value & want) == want, $sformatf("ports not locked, STATUS %h", value));
    $display("INFO ports locked at %0.0f %0.0f %0.0f %0.0f ns after the core reset", locked_ns[0],
             locked_ns[1], locked_ns[2], locked_ns[3]);

    // The receive side learns of the lock through a crossing a little later
    repeat (400) @(posedge core_clk);
  endtask

  // Wait until every port is quiet and the ring has stopped moving for longer
  // than a staging marker may take to reach the DMA after the last drop
  task automatic drain(real quiet_ns = 12000.0);
    real marker_ns = real'(close_timeout_cycles + 1500) * 2.56 + 4000.0;
    while (pcs_backlog(0) + pcs_backlog(1) + pcs_backlog(2) + pcs_backlog(3) != 0)
      @(posedge core_clk);
    repeat (2000) @(posedge core_clk);
    if (quiet_ns < marker_ns) quiet_ns = marker_ns;
    last_progress_fs = $realtime;
    while ($realtime - last_progress_fs < quiet_ns * 1.0e6) repeat (100) @(posedge core_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  int error_percent;
  bit worst_case;
  int preempt_percent = 10;

  // Back-to-back mPackets on one port until the given time
  task automatic line_rate(int port, real until_fs, int min_length = 64,
                           int max_length = 1518, int jumbo_permille = 5);
    while (pcs_slot_time(port, pcs_next_free(port)) < until_fs) begin
      int draw = $urandom_range(0, 999);
      int flags = 0;
      while (hold_traffic[port] || pcs_backlog(port) > 6) @(posedge core_clk);
      if (error_percent > 0 && $urandom_range(0, 99) < error_percent)
        flags = 1 << $urandom_range(0, 3);
      if (worst_case && port_preempt[port] && draw < 150)
        send_preempted(port, $urandom_range(130, 400), 2, 65);
      else if (worst_case)
        void'(send_express(port, 65));
      else if (port_preempt[port] && draw < preempt_percent * 10)
        send_preempted(port, $urandom_range(200, 1518), $urandom_range(2, 3),
                       $urandom_range(0, 1) ? 64 : 65);
      else if (draw < 500) void'(send_express(port, 65, flags));
      else if (draw < 600) void'(send_express(port, 64, flags));
      else if (draw < 600 + jumbo_permille) void'(send_express(port, 9216 - draw % 3, flags));
      else void'(send_express(port, $urandom_range(min_length, max_length), flags));
    end
  endtask

  task automatic traffic_all(real duration_ns, bit [PORTS-1:0] active);
    real until_fs = $realtime + duration_ns * 1.0e6;
    fork
      if (active[0]) line_rate(0, until_fs);
      if (active[1]) line_rate(1, until_fs);
      if (active[2]) line_rate(2, until_fs);
      if (active[3]) line_rate(3, until_fs);
    join
  endtask

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  task automatic report_counters();
    int unsigned value;
    string text = "";
    if (!core_rst_n) return;
    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < 5; k++) begin
        reg_read(`SW_ISL_BLD_CNT(p, k), value);
        text = {text, $sformatf(" %0d", value)};
      end
    $display("MEASURE %s: builder counters (records drops octets filtered truncated) by port:%s",
             test_name, text);
    text = "";
    for (int k = 0; k < 4; k++) begin
      reg_read(`SW_ISL_PK_RECORDS + 4 * k, value);
      text = {text, $sformatf(" %0d", value)};
    end
    reg_read(`SW_ISL_MERGE_LATE, value);
    $display("MEASURE %s: packer counters (records drops octets markers):%s, late %0d", test_name,
             text, value);
  endtask

  task automatic finish_test(int min_checks);
    int model_errors;
`ifndef TB_NO_DUT
    report_counters();
`endif
    model_errors = (test_name == "selftest") ? isl_model_errors() : isl_model_finish($realtime);
    $display("MEASURE %s: %0d records parsed, %0d buffers (%0d timer, %0d error), %0d checks",
             test_name, records_parsed, buffers_seen, buffers_timer, buffers_error,
             checks + isl_model_checks());
    $display("MEASURE %s: AXI %0d beats in %0d cycles, W valid in %0d cycles, outstanding data %0d, completions %0d",
             test_name, u_mem.beats_total, u_mem.cycles_total,
             u_mem.cycles_wvalid, u_mem.max_outstanding[0], u_mem.max_outstanding[1]);
    check(u_mem.protocol_errors == 0, "AXI protocol errors");
    if (errors == 0 && model_errors == 0 && checks + isl_model_checks() >= min_checks) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d testbench errors, %0d model errors, %0d checks (minimum %0d)",
               errors, model_errors, checks + isl_model_checks(), min_checks);
    end
    if (ring_fd != 0) $fclose(ring_fd);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Self-test of the environment, without the design
  // ---------------------------------------------------------------------------
  import "DPI-C" function int isl_model_selftest();

  typedef struct {
    real          t_fs;
    byte unsigned octet[$];
    bit           is_ctrl[$];
  } wire_run_t;

  wire_run_t sent_runs[PORTS][$];
  wire_run_t seen_run[PORTS];
  bit        in_run[PORTS];
  longint    runs_compared;

  function automatic void note_sent(int port, longint slot);
    wire_run_t run;
    run.t_fs = pcs_slot_time(port, slot);
    foreach (sym_octet[i]) begin
      run.octet.push_back(sym_octet[i]);
      run.is_ctrl.push_back(sym_ctrl[i]);
    end
    sent_runs[port].push_back(run);
  endfunction

  function automatic void compare_run(int port);
    wire_run_t expected;
    if (sent_runs[port].size() == 0) begin
      error($sformatf("pcs %0d: unexpected run at %0.0f fs", port, seen_run[port].t_fs));
      return;
    end
    expected = sent_runs[port].pop_front();
    runs_compared++;
    check(seen_run[port].t_fs - expected.t_fs < 2.0 && expected.t_fs - seen_run[port].t_fs < 2.0,
          $sformatf("pcs %0d: run at %0.1f fs, sent for %0.1f fs", port, seen_run[port].t_fs,
                    expected.t_fs));
    check(seen_run[port].octet.size() == expected.octet.size(),
          $sformatf("pcs %0d: run of %0d symbols, sent %0d", port, seen_run[port].octet.size(),
                    expected.octet.size()));
    foreach (expected.octet[i])
      if (i < seen_run[port].octet.size())
        if (seen_run[port].octet[i] != expected.octet[i] ||
            seen_run[port].is_ctrl[i] != expected.is_ctrl[i]) begin
          error($sformatf("pcs %0d: symbol %0d differs", port, i));
          break;
        end
  endfunction

  for (genvar gp = 0; gp < PORTS; gp++) begin : g_monitor
    always @(posedge rx_clk[gp]) begin
      if (monitor_on) begin
        real edge_fs;
        edge_fs = $realtime;
        for (int lane = 0; lane < 8; lane++) begin
          byte unsigned octet;
          bit is_ctrl;
          bit idle_symbol;
          octet = rx_data[gp*64+lane*8+:8];
          is_ctrl = rx_ctrl[gp*8+lane];
          idle_symbol = is_ctrl && octet == `ISL_CC_IDLE;
          if (!idle_symbol && !in_run[gp]) begin
            in_run[gp] = 1'b1;
            seen_run[gp].t_fs = edge_fs + real'(lane) * pcs_period(gp) / 8.0;
            seen_run[gp].octet.delete();
            seen_run[gp].is_ctrl.delete();
          end
          if (idle_symbol && in_run[gp]) begin
            in_run[gp] = 1'b0;
            compare_run(gp);
          end
          if (!idle_symbol) begin
            seen_run[gp].octet.push_back(octet);
            seen_run[gp].is_ctrl.push_back(is_ctrl);
          end
        end
      end
    end
  end

`ifdef TB_NO_DUT
  // AXI master driving the memory model directly
  longint selftest_bursts;

  task automatic selftest_axi();
    real issue_fs[$];
    int  responses = 0;
    int  errors_seen = 0;
    int  bursts = 40;
    real worst_fs = 0.0;
    m_axi_awvalid = 1'b0;
    m_axi_wvalid  = 1'b0;
    m_axi_bready  = 1'b1;
    u_mem.error_burst = 17;
    fork
      begin
        for (int b = 0; b < bursts; b++) begin
          int beats = 1 + (b * 7) % 64;
          @(posedge core_clk);
          m_axi_awid    <= 0;
          m_axi_awaddr  <= BUFFER_BASE + 64'h1000 * b;
          m_axi_awlen   <= beats - 1;
          m_axi_awsize  <= 3'd6;
          m_axi_awburst <= 2'd1;
          m_axi_awvalid <= 1'b1;
          do @(posedge core_clk); while (!m_axi_awready);
          m_axi_awvalid <= 1'b0;
          for (int k = 0; k < beats; k++) begin
            logic [511:0] line;
            for (int i = 0; i < 16; i++) line[32*i+:32] = b * 1000 + k * 16 + i;
            m_axi_wdata  <= line;
            m_axi_wstrb  <= '1;
            m_axi_wlast  <= (k == beats - 1);
            m_axi_wvalid <= 1'b1;
            do @(posedge core_clk); while (!m_axi_wready);
          end
          m_axi_wvalid <= 1'b0;
          issue_fs.push_back($realtime);
        end
      end
      begin
        while (responses < bursts) begin
          @(posedge core_clk);
          if (m_axi_bvalid) begin
            real delay_fs;
            wait (issue_fs.size() != 0);
            delay_fs = $realtime - issue_fs.pop_front();
            if (delay_fs > worst_fs) worst_fs = delay_fs;
            check(delay_fs <= 2.0e9 + 2.0 * CORE_PERIOD,
                  $sformatf("response after %0.0f ns", delay_fs / 1.0e6));
            if (m_axi_bresp != 2'b00) begin
              errors_seen++;
              check(responses == 17, $sformatf("error response on burst %0d", responses));
            end
            responses++;
          end
        end
      end
    join
    check(errors_seen == 1, $sformatf("%0d error responses", errors_seen));
    for (int b = 0; b < bursts; b++) begin
      int beats = 1 + (b * 7) % 64;
      for (int k = 0; k < beats; k++) begin
        longint unsigned addr = BUFFER_BASE + 64'h1000 * b + 64 * k;
        if (b == 17) check(!u_mem.line_written(addr), "errored burst was stored");
        else
          check(u_mem.read_word(addr + 8) == {32'(b * 1000 + k * 16 + 3), 32'(b * 1000 + k * 16 + 2)},
                $sformatf("burst %0d beat %0d stored wrongly", b, k));
      end
    end
    $display("MEASURE selftest: AXI %0d beats in %0d cycles (%0.1f%%), worst response %0.0f ns",
             u_mem.beats_total, u_mem.cycles_wvalid,
             100.0 * u_mem.beats_total / u_mem.cycles_wvalid, worst_fs / 1.0e6);
    check(u_mem.protocol_errors == 0, "memory model protocol errors");
  endtask

`endif

  task automatic run_selftest();
    int model_failures;
    model_failures = isl_model_selftest();
    check(model_failures == 0, $sformatf("model self-test: %0d failures", model_failures));

    // PCS placement against the wire, at four clock offsets
    port_ppm = '{100.0, -100.0, 37.5, 0.0};
    port_phase = '{0.0, 1234567.0, 777.0, 2000000.0};
    isl_model_init(verbose);
    for (int p = 0; p < PORTS; p++) begin
      pcs_configure(p, port_ppm[p], port_phase[p]);
      pcs_start(p);
    end
    core_rst_n = 1'b0;
    repeat (4) @(posedge core_clk);
    core_rst_n = 1'b1;
    monitor_on = 1'b1;
    repeat (20) @(posedge core_clk);
    fork
`ifdef TB_NO_DUT
      selftest_axi();
`else
      check(0, "the self-test runs without the design");
`endif
      for (int p = 0; p < PORTS; p++) begin
        automatic int port = p;
        for (int n = 0; n < 60; n++) begin
          longint slot;
          if (n % 5 == 0) begin
            byte unsigned frame[];
            make_frame(64 + n, frame);
            compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
            slot = slot_for_first_octet(port, $realtime + 200.0e6 + n * 1.0e6);
            if (slot <= pcs_next_free(port)) slot = pcs_next_free(port) + IFG_SLOTS;
            send_symbols(port, slot);
          end else begin
            slot = send_express(port, 64 + (n * 37) % 1500);
          end
          while (pcs_backlog(port) > 3) @(posedge core_clk);
        end
      end
    join
    repeat (2000) @(posedge core_clk);
    for (int p = 0; p < PORTS; p++)
      check(sent_runs[p].size() == 0, $sformatf("pcs %0d: %0d runs not seen", p,
                                                sent_runs[p].size()));
    check(runs_compared == 240, $sformatf("%0d runs compared", runs_compared));
    $display("MEASURE selftest: %0d wire runs compared", runs_compared);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Clock offsets that lock within about 35 us
  task automatic default_clocks();
    port_ppm   = '{100.0, -100.0, 80.0, -80.0};
    port_phase = '{0.0, 700000.0, 1300000.0, 2100000.0};
  endtask

  task automatic test_smoke();
    int lengths[PORTS] = '{64, 128, 1518, 65};
    default_clocks();
    bring_up();
    reg_write(`SW_ISL_TB_PPS_OFFSET, 40000);
    reg_write(`SW_ISL_TB_PPS_WIDTH, 1000);
    reg_write(`SW_ISL_TB_CTRL, `SW_ISL_TB_CTRL_PPS_OUT_EN);
    wait_locked(60000.0);
    for (int p = 0; p < PORTS; p++) begin
      byte unsigned frame[];
      make_frame(lengths[p], frame);
      send_express_at(p, $realtime + 500.0e6 + p * 130.0e6, lengths[p], frame);
    end
    drain();
    check(frame_records == PORTS, $sformatf("%0d frame records", frame_records));
    check(irq_seen, "irq never rose with a completion pending and enabled");
    finish_test(60);
  endtask

  // Every template once at full snap length, for the pcapng conversion
  task automatic test_pcap();
    int units = 4;
    void'($value$plusargs("buf_units=%d", units));
    default_clocks();
    port_snap = '{16344, 16344, 16344, 16344};
    bring_up(units);
    wait_locked(60000.0);
    foreach (templates[n]) begin
      compose(MP_EXPRESS, 0, 0, templates[n].octet, 0, templates[n].octet.size(), 1'b1);
      void'(send_next(n % PORTS));
      while (pcs_backlog(n % PORTS) > 4) @(posedge core_clk);
    end
    drain();
    check(frame_records == templates.size(),
          $sformatf("%0d frame records for %0d templates", frame_records, templates.size()));
    finish_test(500);
  endtask

  // Line events of every kind between frames, and one at the end of traffic
  task automatic test_lines();
    bit [23:0] os_data[3] = '{24'h010000, 24'h020000, 24'h5A0F33};
    int runs = 8;
    void'($value$plusargs("runs=%d", runs));
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    // The first line event of each port comes before any mPacket, with the
    // configuration of the bring-up in force from its key, and is reported
    for (int n = 0; n < runs; n++)
      for (int p = 0; p < PORTS; p++) begin
        if (n % 4 == 3) compose_error_run(8 * (1 + n % 3));
        else compose_ordered_set(os_data[n % 4], 2 * (1 + n % 2));
        send_line(p);
        void'(send_express(p, 64 + n));
        while (pcs_backlog(p) > 2) @(posedge core_clk);
      end
    for (int p = 0; p < PORTS; p++) begin
      compose_ordered_set(24'h010000, 4);
      send_line(p);
    end
    drain();
    finish_test(500);
  endtask

  // The host memory stops taking beats under line-rate traffic, so staging
  // fills and records are dropped with markers
  task automatic test_stall();
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    worst_case = 1;
    fork
      traffic_all(40000.0, 4'b1111);
      begin
        repeat (2000) @(posedge core_clk);
        u_mem.accept_percent = 0;
        $display("INFO host memory stopped at %0.0f ns", $realtime / 1.0e6);
        repeat (10000) @(posedge core_clk);
        u_mem.accept_percent = 80;
        $display("INFO host memory resumed at %0.0f ns", $realtime / 1.0e6);
      end
    join
    worst_case = 0;
    drain();
    check(isl_model_stat(2) > 0, "nothing was dropped, so the drop path was not exercised");

    // The packer drops what staging cannot admit, so the record lane keeps
    // moving and the builders never run out of record buffer
    begin
      int unsigned value;
      int unsigned builder_drops = 0;
      reg_read(`SW_ISL_PK_DROPS, value);
      check(value > 0, "staging filled but the packer dropped nothing");
      for (int p = 0; p < PORTS; p++) begin
        reg_read(`SW_ISL_BLD_CNT(p, `SW_ISL_BLD_CNT_DROPS), value);
        builder_drops += value;
      end
      check(builder_drops == 0, $sformatf("%0d records dropped by the builders behind a full staging",
                                          builder_drops));
    end
    finish_test(1000);
  endtask

  // A receive clock stops in mid-frame for 10 us, three times, so the core
  // closes the mPacket as truncated. The cut frame has no /T/, and the first
  // word after the clock returns ends it at lane 0, with the next /S/ in
  // that word. With the cut frame's /S/ on lane 0 the same-word rule refuses
  // that /S/, and its mPacket is recorded without data, once ending the cut
  // frame itself and once after idles. With the cut frame on lane 5 it is
  // received whole.
  task automatic test_clockloss();
    int cuts = 3;
    int lane_cut[3] = '{0, 0, 5};
    int lane_after[3] = '{0, 3, 2};
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    isl_model_allow_unlocked(1);
    fork
      traffic_all(45000.0, 4'b1011);
      for (int cut = 0; cut < cuts; cut++) begin
        byte unsigned frame[];
        longint slot;
        longint first_slot;
        real stop_fs;
        for (int n = 0; n < 20; n++) void'(send_express(2, 64 + 50 * n));
        while (pcs_backlog(2) != 0) @(posedge core_clk);
        slot = ((pcs_next_free(2) + IFG_SLOTS + 7) / 8) * 8 + lane_cut[cut];
        make_frame(1518, frame);
        compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
        send_symbols(2, slot);
        while ($realtime < pcs_slot_time(2, slot) + 200.0e6) @(posedge core_clk);
        // Only the frame on the wire when the clock stops may be cut, so the
        // model excuses nothing that starts after the stop
        stop_fs = $realtime;
        isl_model_clock_stop(2, stop_fs, stop_fs);
        pcs_halt(2, 1);
        repeat (3906) @(posedge core_clk);

        // The pins hold the last word before the stop until the first edge,
        // and the word queued now follows it
        pcs_halt(2, 0);
        first_slot = (pcs_word_index(2) + 2) * 8;
        isl_model_cut_end(2, first_slot);
        make_frame(64, frame);
        compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
        send_symbols(2, first_slot + lane_after[cut]);
        $display("INFO port 2 clock stopped from %0.0f to %0.0f ns, cut frame /S/ on lane %0d, next /S/ on lane %0d of the first word",
                 stop_fs / 1.0e6, $realtime / 1.0e6, slot % 8, lane_after[cut]);
        for (int n = 0; n < 20; n++) void'(send_express(2, 64 + 50 * n));
      end
    join
    drain();
    begin
      int unsigned value;
      reg_read(`SW_ISL_BLD_CNT(2, `SW_ISL_BLD_CNT_TRUNCATED), value);
      check(value == cuts, $sformatf("BLD_TRUNCATED(2) is %0d after %0d clock stops", value, cuts));
    end
    check(isl_model_stat(7) == cuts, $sformatf("%0.0f truncated records", isl_model_stat(7)));
    check(isl_model_stat(25) == 2, $sformatf("%0.0f starts received without data after the cuts, expected 2",
                                             isl_model_stat(25)));
    finish_test(1000);
  endtask

  // Capture filter, latency compensation and a low maximum length, with
  // errors in the traffic
  task automatic test_config();
    int unsigned value;
    default_clocks();
    port_filter      = '{1, 0, 1, 0};
    port_filter_mask = '{8'h01, 8'h00, 8'h0E, 8'h00};
    port_latcomp     = '{32'h0000_8000, 32'h0064_8000, 32'h0000_0000, 32'h03E8_0000};
    max_len = 1000;
    error_percent = 20;
    bring_up();
    wait_locked(60000.0);
    traffic_all(20000.0, 4'b1111);
    error_percent = 0;
    drain();
    for (int p = 0; p < PORTS; p++) begin
      reg_read(`SW_ISL_BLD_CNT(p, `SW_ISL_BLD_CNT_FILTERED), value);
      check(value == isl_model_stat(8 + p), $sformatf("BLD_FILTERED(%0d) is %0d, expected %0.0f",
                                                      p, value, isl_model_stat(8 + p)));
    end
    check(isl_model_stat(8) > 0 && isl_model_stat(10) > 0, "nothing was filtered");
    finish_test(1000);
  endtask

  // Bits of PORT_CTRL outside its fields read as 0, in the shadow and in the
  // applied view
  task automatic test_port_ctrl_bits();
    int unsigned fields = 32'h0000_0077;
    int unsigned value;
    default_clocks();
    bring_up();
    for (int p = 0; p < PORTS; p++) begin
      reg_write(`SW_ISL_PORT_CTRL(p), 32'hFFFF_FFFF);
      reg_read(`SW_ISL_PORT_CTRL(p), value);
      check(value == fields, $sformatf("port %0d: PORT_CTRL reads %h after writing FFFFFFFF, expected %h",
                                       p, value, fields));
    end
    do begin
      repeat (200) @(posedge core_clk);
      reg_read(`SW_ISL_APPLY_STATUS, value);
    end while (value & `SW_ISL_APPLY_STATUS_BUSY);
    reg_write(`SW_ISL_APPLY_CMD, `SW_ISL_APPLY_CMD_GO);
    do reg_read(`SW_ISL_APPLY_STATUS, value); while (value & `SW_ISL_APPLY_STATUS_PENDING);
    check(!(value & `SW_ISL_APPLY_STATUS_REFUSED), $sformatf("apply refused, APPLY_STATUS %h", value));
    for (int p = 0; p < PORTS; p++) begin
      reg_read(`SW_ISL_PORT_APPLIED_BASE(p) + `SW_ISL_PORT_CTRL_OFF, value);
      check(value == fields, $sformatf("port %0d: applied PORT_CTRL reads %h, expected %h", p,
                                       value, fields));
    end
    finish_test(8);
  endtask

  // Records longer than a host buffer are dropped with a staging marker
  task automatic test_bigrec();
    default_clocks();
    port_snap = '{16344, 128, 16344, 128};
    bring_up(1);
    wait_locked(60000.0);
    for (int n = 0; n < 12; n++) begin
      void'(send_express(n % PORTS, (n % 3 == 0) ? 9216 : (n % 3 == 1) ? 5000 : 300));
      while (pcs_backlog(n % PORTS) > 2) @(posedge core_clk);
    end
    drain();
    check(isl_model_stat(2) > 0, "no record counted as dropped");
    finish_test(200);
  endtask

  // Monotonic time against the release of the core reset, seen through the
  // 1PPS output and through timestamps
  task automatic test_abstime();
    real late_cycles;
    default_clocks();
    absolute_check = 1;
    bring_up();
    reg_write(`SW_ISL_TB_PPS_OFFSET, 40000);
    reg_write(`SW_ISL_TB_PPS_WIDTH, 1000);
    reg_write(`SW_ISL_TB_CTRL, `SW_ISL_TB_CTRL_PPS_OUT_EN);
    wait_locked(60000.0);
    for (int n = 0; n < 8; n++) begin
      byte unsigned frame[];
      make_frame(64 + n, frame);
      send_express_at(n % PORTS, $realtime + 300.0e6, 64 + n, frame);
      repeat (100) @(posedge core_clk);
    end
    drain();

    // The output is sampled at the edge that ends the cycle it rises in
    check(pps_rise_fs > 0.0, "pps_out did not rise");
    late_cycles = ((pps_rise_fs - core_release_fs) / 1.0e6 - 40000.0) / 2.56 - 1.0;
    $display("MEASURE abstime: pps_out rose %0.2f cycles after the cycle whose monotonic time is 40,000 ns",
             late_cycles);
    check(late_cycles > -0.5 && late_cycles < 1.5,
          $sformatf("pps_out rose %0.2f cycles late against a time that starts when the reset ends",
                    late_cycles));
    finish_test(60);
  endtask

  task automatic report_rates(real traffic_ns);
    $display("MEASURE %s: %0d records in %0.2f us of traffic, %0.1f M records/s, %0.1f Gb/s of records",
             test_name, records_parsed, traffic_ns / 1000.0, records_parsed / traffic_ns * 1000.0,
             record_octets * 8.0 / traffic_ns);
    $display("MEASURE %s: bus use %0.1f%% of cycles, W valid in %0.1f%% of cycles, %0.1f%% of beats accepted",
             test_name, 100.0 * u_mem.beats_total / u_mem.cycles_total,
             100.0 * u_mem.cycles_wvalid / u_mem.cycles_total,
             100.0 * u_mem.beats_total / (u_mem.cycles_wvalid > 0 ? u_mem.cycles_wvalid : 1));
  endtask

  task automatic check_no_drops();
    int unsigned value;
    check(isl_model_stat(2) == 0, $sformatf("%0.0f records dropped", isl_model_stat(2)));
    for (int p = 0; p < PORTS; p++) begin
      reg_read(`SW_ISL_BLD_CNT(p, `SW_ISL_BLD_CNT_DROPS), value);
      check(value == 0, $sformatf("BLD_DROPS(%0d) is %0d", p, value));
    end
    reg_read(`SW_ISL_PK_DROPS, value);
    check(value == 0, $sformatf("PK_DROPS is %0d", value));
    reg_read(`SW_ISL_MERGE_LATE, value);
    check(value == 0, $sformatf("MERGE_LATE is %0d", value));
    reg_read(`SW_ISL_FIFO_OVERFLOW, value);
    check(value == 0, $sformatf("FIFO_OVERFLOW is %0h", value));
  endtask

  // Worst record rate first (65-octet frames and short preempted frames),
  // then the whole size range
  task automatic test_throughput();
    real traffic_ns = 60000.0;
    real mixed_ns = 20000.0;
    longint sent_before;
    longint octets_before;
    longint beats_before;
    longint cycles_before;
    longint sent;
    real wire_octets;
    void'($value$plusargs("traffic_ns=%f", traffic_ns));
    void'($value$plusargs("mixed_ns=%f", mixed_ns));
    default_clocks();
    bring_up();
    wait_locked(60000.0);

    // Worst record rate
    worst_case = 1;
    sent_before = bursts_sent[0] + bursts_sent[1] + bursts_sent[2] + bursts_sent[3];
    octets_before = octets_sent[0] + octets_sent[1] + octets_sent[2] + octets_sent[3];
    beats_before = u_mem.beats_total;
    cycles_before = u_mem.cycles_total;
    traffic_all(traffic_ns, 4'b1111);
    worst_case = 0;
    sent = bursts_sent[0] + bursts_sent[1] + bursts_sent[2] + bursts_sent[3] - sent_before;
    wire_octets = octets_sent[0] + octets_sent[1] + octets_sent[2] + octets_sent[3] - octets_before;
    $display("MEASURE throughput: worst case %0d mPackets in %0.1f us on four ports, %0.1f M mPackets/s, wire %0.1f Gb/s with preamble",
             sent, traffic_ns / 1000.0, sent / traffic_ns * 1000.0,
             (wire_octets + sent * 11.0) * 8.0 / traffic_ns);
    $display("MEASURE throughput: worst case AXI data beats %0.1f%% of cycles (%0.1f Gb/s)",
             100.0 * (u_mem.beats_total - beats_before) / (u_mem.cycles_total - cycles_before),
             (u_mem.beats_total - beats_before) * 512.0 / ((u_mem.cycles_total - cycles_before) * 2.56));

    // Every size from 64 to 9,216 octets
    traffic_all(mixed_ns, 4'b1111);
    drain();
    check_no_drops();
    report_rates(traffic_ns + mixed_ns);
    check(u_mem.max_outstanding[0] <= 16, "more than 16 data bursts outstanding");
    check(u_mem.max_outstanding[1] <= 4, "more than 4 completion bursts outstanding");
    finish_test(1000);
  endtask

  // Identical frames at one instant on every port, after the settling time
  task automatic test_timing(bit every_pair);
    string text;
    real settle_ns = 100000.0;
    real limit_ns = 1.0;
    int samples = 40;
    default_clocks();
    if ($value$plusargs("ppm=%s", text)) begin
      int values[4];
      void'($sscanf(text, "%d:%d:%d:%d", values[0], values[1], values[2], values[3]));
      foreach (values[p]) port_ppm[p] = values[p];
    end
    for (int p = 0; p < PORTS; p++) port_phase[p] = real'($urandom_range(0, 2559999));
    unlocked_allowed = 1;
    bring_up();
    isl_model_tolerance(1.5, settle_ns);
    while ($realtime < core_release_fs + settle_ns * 1.0e6) repeat (100) @(posedge core_clk);
    for (int g = 0; g < samples; g++) begin
      byte unsigned frame[];
      real t_fs = $realtime + 300.0e6;
      make_frame(64 + g * 13, frame);
      isl_model_group(g);
      for (int p = 0; p < PORTS; p++) send_express_at(p, t_fs, 64 + g * 13, frame);
      isl_model_group(-1);
      repeat (200) @(posedge core_clk);
    end
    drain();
    for (int p = 0; p < PORTS; p++)
      $display("MEASURE timing: port %0d at %0.0f ppm, worst error against the exact time %0.4f ns",
               p, port_ppm[p], isl_model_port_error(p));
    for (int a = 0; a < PORTS; a++)
      for (int b = a + 1; b < PORTS; b++) begin
        real worst = isl_model_pair(a, b, 1);
        if (every_pair || (a == 0 && b == 1))
          check(worst <= limit_ns, $sformatf("ports %0d and %0d (%0.0f and %0.0f ppm) disagree by %0.4f ns",
                                             a, b, port_ppm[a], port_ppm[b], worst));
      end
    finish_test(200);
  endtask

  // Three ports at line rate, one silent
  task automatic test_silent();
    real traffic_ns = 15000.0;
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    completion_gap_max_fs = 0;
    last_completion_fs = 0.0;
    worst_case = 1;
    traffic_all(traffic_ns, 4'b1011);
    worst_case = 0;
    $display("MEASURE silent: longest gap between completions %0.0f ns under traffic",
             completion_gap_max_fs / 1.0e6);
    check(completion_gap_max_fs < 5.0e9, "the ring stalled behind the silent port");
    drain();
    check_no_drops();
    report_rates(traffic_ns);
    finish_test(500);
  endtask

  // Identical frames at one instant on ports with identical clocks
  task automatic test_tie();
    port_ppm   = '{100.0, 100.0, -100.0, -100.0};
    port_phase = '{500000.0, 500000.0, 1500000.0, 1500000.0};
    bring_up();
    wait_locked(60000.0);
    fork
      for (int g = 0; g < 60; g++) begin
        byte unsigned frame[];
        real t_fs = $realtime + 400.0e6;
        make_frame(64 + g, frame);
        for (int p = 0; p < PORTS; p++) send_express_at(p, t_fs, 64 + g, frame);
        repeat (120) @(posedge core_clk);
      end
    join
    drain();
    $display("MEASURE tie: %0.0f records with a key equal to the previous one", isl_model_stat(5));
    check(isl_model_stat(5) >= 30, "fewer than 30 ties seen, so tie order was not exercised");
    finish_test(200);
  endtask

  // Backward then forward step with frames in flight on every port

  task automatic schedule_step(longint offset_ns, real lead_ns);
    int unsigned value;
    longint linear_ns;
    longint step_ptp;
    longint mono_ns;
    reg_read(`SW_ISL_TB_TIME_NS, value);
    linear_ns = value;
    reg_read(`SW_ISL_TB_TIME_SEC_LO, value);
    linear_ns += longint'(value) * 1000000000;
    reg_read(`SW_ISL_TB_TIME_MONO_LO, value);
    mono_ns = value;
    reg_read(`SW_ISL_TB_TIME_MONO_HI, value);
    mono_ns |= longint'(value) << 32;
    step_ptp = linear_ns + longint'(lead_ns);
    reg_write(`SW_ISL_TB_STEP_NS, step_ptp % 1000000000);
    reg_write(`SW_ISL_TB_STEP_SEC_LO, step_ptp / 1000000000);
    reg_write(`SW_ISL_TB_STEP_SEC_HI, 0);
    reg_write(`SW_ISL_TB_STEP_OFFSET_LO, offset_ns[31:0]);
    reg_write(`SW_ISL_TB_STEP_OFFSET_HI, offset_ns[63:32]);
    reg_write(`SW_ISL_TB_COMMAND, `SW_ISL_TB_COMMAND_STEP);
    isl_model_step(real'(step_ptp - (linear_ns - mono_ns)), offset_ns, 0);

    // A pending step cuts the time left of every frame record before it
    isl_model_gate_step(real'(step_ptp - (linear_ns - mono_ns)),
                        real'(linear_ns - mono_ns + offset_ns), real'(mono_ns));
    $display("INFO step by %0d ns at PTP %0d ns, monotonic %0d ns", offset_ns, step_ptp,
             step_ptp - (linear_ns - mono_ns));
  endtask

  task automatic wait_step_done();
    int unsigned value;
    do begin
      repeat (50) @(posedge core_clk);
      reg_read(`SW_ISL_TB_STATUS, value);
    end while (value & `SW_ISL_TB_STATUS_STEP_BUSY);
  endtask

  task automatic test_step();
    real traffic_ns = 24000.0;
    int unsigned value;
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    fork
      traffic_all(traffic_ns, 4'b1111);
      begin
        repeat (1000) @(posedge core_clk);
        schedule_step(-3000, 4000.0);
        wait_step_done();
        repeat (1000) @(posedge core_clk);
        schedule_step(64'sd1_000_000_000 + 777, 3000.0);
        wait_step_done();
        reg_read(`SW_ISL_TB_STATUS, value);
        check(((value & `SW_ISL_TB_STATUS_EPOCH_MASK) >> `SW_ISL_TB_STATUS_EPOCH_SHIFT) == 2,
              $sformatf("time STATUS %h after two steps", value));
      end
    join
    drain();
    check(isl_model_stat(6) == 2, $sformatf("%0.0f step markers", isl_model_stat(6)));
    check_no_drops();
    finish_test(1000);
  endtask

  // A step whose offset change is 0 still starts a new epoch and places one
  // time-step marker, with the four ports at line rate across it
  task automatic test_step_zero();
    real traffic_ns = 16000.0;
    int unsigned value;
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    fork
      traffic_all(traffic_ns, 4'b1111);
      begin
        repeat (1000) @(posedge core_clk);
        schedule_step(0, 3000.0);
        wait_step_done();
        reg_read(`SW_ISL_TB_STATUS, value);
        check(((value & `SW_ISL_TB_STATUS_EPOCH_MASK) >> `SW_ISL_TB_STATUS_EPOCH_SHIFT) == 1,
              $sformatf("time STATUS %h after a step of offset 0", value));
      end
    join
    drain();
    check(isl_model_stat(6) == 1, $sformatf("%0.0f step markers", isl_model_stat(6)));
    check_no_drops();
    finish_test(1000);
  endtask

  // Record sizes that meet the end of every host buffer
  // Traffic runs in steps of 5 us until every pad length has ended a buffer,
  // for at most 60 us
  task automatic test_bufends();
    int missing;
    int steps = 0;
    default_clocks();
    port_snap = '{8, 64, 100, 128};
    bring_up();
    wait_locked(60000.0);
    do begin
      real until_fs = $realtime + 5000.0e6;
      fork
        line_rate(0, until_fs, 64, 200, 0);
        line_rate(1, until_fs, 64, 200, 0);
        line_rate(2, until_fs, 64, 200, 0);
        line_rate(3, until_fs, 64, 200, 0);
      join
      steps++;
      missing = 0;
      foreach (pad_lengths[i]) if (pad_lengths[i] == 0) missing++;
    end while (missing != 0 && steps < 12);
    drain();
    missing = 0;
    for (int i = 0; i < 8; i++) begin
      $display("MEASURE bufends: %0d buffers ended with a pad of %0d octets", pad_lengths[i], 8 * i);
      if (pad_lengths[i] == 0) missing++;
    end
    $display("MEASURE bufends: %0d us of traffic", 5 * steps);
    check(missing == 0, "not every pad length was seen at a buffer end");
    check_no_drops();
    finish_test(1000);
  endtask

  // Timer close of a nearly empty 1 MiB buffer, then line rate
  task automatic test_timer();
    byte unsigned frame[];
    real sent_fs;
    default_clocks();
    bring_up(256, 4000);
    wait_locked(60000.0);
    make_frame(100, frame);
    sent_fs = $realtime + 200.0e6;
    send_express_at(0, sent_fs, 100, frame);
    while (buffers_seen == 0 && $realtime < sent_fs + 30000.0e6) @(posedge core_clk);
    check(buffers_seen == 1 && buffers_timer == 1,
          $sformatf("%0d buffers, %0d closed by the timer", buffers_seen, buffers_timer));
    $display("MEASURE timer: first buffer completed %0.0f ns after its frame (timeout %0.0f ns)",
             ($realtime - sent_fs) / 1.0e6, 4000 * 2.56);
    check($realtime - sent_fs > 4000 * CORE_PERIOD, "buffer closed before the timeout");
    worst_case = 1;
    traffic_all(20000.0, 4'b1111);
    worst_case = 0;
    drain();
    check_no_drops();
    check(buffers_timer >= 2, "the last buffer was not closed by the timer");
    report_rates(20000.0);
    finish_test(1000);
  endtask

  // Timer closes under line-rate traffic with completion responses held back
  // 12 us: the DMA keeps taking closes, 64 buffers wait for their entries, and
  // records behind a blocked close are dropped into staging markers
  longint close_backlog_max;
  bit     close_backlog_on;

  always @(posedge core_clk)
    if (close_backlog_on) begin
      longint backlog;
      backlog = longint'(u_mem.bursts_by_id[0]) - u_mem.entries_acked;
      if (backlog > close_backlog_max) close_backlog_max = backlog;
      if (verbose > 0 && cycle_count % 800 == 0)
        $display("DEBUG %0.0f ns: data bursts %0d, completion bursts %0d, entries acked %0d, buffers %0d",
                 $realtime / 1.0e6, u_mem.bursts_by_id[0], u_mem.bursts_by_id[1],
                 u_mem.entries_acked, buffers_seen);
    end

  task automatic test_closetable();
    int unsigned drops;
    int unsigned builder_drops = 0;
    int unsigned value;
    real traffic_ns = 30000.0;
    void'($value$plusargs("traffic_ns=%f", traffic_ns));
    default_clocks();
    u_mem.min_resp_delay_fs[1] = 12000.0e6;
    u_mem.max_resp_delay_fs = 100.0e6;
    bring_up(1, 40);
    isl_model_strict_markers(1);
    wait_locked(60000.0);
    close_backlog_on = 1;
    worst_case = 1;
    traffic_all(traffic_ns, 4'b1111);
    worst_case = 0;

    // The marker of the last drops waits for a record that is kept, so the
    // flush frame follows only once every held completion has been answered
    while (pcs_backlog(0) + pcs_backlog(1) + pcs_backlog(2) + pcs_backlog(3) != 0)
      @(posedge core_clk);
    repeat (12000) @(posedge core_clk);
    drain(30000.0);
    close_backlog_on = 0;

    // One 4 KiB buffer is one data burst, so data bursts issued less entries
    // answered never exceeds the close table (one more for an open full buffer)
    $display("MEASURE closetable: at most %0d buffers issued and not completed, %0d closed by the timer of %0d",
             close_backlog_max, buffers_timer, buffers_seen);
    check(close_backlog_max >= 64, $sformatf("close table never filled, at most %0d buffers waited",
                                             close_backlog_max));
    check(close_backlog_max <= 65, $sformatf("%0d buffers issued and not completed, over the close table",
                                             close_backlog_max));
    check(buffers_timer > buffers_seen / 2, $sformatf("only %0d of %0d buffers closed by the timer",
                                                      buffers_timer, buffers_seen));
    reg_read(`SW_ISL_PK_DROPS, drops);
    check(drops > 0, "no record was dropped behind a blocked close");
    check(drops == isl_model_stat(2) - isl_model_stat(12),
          $sformatf("PK_DROPS %0d, staging markers count %0.0f", drops,
                    isl_model_stat(2) - isl_model_stat(12)));
    for (int p = 0; p < PORTS; p++) begin
      reg_read(`SW_ISL_BLD_CNT(p, `SW_ISL_BLD_CNT_DROPS), value);
      builder_drops += value;
    end
    check(builder_drops == 0, $sformatf("%0d records dropped by the builders", builder_drops));
    finish_test(1000);
  endtask

  // SLVERR on a middle data burst under load
  task automatic test_axierr();
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    u_mem.error_burst = u_mem.bursts_by_id[0] + 20;
    worst_case = 1;
    traffic_all(20000.0, 4'b1111);
    worst_case = 0;
    drain();
    check(u_mem.errors_sent == 1, $sformatf("%0d error responses sent", u_mem.errors_sent));
    check(buffers_error == 1, $sformatf("%0d error completions", buffers_error));
    check(restarts == 1, $sformatf("%0d restarts", restarts));
    check(markers_after_restart == 1, "no drop marker first after the restart");
    check(isl_model_stat(2) > 0, "no records counted as lost to the error");
    finish_test(1000);
  endtask

  // Each port reset alone in mid-traffic, then an mPacket in the first cycle
  task automatic test_reset_port();
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    isl_model_allow_unlocked(1);
    fork
      traffic_all(30000.0, 4'b1111);
      for (int p = 0; p < PORTS; p++) begin
        repeat (2000) @(posedge core_clk);
        port_reset(p);
      end
    join
    drain();
    finish_test(1000);
  endtask

  task automatic port_reset(int port);
    real assert_fs;
    real release_fs;
    byte unsigned frame[];
    longint word;
    longint slot;

    // A long frame is on the wire when the reset is asserted
    hold_traffic[port] = 1;
    while (pcs_backlog(port) != 0) @(posedge core_clk);
    slot = send_express(port, 1518);
    while ($realtime < pcs_slot_time(port, slot) + 250.0e6) @(posedge core_clk);
    @(posedge rx_clk[port]);
    rx_rst_n[port] <= 1'b0;
    assert_fs = $realtime;
    repeat (120) @(posedge rx_clk[port]);
    rx_rst_n[port] <= 1'b1;

    // Released at the third edge, so the word at the fourth edge is the first
    release_fs = $realtime + 3.0 * pcs_period(port);
    isl_model_port_reset(port, assert_fs, release_fs);
    word = pcs_word_index(port) + 4;
    make_frame(80, frame);
    compose(MP_EXPRESS, 0, 0, frame, 0, frame.size(), 1'b1);
    send_symbols(port, word * 8);
    hold_traffic[port] = 0;
    $display("INFO port %0d reset from %0.0f to %0.0f ns", port, assert_fs / 1.0e6,
             release_fs / 1.0e6);
  endtask

  // Core reset alone in mid-traffic, a register access in the first cycle
  task automatic test_reset_core();
    int unsigned value;
    bit served;
    default_clocks();
    bring_up();
    wait_locked(60000.0);
    isl_model_allow_unlocked(1);
    fork
      traffic_all(40000.0, 4'b1111);
      begin
        real assert_fs;
        repeat (3000) @(posedge core_clk);
        host_stop = 1;
        wait (!host_running);
        assert_fs = $realtime;
        core_rst_n <= 1'b0;
        repeat (20) @(posedge core_clk);
        core_rst_n <= 1'b1;
        core_release_fs = $realtime + 7.0 * CORE_PERIOD;
        repeat (3) @(posedge core_clk);

        // Address valid from the first cycle after the release
        s_axil_araddr  <= `SW_ISL_ID;
        s_axil_arvalid <= 1'b1;
        s_axil_rready  <= 1'b1;
        @(posedge core_clk);
        served = s_axil_arready;
        s_axil_arvalid <= 1'b0;
        while (!s_axil_rvalid) @(posedge core_clk);
        check(served, "read in the first cycle after the core reset was not accepted");
        check(s_axil_rdata == `SW_ISL_ID_VALUE, $sformatf("ID reads %h after reset", s_axil_rdata));
        s_axil_rready <= 1'b0;

        isl_model_time_origin(core_release_fs, 1.0);
        host_stop = 0;
        buffers_seen = 0;

        // Records between the apply and capture enable go to a stop marker
        configure_ports();
        isl_model_core_reset(assert_fs, real'(apply_key_ns));
        for (int i = 0; i < DESCRIPTORS; i++) u_mem.clear_range(desc_addr[i], 4096);
        $display("INFO core reset at %0.1f ns, released %0.1f ns, configured %0.1f ns, apply key %0d ns",
                 assert_fs / 1.0e6, core_release_fs / 1.0e6, $realtime / 1.0e6, apply_key_ns);
        reg_write(`SW_ISL_CLOSE_TIMEOUT, 2000);
        dma_setup(1, 256, DESCRIPTORS);
        reg_write(`SW_ISL_DMA_CTRL, `SW_ISL_DMA_CTRL_RUN);
        reg_write(`SW_ISL_CAPTURE_CTRL, `SW_ISL_CAPTURE_CTRL_EN);
        fork
          host_loop();
        join_none
      end
    join
    drain();
    finish_test(1000);
  endtask

  // Random traffic, errors, line events and backpressure
  // Verify, respond and bad SMD mPackets, a fragment-count break, a start
  // while a frame is open, a continuation with none open and a short
  // fragment, on three ports with preemption handling and one without
  task automatic test_preempt_errors();
    default_clocks();
    port_preempt = '{1, 1, 1, 0};
    bring_up();
    wait_locked(60000.0);
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < PORTS; p++) begin
        byte unsigned frame[];
        int number = frame_number[p];
        int next = (number + 1) & 3;
        make_frame(64, frame);
        compose(MP_VERIFY, 0, 0, frame, 0, frame.size(), 1'b0);
        void'(send_next(p));
        compose(MP_RESPOND, 0, 0, frame, 0, frame.size(), 1'b0);
        void'(send_next(p));
        compose(MP_BAD_SMD, 0, 0, frame, 0, frame.size(), 1'b1);
        void'(send_next(p));
        make_frame(400, frame);
        compose(MP_START, number, 0, frame, 0, 200, 1'b0);
        void'(send_next(p));
        compose(MP_CONT, number, 1, frame, 200, frame.size(), 1'b1);
        void'(send_next(p));
        compose(MP_START, number, 0, frame, 0, 200, 1'b0);
        void'(send_next(p));
        compose(MP_START, next, 0, frame, 0, 200, 1'b0);
        void'(send_next(p));
        compose(MP_CONT, next, 0, frame, 200, frame.size(), 1'b1);
        void'(send_next(p));
        compose(MP_CONT, number, 0, frame, 200, frame.size(), 1'b1);
        void'(send_next(p));
        compose(MP_START, number, 0, frame, 0, 30, 1'b0);
        void'(send_next(p));
        compose(MP_CONT, number, 0, frame, 30, frame.size(), 1'b1);
        void'(send_next(p));
        frame_number[p] = (next + 1) & 3;
      end
      while (pcs_backlog(0) > 4) @(posedge core_clk);
    end
    drain();
    finish_test(200);
  endtask

  task automatic test_random();
    real traffic_ns = 20000.0;
    for (int p = 0; p < PORTS; p++) begin
      port_ppm[p]     = real'($urandom_range(0, 200)) - 100.0;
      port_phase[p]   = real'($urandom_range(0, 2559999));
      port_preempt[p] = $urandom_range(0, 1);
      port_snap[p]    = $urandom_range(0, 3) == 0 ? $urandom_range(1, 300) : 128;
    end
    max_len = $urandom_range(0, 1) ? 9216 : $urandom_range(200, 2000);
    error_percent = 5;
    preempt_percent = 15;
    u_mem.accept_percent = $urandom_range(0, 2) == 0 ? $urandom_range(5, 30) : $urandom_range(30, 100);
    u_mem.aw_accept_percent = $urandom_range(30, 100);
    u_mem.max_resp_delay_fs = real'($urandom_range(10, 2000)) * 1.0e6;
    unlocked_allowed = 1;
    $display("INFO random: ppm %0.0f %0.0f %0.0f %0.0f, preempt %0d%0d%0d%0d, snap %0d %0d %0d %0d, max length %0d, accept %0d%%",
             port_ppm[0], port_ppm[1], port_ppm[2], port_ppm[3], port_preempt[0], port_preempt[1],
             port_preempt[2], port_preempt[3], port_snap[0], port_snap[1], port_snap[2],
             port_snap[3], max_len, u_mem.accept_percent);
    bring_up($urandom_range(1, 4), $urandom_range(500, 5000));
    cmp_random_all();
    gate_random_all(256, 17000, 10000);
    repeat (2000) @(posedge core_clk);
    begin
      real until_fs = $realtime + traffic_ns * 1.0e6;
      fork
        random_port(0, until_fs);
        random_port(1, until_fs);
        random_port(2, until_fs);
        random_port(3, until_fs);
      join
    end
    drain();
    gate_report();
    finish_test(500);
  endtask

  task automatic random_port(int port, real until_fs);
    while (pcs_slot_time(port, pcs_next_free(port)) < until_fs) begin
      int draw = $urandom_range(0, 99);
      while (hold_traffic[port] || pcs_backlog(port) > 4) @(posedge core_clk);
      if (draw < 4) begin
        compose_ordered_set($urandom_range(0, 2) == 0 ? 24'h010000 :
                            $urandom_range(0, 1) ? 24'h020000 : 24'(
                            $urandom), 2 * $urandom_range(1, 6));
        send_line(port);
      end else if (draw < 7) begin
        compose_error_run(8 * $urandom_range(1, 4));
        send_line(port);
      end else if (draw < 17 && port_preempt[port]) begin
        send_preempted(port, $urandom_range(200, 3000), $urandom_range(2, 4),
                       $urandom_range(0, 1) ? $urandom_range(64, 300) : 0);
      end else begin
        int flags = $urandom_range(0, 99) < error_percent ? 1 << $urandom_range(0, 3) : 0;
        int length = $urandom_range(0, 9) == 0 ? $urandom_range(20, 63) :
                     $urandom_range(0, 3) != 0 ? $urandom_range(64, 100) : $urandom_range(64, 1600);
        if ($urandom_range(0, 199) == 0) length = $urandom_range(9000, 9216);
        void'(send_express(port, length, flags, $urandom_range(0, 3) == 0 ? $urandom_range(11, 400) : IFG_SLOTS));
      end
    end
  endtask

  // Line events start on a clean word and are followed by one
  function automatic void send_line(int port);
    longint slot = ((pcs_next_free(port) + 16 + 7) / 8) * 8;
    send_symbols(port, slot);
  endfunction

  `include "tb_top_gate.svh"

  `include "tb_top_corners.svh"

  `include "tb_top_modes.svh"

  `include "tb_top_adopt.svh"

  `include "tb_top_load.svh"

  `include "tb_top_cut.svh"
  `include "tb_top_stop.svh"

  `include "tb_top_tbstatus.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400_000;
    begin
      string dump;
      if ($value$plusargs("ring_dump=%s", dump)) ring_fd = $fopen(dump, "w");
    end
    core_rst_n = 1'b0;
    rx_rst_n   = '0;
    pps_in     = 1'b0;
    trig_in    = '0;
    load_templates("dv/tests/cases/frames.hex");
    case (test_name)
      "selftest":     run_selftest();
      "smoke":        test_smoke();
      "abstime":      test_abstime();
      "pcap":         test_pcap();
      "bigrec":       test_bigrec();
      "lines":        test_lines();
      "stall":        test_stall();
      "clockloss":    test_clockloss();
      "config":       test_config();
      "throughput":   test_throughput();
      "timing":       test_timing(0);
      "timing_sweep": test_timing(1);
      "silent":       test_silent();
      "tie":          test_tie();
      "step":         test_step();
      "step_zero":    test_step_zero();
      "port_ctrl_bits": test_port_ctrl_bits();
      "bufends":      test_bufends();
      "timer":        test_timer();
      "closetable":   test_closetable();
      "axierr":       test_axierr();
      "reset_port":   test_reset_port();
      "reset_core":   test_reset_core();
      "random":       test_random();
      "gate":         test_gate();
      "gate_change":  test_gate_change();
      "gate_step":    test_gate_step();
      "gate_late_base": test_gate_late_base();
      "gate_late_accept": test_gate_late_accept();
      "fragwrap":     test_fragwrap();
      "hidden_start": test_hidden_start();
      "modes":        test_modes();
      "adopt_pending": test_adopt_pending();
      "adopt_restart": test_adopt_restart();
      "line_idle":    test_line_idle();
      "adopt_split":  test_adopt_split();
      "dropend":      test_dropend();
      "dropmix":      test_dropmix();
      "dropwire":     test_dropwire();
      "dropstall":    test_dropstall();
      "axierr_markers": test_axierr_markers();
      "reset_open":   test_reset_open();
      "preempt_errors": test_preempt_errors();
      "longmix":      test_longmix();
      "cut_reset":    test_cut_reset();
      "cut_apply":    test_cut_apply();
      "stop_idle":    test_stop_idle();
      "tb_status":    test_tb_status();
      default:      $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test(200);
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
`ifdef TB_NO_DUT
  initial begin
    m_axi_awvalid = 1'b0;
    m_axi_wvalid  = 1'b0;
    m_axi_bready  = 1'b0;
  end
`else
  isl_tsn_analyzer u_dut (
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_n),
      .rx_data       (rx_data),
      .rx_ctrl       (rx_ctrl),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .pps_in        (pps_in),
      .pps_out       (pps_out),
      .trig_in       (trig_in),
      .trig_out      (trig_out),
      .irq           (irq)
  );
`endif

endmodule
