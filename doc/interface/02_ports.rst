2 Top-Level Ports
=================

The top module is ``isl_tsn_analyzer``. Port ``p`` of a per-port bus occupies
bits ``[p*W +: W]``, where ``W`` is the width of one port's field.

The following table lists the clock, reset and receive ports.

===============  =========  ======  ===========================================
Port             Direction  Width   Description
===============  =========  ======  ===========================================
``core_clk``     in         1       core clock, 390.625 MHz
``core_rst_n``   in         1       core reset, active low, asynchronous
``rx_clk``       in         4       receive clock of each port, 390.625 MHz
``rx_rst_n``     in         4       receive reset of each port, active low
``rx_data``      in         4 x 64  receive data, lane 0 in bits [7:0]
``rx_ctrl``      in         4 x 8   receive lane control, bit i for lane i
===============  =========  ======  ===========================================

The following table lists the host write master. It is an AXI4 master with
write channels only, on ``core_clk``. Every burst is INCR with 64-octet beats.

=================  =========  ======  =========================================
Port               Direction  Width   Description
=================  =========  ======  =========================================
``m_axi_awid``     out        2       0 for data, 1 for completions
``m_axi_awaddr``   out        64      burst address
``m_axi_awlen``    out        8       beats minus one, at most 63
``m_axi_awsize``   out        3       always 6 (64 octets)
``m_axi_awburst``  out        2       always 1 (INCR)
``m_axi_awlock``   out        1       always 0
``m_axi_awcache``  out        4       always 4'b0011
``m_axi_awprot``   out        3       always 3'b000
``m_axi_awvalid``  out        1
``m_axi_awready``  in         1
``m_axi_wdata``    out        512
``m_axi_wstrb``    out        64
``m_axi_wlast``    out        1
``m_axi_wvalid``   out        1
``m_axi_wready``   in         1
``m_axi_bid``      in         2
``m_axi_bresp``    in         2       OKAY or EXOKAY is success, else error
``m_axi_bvalid``   in         1
``m_axi_bready``   out        1
=================  =========  ======  =========================================

The register slave is AXI4-Lite with 20-bit addresses and 32-bit data, on
``core_clk``. Its ports are ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``,
``s_axil_ar*`` and ``s_axil_r*`` with the usual names and widths.

The following table lists the remaining ports.

=============  =========  =====  ==============================================
Port           Direction  Width  Description
=============  =========  =====  ==============================================
``pps_in``     in         1      1PPS input, asynchronous
``pps_out``    out        1      1PPS output, on ``core_clk``
``trig_in``    in         4      trigger inputs, asynchronous, not used yet
``trig_out``   out        4      trigger outputs, held low in this release
``irq``        out        1      interrupt, level, active high
=============  =========  =====  ==============================================
