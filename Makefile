# =============================================================================
# Makefile : build, lint, test and implementation targets
# =============================================================================

SHELL     := /bin/bash
BUILD     ?= build
TOP       := isl_tsn_analyzer
RTL_F     := rtl/$(TOP).f
MODELS_F  := dv/models/models.f
SEEDS     ?= 1
MUTANT_JOBS ?= $(shell nproc)
EQUIV_JOBS  ?= 2
JOBS      ?= $(shell nproc)
SEED_LIST ?=

include tools/tools.mk

-include dv/top/top.mk
-include dv/integ/integ.mk
-include dv/top_trig/trig.mk
-include dv/top_anl/anl.mk
include dv/formal/formal.mk
-include dv/cover/cover.mk
-include dv/gate/gate.mk

UNIT_TESTS := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))

.PHONY: all ci lint lint-verilator lint-slang lint-format format test test-units elab synth synth-unit pnr pnr-unit mutants mutants-all mutants-equiv clean

all: lint test elab

TEST_TARGETS = $(addprefix test-unit-,$(UNIT_TESTS)) $(INTEG_TESTS) $(TOP_TESTS) $(TRIG_TESTS) $(ANL_TESTS)

# -----------------------------------------------------------------------------
# Checks of every landing
# -----------------------------------------------------------------------------
# The longest checks start first, the tests among them by their simulated
# time (200 us or more). Every check, and every job that coverage,
# formal and the mutants start of their own, takes its slot from one job
# server of CI_JOBS slots (dv/scripts/run_checks.sh), so cores freed by the
# short checks go to the coverage runs and proofs that are still waiting.
# test-top-verilator runs on the coverage build of tb_top and comes last, so
# that it does not hold a slot while that build runs.
CI_JOBS        ?= $(JOBS)
CI_LONG        := coverage formal mutants mutants-equiv test-integ-smoke test-anl-sid lint \
                  test-top-random test-top-modes test-anl-roles test-anl-roles-early \
                  test-top-gate-change test-anl-reset-core test-trig-edge-increment \
                  test-top-gate-late-base test-top-dropend test-trig-stop test-top-gate-step \
                  test-top-gate test-top-gate-late-accept test-anl-corr
CI_TOP_LEVEL    = $(filter-out test-top-verilator,$(TOP_TESTS)) $(TRIG_TESTS) $(ANL_TESTS) $(INTEG_TESTS)
CI_CHECKS       = $(CI_LONG) $(filter-out $(CI_LONG),$(CI_TOP_LEVEL) \
                  $(addprefix test-unit-,$(UNIT_TESTS)) elab) test-top-verilator

# The register headers are written before the checks start, because
# every top-level check needs them and parallel makes would each write them.
ci: $(TOP_REGS) $(TRIG_REGS) $(ANL_REGS)
	@dv/scripts/run_checks.sh $(CI_JOBS) $(CI_CHECKS)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall --timing -Irtl/include rtl/lint/waivers.vlt \
	    -f $(RTL_F) -f $(MODELS_F) --top-module $(TOP)

# Every RTL file must stay as the formatter writes it under the one settings file
RTL_SOURCES = $(shell grep -v '^+' $(RTL_F))
FORMAT_FLAGS = --flagfile=rtl/lint/verible_format.flags

lint-format:
	@for f in $(RTL_SOURCES); do \
	    verible-verilog-format $(FORMAT_FLAGS) --verify $$f >/dev/null 2>&1 || \
	    { echo "not formatted: $$f (make format)"; exit 1; }; \
	done

format:
	@for f in $(RTL_SOURCES); do verible-verilog-format $(FORMAT_FLAGS) --inplace $$f || exit 1; done

lint-slang:
	slang --top $(TOP) -Irtl/include -f $(RTL_F) -f $(MODELS_F) \
	    -Wextra -Wconversion --error-limit 50

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	@dv/scripts/run_checks.sh $(JOBS) $(TEST_TARGETS)

test-units: $(addprefix test-unit-,$(UNIT_TESTS))

# One testbench folder on each of its seeds (arguments: folder, build folder).
# SEED_LIST replaces the folder's seeds, as a mutant row may ask.
define run_seeded
	@seeds="$(or $(SEED_LIST),$$(cat $(1)/seeds 2>/dev/null || echo $(SEEDS)))"; \
	init="$$(cat $(1)/random_init 2>/dev/null)"; \
	for s in $$seeds; do \
	    flags=""; [ -z "$$init" ] || flags="$(call SIM_RANDOM_INIT,$$s,$$init)"; \
	    $(SIM_RUN) $(2) $$s $(1)/files.f tb $(wildcard $(1)/*.c) -- $$flags || exit 1; \
	done
endef

test-unit-%:
	$(call run_seeded,dv/unit/$*,$(BUILD)/unit/$*)

# -----------------------------------------------------------------------------
# Mutants (deliberate test bugs, applied to copies of the tree)
# -----------------------------------------------------------------------------
mutants:
	python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS)

mutants-all:
	python3 dv/mutants/mutants.py run --all --jobs $(MUTANT_JOBS)

# Rows proved equal to the original by the equivalence checker (equiv.csv)
mutants-equiv:
	python3 dv/mutants/mutants.py equiv --jobs $(EQUIV_JOBS)

# -----------------------------------------------------------------------------
# Elaboration check, synthesis and layout
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CHECK)

synth:
	$(SYNTH_RUN)

# One unit alone, under the unit branch of the SDC
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	$(call SYNTH_UNIT_RUN,$(UNIT))

# -----------------------------------------------------------------------------
# Layout, one unit at a time
# -----------------------------------------------------------------------------
# Units in order of size. The whole design is too large to lay out at once.
PNR_UNITS ?= isl_port_time isl_rx_port isl_regs isl_stream_id isl_event_merger \
             isl_time_base isl_dma isl_stats isl_event_lane isl_capture_packer \
             isl_lat_corr isl_frer isl_port_pipe isl_trigger_seq
PNR_CORES ?= 3

# Flow variables for a second attempt at a unit, such as CORE_UTILIZATION=30
PNR_SETTINGS ?=
PNR_DIR     = $(BUILD)/pnr/$(UNIT)
PNR_RESULTS = $(CURDIR)/$(PNR_DIR)/flow/results/asap7/$(UNIT)/base

# Runs every unit and fails at the end if any of them did not close
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	[ -z "$$failed" ] || { echo "layout not closed:$$failed"; exit 1; }

# The flow starts from the project's own netlist. Its synthesis results are
# given to make as old files (-o), so that no stage before floorplan is redone.
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit needs UNIT=<module>"; exit 1; }
	@test -n "$(PNR_ROUTER)" || { echo "the router is not installed"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the stock flow"; exit 1; }
	$(PNR_SYNTH) $(PNR_DIR)/synth $(UNIT) $(RTL_F) syn/$(TOP).sdc $(PNR_CORES)
	rm -rf $(PNR_DIR)/flow && mkdir -p $(PNR_RESULTS)
	cp -p $(PNR_DIR)/synth/$(UNIT).v $(PNR_RESULTS)/1_2_yosys.v
	cp -p syn/$(TOP).sdc $(PNR_RESULTS)/1_2_yosys.sdc
	MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
	    WORK_HOME=$(CURDIR)/$(PNR_DIR)/flow PROJECT_DIR=$(CURDIR) UNIT=$(UNIT) \
	    UNIT_NETLIST=$(CURDIR)/$(PNR_DIR)/synth/$(UNIT).v NUM_CORES=$(PNR_CORES) \
	    OPENROAD_EXE=$(PNR_ROUTER) $(PNR_SETTINGS) \
	    -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	    > $(PNR_DIR)/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	$(PNR_EQUIV) $(PNR_DIR)/synth/eq $(UNIT) $(PNR_RESULTS)/6_final.v
	python3 pnr/check_reports.py $(PNR_DIR)/flow $(UNIT) > $(PNR_DIR)/summary.txt; \
	    rc=$$?; cat $(PNR_DIR)/summary.txt; exit $$rc

clean:
	rm -rf $(BUILD)
