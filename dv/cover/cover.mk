# =============================================================================
# cover.mk : line, branch and cover point coverage under Verilator
# =============================================================================

COV_DIR       := $(BUILD)/cov
COV_JOBS      ?= 4
COV_VL_JOBS   ?= 2
COV_THRESHOLD := 90

# Under a job server (make ci, or make -j) the runs and the compilers of the
# builds take their slots from it. Alone, COV_JOBS runs and COV_VL_JOBS
# compilers of each build run at a time.
cov_server       = $(findstring jobserver-auth,$(MAKEFLAGS))
COV_RUN_PARALLEL = $(if $(cov_server),,-j $(COV_JOBS))
COV_VL_PARALLEL  = --verilate-jobs $(COV_VL_JOBS) $(if $(cov_server),,-j $(COV_VL_JOBS) -MAKEFLAGS "-j $(COV_VL_JOBS)")

# Options shared by every coverage build. Functions stay calls and the
# generated code is split, as for the top-level Verilator run (top.mk).
COV_VL_FLAGS  := --binary --timing --assert --coverage-line --coverage-user +1364-2005ext+v \
                 -fno-inline-funcs -Wno-IMPURE --output-split-cfuncs 1000 -Wno-fatal -Wno-lint \
                 -Wno-style --timescale 1ns/1ps -Irtl/include

# Verilator 5.052 miscompiles two units at its default optimization, and both
# pass at -O0 and in the simulator. The event lane then releases trigger-input
# events with their TIN field cleared, which its expand pass causes, and the
# event merger releases descriptors of time, address and length 0, which
# module inlining causes. Those two passes are turned off for those builds.
COV_VL_UNIT_FLAGS_event_lane   := -fno-expand
COV_VL_UNIT_FLAGS_event_merger := -fno-inline

# Cover points and exclusions, read after the testbench's own files
COV_VL_FILES  := -f dv/cover/cover.f dv/cover/exclusions.vlt

# The generated code is compiled at -O1 in place of Verilator's -Os. The build
# of tb_top then took 9 minutes of processor time in place of 11, and its runs
# were no slower. At -O0 the build took 6 minutes but a run took 4.6 times as
# long.
COV_VL_OPT    ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

# Verilator's run-time objects are compiled once and copied into later builds.
# Options given to its make replace the job count, so COV_VL_PARALLEL gives
# it again where no job server runs.
COV_VERILATOR = OBJCACHE_DIR=$(abspath $(COV_DIR))/objcache verilator $(COV_VL_PARALLEL) \
                -MAKEFLAGS OBJCACHE=$(abspath dv/scripts/objcache.sh) $(COV_VL_OPT)

# -----------------------------------------------------------------------------
# Testbenches
# -----------------------------------------------------------------------------
# Top-level testbenches: file list, C sources and include folders of each
COV_TOP_BENCHES := top trig anl

COV_FILES_top := $(TOP_FILES)
COV_C_top     := $(TOP_MODEL)
COV_OPTS_top  := -Idv/top -I$(BUILD)/top/sw

COV_FILES_trig := $(TRIG_FILES)
COV_C_trig     := $(TRIG_MODEL)
COV_OPTS_trig  := -Idv/top -Idv/top_trig -I$(BUILD)/top_trig/sw

COV_FILES_anl := $(ANL_FILES)
COV_C_anl     := $(ANL_MODEL)
COV_OPTS_anl  := -Idv/top -Idv/top_anl -I$(BUILD)/top_anl/sw

# Unit testbenches that reach logic the top level does not. The trigger input
# unit is left out because the top-level tests reach every point it reaches.
COV_UNITS ?= async_fifo bus_sync ram time_base regs dma stream_id gate_mirror preempt_tracker \
             stats lat_corr trigger_seq record_builder hdr_parser event_lane event_merger event_builder \
             capture_packer frer_verdict

# -----------------------------------------------------------------------------
# Runs (testbench:test:seed)
# -----------------------------------------------------------------------------
# The tests and seeds are those of the simulator's targets. Left out are the
# self-tests without the design, the timing tests (100 us of settling each),
# the LATCOMP limit tests and test-anl-sid (4 M cycles).
# The longest runs are listed first, so that they start first.
COV_RUNS_top  := modes:26 dropend:27 smoke:1 throughput:2 silent:5 tie:6 step:7 bufends:8 timer:9 \
                 axierr:10 reset_port:11 reset_core:12 abstime:13 pcap:14 bigrec:15 lines:16 \
                 stall:17 clockloss:18 config:19 closetable:24 preempt_errors:25 random:21 \
                 fragwrap:25 dropmix:28 dropwire:30 reset_open:29 gate:25 gate_change:26 gate_step:27 \
                 gate_late_accept:28 dropstall:31 axierr_markers:32 hidden_start:33
COV_RUNS_trig := ontime:31 latency:32 midframe:33 window:34 tin:35 late:36 step:37 stop:38 stop_axierr:39 \
                 reset_core:42 step_fire:44 edge_increment:45
COV_RUNS_anl  := frer:51 frer_trig:52 stats:53 corr:54 sid_full:56 reset_core:57 step_all:58 roles:63

COV_ARGS_top_throughput := +traffic_ns=60000 +mixed_ns=20000
COV_ARGS_top_modes      := +max_cycles=1500000
COV_ARGS_top_dropend    := +max_cycles=1000000

COV_RUN_TARGETS := $(foreach b,$(COV_TOP_BENCHES),$(foreach r,$(COV_RUNS_$(b)),cov-run-$(b)-$(subst :,-,$(r)))) \
                   $(foreach u,$(COV_UNITS),$(foreach s,$(shell cat dv/unit/$(u)/seeds 2>/dev/null || echo 1), \
                   cov-run-unit-$(u)-$(s)))

# Runs of 200 us of simulated time or more, from all three testbenches, start
# ahead of the others, so that none of them is left running alone at the end.
COV_LONG_RUNS   := cov-run-top-modes-26 cov-run-anl-roles-63 cov-run-top-gate_change-26 \
                   cov-run-anl-reset_core-57 cov-run-trig-edge_increment-45 cov-run-top-dropend-27 \
                   cov-run-trig-stop-38 cov-run-top-gate_step-27 cov-run-top-gate-25 \
                   cov-run-top-gate_late_accept-28 cov-run-anl-corr-54 cov-run-top-random-21
COV_RUN_ORDER   := $(filter $(COV_RUN_TARGETS),$(COV_LONG_RUNS)) $(filter-out $(COV_LONG_RUNS),$(COV_RUN_TARGETS))

.PHONY: coverage cov-runs $(addprefix cov-build-,$(COV_TOP_BENCHES))

# Every run is tried and the data of the passing ones is judged, so the
# figures are reported even when a build or run fails. The target then fails.
# A run or cover point listed in the known issues (coverage:ITEM,ITEM) is
# reported as known, and the last line then says whether every failure was
# listed, which dv/scripts/run_checks.sh reads. The register headers come
# first, so that the three top-level builds can start at once.
COV_KNOWN_LINE := coverage: every failure is a listed known issue

coverage: $(TOP_REGS) $(TRIG_REGS) $(ANL_REGS)
	@rm -rf $(COV_DIR)/data && mkdir -p $(COV_DIR)/data
	@$(MAKE) --no-print-directory -k $(COV_RUN_PARALLEL) cov-runs; runs=$$?; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat || exit 1; \
	python3 dv/cover/cover_report.py $(COV_DIR)/merged.dat --points dv/cover/points.txt \
	    --report $(COV_DIR)/report.txt --threshold $(COV_THRESHOLD) --known dv/known_issues.txt \
	    --data $(COV_DIR)/data --runs "$(COV_RUN_TARGETS)" $$([ $$runs -eq 0 ] || echo --runs-failed); \
	report=$$?; \
	[ $$report -ne 3 ] || echo "$(COV_KNOWN_LINE)"; \
	[ $$report -eq 0 ]

# The three top-level builds are the longest, so they are started ahead of
# the unit builds.
cov-runs: $(addprefix $(COV_DIR)/,$(addsuffix /Vtb,$(COV_TOP_BENCHES))) $(COV_RUN_ORDER)

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
COV_SOURCES := $(wildcard rtl/*.v rtl/lib/*.v rtl/include/*.vh dv/cover/*.sv dv/cover/*.vlt \
                 dv/checkers/*.sv dv/models/*.v)

$(COV_DIR)/top/Vtb: $(COV_SOURCES) $(wildcard dv/top/* dv/model/*) $(TOP_REGS)
$(COV_DIR)/trig/Vtb: $(COV_SOURCES) $(filter-out dv/top/tb_top.sv,$(wildcard dv/top/*)) \
                     $(wildcard dv/top_trig/* dv/model/*) $(TRIG_REGS)
$(COV_DIR)/anl/Vtb: $(COV_SOURCES) $(filter-out dv/top/tb_top.sv,$(wildcard dv/top/*)) \
                    $(wildcard dv/top_anl/* dv/model/*) $(ANL_REGS)

# The C models are compiled as C, as the simulator does, and linked as objects
# (arguments: C files, object folder)
cov_models = mkdir -p $(2) && for file in $(1); do \
                 gcc -O2 -Idv/model -c $$file -o $(2)/$$(basename $$file .c).o || exit 1; done
cov_objects = $(addprefix $(abspath $(2))/,$(notdir $(patsubst %.c,%.o,$(1))))

# test-top-verilator runs its tests on the build of tb_top, so make ci
# compiles each testbench under Verilator once. Both checks may ask for it at
# the same time, and the second then waits for the first one's build.
$(addprefix $(COV_DIR)/,$(addsuffix /Vtb,$(COV_TOP_BENCHES))): $(COV_DIR)/%/Vtb:
	@dv/scripts/build_once.sh $@ $(MAKE) --no-print-directory cov-build-$*

test-top-verilator: $(COV_DIR)/top/Vtb

$(addprefix cov-build-,$(COV_TOP_BENCHES)): cov-build-%:
	@mkdir -p $(COV_DIR)/$*
	@$(call cov_models,$(COV_C_$*),$(COV_DIR)/$*/models)
	$(COV_VERILATOR) $(COV_VL_FLAGS) $(COV_OPTS_$*) -f $(COV_FILES_$*) $(COV_VL_FILES) \
	    $(call cov_objects,$(COV_C_$*),$(COV_DIR)/$*/models) -LDFLAGS -lz --top-module tb_$* -o Vtb \
	    -Mdir $(COV_DIR)/$* > $(COV_DIR)/$*/build.log 2>&1 \
	    || { tail -n 30 $(COV_DIR)/$*/build.log; echo "FAIL: coverage build of tb_$*"; exit 1; }

$(foreach u,$(COV_UNITS),$(eval $(COV_DIR)/unit/$(u)/Vtb: $(wildcard dv/unit/$(u)/*)))

$(COV_DIR)/unit/%/Vtb: $(COV_SOURCES)
	@mkdir -p $(@D)
	@$(call cov_models,$(wildcard dv/unit/$*/*.c),$(@D)/models)
	$(COV_VERILATOR) $(COV_VL_FLAGS) $(COV_VL_UNIT_FLAGS_$*) -Idv/unit/$* -f dv/unit/$*/files.f $(COV_VL_FILES) \
	    $(call cov_objects,$(wildcard dv/unit/$*/*.c),$(@D)/models) --top-module tb -o Vtb -Mdir $(@D) \
	    > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; echo "FAIL: coverage build of unit $*"; exit 1; }

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A run passes when the testbench exits 0, prints TEST PASSED and leaves its
# coverage data. Only the data of a passing run is kept (arguments: binary,
# log, data file, seed, plusargs).
cov_run = rm -f $(3) $(3).run; $(1) +verilator+seed+$(4) +verilator+coverage+file+$(3).run $(5) > $(2) 2>&1; \
          rc=$$?; if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $(2) || [ ! -s $(3).run ]; then \
              rm -f $(3).run; tail -n 20 $(2); echo "FAIL: $(2) (exit $$rc)"; exit 1; fi; mv $(3).run $(3)

# One top-level run (arguments: bench, test, seed)
define cov_top_rule
cov-run-$(1)-$(2)-$(3): $(COV_DIR)/$(1)/Vtb
	@mkdir -p $(COV_DIR)/$(1)/$(2)
	@$$(call cov_run,$(COV_DIR)/$(1)/Vtb,$(COV_DIR)/$(1)/$(2)/run_seed$(3).log,$(COV_DIR)/data/$(1)_$(2)_$(3).dat,$(3),+test=$(2) +ring_dump=$(COV_DIR)/$(1)/$(2)/ring_seed$(3).txt $(COV_ARGS_$(1)_$(2)))
	@echo "PASS: tb_$(1) $(2) seed $(3) under coverage"
endef

# One unit run (arguments: unit, seed)
define cov_unit_rule
cov-run-unit-$(1)-$(2): $(COV_DIR)/unit/$(1)/Vtb
	@$$(call cov_run,$(COV_DIR)/unit/$(1)/Vtb,$(COV_DIR)/unit/$(1)/run_seed$(2).log,$(COV_DIR)/data/unit_$(1)_$(2).dat,$(2),)
	@echo "PASS: unit $(1) seed $(2) under coverage"
endef

$(foreach b,$(COV_TOP_BENCHES),$(foreach r,$(COV_RUNS_$(b)), \
    $(eval $(call cov_top_rule,$(b),$(firstword $(subst :, ,$(r))),$(lastword $(subst :, ,$(r)))))))
$(foreach u,$(COV_UNITS),$(foreach s,$(shell cat dv/unit/$(u)/seeds 2>/dev/null || echo 1), \
    $(eval $(call cov_unit_rule,$(u),$(s)))))

.PHONY: $(COV_RUN_TARGETS)
