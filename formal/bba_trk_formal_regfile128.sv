// =============================================================================
// bba_trk_formal_regfile128.sv : free-output stand-in for the 128 x 64 register file
// =============================================================================

// The read data is left undriven, and the proof script turns it into a free
// value each cycle, so that no property can rest on the stored words.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    // verilator lint_off UNDRIVEN
    output logic [63:0] rdata_out
    // verilator lint_on UNDRIVEN
);

  logic unused_inputs;

  assign unused_inputs = ^{wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in, raddr_in};

endmodule
