// =============================================================================
// bba_fft_butterfly.sv : radix-2 delay feedback FFT stage
// =============================================================================

module bba_fft_butterfly
  import bba_pkg::*;
  import bba_fft_pkg::*;
#(
    parameter int unsigned Span   = 1,
    parameter bit          MinusJ = 1'b0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      enable_i,
    input  logic      stage_valid_i,
    input  fft_word_t stage_word_i,
    output logic      stage_valid_o,
    output fft_word_t stage_word_o
);

  localparam int unsigned PointBit = $clog2(Span);
  localparam int unsigned WideWidth = FftWidth + 1;

  localparam logic signed [WideWidth-1:0] RoundHalf = WideWidth'(1);

  // (a + b + 1) >> 1 and (a - b + 1) >> 1, kept to the datapath width
  function automatic logic signed [FftWidth-1:0] halve_sum(input logic signed [FftWidth-1:0] a,
                                                           input logic signed [FftWidth-1:0] b);
    return FftWidth'((WideWidth'(a) + WideWidth'(b) + RoundHalf) >>> 1);
  endfunction

  function automatic logic signed [FftWidth-1:0] halve_difference(
      input logic signed [FftWidth-1:0] a, input logic signed [FftWidth-1:0] b);
    return FftWidth'((WideWidth'(a) - WideWidth'(b) + RoundHalf) >>> 1);
  endfunction

  function automatic fft_value_t minus_j(input fft_value_t value);
    minus_j.i = value.q;
    minus_j.q = (value.i == FftMin) ? FftMax : -value.i;
  endfunction

  // ===========================================================================
  // Feedback delay
  // ===========================================================================
  logic      line_in_valid;
  fft_word_t line_in_word;
  logic      line_out_valid;
  fft_word_t line_out_word;

  bba_fft_delay #(
      .Depth(Span)
  ) u_delay (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .delay_valid_i(line_in_valid),
      .delay_word_i (line_in_word),
      .delay_valid_o(line_out_valid),
      .delay_word_o (line_out_word)
  );

  // ===========================================================================
  // Butterfly
  // ===========================================================================
  // A point in the upper half of its span meets its partner at the line output
  logic butterfly_active;
  assign butterfly_active = stage_valid_i && stage_word_i.tag.point[PointBit];

  fft_value_t butterfly_sum;
  fft_value_t butterfly_difference;

  always_comb begin
    butterfly_sum.i        = halve_sum(line_out_word.value.i, stage_word_i.value.i);
    butterfly_sum.q        = halve_sum(line_out_word.value.q, stage_word_i.value.q);
    butterfly_difference.i = halve_difference(line_out_word.value.i, stage_word_i.value.i);
    butterfly_difference.q = halve_difference(line_out_word.value.q, stage_word_i.value.q);
  end

  // Difference into the line, lower half points pass in unchanged
  always_comb begin
    line_in_valid = stage_valid_i;
    line_in_word  = stage_word_i;
    if (butterfly_active) begin
      line_in_word.value = butterfly_difference;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  logic rotate_active;

  if (MinusJ) begin : g_minus_j
    assign rotate_active = line_out_word.tag.point[PointBit] && line_out_word.tag.point[PointBit-1];
  end else begin : g_no_minus_j
    assign rotate_active = 1'b0;
  end

  fft_word_t stage_out_word;

  always_comb begin
    stage_out_word = line_out_word;
    if (butterfly_active) begin
      stage_out_word.value = butterfly_sum;
    end else if (rotate_active) begin
      stage_out_word.value = minus_j(line_out_word.value);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_o <= 1'b0;
    end else if (enable_i) begin
      stage_valid_o <= line_out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      stage_word_o <= stage_out_word;
    end
  end

endmodule
