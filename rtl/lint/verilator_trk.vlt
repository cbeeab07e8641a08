`verilator_config
// =============================================================================
// Lint waivers of the tracking bank, each with its reason
// =============================================================================

// The tracking bank reads only the mixer's widths from the acquisition package
lint_off -rule UNUSEDPARAM -file "*/bba_pkg.sv"

// The update latency property looks back over one whole update, 42 cycles
lint_off -rule TICKCOUNT -file "*/bba_trk_formal_sva.sv"
