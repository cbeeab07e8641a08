`verilator_config
// =============================================================================
// Lint waivers of the front end, each with its reason
// =============================================================================

// The stage's widened sums carry guard bits above the kept width, which only
// the bound stage checker reads, so the synthesis list leaves them unread
lint_off -rule UNUSEDSIGNAL -file "*/bba_im_notch_stage.sv" -match "*'a_wide_*"
lint_off -rule UNUSEDSIGNAL -file "*/bba_im_notch_stage.sv" -match "*'y_wide_*"

// The port latency is read by the top checker and the proofs, not the RTL
lint_off -rule UNUSEDPARAM -file "*/bba_im_pkg.sv" -match "*'LatencyCycles'*"
