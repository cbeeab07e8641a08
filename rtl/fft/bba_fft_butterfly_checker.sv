// =============================================================================
// bba_fft_butterfly_checker.sv : FFT butterfly range assertions
// =============================================================================

// Checkers watch only some fields of the words they see
// verilator lint_off UNUSEDSIGNAL
module bba_fft_butterfly_checker
  import bba_pkg::*;
  import bba_fft_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      enable_i,
    input logic      butterfly_active,
    input fft_word_t stage_word_i,
    input fft_word_t line_out_word
);

  function automatic logic halves_fit(input logic signed [FftWidth-1:0] a,
                                      input logic signed [FftWidth-1:0] b);
    int sum;
    int difference;
    sum        = (int'(a) + int'(b) + 1) >>> 1;
    difference = (int'(a) - int'(b) + 1) >>> 1;
    return sum >= int'(FftMin) && sum <= int'(FftMax)
        && difference >= int'(FftMin) && difference <= int'(FftMax);
  endfunction

  // Read by the testbench, which fails a test on any assertion failure
  int unsigned failure_count = 0;

  // The guard bit keeps every butterfly inside the datapath width
  a_butterfly_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i && butterfly_active
    |-> halves_fit(
      line_out_word.value.i, stage_word_i.value.i
  ) && halves_fit(
      line_out_word.value.q, stage_word_i.value.q
  ))
  else begin
    failure_count++;
    $error("FFT butterfly result exceeds %0d bits", FftWidth);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
