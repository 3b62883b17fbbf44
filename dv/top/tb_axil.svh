// =============================================================================
// tb_axil.svh : AXI4-Lite register driver of a top testbench
// =============================================================================
// One access at a time. The response tasks return the answer unchecked; each
// testbench wraps them in the reg_write and reg_read its tests call.

  semaphore axil_lock = new(1);

  initial begin
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
  end

  task automatic reg_write_resp(input int unsigned addr, input int unsigned data,
                                output logic [1:0] resp, input logic [3:0] strobe = 4'hF);
    bit aw_done = 0;
    bit w_done = 0;
    axil_lock.get(1);
    @(posedge core_clk);
    s_axil_awaddr  <= addr[`ISL_AXIL_ADDR_W-1:0];
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strobe;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge core_clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 1'b0;
      end
    end
    while (!s_axil_bvalid) @(posedge core_clk);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
    axil_lock.put(1);
  endtask

  // data keeps any unknown bits of the answer, for the caller to count
  task automatic reg_read_resp(input int unsigned addr, output logic [`ISL_AXIL_DATA_W-1:0] data,
                               output logic [1:0] resp);
    axil_lock.get(1);
    @(posedge core_clk);
    s_axil_araddr  <= addr[`ISL_AXIL_ADDR_W-1:0];
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do @(posedge core_clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    while (!s_axil_rvalid) @(posedge core_clk);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
    axil_lock.put(1);
  endtask
