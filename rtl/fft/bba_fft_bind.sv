// =============================================================================
// bba_fft_bind.sv : binds the FFT checkers
// =============================================================================

bind bba_fft bba_fft_checker u_fft_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .corner_fft_point_i     (corner_fft_point_i),
    .fft_detector_spectrum_o(fft_detector_spectrum_o)
);

bind bba_fft_butterfly bba_fft_butterfly_checker u_butterfly_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .enable_i        (enable_i),
    .butterfly_active(butterfly_active),
    .stage_word_i    (stage_word_i),
    .line_out_word   (line_out_word)
);
