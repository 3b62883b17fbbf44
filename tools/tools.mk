# =============================================================================
# tools.mk : simulator, synthesis, layout and equivalence commands
# =============================================================================

SIM_RUN    := tools/run_sim.sh

# Random start state for one module's registers (arguments: seed, module)
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# A netlist with the cell models, whose timing checks are left out
SIM_GATE_FLAGS  = -nospecify

# A shared library that DPI calls reach (argument: path without suffix)
SIM_DPI_LIB     = -sv_lib $(1)

ELAB_CHECK  = mkdir -p $(BUILD)/elab && gatesyn lint --top $(TOP) --rules chip --no-latches \
              $(addprefix --ours ,$(shell grep -v '^+' $(MODELS_F))) -f $(RTL_F) +incdir+rtl/include \
              > $(BUILD)/elab/elab.log 2>&1; rc=$$?; tail -n 30 $(BUILD)/elab/elab.log; exit $$rc

SYNTH_RUN   = tools/synth.sh $(BUILD)/synth $(TOP) $(RTL_F) syn/$(TOP).sdc

# One module alone, clocked by its port clk, under the SDC's unit branch
# (argument: module)
SYNTH_UNIT_RUN = tools/synth.sh $(BUILD)/synth-unit/$(1) $(1) $(RTL_F) syn/$(TOP).sdc

# Layout: unit netlist and reference, the router for the stock flow, and the
# equivalence of the routed netlist
PNR_SYNTH   = tools/pnr_synth.sh
PNR_ROUTER := $(shell command -v laypnr)
PNR_EQUIV   = tools/pnr_equiv.sh
