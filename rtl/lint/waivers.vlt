`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// Trigger inputs are reserved for the trigger sequencers, which are not built.
lint_off -rule UNUSEDSIGNAL -file "*/isl_tsn_analyzer.v" -match "*trig_in*"
