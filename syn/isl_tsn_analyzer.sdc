# =============================================================================
# isl_tsn_analyzer.sdc : clocks and port delays, ASAP7 units (ps)
# =============================================================================

set period 2560

# A unit taken alone, for synthesis or layout, has a single clock port (clk).
if {[llength [get_ports -quiet core_clk]] == 0} {

    # -------------------------------------------------------------------------
    # Unit alone
    # -------------------------------------------------------------------------
    # Delay of the clock tree from clk to the flops. The first layout of the
    # capture packer, a large unit with macros, measured 337 to 624 ps, and
    # smaller units have shallower trees, so the low end of that range is used.
    set tree_latency 350

    # Inputs from a flop of a neighbouring unit: its clock-to-output at the
    # slow corner (up to 130 ps into a border wire) and 170 ps of wire and
    # repeaters across the border. At the fast corner the same flop is taken
    # with 20 ps and no wire.
    set border_input_max  300
    set border_input_min  20

    # Outputs to a flop of a neighbouring unit: the same 170 ps of wire and
    # that flop's setup time at the slow corner (up to 80 ps). Its hold time
    # at the fast corner is under 10 ps and no wire is counted, which is a
    # minimum output delay of -10 ps, written negative as the pins' hold is.
    set border_output_max 250
    set border_output_min -10

    create_clock -name clk -period $period [get_ports clk]
    set_clock_latency $tree_latency [get_clocks clk]
    set_clock_uncertainty 50 [all_clocks]

    # Neighbouring flops sit on the same tree as the unit's own, so border
    # ports are timed against the clock's arrival at one of the unit's
    # registers. Before the tree is built that arrival is the estimate above.
    # After it, the arrival is that of the built tree at each corner, which a
    # virtual clock with one latency cannot follow: the tree is about half as
    # slow at BC as at WC.
    set border_reference [lindex [all_registers -clock_pins] 0]
    if {$border_reference eq ""} {
        set border_reference [get_ports clk]
    }
    set border_inputs [all_inputs -no_clocks]
    set border_outputs [all_outputs]
    set_input_delay  -max $border_input_max  -clock clk -reference_pin $border_reference $border_inputs
    set_input_delay  -min $border_input_min  -clock clk -reference_pin $border_reference $border_inputs
    set_output_delay -max $border_output_max -clock clk -reference_pin $border_reference $border_outputs
    set_output_delay -min $border_output_min -clock clk -reference_pin $border_reference $border_outputs

    # Ports that are pins of the block keep the block's delays, counted from
    # the clock at the pin as in the branch below.
    set pin_inputs [get_ports -quiet {rx_data* rx_ctrl* m_axi_awready m_axi_wready
        m_axi_b* s_axil_aw* s_axil_w* s_axil_bready s_axil_ar* s_axil_rready}]
    set pin_outputs [get_ports -quiet {m_axi_aw* m_axi_w* m_axi_bready s_axil_awready
        s_axil_wready s_axil_b* s_axil_arready s_axil_r* pps_out trig_out* irq}]
    if {[llength $pin_inputs] > 0} {
        set_input_delay -max 800 -clock clk -network_latency_included $pin_inputs
        set_input_delay -min 100 -clock clk -network_latency_included $pin_inputs
    }
    if {[llength $pin_outputs] > 0} {
        set_output_delay -max 800  -clock clk -network_latency_included $pin_outputs
        set_output_delay -min -100 -clock clk -network_latency_included $pin_outputs
    }

    # The pulse-per-second and trigger inputs come from pins and enter
    # through two-flop synchronizers, so they have no timed path.
    set async_inputs [get_ports -quiet {pps_in trig_in*}]
    if {[llength $async_inputs] > 0} {
        set_false_path -from $async_inputs
    }

    # A combinational path through two units is not timed here. The whole
    # design's synthesis, under the branch below, times it.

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
