// =============================================================================
// verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Bound checkers disable their assertions with the asynchronous reset
lint_off -rule SYNCASYNCNET
