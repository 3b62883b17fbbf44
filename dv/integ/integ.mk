# =============================================================================
# integ.mk : integration tests
# =============================================================================

INTEG_NAMES := $(sort $(patsubst dv/integ/%/files.f,%,$(wildcard dv/integ/*/files.f)))
INTEG_TESTS := $(addprefix test-integ-,$(INTEG_NAMES))

.PHONY: test-integ

test-integ: $(INTEG_TESTS)

test-integ-%:
	$(call run_seeded,dv/integ/$*,$(BUILD)/integ/$*)
