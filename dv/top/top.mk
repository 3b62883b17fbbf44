# =============================================================================
# top.mk : top-level test targets
# =============================================================================

TOP_FILES  := dv/top/files.f
TOP_MODEL  := dv/model/isl_model.c dv/model/isl_anl_model.c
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
             test-top-pcapng test-top-closetable test-top-gate test-top-gate-change \
             test-top-gate-step test-top-gate-late-base test-top-gate-late-accept test-top-verilator test-model \
             test-top-fragwrap test-top-modes test-top-dropend test-top-dropmix test-top-dropwire \
             test-top-dropstall test-top-axierr-markers test-top-hidden-start \
             test-top-reset-open \
             test-top-preempt-errors test-top-adopt-pending \
             test-top-adopt-restart test-top-step-zero test-top-port-ctrl-bits \
             test-top-line-idle test-top-adopt-split test-top-longmix test-top-longmix-ideal \
             test-top-cut-reset test-top-cut-apply test-top-stop-idle test-top-tb-status

.PHONY: $(TOP_TESTS) test-top

# Hand-computed cases of the frame analysis model, without a simulator
test-model:
	mkdir -p $(BUILD)/model && gcc -O2 -Wall -Wextra -Werror -Idv/model dv/model/isl_anl_test.c \
	    dv/model/isl_anl_model.c -lm -o $(BUILD)/model/isl_anl_test
	$(BUILD)/model/isl_anl_test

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

test-top-closetable:
	$(call top_run,closetable,24,)

test-top-preempt-errors:
	$(call top_run,preempt_errors,25,)

test-top-axierr:
	$(call top_run,axierr,10,)

test-top-reset-port:
	$(call top_run,reset_port,11,)

test-top-reset-core:
	$(call top_run,reset_core,12,)

test-top-fragwrap:
	$(call top_run,fragwrap,25,)

test-top-modes:
	$(call top_run,modes,26,+max_cycles=1500000)

test-top-dropend:
	$(call top_run,dropend,27,+max_cycles=1000000)

test-top-dropmix:
	$(call top_run,dropmix,28,)

test-top-dropwire:
	$(call top_run,dropwire,30,)

test-top-dropstall:
	$(call top_run,dropstall,31,)

test-top-axierr-markers:
	$(call top_run,axierr_markers,32,)

test-top-hidden-start:
	$(call top_run,hidden_start,33,)

test-top-reset-open:
	$(call top_run,reset_open,29,)

test-top-adopt-pending:
	$(call top_run,adopt_pending,34,)

test-top-adopt-restart:
	$(call top_run,adopt_restart,35,+max_cycles=700000)

test-top-step-zero:
	$(call top_run,step_zero,36,)

test-top-port-ctrl-bits:
	$(call top_run,port_ctrl_bits,37,)

test-top-line-idle:
	$(call top_run,line_idle,38,)

test-top-adopt-split:
	$(call top_run,adopt_split,39,)

# Four ports at line rate, one express frame of 2,000 to 9,216 octets among
# twenty short ones, against a host that takes 80% of beats and answers
# every burst after 2 us
test-top-longmix:
	$(call top_run,longmix,36,)

# The same against a host that takes every beat and answers after one cycle
test-top-longmix-ideal:
	$(call top_run,longmix,38,+ideal_slave)

# Core reset while port 2's receive clock is stopped between mPackets
test-top-cut-reset:
	$(call top_run,cut_reset,37,)

# Port 2's receive clock stops 2 to 10 core cycles after the first apply
# after reset, one round for each offset, and the core is reset during the cut
test-top-cut-apply:
	$(call top_run,cut_apply,40,+max_cycles=2000000)

# RUN cleared with one open buffer, STATUS read and CLEAR written at fixed
# cycles after it
test-top-stop-idle:
	$(call top_run,stop_idle,40,)

# REFUSED and PPS_IN of the time base STATUS set each round, left alone by
# register traffic in every window and cleared only by their own W1C bits
test-top-tb-status:
	$(call top_run,tb_status,49,)

test-top-random:
	for s in 21 22 23; do $(call top_run,random,$$s,$(call SIM_RANDOM_INIT,$$s,isl_tsn_analyzer)) || exit 1; done

test-top-gate:
	$(call top_run,gate,25,)

test-top-gate-change:
	$(call top_run,gate_change,26,)

test-top-gate-step:
	$(call top_run,gate_step,27,)

test-top-gate-late-base:
	$(call top_run,gate_late_base,25,+gate_list=dv/tests/cases/gate_late_base.txt)

test-top-gate-late-accept:
	$(call top_run,gate_late_accept,28,)

test-top-pcapng:
	$(call top_run,pcap,14,)
	python3 dv/scripts/ring2pcapng.py $(BUILD)/top/pcap/ring_seed14.txt \
	    $(BUILD)/top/pcap/ring.pcapng --check

# The same testbench under Verilator, for coverage runs and as a check that it
# stays portable.
# Verilator inlines every task and function at each call site by default. The
# nested stimulus and host helpers then grow to a tree of about 300 MB and the
# build to some 40 minutes, so functions are kept as calls. The IMPURE warning
# that this raises for functions using module variables is not a fault here.
# The commit of every flop lands in one C++ function that the compiler takes
# ten minutes over, so functions are split. The .v files are read as
# Verilog-2005, whose identifiers may be SystemVerilog keywords.
VL_TOP_DIR   := $(BUILD)/top/verilator
VL_JOBS      ?= 2
VL_TOP_FLAGS := --binary --timing +1364-2005ext+v -fno-inline-funcs -Wno-IMPURE \
                --output-split-cfuncs 1000 -Wno-fatal -Wno-lint -Wno-style \
                -Irtl/include -Idv/top -I$(BUILD)/top/sw -CFLAGS -I$(abspath dv/model) \
                -LDFLAGS -lz --top-module tb_top -o tb_top -j $(VL_JOBS)

# Tests run by test-top-verilator (name:seed). They run on the coverage build
# of tb_top (cover.mk), with assertions on, so that the testbench is compiled
# under Verilator once in make ci.
VL_TOP_RUNS  := smoke:1 bufends:8 timer:9 closetable:24 config:19

verilate-top: $(TOP_REGS)
	mkdir -p $(VL_TOP_DIR) && verilator $(VL_TOP_FLAGS) $(VL_EXTRA) -f $(TOP_FILES) $(TOP_MODEL) \
	    -Mdir $(VL_TOP_DIR) > $(VL_TOP_DIR)/build.log 2>&1 \
	    || { tail -n 30 $(VL_TOP_DIR)/build.log; exit 1; }
	grep -E "^- Verilator: Walltime" $(VL_TOP_DIR)/build.log

# name, seed, output folder, binary
vl_top_run = mkdir -p $(3)/$(1) && $(4) +test=$(1) +verilator+seed+$(2) \
             +verilator+coverage+file+$(3)/$(1)/coverage_seed$(2).dat \
             +ring_dump=$(3)/$(1)/ring_seed$(2).txt > $(3)/$(1)/run_seed$(2).log 2>&1; \
             grep -q "TEST PASSED" $(3)/$(1)/run_seed$(2).log \
             || { tail -n 30 $(3)/$(1)/run_seed$(2).log; echo "FAIL: $(1) seed $(2) under Verilator"; exit 1; }; \
             grep -E "^MEASURE" $(3)/$(1)/run_seed$(2).log; echo "PASS: $(1) seed $(2) under Verilator"

test-top-verilator:
	@for run in $(VL_TOP_RUNS); do \
	    name=$${run%%:*}; seed=$${run##*:}; \
	    $(call vl_top_run,$$name,$$seed,$(VL_TOP_DIR),$(COV_DIR)/top/Vtb) || exit 1; \
	done
	python3 dv/scripts/ring2pcapng.py $(VL_TOP_DIR)/timer/ring_seed9.txt \
	    $(VL_TOP_DIR)/timer/ring.pcapng --check

verilate-top-selftest: $(TOP_REGS)
	mkdir -p $(VL_TOP_DIR)-env && verilator $(VL_TOP_FLAGS) +define+TB_NO_DUT -f dv/top/files_env.f \
	    $(TOP_MODEL) -Mdir $(VL_TOP_DIR)-env > $(VL_TOP_DIR)-env/build.log 2>&1 \
	    || { tail -n 30 $(VL_TOP_DIR)-env/build.log; exit 1; }
	@$(call vl_top_run,selftest,1,$(VL_TOP_DIR)-env,$(VL_TOP_DIR)-env/tb_top)

.PHONY: verilate-top verilate-top-selftest test-top-verilator
