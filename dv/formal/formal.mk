# =============================================================================
# formal.mk : SymbiYosys proofs at small sizes
# =============================================================================

FORMAL_DIR   := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS  ?= 2

# One target for each proof: formal-<folder>-<sby file name>
FORMAL_SBY     := $(wildcard $(FORMAL_DIR)/*/*.sby)
FORMAL_TARGETS := $(foreach f,$(FORMAL_SBY),formal-$(notdir $(patsubst %/,%,$(dir $(f))))-$(basename $(notdir $(f))))

.PHONY: formal $(FORMAL_TARGETS)

formal:
	@dv/scripts/run_checks.sh $(FORMAL_JOBS) $(FORMAL_TARGETS)

# A proof passes only when sby reports PASS; FAIL, UNKNOWN, ERROR and a
# missing tool all fail the target.
$(FORMAL_TARGETS): formal-%:
	@unit=$(word 1,$(subst -, ,$*)); proof=$(patsubst $(word 1,$(subst -, ,$*))-%,%,$*); \
	mkdir -p $(FORMAL_BUILD); \
	cd $(FORMAL_DIR)/$$unit && sby -f -d $(abspath $(FORMAL_BUILD))/$$unit-$$proof $$proof.sby \
	    > $(abspath $(FORMAL_BUILD))/$$unit-$$proof.log 2>&1; rc=$$?; \
	tail -n 4 $(abspath $(FORMAL_BUILD))/$$unit-$$proof.log; \
	status=$$(cat $(abspath $(FORMAL_BUILD))/$$unit-$$proof/status 2>/dev/null); \
	[ $$rc -eq 0 ] && [ "$${status%% *}" = PASS ] || { echo "FAIL: $$unit $$proof ($$status)"; exit 1; }
