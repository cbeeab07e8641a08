`verilator_config
// =============================================================================
// Lint waivers of verilator.vlt, each with its reason
// =============================================================================

// Bound checkers disable their assertions with the asynchronous reset, and the
// flops without reset that drive the replica RAM load their reset values from it
lint_off -rule SYNCASYNCNET

// Testbench check points, read by hierarchical reference only
lint_off -rule UNUSEDSIGNAL -file "*/bba_top.sv" -match "*power_check*"
lint_off -rule UNUSEDSIGNAL -file "*/bba_top.sv" -match "*final_check*"
