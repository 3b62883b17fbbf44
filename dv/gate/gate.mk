# =============================================================================
# gate.mk : netlist simulation of the synthesized design
# =============================================================================

GATE_NETLIST := $(BUILD)/synth/$(TOP).v
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: test-gate-reset

# The netlist comes from make synth, which runs outside CI like this target
test-gate-reset: $(TOP_REGS)
	@test -s $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST), run make synth"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the stock flow for the cell models"; exit 1; }
	mkdir -p $(BUILD)/gate
	printf '%s\n' +incdir+rtl/include +incdir+dv/top +incdir+$(BUILD)/top/sw \
	    $(GATE_CELLS) $(GATE_NETLIST) -f dv/models/models.f dv/gate/tb_gate.sv > $(BUILD)/gate/files.f
	$(SIM_RUN) $(BUILD)/gate/reset 1 $(BUILD)/gate/files.f tb -- $(SIM_GATE_FLAGS)

.PHONY: test-gate-smoke

# The top-level smoke test on the netlist, without the bound checkers, which
# look at RTL signals that synthesis renames
test-gate-smoke: $(TOP_REGS)
	@test -s $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST), run make synth"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the stock flow for the cell models"; exit 1; }
	mkdir -p $(BUILD)/gate/smoke
	printf '%s\n' +incdir+rtl/include +incdir+dv/top $(GATE_CELLS) $(GATE_NETLIST) \
	    -f dv/models/models.f -f dv/top/files_env.f > $(BUILD)/gate/files_smoke.f
	$(SIM_RUN) $(BUILD)/gate/smoke 1 $(BUILD)/gate/files_smoke.f tb_top $(TOP_MODEL) -- \
	    $(SIM_GATE_FLAGS) $(TOP_ZLIB) +incdir+$(BUILD)/top/sw +test=smoke
