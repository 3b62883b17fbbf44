# =============================================================================
# anl.mk : top-level FRER, statistics, correlator and stream table targets
# =============================================================================

ANL_FILES := dv/top_anl/files.f
ANL_MODEL := dv/model/isl_frer_model.c dv/model/isl_corr_model.c dv/model/isl_stats_model.c \
             dv/model/isl_anl_model.c dv/model/isl_gate_record.c
ANL_REGS  := $(BUILD)/top_anl/sw/isl_tsn_regs.svh

$(ANL_REGS): sw/isl_tsn_regs.h dv/scripts/regs2svh.py
	mkdir -p $(dir $@) && python3 dv/scripts/regs2svh.py $< $@

# test, seed, plusargs, build folder when not the test's name
anl_run = mkdir -p $(BUILD)/top_anl/$(or $(4),$(1)) && $(SIM_RUN) $(BUILD)/top_anl/$(or $(4),$(1)) \
          $(2) $(ANL_FILES) tb_anl $(ANL_MODEL) -- +incdir+$(BUILD)/top_anl/sw +test=$(1) $(3)

ANL_TESTS := test-anl-selftest test-anl-frer test-anl-frer-trig test-anl-stats test-anl-corr \
             test-anl-sid test-anl-sid-full test-anl-reset-core test-anl-reset-port \
             test-anl-reset-port-word7 test-anl-reset-port-1 test-anl-reset-port-2 \
             test-anl-reset-port-3 test-anl-step-all test-anl-roles \
             test-anl-roles-early

.PHONY: $(ANL_TESTS) test-anl

test-anl: $(ANL_TESTS)

$(ANL_TESTS): $(ANL_REGS)

test-anl-selftest:
	$(call anl_run,selftest,1,)

test-anl-frer:
	$(call anl_run,frer,51,)

test-anl-frer-trig:
	$(call anl_run,frer_trig,52,)

test-anl-stats:
	$(call anl_run,stats,53,)

test-anl-corr:
	$(call anl_run,corr,54,)

test-anl-sid:
	$(call anl_run,sid,55,+max_cycles=4000000)

test-anl-sid-full:
	$(call anl_run,sid_full,56,)

test-anl-reset-core:
	$(call anl_run,reset_core,57,)

test-anl-reset-port:
	$(call anl_run,reset_port,59,)

# The continuation after the port reset with its /S/ in lane 3 of the seventh
# word, where the ordinary placement puts it
test-anl-reset-port-word7:
	$(call anl_run,reset_port,59,+cont_word=7 +cont_lane=3,reset_port_word7)

# Ports 1 to 3 reset alone, each with its partner carrying stream 1
test-anl-reset-port-1:
	$(call anl_run,reset_port,60,+reset_port=1,reset_port_1)

test-anl-reset-port-2:
	$(call anl_run,reset_port,61,+reset_port=2,reset_port_2)

test-anl-reset-port-3:
	$(call anl_run,reset_port,62,+reset_port=3,reset_port_3)

test-anl-step-all:
	$(call anl_run,step_all,58,)

test-anl-roles:
	$(call anl_run,roles,63,)

# The same with one frame on each pair right after the bring-up apply
test-anl-roles-early:
	$(call anl_run,roles,64,+early_frames,roles_early)
