`verilator_config
// =============================================================================
// Lint waivers of the front end, each with its reason
// =============================================================================
