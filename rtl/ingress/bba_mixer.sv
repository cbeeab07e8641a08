// =============================================================================
// bba_mixer.sv : complex carrier wipe-off to 6-bit I and Q
// =============================================================================

module bba_mixer
  import bba_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             ingress_mixer_valid_i,
    input  logic        [SineIndexWidth+1:0] nco_mixer_phase_i,
    input  logic signed [   SampleWidth-1:0] ingress_mixer_i_i,
    input  logic signed [   SampleWidth-1:0] ingress_mixer_q_i,
    input  logic                             ingress_mixer_odd_i,
    output logic                             mixer_ingress_valid_o,
    output logic signed [      MixWidth-1:0] mixer_ingress_i_o,
    output logic signed [      MixWidth-1:0] mixer_ingress_q_o
);

  localparam int unsigned ProductWidth = SampleWidth + SineWidth;
  localparam int unsigned MixSumWidth = ProductWidth + 1;
  localparam int unsigned IndexMax = (1 << SineIndexWidth) - 1;

  localparam logic signed [MixSumWidth-1:0] MixMax = MixSumWidth'((1 << (MixWidth - 1)) - 1);
  localparam logic signed [MixSumWidth-1:0] MixMin = -MixSumWidth'(1 << (MixWidth - 1));

  typedef struct packed {
    logic signed [SampleWidth-1:0] i;
    logic signed [SampleWidth-1:0] q;
  } sample_t;

  typedef struct packed {
    logic signed [ProductWidth-1:0] i_cos;
    logic signed [ProductWidth-1:0] q_sin;
    logic signed [ProductWidth-1:0] q_cos;
    logic signed [ProductWidth-1:0] i_sin;
  } products_t;

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= ingress_mixer_valid_i;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // ===========================================================================
  // Stage 1: table lookup and quadrant
  // ===========================================================================
  logic        [               1:0] quadrant;
  logic        [SineIndexWidth-1:0] index;
  logic        [SineIndexWidth-1:0] index_mirror;
  logic        [     SineWidth-2:0] table_direct;
  logic        [     SineWidth-2:0] table_mirror;
  logic        [     SineWidth-2:0] sin_magnitude;
  logic        [     SineWidth-2:0] cos_magnitude;
  logic                             sin_negative;
  logic                             cos_negative;
  logic signed [     SineWidth-1:0] sin_s1;
  logic signed [     SineWidth-1:0] cos_s1;
  sample_t                          sample_s1;
  logic                             odd_s1;
  logic                             odd_s2;

  assign quadrant     = nco_mixer_phase_i[SineIndexWidth+:2];
  assign index        = nco_mixer_phase_i[SineIndexWidth-1:0];
  assign index_mirror = SineIndexWidth'(IndexMax) - index;

  bba_sine_table u_table_direct (
      .mixer_table_index_i(index),
      .table_mixer_value_o(table_direct)
  );

  bba_sine_table u_table_mirror (
      .mixer_table_index_i(index_mirror),
      .table_mixer_value_o(table_mirror)
  );

  // Odd quadrants swap the two reads, and sin is negative in the upper half
  // turn while cos is negative in the middle two quadrants.
  assign sin_magnitude = quadrant[0] ? table_mirror : table_direct;
  assign cos_magnitude = quadrant[0] ? table_direct : table_mirror;
  assign sin_negative  = quadrant[1];
  assign cos_negative  = quadrant[1] ^ quadrant[0];

  always_ff @(posedge clk_i) begin
    if (ingress_mixer_valid_i) begin
      sin_s1    <= signed_value(sin_magnitude, sin_negative);
      cos_s1    <= signed_value(cos_magnitude, cos_negative);
      sample_s1 <= '{i: ingress_mixer_i_i, q: ingress_mixer_q_i};
      odd_s1    <= ingress_mixer_odd_i;
    end
  end

  function automatic logic signed [SineWidth-1:0] signed_value(
      input logic [SineWidth-2:0] magnitude, input logic negative);
    logic signed [SineWidth-1:0] value;
    value = $signed({1'b0, magnitude});
    return negative ? -value : value;
  endfunction

  // ===========================================================================
  // Stage 2: products
  // ===========================================================================
  products_t products_s2;

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      products_s2.i_cos <= ProductWidth'(sample_s1.i) * ProductWidth'(cos_s1);
      products_s2.q_sin <= ProductWidth'(sample_s1.q) * ProductWidth'(sin_s1);
      products_s2.q_cos <= ProductWidth'(sample_s1.q) * ProductWidth'(cos_s1);
      products_s2.i_sin <= ProductWidth'(sample_s1.i) * ProductWidth'(sin_s1);
      odd_s2            <= odd_s1;
    end
  end

  // ===========================================================================
  // Stage 3: rounding and saturation
  // ===========================================================================
  logic signed [MixSumWidth-1:0] sum_i;
  logic signed [MixSumWidth-1:0] sum_q;
  logic signed [MixSumWidth-1:0] shifted_i;
  logic signed [MixSumWidth-1:0] shifted_q;
  logic signed [   MixWidth-1:0] mixed_i_s3;
  logic signed [   MixWidth-1:0] mixed_q_s3;

  // Ties round up on even job samples and down on odd ones. A carrier word of
  // zero holds the phase where 40 x / 16 ties for every odd x, and a fixed tie
  // direction there leaves either a steady offset or a gain error of up to 0.4
  // dB on a weak peak.
  assign sum_i     = MixSumWidth'(products_s2.i_cos) + MixSumWidth'(products_s2.q_sin);
  assign sum_q     = MixSumWidth'(products_s2.q_cos) - MixSumWidth'(products_s2.i_sin);
  assign shifted_i = (sum_i >>> MixShift) + $signed(MixSumWidth'(round_up(sum_i, odd_s2)));
  assign shifted_q = (sum_q >>> MixShift) + $signed(MixSumWidth'(round_up(sum_q, odd_s2)));

  function automatic logic round_up(input logic signed [MixSumWidth-1:0] value, input logic odd);
    return value[MixShift-1] && (value[MixShift-2:0] != '0 || !odd);
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      mixed_i_s3 <= saturate(shifted_i);
      mixed_q_s3 <= saturate(shifted_q);
    end
  end

  function automatic logic signed [MixWidth-1:0] saturate(
      input logic signed [MixSumWidth-1:0] value);
    if (value > MixMax) return MixWidth'(MixMax);
    if (value < MixMin) return MixWidth'(MixMin);
    return MixWidth'(value);
  endfunction

  assign mixer_ingress_valid_o = valid_s3;
  assign mixer_ingress_i_o     = mixed_i_s3;
  assign mixer_ingress_q_o     = mixed_q_s3;

endmodule
