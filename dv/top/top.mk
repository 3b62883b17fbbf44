# =============================================================================
# top.mk : top-level test targets
# =============================================================================

TOP_FILES  := dv/top/files.f
TOP_MODEL  := dv/model/isl_model.c
TOP_REGS   := $(BUILD)/top/sw/isl_tsn_regs.svh

# The model calls zlib, which the simulator loads as a DPI library
TOP_ZLIB   := $(call SIM_DPI_LIB,$(basename $(firstword $(wildcard /usr/lib/*/libz.so /usr/lib/libz.so /usr/lib64/libz.so))))


$(TOP_REGS): sw/isl_tsn_regs.h dv/scripts/regs2svh.py
	mkdir -p $(dir $@) && python3 dv/scripts/regs2svh.py $< $@

# name, seed, plusargs, file list
top_run = mkdir -p $(BUILD)/top/$(1) && $(SIM_RUN) $(BUILD)/top/$(1) $(2) $(or $(4),$(TOP_FILES)) tb_top \
          $(TOP_MODEL) -- $(TOP_ZLIB) +incdir+$(BUILD)/top/sw +test=$(1) +ring_dump=$(BUILD)/top/$(1)/ring_seed$(2).txt $(3)

TOP_TESTS := test-top-selftest test-top-smoke test-top-abstime test-top-throughput \
             test-top-timing test-top-timing-sweep test-top-silent test-top-tie \
             test-top-step test-top-bufends test-top-timer test-top-axierr \
             test-top-reset-port test-top-reset-core test-top-bigrec test-top-lines \
             test-top-stall test-top-clockloss test-top-config test-top-random \
             test-top-pcapng

.PHONY: $(TOP_TESTS) test-top

test-top: $(TOP_TESTS)

$(TOP_TESTS): $(TOP_REGS)

test-top-selftest:
	$(call top_run,selftest,1,+define+TB_NO_DUT,dv/top/files_env.f)

test-top-smoke:
	$(call top_run,smoke,1,)

test-top-config:
	$(call top_run,config,19,)

test-top-clockloss:
	$(call top_run,clockloss,18,)

test-top-stall:
	$(call top_run,stall,17,)

test-top-lines:
	$(call top_run,lines,16,)

test-top-bigrec:
	$(call top_run,bigrec,15,)

test-top-abstime:
	$(call top_run,abstime,13,)

test-top-throughput:
	$(call top_run,throughput,2,+traffic_ns=60000 +mixed_ns=20000)

test-top-timing:
	$(call top_run,timing,3,+ppm=100:-100:50:25)

test-top-timing-sweep:
	$(call top_run,timing_sweep,4,+ppm=10:0:-10:-25)

test-top-silent:
	$(call top_run,silent,5,)

test-top-tie:
	$(call top_run,tie,6,)

test-top-step:
	$(call top_run,step,7,)

test-top-bufends:
	$(call top_run,bufends,8,)

test-top-timer:
	$(call top_run,timer,9,)

test-top-axierr:
	$(call top_run,axierr,10,)

test-top-reset-port:
	$(call top_run,reset_port,11,)

test-top-reset-core:
	$(call top_run,reset_core,12,)

test-top-random:
	for s in 21 22 23; do $(call top_run,random,$$s,$(call SIM_RANDOM_INIT,$$s,isl_tsn_analyzer)) || exit 1; done

test-top-pcapng:
	$(call top_run,pcap,14,)
	python3 dv/scripts/ring2pcapng.py $(BUILD)/top/pcap/ring_seed14.txt \
	    $(BUILD)/top/pcap/ring.pcapng --check

# The same testbench under Verilator, for coverage runs and as a check that it
# stays portable
VL_TOP_DIR := $(BUILD)/top/verilator

verilate-top: $(TOP_REGS)
	mkdir -p $(VL_TOP_DIR) && verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style \
	    -Irtl/include -Idv/top -I$(BUILD)/top/sw -f $(TOP_FILES) $(TOP_MODEL) -LDFLAGS -lz \
	    --top-module tb_top -Mdir $(VL_TOP_DIR) -o tb_top -j 8 > $(VL_TOP_DIR)/build.log 2>&1 \
	    || { tail -n 30 $(VL_TOP_DIR)/build.log; exit 1; }

verilate-top-selftest: $(TOP_REGS)
	mkdir -p $(VL_TOP_DIR)-env && verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style \
	    +define+TB_NO_DUT -Irtl/include -Idv/top -I$(BUILD)/top/sw -f dv/top/files_env.f \
	    $(TOP_MODEL) -LDFLAGS -lz --top-module tb_top -Mdir $(VL_TOP_DIR)-env -o tb_top -j 8 \
	    > $(VL_TOP_DIR)-env/build.log 2>&1 || { tail -n 30 $(VL_TOP_DIR)-env/build.log; exit 1; }
	$(VL_TOP_DIR)-env/tb_top +test=selftest > $(VL_TOP_DIR)-env/run.log 2>&1; \
	    grep -q "TEST PASSED" $(VL_TOP_DIR)-env/run.log || { tail -n 20 $(VL_TOP_DIR)-env/run.log; exit 1; }
	grep -E "^MEASURE" $(VL_TOP_DIR)-env/run.log; echo "PASS: tb_top selftest under Verilator"

.PHONY: verilate-top verilate-top-selftest
