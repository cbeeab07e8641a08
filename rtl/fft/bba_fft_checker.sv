// =============================================================================
// bba_fft_checker.sv : FFT frame and latency assertions
// =============================================================================

// Checkers watch only some fields of the words they see
// verilator lint_off UNUSEDSIGNAL
module bba_fft_checker
  import bba_pkg::*;
  import bba_fft_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input point_t    corner_fft_point_i,
    input spectrum_t fft_detector_spectrum_o
);

  function automatic logic [PointWidth-1:0] last_point(input logic l32);
    return l32 ? PointWidth'(LMax - 1) : PointWidth'(LMax / 2 - 1);
  endfunction

  // d 2^(e + 5) must fit the datapath, or the input shift would drop bits
  function automatic logic scaled_in_range(input logic signed [DumpWidth-1:0] value,
                                           input logic [ExpWidth-1:0] exponent);
    longint scaled;
    scaled = longint'(value) <<< (int'(exponent) + FftInShift);
    return scaled >= longint'(FftMin) && scaled <= longint'(FftMax);
  endfunction

  // Read by the testbench, which fails a test on any assertion failure
  int unsigned failure_count = 0;

  point_t    point;
  spectrum_t spectrum;

  assign point    = corner_fft_point_i;
  assign spectrum = fft_detector_spectrum_o;

  // ===========================================================================
  // Previous point on each side
  // ===========================================================================
  logic       point_previous_valid_q;
  frame_tag_t point_previous_tag_q;
  logic       spectrum_previous_valid_q;
  frame_tag_t spectrum_previous_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_previous_valid_q    <= 1'b0;
      spectrum_previous_valid_q <= 1'b0;
    end else begin
      point_previous_valid_q    <= point.valid;
      spectrum_previous_valid_q <= spectrum.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    point_previous_tag_q    <= point.tag;
    spectrum_previous_tag_q <= spectrum.tag;
  end

  // ===========================================================================
  // Input history over the latency
  // ===========================================================================
  logic       [LatencyWidth-1:0] reset_age_q;
  logic                          history_full;
  logic       [  FftLatency-1:0] history_valid_q;
  frame_tag_t [  FftLatency-1:0] history_tag_q;

  assign history_full = (reset_age_q == LatencyWidth'(FftLatency));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q     <= '0;
      history_valid_q <= '0;
    end else begin
      if (!history_full) begin
        reset_age_q <= reset_age_q + 1'b1;
      end
      history_valid_q <= {history_valid_q[FftLatency-2:0], point.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    history_tag_q <= {history_tag_q[FftLatency-2:0], point.tag};
  end

  // ===========================================================================
  // Frame rules
  // ===========================================================================
  logic point_in_frame;
  logic point_last;
  logic point_follows;
  logic point_scaled;
  logic spectrum_in_frame;
  logic spectrum_last;
  logic spectrum_follows;
  logic spectrum_on_time;
  logic spectrum_tag_kept;

  always_comb begin
    point_in_frame = point.tag.point <= last_point(point.tag.l32);
    point_last = point.tag.point == last_point(point.tag.l32);

    point_follows = point_previous_valid_q && point.tag.point == point_previous_tag_q.point + 1'b1
        && point.tag.l32 == point_previous_tag_q.l32;

    point_scaled = scaled_in_range(point.i, point.tag.exponent) &&
        scaled_in_range(point.q, point.tag.exponent);

    spectrum_in_frame = spectrum.tag.point <= last_point(spectrum.tag.l32);
    spectrum_last = spectrum.tag.point == last_point(spectrum.tag.l32);
    spectrum_on_time = spectrum.valid == (history_full && history_valid_q[FftLatency-1]);
    spectrum_tag_kept = spectrum.tag == history_tag_q[FftLatency-1];

    spectrum_follows = spectrum_previous_valid_q
        && spectrum.tag.point == spectrum_previous_tag_q.point + 1'b1
        && spectrum.tag.l32 == spectrum_previous_tag_q.l32
        && spectrum.tag.hyp == spectrum_previous_tag_q.hyp
        && spectrum.tag.record == spectrum_previous_tag_q.record;
  end

  // ===========================================================================
  // Input frames
  // ===========================================================================
  a_input_point_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) point.valid |-> point_in_frame)
  else begin
    failure_count++;
    $error("FFT input point %0d beyond its frame", point.tag.point);
  end

  a_input_frame_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    point.valid && !point_last |=> point.valid && point_follows)
  else begin
    failure_count++;
    $error("FFT input frame broken after point %0d", point_previous_tag_q.point);
  end

  a_input_frame_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    point.valid && point.tag.point != '0 |-> point_follows)
  else begin
    failure_count++;
    $error("FFT input frame starts at point %0d", point.tag.point);
  end

  a_input_scaled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) point.valid |-> point_scaled)
  else begin
    failure_count++;
    $error("FFT input (%0d, %0d) with exponent %0d exceeds %0d bits", $signed(point.i),
           $signed(point.q), point.tag.exponent, FftWidth);
  end

  // ===========================================================================
  // Fixed latency
  // ===========================================================================
  a_output_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spectrum_on_time)
  else begin
    failure_count++;
    $error("FFT output valid does not follow the input at %0d cycles", FftLatency);
  end

  a_output_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spectrum.valid |-> spectrum_tag_kept)
  else begin
    failure_count++;
    $error("FFT output tag differs from the input tag %0d cycles before", FftLatency);
  end

  // ===========================================================================
  // Output frames
  // ===========================================================================
  a_output_point_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spectrum.valid |-> spectrum_in_frame)
  else begin
    failure_count++;
    $error("FFT output position %0d beyond its frame", spectrum.tag.point);
  end

  a_output_frame_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spectrum.valid && !spectrum_last |=> spectrum.valid && spectrum_follows)
  else begin
    failure_count++;
    $error("FFT output frame broken after position %0d", spectrum_previous_tag_q.point);
  end

  a_output_frame_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spectrum.valid && spectrum.tag.point != '0 |-> spectrum_follows)
  else begin
    failure_count++;
    $error("FFT output frame starts at position %0d", spectrum.tag.point);
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_length_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    spectrum.valid && spectrum_last ##1 spectrum.valid
    && spectrum.tag.l32 != spectrum_previous_tag_q.l32);

  c_frame_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    spectrum.valid && spectrum_last ##1 !spectrum.valid);

endmodule
// verilator lint_on UNUSEDSIGNAL
