# =============================================================================
# integ.mk : whole-design integration tests
# =============================================================================

INTEG_NAMES := $(sort $(patsubst dv/integ/%/files.f,%,$(wildcard dv/integ/*/files.f)))
INTEG_TESTS := $(addprefix test-integ-,$(INTEG_NAMES))

.PHONY: test-integ

test-integ: $(INTEG_TESTS)

test-integ-%:
	@seeds="$$(cat dv/integ/$*/seeds 2>/dev/null || echo $(SEEDS))"; \
	init="$$(cat dv/integ/$*/random_init 2>/dev/null)"; \
	for s in $$seeds; do \
	    flags=""; [ -z "$$init" ] || flags="$(call SIM_RANDOM_INIT,$$s,$$init)"; \
	    $(SIM_RUN) $(BUILD)/integ/$* $$s dv/integ/$*/files.f tb \
	        $(wildcard dv/integ/$*/*.c) -- $$flags || exit 1; \
	done
