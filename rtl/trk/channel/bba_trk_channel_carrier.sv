// =============================================================================
// bba_trk_channel_carrier.sv : carrier NCO, mix and carrier aiding term
// =============================================================================

module bba_trk_channel_carrier
  import bba_trk_pkg::*;
  import bba_trk_channel_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                          table_carrier_valid_i,
    input logic                          table_carrier_odd_i,
    input logic signed [SampleWidth-1:0] table_carrier_i_i,
    input logic signed [SampleWidth-1:0] table_carrier_q_i,
    input nco_state_t                    state_carrier_nco_i,
    input logic        [ RatioWidth-1:0] state_carrier_ratio_i,
    input logic        [  WordWidth-1:0] control_channel_if_word_i,

    output mix_t                          carrier_dump_mix_o,
    output carrier_next_t                 carrier_dump_next_o,
    output logic signed   [WordWidth-1:0] carrier_code_aid_o
);

  localparam int unsigned RampLowWidth = 28;
  localparam int unsigned RampHighWidth = FreqWidth - RampLowWidth;
  localparam int unsigned HalfWidth = WordWidth / 2;
  localparam int unsigned LowProductWidth = RatioWidth + HalfWidth;
  localparam int unsigned HighProductWidth = RatioWidth + HalfWidth;
  localparam int unsigned AidShift = FreqFracWidth - HalfWidth;
  localparam int unsigned AidSumWidth = WordWidth + AidShift;
  localparam logic [AidSumWidth-1:0] AidRound = AidSumWidth'(1) << (AidShift - 1);

  // ===========================================================================
  // Valid chain
  // ===========================================================================
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s2 <= table_carrier_valid_i;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // ===========================================================================
  // Stage 1: carrier word and low half of the ramp
  // ===========================================================================
  nco_state_t                     nco;
  logic       [   RampLowWidth:0] ramp_low;
  logic       [ RampLowWidth-1:0] rate_low;
  logic       [    WordWidth-1:0] word_s2;
  logic       [ RampLowWidth-1:0] freq_low_s2;
  logic                           freq_carry_s2;
  logic       [RampHighWidth-1:0] freq_high_s2;
  logic                           rate_negative_s2;
  logic       [   PhaseWidth-1:0] phase_s2;
  logic       [   CycleWidth-1:0] cycles_s2;
  logic       [   RatioWidth-1:0] ratio_s2;

  assign nco      = state_carrier_nco_i;
  assign rate_low = RampLowWidth'($signed(nco.slow.rate));
  assign ramp_low = {1'b0, nco.late.freq[RampLowWidth-1:0]} + {1'b0, rate_low};

  always_ff @(posedge clk_i) begin
    if (table_carrier_valid_i) begin
      word_s2          <= nco.late.freq[FreqWidth-1-:WordWidth] + nco.slow.carrier_loop;
      freq_low_s2      <= ramp_low[RampLowWidth-1:0];
      freq_carry_s2    <= ramp_low[RampLowWidth];
      freq_high_s2     <= nco.late.freq[FreqWidth-1:RampLowWidth];
      rate_negative_s2 <= nco.slow.rate[RateWidth-1];
      phase_s2         <= nco.late.phase;
      cycles_s2        <= nco.late.cycles;
      ratio_s2         <= state_carrier_ratio_i;
    end
  end

  // ===========================================================================
  // Stage 2: word less IF, phase low half, ramp high half
  // ===========================================================================
  logic [     PhaseWidth:0] phase_sum;
  logic [RampHighWidth-1:0] freq_high_next;
  logic [    WordWidth-1:0] difference_s3;
  logic [    WordWidth-1:0] word_s3;
  logic [   PhaseWidth-1:0] phase_s3;
  logic                     phase_carry_s3;
  logic [    FreqWidth-1:0] freq_s3;
  logic [   CycleWidth-1:0] cycles_s3;
  logic [   RatioWidth-1:0] ratio_s3;

  assign phase_sum = {1'b0, phase_s2} + {1'b0, word_s2};
  assign freq_high_next = freq_high_s2 + RampHighWidth'(freq_carry_s2)
      - RampHighWidth'(rate_negative_s2);

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      difference_s3  <= word_s2 - control_channel_if_word_i;
      word_s3        <= word_s2;
      phase_s3       <= phase_sum[PhaseWidth-1:0];
      phase_carry_s3 <= phase_sum[PhaseWidth];
      freq_s3        <= {freq_high_next, freq_low_s2};
      cycles_s3      <= cycles_s2;
      ratio_s3       <= ratio_s2;
    end
  end

  // ===========================================================================
  // Stage 3: ratio partial products and cycle count
  // ===========================================================================
  logic        [ LowProductWidth-1:0] product_low;
  logic        [      RatioWidth-1:0] product_low_s4;
  logic signed [HighProductWidth-1:0] product_high_s4;
  logic        [       FreqWidth-1:0] freq_s4;
  logic        [      PhaseWidth-1:0] phase_s4;
  logic        [      CycleWidth-1:0] cycles_s4;
  logic        [      CycleWidth-1:0] word_extension;

  assign word_extension = {CycleWidth{word_s3[WordWidth-1]}};
  assign product_low = LowProductWidth'(ratio_s3) * LowProductWidth'(difference_s3[HalfWidth-1:0]);

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      product_low_s4 <= product_low[LowProductWidth-1:HalfWidth];
      product_high_s4 <= $signed({1'b0, ratio_s3}) * $signed(difference_s3[WordWidth-1:HalfWidth]);
      freq_s4 <= freq_s3;
      phase_s4 <= phase_s3;
      cycles_s4 <= cycles_s3 + word_extension + CycleWidth'(phase_carry_s3);
    end
  end

  // ===========================================================================
  // Stage 4: rounded aiding term
  // ===========================================================================
  // The low 16 bits of the low product cannot carry into bit 24, so only its
  // upper bits are kept. The sum is cut at the top of the term.
  logic signed   [AidSumWidth-1:0] aid_sum;
  logic signed   [  WordWidth-1:0] aid_s5;
  carrier_next_t                   next_s5;

  assign aid_sum = AidSumWidth'(product_low_s4) + product_high_s4 + AidRound;

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      aid_s5  <= aid_sum[AidShift+:WordWidth];
      next_s5 <= '{freq: freq_s4, phase: phase_s4, cycles: cycles_s4};
    end
  end

  logic unused_aid_fraction;
  assign unused_aid_fraction = ^{aid_sum[AidShift-1:0], product_low[HalfWidth-1:0]};

  assign carrier_code_aid_o  = aid_s5;
  assign carrier_dump_next_o = next_s5;

  // ===========================================================================
  // Mix with the phase before the update
  // ===========================================================================
  logic unused_mix_valid;

  bba_mixer u_mixer (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ingress_mixer_valid_i(table_carrier_valid_i),
      .nco_mixer_phase_i    (nco.late.phase[PhaseWidth-1-:MixPhaseWidth]),
      .ingress_mixer_i_i    (table_carrier_i_i),
      .ingress_mixer_q_i    (table_carrier_q_i),
      .ingress_mixer_odd_i  (table_carrier_odd_i),
      .mixer_ingress_valid_o(unused_mix_valid),
      .mixer_ingress_i_o    (carrier_dump_mix_o.i),
      .mixer_ingress_q_o    (carrier_dump_mix_o.q)
  );

endmodule
