# =============================================================================
# isl_tsn_analyzer.sdc : clocks and port delays, ASAP7 units (ps)
# =============================================================================

set period 2560

# A unit taken alone for layout has a single clock port (clk). Its other
# ports get the delays of the block's own pins, because a port that passes
# straight through a unit cannot meet half of the period on each side.
if {[llength [get_ports -quiet core_clk]] == 0} {

    # -------------------------------------------------------------------------
    # Unit alone
    # -------------------------------------------------------------------------
    create_clock -name clk -period $period [get_ports clk]
    set_clock_uncertainty 50 [get_clocks clk]

    set_input_delay  -max 800  -clock clk [all_inputs -no_clocks]
    set_input_delay  -min 100  -clock clk [all_inputs -no_clocks]
    set_output_delay -max 800  -clock clk [all_outputs]
    set_output_delay -min -100 -clock clk [all_outputs]

    # The pulse-per-second and trigger inputs come from pins and enter
    # through two-flop synchronizers, so they have no timed path.
    set async_inputs [get_ports -quiet {pps_in trig_in*}]
    if {[llength $async_inputs] > 0} {
        set_false_path -from $async_inputs
    }

} else {

    # -------------------------------------------------------------------------
    # Clocks
    # -------------------------------------------------------------------------
    create_clock -name core_clk -period $period [get_ports core_clk]
    for {set p 0} {$p < 4} {incr p} {
        create_clock -name rx_clk$p -period $period [get_ports "rx_clk\[$p\]"]
    }
    set_clock_uncertainty 50 [all_clocks]

    # -------------------------------------------------------------------------
    # Clock crossings
    # -------------------------------------------------------------------------
    # The five clocks are asynchronous and meet only in the synchronizer, reset,
    # pulse, bus and FIFO wrappers. Every path from one clock to another gets a
    # maximum delay of one period instead of a clock-group cut, which would remove
    # it. This keeps the gray-coded FIFO pointer bits, the bus handshake's held
    # data and the FIFO words read across the crossing within one period of each
    # other at the first synchronizer flop. Hold between unrelated edges means
    # nothing, so it is not checked on these paths.
    set crossing_clocks {core_clk rx_clk0 rx_clk1 rx_clk2 rx_clk3}
    foreach from_clock $crossing_clocks {
        foreach to_clock $crossing_clocks {
            if {$from_clock ne $to_clock} {
                set_max_delay $period -ignore_clock_latency \
                    -from [get_clocks $from_clock] -to [get_clocks $to_clock]
                set_false_path -hold -from [get_clocks $from_clock] -to [get_clocks $to_clock]
            }
        }
    }

    # -------------------------------------------------------------------------
    # Receive ports
    # -------------------------------------------------------------------------
    proc port_bits {name lo hi} {
        set bits {}
        for {set i $lo} {$i <= $hi} {incr i} {
            lappend bits "$name\[$i\]"
        }
        return $bits
    }

    for {set p 0} {$p < 4} {incr p} {
        set rx_ports [get_ports [concat [port_bits rx_data [expr {$p * 64}] [expr {$p * 64 + 63}]] \
                                        [port_bits rx_ctrl [expr {$p * 8}] [expr {$p * 8 + 7}]]]]
        set_input_delay -max 800 -clock rx_clk$p $rx_ports
        set_input_delay -min 100 -clock rx_clk$p $rx_ports
    }

    # -------------------------------------------------------------------------
    # Core-clock ports
    # -------------------------------------------------------------------------
    set core_inputs [get_ports {m_axi_awready m_axi_wready m_axi_bid[*] m_axi_bresp[*]
        m_axi_bvalid s_axil_awaddr[*] s_axil_awprot[*] s_axil_awvalid s_axil_wdata[*]
        s_axil_wstrb[*] s_axil_wvalid s_axil_bready s_axil_araddr[*] s_axil_arprot[*]
        s_axil_arvalid s_axil_rready}]
    set core_outputs [get_ports {m_axi_awid[*] m_axi_awaddr[*] m_axi_awlen[*] m_axi_awsize[*]
        m_axi_awburst[*] m_axi_awlock m_axi_awcache[*] m_axi_awprot[*] m_axi_awvalid
        m_axi_wdata[*] m_axi_wstrb[*] m_axi_wlast m_axi_wvalid m_axi_bready
        s_axil_awready s_axil_wready s_axil_bresp[*] s_axil_bvalid s_axil_arready
        s_axil_rdata[*] s_axil_rresp[*] s_axil_rvalid pps_out trig_out[*] irq}]
    set_input_delay  -max 800  -clock core_clk $core_inputs
    set_input_delay  -min 100  -clock core_clk $core_inputs
    set_output_delay -max 800  -clock core_clk $core_outputs
    set_output_delay -min -100 -clock core_clk $core_outputs

    # -------------------------------------------------------------------------
    # Asynchronous inputs
    # -------------------------------------------------------------------------
    # These enter through two-flop synchronizers or the reset synchronizers.
    set_false_path -from [get_ports {pps_in trig_in* core_rst_n rx_rst_n*}]
}
