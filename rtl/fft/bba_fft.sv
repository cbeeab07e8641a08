// =============================================================================
// bba_fft.sv : 16/32-point radix-2^2 delay feedback FFT
// =============================================================================

module bba_fft
  import bba_pkg::*;
  import bba_fft_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  point_t    corner_fft_point_i,
    output spectrum_t fft_detector_spectrum_o
);

  localparam int unsigned InShiftWidth = ExpWidth + 1;

  // ===========================================================================
  // Pipeline enable
  // ===========================================================================
  // The pipeline advances while a point is in flight, so every frame leaves at
  // a fixed latency. It holds only once all of its contents are padding.
  logic [LatencyWidth-1:0] drain_count_q;
  logic                    fft_active;

  assign fft_active = corner_fft_point_i.valid || (drain_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_count_q <= '0;
    end else if (fft_active) begin
      drain_count_q <= corner_fft_point_i.valid ? LatencyWidth'(FftLatency) : drain_count_q - 1'b1;
    end
  end

  // ===========================================================================
  // Frame tags
  // ===========================================================================
  point_tag_t scale_tag;
  point_tag_t spectrum_point_tag;
  frame_tag_t spectrum_tag;

  // Fields fixed for a frame wait in a slot, the rest travel with each point
  bba_fft_tag_store u_tag_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .point_valid_i (corner_fft_point_i.valid),
      .point_tag_i   (corner_fft_point_i.tag),
      .point_tag_o   (scale_tag),
      .spectrum_tag_i(spectrum_point_tag),
      .spectrum_tag_o(spectrum_tag)
  );

  // ===========================================================================
  // Input scaling
  // ===========================================================================
  logic      [InShiftWidth-1:0] input_shift;
  fft_word_t                    scale_word;

  always_comb begin
    input_shift        = InShiftWidth'(corner_fft_point_i.tag.exponent) + InShiftWidth'(FftInShift);
    scale_word.tag     = scale_tag;
    scale_word.value.i = FftWidth'(corner_fft_point_i.i) <<< input_shift;
    scale_word.value.q = FftWidth'(corner_fft_point_i.q) <<< input_shift;
  end

  logic      scale_valid_s0;
  fft_word_t scale_word_s0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_s0 <= 1'b0;
    end else if (fft_active) begin
      scale_valid_s0 <= corner_fft_point_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fft_active) begin
      scale_word_s0 <= scale_word;
    end
  end

  // ===========================================================================
  // Leading radix-2 stage, 32-point frames only
  // ===========================================================================
  // Points of a 16-point frame never reach the upper half of this span, so
  // they pass the line unchanged with the same latency as 32-point frames.
  logic                              first_valid_s1;
  fft_word_t                         first_word_s1;
  logic                              first_valid_s2;
  fft_word_t                         first_word_s2;

  logic      [TwiddleIndexWidth-1:0] first_twiddle_index;

  bba_fft_butterfly #(
      .Span  (16),
      .MinusJ(1'b0)
  ) u_stage_first (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (fft_active),
      .stage_valid_i(scale_valid_s0),
      .stage_word_i (scale_word_s0),
      .stage_valid_o(first_valid_s1),
      .stage_word_o (first_word_s1)
  );

  // W32^j on the lower outputs x_(j+16)
  assign first_twiddle_index = first_word_s1.tag.point[4]
                             ? {1'b0, first_word_s1.tag.point[3:0]} : '0;

  bba_fft_rotator u_rotate_first (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (fft_active),
      .rotate_valid_i(first_valid_s1),
      .rotate_word_i (first_word_s1),
      .rotate_index_i(first_twiddle_index),
      .rotate_valid_o(first_valid_s2),
      .rotate_word_o (first_word_s2)
  );

  // ===========================================================================
  // First radix-2^2 pair
  // ===========================================================================
  logic                              stage_a_valid_s3;
  fft_word_t                         stage_a_word_s3;
  logic                              stage_b_valid_s4;
  fft_word_t                         stage_b_word_s4;
  logic                              pair_valid_s5;
  fft_word_t                         pair_word_s5;

  logic      [TwiddleIndexWidth-1:0] pair_twiddle_index;

  bba_fft_butterfly #(
      .Span  (8),
      .MinusJ(1'b1)
  ) u_stage_a (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (fft_active),
      .stage_valid_i(first_valid_s2),
      .stage_word_i (first_word_s2),
      .stage_valid_o(stage_a_valid_s3),
      .stage_word_o (stage_a_word_s3)
  );

  bba_fft_butterfly #(
      .Span  (4),
      .MinusJ(1'b0)
  ) u_stage_b (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (fft_active),
      .stage_valid_i(stage_a_valid_s3),
      .stage_word_i (stage_a_word_s3),
      .stage_valid_o(stage_b_valid_s4),
      .stage_word_o (stage_b_word_s4)
  );

  // W16^(w (u + 2 v)) at position 8 u + 4 v + w, in W32 steps
  always_comb begin
    logic [1:0] quarter;
    logic [1:0] offset;
    quarter            = {stage_b_word_s4.tag.point[2], stage_b_word_s4.tag.point[3]};
    offset             = stage_b_word_s4.tag.point[1:0];
    pair_twiddle_index = {4'(quarter) * 4'(offset), 1'b0};
  end

  bba_fft_rotator u_rotate_pair (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (fft_active),
      .rotate_valid_i(stage_b_valid_s4),
      .rotate_word_i (stage_b_word_s4),
      .rotate_index_i(pair_twiddle_index),
      .rotate_valid_o(pair_valid_s5),
      .rotate_word_o (pair_word_s5)
  );

  // ===========================================================================
  // Second radix-2^2 pair
  // ===========================================================================
  logic      stage_c_valid_s6;
  fft_word_t stage_c_word_s6;
  logic      stage_d_valid_s7;
  fft_word_t stage_d_word_s7;

  bba_fft_butterfly #(
      .Span  (2),
      .MinusJ(1'b1)
  ) u_stage_c (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (fft_active),
      .stage_valid_i(pair_valid_s5),
      .stage_word_i (pair_word_s5),
      .stage_valid_o(stage_c_valid_s6),
      .stage_word_o (stage_c_word_s6)
  );

  bba_fft_butterfly #(
      .Span  (1),
      .MinusJ(1'b0)
  ) u_stage_d (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (fft_active),
      .stage_valid_i(stage_c_valid_s6),
      .stage_word_i (stage_c_word_s6),
      .stage_valid_o(stage_d_valid_s7),
      .stage_word_o (stage_d_word_s7)
  );

  // ===========================================================================
  // Output in position order
  // ===========================================================================
  assign spectrum_point_tag = stage_d_word_s7.tag;

  always_comb begin
    fft_detector_spectrum_o.valid = stage_d_valid_s7;
    fft_detector_spectrum_o.i     = stage_d_word_s7.value.i;
    fft_detector_spectrum_o.q     = stage_d_word_s7.value.q;
    fft_detector_spectrum_o.tag   = spectrum_tag;
  end

endmodule
