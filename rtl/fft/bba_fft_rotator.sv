// =============================================================================
// bba_fft_rotator.sv : pipelined FFT twiddle multiplier
// =============================================================================

module bba_fft_rotator
  import bba_pkg::*;
  import bba_fft_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              enable_i,
    input  logic                              rotate_valid_i,
    input  fft_word_t                         rotate_word_i,
    input  logic      [TwiddleIndexWidth-1:0] rotate_index_i,
    output logic                              rotate_valid_o,
    output fft_word_t                         rotate_word_o
);

  localparam int unsigned HighWidth = FftWidth + TwiddleHighWidth;
  localparam int unsigned LowWidth = FftWidth + TwiddleLowWidth + 1;
  localparam int unsigned ComplexWidth = ProductWidth + 1;
  localparam int unsigned RoundWidth = ComplexWidth - TwiddleFracWidth;
  localparam int unsigned RoundBit = TwiddleFracWidth - 1;

  localparam logic signed [ComplexWidth-1:0] RoundHalf = ComplexWidth'(1) <<< RoundBit;

  typedef struct packed {
    logic signed [HighWidth-1:0] high;
    logic signed [LowWidth-1:0]  low;
  } partial_t;

  // Products against the signed upper and unsigned lower twiddle bits
  function automatic partial_t partial_product(input logic signed [FftWidth-1:0] value,
                                               input logic signed [TwiddleWidth-1:0] factor);
    logic signed [TwiddleHighWidth-1:0] factor_high;
    logic signed [TwiddleLowWidth:0]    factor_low;
    factor_high = factor[TwiddleWidth-1:TwiddleLowWidth];
    factor_low = {1'b0, factor[TwiddleLowWidth-1:0]};
    partial_product.high = HighWidth'(value) * HighWidth'(factor_high);
    partial_product.low = LowWidth'(value) * LowWidth'(factor_low);
  endfunction

  function automatic logic signed [ProductWidth-1:0] join_product(input partial_t partial);
    return (ProductWidth'(partial.high) <<< TwiddleLowWidth) + ProductWidth'(partial.low);
  endfunction

  function automatic logic signed [FftWidth-1:0] round_saturate(
      input logic signed [ComplexWidth-1:0] sum);
    logic signed [RoundWidth-1:0] rounded;
    rounded = RoundWidth'(sum >>> TwiddleFracWidth);
    if (rounded > RoundWidth'(FftMax)) begin
      return FftMax;
    end
    if (rounded < RoundWidth'(FftMin)) begin
      return FftMin;
    end
    return FftWidth'(rounded);
  endfunction

  // ===========================================================================
  // Stage 1: twiddle lookup and partial products
  // ===========================================================================
  twiddle_t twiddle;

  bba_fft_twiddle_rom u_twiddle_rom (
      .index_i  (rotate_index_i),
      .twiddle_o(twiddle)
  );

  logic       rotate_valid_p1;
  point_tag_t rotate_tag_p1;
  partial_t   re_re_p1;
  partial_t   im_im_p1;
  partial_t   re_im_p1;
  partial_t   im_re_p1;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      rotate_tag_p1 <= rotate_word_i.tag;
      re_re_p1      <= partial_product(rotate_word_i.value.i, twiddle.re);
      im_im_p1      <= partial_product(rotate_word_i.value.q, twiddle.im);
      re_im_p1      <= partial_product(rotate_word_i.value.i, twiddle.im);
      im_re_p1      <= partial_product(rotate_word_i.value.q, twiddle.re);
    end
  end

  // ===========================================================================
  // Stage 2: full products
  // ===========================================================================
  logic                           rotate_valid_p2;
  point_tag_t                     rotate_tag_p2;
  logic signed [ProductWidth-1:0] re_re_p2;
  logic signed [ProductWidth-1:0] im_im_p2;
  logic signed [ProductWidth-1:0] re_im_p2;
  logic signed [ProductWidth-1:0] im_re_p2;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      rotate_tag_p2 <= rotate_tag_p1;
      re_re_p2      <= join_product(re_re_p1);
      im_im_p2      <= join_product(im_im_p1);
      re_im_p2      <= join_product(re_im_p1);
      im_re_p2      <= join_product(im_re_p1);
    end
  end

  // ===========================================================================
  // Stage 3: complex sum, rounding and saturation
  // ===========================================================================
  logic signed [ComplexWidth-1:0] product_re;
  logic signed [ComplexWidth-1:0] product_im;

  always_comb begin
    product_re = ComplexWidth'(re_re_p2) - ComplexWidth'(im_im_p2) + RoundHalf;
    product_im = ComplexWidth'(re_im_p2) + ComplexWidth'(im_re_p2) + RoundHalf;
  end

  logic      rotate_valid_p3;
  fft_word_t rotate_word_p3;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      rotate_word_p3.tag     <= rotate_tag_p2;
      rotate_word_p3.value.i <= round_saturate(product_re);
      rotate_word_p3.value.q <= round_saturate(product_im);
    end
  end

  // ===========================================================================
  // Valid bits
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_valid_p1 <= 1'b0;
      rotate_valid_p2 <= 1'b0;
      rotate_valid_p3 <= 1'b0;
    end else if (enable_i) begin
      rotate_valid_p1 <= rotate_valid_i;
      rotate_valid_p2 <= rotate_valid_p1;
      rotate_valid_p3 <= rotate_valid_p2;
    end
  end

  assign rotate_valid_o = rotate_valid_p3;
  assign rotate_word_o  = rotate_word_p3;

endmodule
