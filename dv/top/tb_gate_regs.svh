// =============================================================================
// tb_gate_regs.svh : gate list register sequences of the top testbenches
// =============================================================================

  typedef struct {
    int          entries;
    int          gates[];
    int unsigned interval[];
    int unsigned cycle;
    int unsigned extension;
    longint      base;
  } gate_list_t;

  function automatic int unsigned gm_addr(int port, int unsigned offset);
    return `SW_ISL_GM_BASE(port) + offset;
  endfunction

  // Admin list, cycle, extension and base time of a port, with ENABLE set
  task automatic gate_write(int port, gate_list_t list);
    int last_gates = -1;
    reg_write(gm_addr(port, `SW_ISL_GM_CTRL), `SW_ISL_GM_CTRL_ENABLE);
    reg_write(gm_addr(port, `SW_ISL_GM_LIST_LEN), list.entries);
    reg_write(gm_addr(port, `SW_ISL_GM_INDEX), 0);
    for (int k = 0; k < list.entries; k++) begin
      if (list.gates[k] != last_gates) reg_write(gm_addr(port, `SW_ISL_GM_GATES), list.gates[k]);
      last_gates = list.gates[k];
      reg_write(gm_addr(port, `SW_ISL_GM_INTERVAL), list.interval[k]);
    end
    reg_write(gm_addr(port, `SW_ISL_GM_CYCLE), list.cycle);
    reg_write(gm_addr(port, `SW_ISL_GM_EXTENSION), list.extension);
    gate_write_base(port, list.base);
  endtask

  task automatic gate_write_base(int port, longint base);
    reg_write(gm_addr(port, `SW_ISL_GM_BASE_NS), base % 1000000000);
    reg_write(gm_addr(port, `SW_ISL_GM_BASE_SEC_LO), base / 1000000000);
    reg_write(gm_addr(port, `SW_ISL_GM_BASE_SEC_HI), 0);
  endtask

  // Simulation times just before the COMMIT write and at its response
  real gate_commit_from_fs;
  real gate_commit_to_fs;

  // Change time, COMMIT, and STATUS once BUSY has cleared. REFUSED is
  // cleared first, so it tells of this commit alone.
  task automatic gate_go(int port, longint change, output int unsigned earlier,
                         output int unsigned status);
    reg_write(gm_addr(port, `SW_ISL_GM_CHANGE_NS), change % 1000000000);
    reg_write(gm_addr(port, `SW_ISL_GM_CHANGE_SEC_LO), change / 1000000000);
    reg_write(gm_addr(port, `SW_ISL_GM_CHANGE_SEC_HI), 0);
    reg_write(gm_addr(port, `SW_ISL_GM_STATUS), `SW_ISL_GM_STATUS_REFUSED);
    reg_read(gm_addr(port, `SW_ISL_GM_STATUS), earlier);
    gate_commit_from_fs = $realtime;
    reg_write(gm_addr(port, `SW_ISL_GM_COMMIT), `SW_ISL_GM_COMMIT_GO);
    gate_commit_to_fs = $realtime;
    do begin
      repeat (20) @(posedge core_clk);
      reg_read(gm_addr(port, `SW_ISL_GM_STATUS), status);
    end while (status & `SW_ISL_GM_STATUS_BUSY);
  endtask
