// =============================================================================
// bba_trk_loop_disc.sv : normalization and PLL, FLL and DLL discriminators
// =============================================================================

module bba_trk_loop_disc
  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  active_i,
    input step_t step_i,

    input sums_t                      entry_sums_i,
    input logic                       entry_pilot_i,
    input logic signed [AccWidth-1:0] prompt_i_i,
    input logic signed [AccWidth-1:0] prompt_q_i,
    input logic                       prompt_valid_i,
    input logic                       fll_valid_i,

    output logic signed [DiscWidth-1:0] pll_o,
    output logic signed [DiscWidth-1:0] fll_o,
    output logic signed [DiscWidth-1:0] dll_o
);

  localparam int unsigned SumIndexEarly = 0;
  localparam int unsigned SumIndexPrompt = 1;
  localparam int unsigned SumIndexLate = 2;

  // Normalized values, the six sums then the previous prompt
  localparam int unsigned NormCount = 8;
  localparam int unsigned NormIe = 0;
  localparam int unsigned NormQe = 1;
  localparam int unsigned NormIp = 2;
  localparam int unsigned NormQp = 3;
  localparam int unsigned NormIl = 4;
  localparam int unsigned NormQl = 5;
  localparam int unsigned NormPreviousI = 6;
  localparam int unsigned NormPreviousQ = 7;

  localparam int unsigned MagnitudeBitsMax = AccWidth;
  localparam int unsigned DotMagnitudeWidth = DotWidth - 1;

  // Bit length of a magnitude, 0 for 0
  function automatic int unsigned bit_length_acc(input logic [MagnitudeBitsMax-1:0] value);
    int unsigned length;
    length = 0;
    for (int unsigned bit_index = 0; bit_index < MagnitudeBitsMax; bit_index++) begin
      if (value[bit_index]) begin
        length = bit_index + 1;
      end
    end
    return length;
  endfunction

  function automatic int unsigned bit_length_dot(input logic [DotMagnitudeWidth-1:0] value);
    int unsigned length;
    length = 0;
    for (int unsigned bit_index = 0; bit_index < DotMagnitudeWidth; bit_index++) begin
      if (value[bit_index]) begin
        length = bit_index + 1;
      end
    end
    return length;
  endfunction

  function automatic logic [MagnitudeBitsMax-1:0] magnitude_acc(
      input logic signed [AccWidth-1:0] value);
    return value[AccWidth-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  function automatic logic [DotMagnitudeWidth-1:0] magnitude_dot(
      input logic signed [DotWidth-1:0] value);
    return value[DotWidth-1] ? DotMagnitudeWidth'(-value) : DotMagnitudeWidth'(value);
  endfunction

  // ===========================================================================
  // Common shift
  // ===========================================================================
  logic signed [AccWidth-1:0] raw_value[NormCount];

  always_comb begin
    raw_value[NormIe]        = entry_sums_i[SumIndexEarly].i;
    raw_value[NormQe]        = entry_sums_i[SumIndexEarly].q;
    raw_value[NormIp]        = entry_sums_i[SumIndexPrompt].i;
    raw_value[NormQp]        = entry_sums_i[SumIndexPrompt].q;
    raw_value[NormIl]        = entry_sums_i[SumIndexLate].i;
    raw_value[NormQl]        = entry_sums_i[SumIndexLate].q;
    raw_value[NormPreviousI] = prompt_i_i;
    raw_value[NormPreviousQ] = prompt_q_i;
  end

  // The magnitudes are ORed, which has the bit length of the largest
  logic        [MagnitudeBitsMax-1:0] magnitude_union;
  int unsigned                        norm_length;
  logic        [  NormShiftWidth-1:0] norm_shift;
  logic        [  NormShiftWidth-1:0] norm_shift_q;

  always_comb begin
    magnitude_union = '0;
    for (int unsigned index = 0; index < NormPreviousI; index++) begin
      magnitude_union |= magnitude_acc(raw_value[index]);
    end
    if (prompt_valid_i) begin
      magnitude_union |= magnitude_acc(raw_value[NormPreviousI]);
      magnitude_union |= magnitude_acc(raw_value[NormPreviousQ]);
    end
    norm_length = bit_length_acc(magnitude_union);
    norm_shift  = '0;
    if (norm_length > NormWidth - 1) begin
      norm_shift = NormShiftWidth'(norm_length - (NormWidth - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepScale)) begin
      norm_shift_q <= norm_shift;
    end
  end

  // ===========================================================================
  // Normalized values
  // ===========================================================================
  logic signed [NormWidth-1:0] norm_value_q[NormCount];

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepNorm)) begin
      for (int unsigned index = 0; index < NormCount; index++) begin
        norm_value_q[index] <= NormWidth'(raw_value[index] >>> norm_shift_q);
      end
    end
  end

  // ===========================================================================
  // FLL vector
  // ===========================================================================
  // dot = Ip' IP + Qp' QP and cross = Ip' QP - Qp' IP
  logic signed [LockSquareWidth-1:0] fll_product_q[4];
  logic signed [       DotWidth-1:0] fll_dot_q;
  logic signed [       DotWidth-1:0] fll_cross_q;
  logic        [  FllShiftWidth-1:0] fll_shift;
  logic        [  FllShiftWidth-1:0] fll_shift_q;
  logic signed [      NormWidth-1:0] fll_x_q;
  logic signed [      NormWidth-1:0] fll_y_q;
  int unsigned                       fll_length;

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepIssueP)) begin
      fll_product_q[0] <= norm_value_q[NormPreviousI] * norm_value_q[NormIp];
      fll_product_q[1] <= norm_value_q[NormPreviousQ] * norm_value_q[NormQp];
      fll_product_q[2] <= norm_value_q[NormPreviousI] * norm_value_q[NormQp];
      fll_product_q[3] <= norm_value_q[NormPreviousQ] * norm_value_q[NormIp];
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepIssueE)) begin
      fll_dot_q   <= DotWidth'(fll_product_q[0]) + DotWidth'(fll_product_q[1]);
      fll_cross_q <= DotWidth'(fll_product_q[2]) - DotWidth'(fll_product_q[3]);
    end
  end

  always_comb begin
    fll_length = bit_length_dot(magnitude_dot(fll_dot_q) | magnitude_dot(fll_cross_q));
    fll_shift  = '0;
    if (fll_length > NormWidth - 1) begin
      fll_shift = FllShiftWidth'(fll_length - (NormWidth - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepIssueL)) begin
      fll_shift_q <= fll_shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepFllNorm)) begin
      fll_x_q <= NormWidth'(fll_dot_q >>> fll_shift_q);
      fll_y_q <= NormWidth'(fll_cross_q >>> fll_shift_q);
    end
  end

  // ===========================================================================
  // CORDIC
  // ===========================================================================
  // Prompt and FLL in the channel's mode, early and late in pilot mode
  logic                             cordic_valid;
  logic signed [     NormWidth-1:0] cordic_x;
  logic signed [     NormWidth-1:0] cordic_y;
  logic                             cordic_pilot;
  logic signed [     DiscWidth-1:0] cordic_angle;
  logic        [MagnitudeWidth-1:0] cordic_magnitude;

  always_comb begin
    cordic_valid = 1'b0;
    cordic_x     = norm_value_q[NormIp];
    cordic_y     = norm_value_q[NormQp];
    cordic_pilot = entry_pilot_i;
    if (active_i) begin
      case (step_i)
        StepIssueP: begin
          cordic_valid = 1'b1;
        end
        StepIssueE: begin
          cordic_valid = 1'b1;
          cordic_x     = norm_value_q[NormIe];
          cordic_y     = norm_value_q[NormQe];
          cordic_pilot = 1'b1;
        end
        StepIssueL: begin
          cordic_valid = 1'b1;
          cordic_x     = norm_value_q[NormIl];
          cordic_y     = norm_value_q[NormQl];
          cordic_pilot = 1'b1;
        end
        StepIssueF: begin
          cordic_valid = 1'b1;
          cordic_x     = fll_x_q;
          cordic_y     = fll_y_q;
        end
        default: begin
          cordic_valid = 1'b0;
        end
      endcase
    end
  end

  bba_trk_loop_cordic u_cordic (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_valid_i     (cordic_valid),
      .issue_x_i         (cordic_x),
      .issue_y_i         (cordic_y),
      .issue_pilot_i     (cordic_pilot),
      .result_angle_o    (cordic_angle),
      .result_magnitude_o(cordic_magnitude)
  );

  // ===========================================================================
  // PLL and FLL angles
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepAngleP)) begin
      pll_o <= cordic_angle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepAngleF)) begin
      fll_o <= fll_valid_i ? cordic_angle : '0;
    end
  end

  // ===========================================================================
  // DLL ratio
  // ===========================================================================
  // floor(|num| 2^15 / den) by restoring division, one quotient bit a step.
  // The first bit is 1 only for |num| = den, which the clamp takes to 32767.
  logic        [  MagnitudeWidth-1:0] early_magnitude_q;
  logic                               dll_negative_q;
  logic        [DenominatorWidth-1:0] dll_denominator_q;
  logic        [  RemainderWidth-1:0] dll_remainder_q;
  logic        [   QuotientWidth-1:0] dll_quotient_q;
  logic        [  RemainderWidth-1:0] dll_difference;
  logic                               dll_bit;
  logic                               dll_divide_step;
  logic signed [       DiscWidth-1:0] dll_clamped;

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepMagE)) begin
      early_magnitude_q <= cordic_magnitude;
    end
  end

  assign dll_divide_step = active_i && (step_i >= StepDivide) && (step_i < StepDllSign);
  assign dll_difference  = dll_remainder_q - RemainderWidth'(dll_denominator_q);
  assign dll_bit         = !dll_difference[RemainderWidth-1];

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepMagL)) begin
      dll_negative_q <= early_magnitude_q < cordic_magnitude;
      dll_denominator_q <= DenominatorWidth'(early_magnitude_q) +
          DenominatorWidth'(cordic_magnitude);
      dll_remainder_q   <= (early_magnitude_q < cordic_magnitude) ?
          RemainderWidth'(cordic_magnitude - early_magnitude_q) :
          RemainderWidth'(early_magnitude_q - cordic_magnitude);
    end else if (dll_divide_step) begin
      dll_remainder_q <= {
        dll_bit ? dll_difference[RemainderWidth-2:0] : dll_remainder_q[RemainderWidth-2:0], 1'b0
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (dll_divide_step) begin
      dll_quotient_q <= {dll_quotient_q[QuotientWidth-2:0], dll_bit};
    end
  end

  always_comb begin
    dll_clamped = $signed(dll_quotient_q);
    if (dll_quotient_q[QuotientWidth-1]) begin
      dll_clamped = {1'b0, {(DiscWidth - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepDllSign)) begin
      if (dll_denominator_q == '0) begin
        dll_o <= '0;
      end else begin
        dll_o <= dll_negative_q ? -dll_clamped : dll_clamped;
      end
    end
  end

endmodule
