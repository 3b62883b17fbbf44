# =============================================================================
# Makefile : build, lint, test and implementation targets
# =============================================================================

SHELL     := /bin/bash
BUILD     ?= build
TOP       := isl_tsn_analyzer
RTL_F     := rtl/$(TOP).f
MODELS_F  := dv/models/models.f
SEEDS     ?= 1

include tools/tools.mk

-include dv/top/top.mk

UNIT_TESTS := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))

.PHONY: all lint lint-verilator lint-slang test test-units elab synth pnr mutants clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --timing -Irtl/include rtl/lint/waivers.vlt \
	    -f $(RTL_F) -f $(MODELS_F) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -Irtl/include -f $(RTL_F) -f $(MODELS_F) \
	    -Wextra -Wconversion --error-limit 50

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: test-units $(TOP_TESTS)

test-units: $(addprefix test-unit-,$(UNIT_TESTS))

test-unit-%:
	@seeds="$$(cat dv/unit/$*/seeds 2>/dev/null || echo $(SEEDS))"; \
	flags="$$(cat dv/unit/$*/sim_flags 2>/dev/null)"; \
	for s in $$seeds; do \
	    $(SIM_RUN) $(BUILD)/unit/$* $$s dv/unit/$*/files.f tb \
	        $(wildcard dv/unit/$*/*.c) -- $$flags || exit 1; \
	done

# -----------------------------------------------------------------------------
# Elaboration check, synthesis and layout
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CHECK)

synth:
	$(SYNTH_RUN)

pnr:
	$(PNR_RUN)

clean:
	rm -rf $(BUILD)
