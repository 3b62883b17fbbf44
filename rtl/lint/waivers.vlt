`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// Trigger inputs are reserved for the trigger sequencers, which are not built.
lint_off -rule UNUSEDSIGNAL -file "*/isl_tsn_analyzer.v" -match "*trig_in*"

// The reset synchronizer asserts asynchronously by design. Its output drives
// only synchronous resets, so the asynchronous net stays inside the wrapper.
lint_off -rule SYNCASYNCNET -file "*/isl_reset_sync.v"
