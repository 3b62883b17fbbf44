# =============================================================================
# trig.mk : top-level event and trigger test targets
# =============================================================================

TRIG_FILES := dv/top_trig/files.f
TRIG_MODEL := dv/model/isl_trig_model.c dv/model/isl_frer_model.c dv/model/isl_anl_model.c \
              dv/model/isl_gate_record.c
TRIG_REGS  := $(BUILD)/top_trig/sw/isl_tsn_regs.svh

$(TRIG_REGS): sw/isl_tsn_regs.h dv/scripts/regs2svh.py
	mkdir -p $(dir $@) && python3 dv/scripts/regs2svh.py $< $@

# test, seed, plusargs, build folder when not the test's name
trig_run = mkdir -p $(BUILD)/top_trig/$(or $(4),$(1)) && $(SIM_RUN) $(BUILD)/top_trig/$(or $(4),$(1)) \
           $(2) $(TRIG_FILES) tb_trig $(TRIG_MODEL) -- +incdir+$(BUILD)/top_trig/sw +test=$(1) $(3)

TRIG_TESTS := test-trig-selftest test-trig-ontime test-trig-latency test-trig-midframe \
              test-trig-window test-trig-tin test-trig-late test-trig-step test-trig-step-gate \
              test-trig-stop \
              test-trig-stop-axierr test-trig-latcomp-lane test-trig-latcomp-marker \
              test-trig-reset-core test-trig-step-fire test-trig-edge-increment \
              test-trig-arm-idle

.PHONY: $(TRIG_TESTS) test-trig

test-trig: $(TRIG_TESTS)

$(TRIG_TESTS): $(TRIG_REGS)

test-trig-selftest:
	$(call trig_run,selftest,1,)

test-trig-ontime:
	$(call trig_run,ontime,31,)

test-trig-latency:
	$(call trig_run,latency,32,)

test-trig-midframe:
	$(call trig_run,midframe,33,)

test-trig-window:
	$(call trig_run,window,34,)

test-trig-tin:
	$(call trig_run,tin,35,)

test-trig-late:
	$(call trig_run,late,36,)

test-trig-step:
	$(call trig_run,step,37,)

test-trig-step-gate:
	$(call trig_run,step_gate,43,)

test-trig-stop:
	$(call trig_run,stop,38,)

test-trig-stop-axierr:
	$(call trig_run,stop_axierr,39,)

# LATCOMP at the event lane's limit (0.9 ns) and at the TRIGGER marker order's
# limit (89 ns), unsigned 16.16
test-trig-latcomp-lane:
	$(call trig_run,latcomp,40,+latcomp=58982,latcomp_lane)

test-trig-latcomp-marker:
	$(call trig_run,latcomp,41,+latcomp=5832704,latcomp_marker)

test-trig-reset-core:
	$(call trig_run,reset_core,42,)

test-trig-step-fire:
	$(call trig_run,step_fire,44,)

test-trig-edge-increment:
	$(call trig_run,edge_increment,45,)

test-trig-arm-idle:
	$(call trig_run,arm_idle,46,)
