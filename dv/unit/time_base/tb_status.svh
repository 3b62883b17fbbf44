// =============================================================================
// tb_status.svh : STATUS W1C bits against other bus traffic
// =============================================================================

    // =========================================================================
    // Bus master model
    // =========================================================================
    // The bus master forwards every request with the data of the last AXI
    // write, whichever window that write went to, so a read carries it too.
    logic [31:0] bus_data;

    task automatic bus_write(input logic [11:0] offset, input logic [31:0] data);
        bus_data = data;
        reg_write(offset, data);
    endtask

    task automatic bus_read(input logic [11:0] offset, output logic [31:0] rdata);
        rb_access(1'b0, offset, bus_data, rdata);
    endtask

    // A write to the global window reaches only the bus master's data register
    task automatic global_write(input logic [31:0] data);
        bus_data = data;
    endtask

    // =========================================================================
    // Flag checks
    // =========================================================================
    bit irq_watch;
    bit irq_expect;

    always @(posedge core_clk) begin
        #0.2;
        if (irq_watch) begin
            check(irq == irq_expect, $sformatf("irq %0d, expected %0d, bus at %h write %0d data %h valid %0d",
                                               irq, irq_expect, rb_addr, rb_write, rb_wdata, rb_valid));
        end
    end

    task automatic expect_flags(input bit refused, input bit pps_in, input string what);
        logic [31:0] rdata;
        bus_read(`ISL_TB_STATUS, rdata);
        check(rdata[`ISL_TB_ST_REFUSED] == refused && rdata[`ISL_TB_ST_PPS_IN] == pps_in,
              $sformatf("%s: REFUSED %0d PPS_IN %0d, expected %0d %0d", what, rdata[`ISL_TB_ST_REFUSED],
                        rdata[`ISL_TB_ST_PPS_IN], refused, pps_in));
        check(irq == pps_in, $sformatf("%s: irq %0d, expected %0d", what, irq, pps_in));
    endtask

    // =========================================================================
    // Flag sources
    // =========================================================================
    // A step time already passed; the COMMAND write is the last on the bus
    task automatic raise_refused();
        request_refused_step(longint'(core_time[TW-1:16]) + model_offset - 1000, 64'sd1000);
        bus_data = 32'h2;
    endtask

    // Needs PPS_IN_EN and PPS_IN_IRQ_EN
    task automatic raise_pps_in();
        #0.7;
        pps_in = 1'b1;
        wait_cycles(6);
        #0.7;
        pps_in = 1'b0;
        wait_cycles(6);
    endtask

    task automatic raise_flags();
        raise_refused();
        raise_pps_in();
    endtask

    // =========================================================================
    // Test
    // =========================================================================
    typedef struct {
        logic [11:0] offset;
        logic [31:0] data;
    } flag_write_t;

    task automatic test_status_clear();
        flag_write_t writes[$];
        logic [11:0] any_data[$] = '{
            `ISL_TB_SET_NS, `ISL_TB_SET_SEC_LO, `ISL_TB_SET_SEC_HI, `ISL_TB_STEP_NS,
            `ISL_TB_STEP_SEC_LO, `ISL_TB_STEP_SEC_HI, `ISL_TB_STEP_OFFSET_LO, `ISL_TB_STEP_OFFSET_HI,
            `ISL_TB_SLEW_DELTA, `ISL_TB_SLEW_CYCLES, `ISL_TB_TIME_NS, `ISL_TB_TIME_SEC_LO,
            `ISL_TB_TIME_EPOCH, `ISL_TB_SLEW_REMAIN, `ISL_TB_PPS_IN_NS, `ISL_TB_PPS_IN_COUNT,
            `ISL_TB_OFFSET_LO, `ISL_TB_OFFSET_HI, `ISL_TB_SRV_BASE, 12'h104, 12'h00C, 12'h02C,
            12'h0FC, 12'h804, 12'hFFC
        };
        logic [7:0] windows[$] = '{
            8'h02, `ISL_WIN_PARSE, `ISL_WIN_SID, `ISL_WIN_PT, `ISL_WIN_TRIG, `ISL_WIN_FRER,
            `ISL_WIN_STATS, `ISL_WIN_CORR, `ISL_WIN_GATE0, `ISL_WIN_GATE0 + 8'd1,
            `ISL_WIN_GATE0 + 8'd2, `ISL_WIN_GATE0 + 8'd3
        };
        int first_check;

        first_check = checks;
        check(!step_pending, "a step pending before the STATUS test");

        // Bits 1 and 2 of every value below are set
        writes = '{
            '{`ISL_TB_CTRL, 32'h6}, '{`ISL_TB_INC_FRAC, `ISL_TB_INC_FRAC_RESET},
            '{`ISL_TB_PPS_OFFSET, 32'h6}, '{`ISL_TB_PPS_WIDTH, 32'd100000006}
        };
        foreach (any_data[i]) begin
            flag_write_t entry;
            entry.offset = any_data[i];
            entry.data = $urandom() | 32'h6;
            writes.push_back(entry);
        end
        writes.shuffle();

        bus_write(`ISL_TB_CTRL, 32'h6);
        raise_flags();
        irq_expect = 1'b1;
        irq_watch = 1'b1;
        expect_flags(1'b1, 1'b1, "both flags raised");

        // Writes to the other registers of the window
        phase_name = "STATUS after writes elsewhere";
        foreach (writes[i]) begin
            bus_write(writes[i].offset, writes[i].data);
            expect_flags(1'b1, 1'b1, $sformatf("write of %h to %h", writes[i].data, writes[i].offset));
        end

        // Reads of STATUS, each followed by the read held on the bus
        phase_name = "STATUS reads";
        irq_watch = 1'b0;
        raise_flags();
        irq_watch = 1'b1;
        global_write($urandom() | 32'h6);
        repeat (4) begin
            expect_flags(1'b1, 1'b1, "STATUS read with write data on the bus");
            wait_cycles($urandom_range(4, 20));
        end

        // Requests to other windows at offset 0x004, and the bus held after them
        phase_name = "STATUS after other windows";
        irq_watch = 1'b0;
        raise_flags();
        irq_watch = 1'b1;
        foreach (windows[i]) begin
            bus_data = $urandom() | 32'h6;
            rb_present({windows[i], 12'h004}, 1'b1, bus_data, $urandom_range(2, 16));
            rb_present({windows[windows.size() - 1 - i], 12'h004}, 1'b0, bus_data, $urandom_range(2, 16));
        end
        expect_flags(1'b1, 1'b1, "requests to other windows");
        irq_watch = 1'b0;

        // Each W1C bit alone
        phase_name = "STATUS bits alone";
        raise_flags();
        bus_write(`ISL_TB_STATUS, 32'h0);
        expect_flags(1'b1, 1'b1, "STATUS write of 0");
        bus_write(`ISL_TB_STATUS, ~32'h6);
        expect_flags(1'b1, 1'b1, "STATUS write of every other bit");
        bus_write(`ISL_TB_STATUS, 32'h2);
        expect_flags(1'b0, 1'b1, "STATUS write of REFUSED alone");
        wait_cycles(10);
        expect_flags(1'b0, 1'b1, "STATUS held after a write of REFUSED");
        raise_refused();
        expect_flags(1'b1, 1'b1, "REFUSED raised again");
        bus_write(`ISL_TB_STATUS, 32'h4);
        expect_flags(1'b1, 1'b0, "STATUS write of PPS_IN alone");
        wait_cycles(10);
        expect_flags(1'b1, 1'b0, "STATUS held after a write of PPS_IN");
        raise_pps_in();
        expect_flags(1'b1, 1'b1, "PPS_IN raised again");
        bus_write(`ISL_TB_STATUS, 32'h6);
        expect_flags(1'b0, 1'b0, "STATUS write of both");

        // A capture while the bus still holds the write that cleared PPS_IN
        phase_name = "STATUS capture on a held write";
        bus_write(`ISL_TB_STATUS, 32'h6);
        raise_pps_in();
        irq_expect = 1'b1;
        irq_watch = 1'b1;
        wait_cycles(20);
        expect_flags(1'b0, 1'b1, "capture with a STATUS write held");
        irq_watch = 1'b0;

        bus_write(`ISL_TB_STATUS, 32'h6);
        bus_write(`ISL_TB_CTRL, 32'h0);
        bus_write(`ISL_TB_PPS_WIDTH, 32'd100000000);
        bus_write(`ISL_TB_PPS_OFFSET, 32'h0);
        expect_flags(1'b0, 1'b0, "flags cleared at the end");
        $display("INFO STATUS clear test: %0d checks", checks - first_check);
    endtask
