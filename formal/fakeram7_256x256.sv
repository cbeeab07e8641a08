// =============================================================================
// fakeram7_256x256.sv : free-output stand-in for the 256 x 256 macro
// =============================================================================

// The read data is left undriven, and the proof script turns it into a free
// value each cycle, so that no property can rest on the buffer contents.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    // verilator lint_off UNDRIVEN
    output logic [255:0] rd_out
    // verilator lint_on UNDRIVEN
);

  logic unused_inputs;

  assign unused_inputs = ^{clk, ce_in, we_in, addr_in, wd_in};

endmodule
