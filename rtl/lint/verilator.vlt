`verilator_config
// =============================================================================
// Lint waivers of verilator.vlt, each with its reason
// =============================================================================

// Bound checkers disable their assertions with the asynchronous reset
lint_off -rule SYNCASYNCNET
