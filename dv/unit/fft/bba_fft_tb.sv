// =============================================================================
// bba_fft_tb.sv : FFT unit testbench wrapper with flat ports
// =============================================================================

module bba_fft_tb
  import bba_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                          point_valid_i,
    input logic signed [  DumpWidth-1:0] point_i_i,
    input logic signed [  DumpWidth-1:0] point_q_i,
    input logic        [RecordWidth-1:0] point_record_i,
    input logic        [   HypWidth-1:0] point_hyp_i,
    input logic        [ PointWidth-1:0] point_position_i,
    input logic        [   ExpWidth-1:0] point_exponent_i,
    input logic        [   ExpWidth-1:0] point_dwell_scale_i,
    input logic                          point_l32_i,
    input logic                          point_frame_first_i,
    input logic                          point_frame_last_i,
    input logic                          point_segment_first_i,
    input logic                          point_segment_last_i,

    output logic                          spectrum_valid_o,
    output logic signed [   FftWidth-1:0] spectrum_i_o,
    output logic signed [   FftWidth-1:0] spectrum_q_o,
    output logic        [RecordWidth-1:0] spectrum_record_o,
    output logic        [   HypWidth-1:0] spectrum_hyp_o,
    output logic        [ PointWidth-1:0] spectrum_position_o,
    output logic        [   ExpWidth-1:0] spectrum_exponent_o,
    output logic        [   ExpWidth-1:0] spectrum_dwell_scale_o,
    output logic                          spectrum_l32_o,
    output logic                          spectrum_frame_first_o,
    output logic                          spectrum_frame_last_o,
    output logic                          spectrum_segment_first_o,
    output logic                          spectrum_segment_last_o
);

  point_t    corner_fft_point;
  spectrum_t fft_detector_spectrum;

  always_comb begin
    corner_fft_point.valid             = point_valid_i;
    corner_fft_point.i                 = point_i_i;
    corner_fft_point.q                 = point_q_i;
    corner_fft_point.tag.record        = point_record_i;
    corner_fft_point.tag.hyp           = point_hyp_i;
    corner_fft_point.tag.point         = point_position_i;
    corner_fft_point.tag.exponent      = point_exponent_i;
    corner_fft_point.tag.dwell_scale   = point_dwell_scale_i;
    corner_fft_point.tag.l32           = point_l32_i;
    corner_fft_point.tag.frame_first   = point_frame_first_i;
    corner_fft_point.tag.frame_last    = point_frame_last_i;
    corner_fft_point.tag.segment_first = point_segment_first_i;
    corner_fft_point.tag.segment_last  = point_segment_last_i;
  end

  bba_fft u_fft (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .corner_fft_point_i     (corner_fft_point),
      .fft_detector_spectrum_o(fft_detector_spectrum)
  );

  always_comb begin
    spectrum_valid_o         = fft_detector_spectrum.valid;
    spectrum_i_o             = fft_detector_spectrum.i;
    spectrum_q_o             = fft_detector_spectrum.q;
    spectrum_record_o        = fft_detector_spectrum.tag.record;
    spectrum_hyp_o           = fft_detector_spectrum.tag.hyp;
    spectrum_position_o      = fft_detector_spectrum.tag.point;
    spectrum_exponent_o      = fft_detector_spectrum.tag.exponent;
    spectrum_dwell_scale_o   = fft_detector_spectrum.tag.dwell_scale;
    spectrum_l32_o           = fft_detector_spectrum.tag.l32;
    spectrum_frame_first_o   = fft_detector_spectrum.tag.frame_first;
    spectrum_frame_last_o    = fft_detector_spectrum.tag.frame_last;
    spectrum_segment_first_o = fft_detector_spectrum.tag.segment_first;
    spectrum_segment_last_o  = fft_detector_spectrum.tag.segment_last;
  end

endmodule
