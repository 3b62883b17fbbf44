// =============================================================================
// exclusions.vlt : coverage exclusions, each with its reason
// =============================================================================

`verilator_config
