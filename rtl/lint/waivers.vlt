`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// The reset synchronizer asserts asynchronously by design. Its output drives
// only synchronous resets, so the asynchronous net stays inside the wrapper.
lint_off -rule SYNCASYNCNET -file "*/isl_reset_sync.v"
