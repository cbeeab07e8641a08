// =============================================================================
// bba_carrier_nco.sv : carrier phase and frequency accumulators
// =============================================================================

module bba_carrier_nco
  import bba_pkg::*;
#(
    parameter bit DopplerRateEnable = 1'b1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             ingress_nco_load_i,
    input  logic                             ingress_nco_step_i,
    input  logic signed [     FreqWidth-1:0] ingress_nco_freq_i,
    input  logic signed [     RateWidth-1:0] ingress_nco_rate_i,
    output logic        [SineIndexWidth+1:0] nco_mixer_phase_o
);

  localparam int unsigned TableAddrWidth = SineIndexWidth + 2;

  // ===========================================================================
  // Accumulator state
  // ===========================================================================
  // The 56-bit frequency word is kept as an integer and a fraction part, and
  // each sample's update runs over the two cycles after the step: phase and
  // fraction first, then the integer part with the fraction carry. Steps are
  // a whole sample period apart, so the update is finished before the next.
  logic [    PhaseWidth-1:0] phase_q;
  logic [     FreqWidth-1:0] freq_integer_q;
  logic                      advance_q;
  logic                      carry_q;
  logic [TableAddrWidth-1:0] phase_out_q;

  // Update sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q <= 1'b0;
      carry_q   <= 1'b0;
    end else begin
      advance_q <= ingress_nco_step_i;
      carry_q   <= advance_q;
    end
  end

  // Phase of the sample being stepped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_out_q <= '0;
    end else if (ingress_nco_step_i) begin
      phase_out_q <= ingress_nco_load_i ? '0 : phase_q[PhaseWidth-1-:TableAddrWidth];
    end
  end

  // Phase accumulator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (ingress_nco_load_i) begin
      phase_q <= '0;
    end else if (advance_q) begin
      phase_q <= phase_q + freq_integer_q;
    end
  end

  // ===========================================================================
  // Frequency word
  // ===========================================================================
  if (DopplerRateEnable) begin : gen_rate
    localparam int unsigned FreqWordWidth = FreqWidth + FreqFracWidth;

    logic signed [    RateWidth-1:0] rate_q;
    logic        [FreqWordWidth-1:0] rate_word;
    logic        [FreqFracWidth-1:0] freq_fraction_q;
    logic                            fraction_carry_q;

    assign rate_word = FreqWordWidth'(rate_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rate_q <= '0;
      end else if (ingress_nco_load_i) begin
        rate_q <= ingress_nco_rate_i;
      end
    end

    // Fraction part and its carry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        freq_fraction_q  <= '0;
        fraction_carry_q <= 1'b0;
      end else if (ingress_nco_load_i) begin
        freq_fraction_q  <= '0;
        fraction_carry_q <= 1'b0;
      end else if (advance_q) begin
        {fraction_carry_q, freq_fraction_q} <= {1'b0, freq_fraction_q} +
                                               {1'b0, rate_word[FreqFracWidth-1:0]};
      end
    end

    // Integer part
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        freq_integer_q <= '0;
      end else if (ingress_nco_load_i) begin
        freq_integer_q <= ingress_nco_freq_i;
      end else if (carry_q) begin
        freq_integer_q <= freq_integer_q + rate_word[FreqWordWidth-1:FreqFracWidth] +
                          FreqWidth'(fraction_carry_q);
      end
    end
  end else begin : gen_no_rate
    logic unused_rate;
    assign unused_rate = ^{ingress_nco_rate_i, carry_q};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        freq_integer_q <= '0;
      end else if (ingress_nco_load_i) begin
        freq_integer_q <= ingress_nco_freq_i;
      end
    end
  end

  assign nco_mixer_phase_o = phase_out_q;

endmodule
