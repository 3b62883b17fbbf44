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
JOBS      ?= $(shell nproc)

include tools/tools.mk

-include dv/top/top.mk
-include dv/integ/integ.mk
-include dv/top_trig/trig.mk
-include dv/top_anl/anl.mk
include dv/formal/formal.mk
-include dv/cover/cover.mk

UNIT_TESTS := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))

.PHONY: all ci lint lint-verilator lint-slang lint-format format test test-units elab synth synth-unit pnr mutants mutants-all mutants-equiv clean

all: lint test elab

TEST_TARGETS = $(addprefix test-unit-,$(UNIT_TESTS)) $(INTEG_TESTS) $(TOP_TESTS) $(TRIG_TESTS) $(ANL_TESTS)

# The checks that every landing runs
ci:
	@dv/scripts/run_checks.sh $(JOBS) lint elab $(TEST_TARGETS) mutants mutants-equiv formal coverage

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

# One testbench folder on each of its seeds (arguments: folder, build folder)
define run_seeded
	@seeds="$$(cat $(1)/seeds 2>/dev/null || echo $(SEEDS))"; \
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
	python3 dv/mutants/mutants.py equiv --jobs 1

# -----------------------------------------------------------------------------
# Elaboration check, synthesis and layout
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CHECK)

synth:
	$(SYNTH_RUN)

# One unit alone, with half of the period on each side of its ports
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	$(call SYNTH_UNIT_RUN,$(UNIT))

pnr:
	$(PNR_RUN)

clean:
	rm -rf $(BUILD)
