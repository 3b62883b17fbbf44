# =============================================================================
# formal.mk : SymbiYosys proofs at small sizes
# =============================================================================

FORMAL_DIR   := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS  ?= 2

# One target for each proof: formal-<folder>-<sby file name>
FORMAL_SBY     := $(wildcard $(FORMAL_DIR)/*/*.sby)
FORMAL_TARGETS := $(foreach f,$(FORMAL_SBY),formal-$(notdir $(patsubst %/,%,$(dir $(f))))-$(basename $(notdir $(f))))

# The longest proofs start first
FORMAL_LONG  := formal-trigger_seq-chain_fire formal-trigger_seq-chain_reach \
                formal-async_fifo-fifo_order formal-async_fifo-fifo_stop formal-frer_rmw-rmw_serial \
                formal-frer_rmw-rmw_reach formal-capture_packer-packer_count \
                formal-capture_packer-packer_reach formal-event_lane-lane_due \
                formal-event_lane-lane_order
FORMAL_ORDER := $(filter $(FORMAL_TARGETS),$(FORMAL_LONG)) $(filter-out $(FORMAL_LONG),$(FORMAL_TARGETS))

.PHONY: formal $(FORMAL_TARGETS)

# Under make ci the proofs take their slots from its job server
formal:
	+@dv/scripts/run_checks.sh $(FORMAL_JOBS) $(FORMAL_ORDER)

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
