// =============================================================================
// bba_fft_delay.sv : FFT feedback delay line
// =============================================================================

module bba_fft_delay
  import bba_fft_pkg::*;
#(
    parameter int unsigned Depth = 1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      enable_i,
    input  logic      delay_valid_i,
    input  fft_word_t delay_word_i,
    output logic      delay_valid_o,
    output fft_word_t delay_word_o
);

  logic      [Depth-1:0] line_valid_q;
  fft_word_t [Depth-1:0] line_word_q;

  // Valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
    end else if (enable_i) begin
      line_valid_q[0] <= delay_valid_i;
      for (int unsigned k = 1; k < Depth; k++) begin
        line_valid_q[k] <= line_valid_q[k-1];
      end
    end
  end

  // Points
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      line_word_q[0] <= delay_word_i;
      for (int unsigned k = 1; k < Depth; k++) begin
        line_word_q[k] <= line_word_q[k-1];
      end
    end
  end

  assign delay_valid_o = line_valid_q[Depth-1];
  assign delay_word_o  = line_word_q[Depth-1];

endmodule
