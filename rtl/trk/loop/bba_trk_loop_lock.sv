// =============================================================================
// bba_trk_loop_lock.sv : lock detectors and stage machine
// =============================================================================

module bba_trk_loop_lock
  import bba_trk_pkg::*;
  import bba_trk_loop_pkg::*;
(
    input logic clk_i,

    input logic  active_i,
    input step_t step_i,

    input logic signed [        AccWidth-1:0] prompt_i_i,
    input logic signed [        AccWidth-1:0] prompt_q_i,
    input logic                               auto_stage_i,
    input logic                               force_stage_i,
    input logic        [FilterShiftWidth-1:0] filter_shift_i,
    input logic        [                 7:0] phase_fraction_i,
    input logic        [  LockCountWidth-1:0] promote_i,
    input logic        [  LockCountWidth-1:0] demote_i,
    input logic        [                15:0] freq_level_i,
    input logic        [       LockWidth-1:0] signal_level_i,
    input logic                               fll_valid_i,
    input logic signed [       DiscWidth-1:0] fll_i,
    input logic signed [       LockWidth-1:0] ld_i,
    input logic        [       LockWidth-1:0] lp_i,
    input logic        [   LockFreqWidth-1:0] lf_i,
    input logic                               stage_i,
    input logic        [  LockCountWidth-1:0] cp_i,
    input logic        [  LockCountWidth-1:0] cd_i,
    input logic        [  LockCountWidth-1:0] cl_i,

    output logic signed [     LockWidth-1:0] ld_o,
    output logic        [     LockWidth-1:0] lp_o,
    output logic        [ LockFreqWidth-1:0] lf_o,
    output logic                             stage_o,
    output logic        [LockCountWidth-1:0] cp_o,
    output logic        [LockCountWidth-1:0] cd_o,
    output logic        [LockCountWidth-1:0] cl_o,
    output logic                             lost_o,
    output logic                             phase_lock_o,
    output logic                             freq_lock_o
);

  localparam int unsigned ShiftedWidth = AccWidth - LockInputShift;
  localparam int unsigned PowerWidth = LockSquareWidth + 1;
  localparam int unsigned FreqErrorWidth = LockFreqWidth;

  localparam logic signed [ShiftedWidth-1:0] InputMax = (1 <<< (NormWidth - 1)) - 1;
  localparam logic signed [ShiftedWidth-1:0] InputMin = -(1 <<< (NormWidth - 1));

  function automatic logic signed [NormWidth-1:0] lock_input(
      input logic signed [AccWidth-1:0] value);
    logic signed [ShiftedWidth-1:0] shifted;
    shifted = ShiftedWidth'(value >>> LockInputShift);
    if (shifted > InputMax) begin
      return NormWidth'(InputMax);
    end else if (shifted < InputMin) begin
      return NormWidth'(InputMin);
    end
    return NormWidth'(shifted);
  endfunction

  function automatic logic [LockCountWidth-1:0] count_up(input logic [LockCountWidth-1:0] count);
    return (count == CountMax) ? count : count + 1'b1;
  endfunction

  // ===========================================================================
  // Phase and power filters
  // ===========================================================================
  logic signed [      NormWidth-1:0] input_i_q;
  logic signed [      NormWidth-1:0] input_q_q;
  logic signed [LockSquareWidth-1:0] square_i_q;
  logic signed [LockSquareWidth-1:0] square_q_q;
  logic signed [     PowerWidth-1:0] diff_target_q;
  logic signed [     PowerWidth-1:0] power_target_q;
  logic signed [  LockStepWidth-1:0] diff_step_q;
  logic signed [  LockStepWidth-1:0] power_step_q;
  logic signed [      LockWidth-1:0] diff_next;
  logic        [      LockWidth-1:0] power_next;

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepScale)) begin
      input_i_q <= lock_input(prompt_i_i);
      input_q_q <= lock_input(prompt_q_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepNorm)) begin
      square_i_q <= input_i_q * input_i_q;
      square_q_q <= input_q_q * input_q_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepIssueP)) begin
      diff_target_q  <= PowerWidth'(square_i_q) - PowerWidth'(square_q_q);
      power_target_q <= PowerWidth'(square_i_q) + PowerWidth'(square_q_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepIssueE)) begin
      diff_step_q  <= LockStepWidth'(diff_target_q) - LockStepWidth'(ld_i);
      power_step_q <= LockStepWidth'(power_target_q) - LockStepWidth'({1'b0, lp_i});
    end
  end

  // Both filters stay between their old value and their target, so the
  // steps are cut back to 32 bits without a clamp
  assign diff_next = LockWidth'(LockStepWidth'(ld_i) + (diff_step_q >>> filter_shift_i));
  assign power_next = LockWidth'($signed(
      LockStepWidth'({1'b0, lp_i})
  ) + (power_step_q >>> filter_shift_i));

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepIssueL)) begin
      ld_o <= diff_next;
      lp_o <= power_next;
    end
  end

  // ===========================================================================
  // Phase lock and signal presence
  // ===========================================================================
  // ld 2^8 > PHASE_FRACTION lp
  logic        [PhaseCompareWidth-1:0] fraction_power_q;
  logic signed [PhaseCompareWidth-1:0] diff_scaled;
  logic                                present_q;

  assign diff_scaled = PhaseCompareWidth'(ld_o) <<< 8;

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepFllNorm)) begin
      fraction_power_q <= PhaseCompareWidth'(phase_fraction_i) * PhaseCompareWidth'(lp_o);
      present_q        <= lp_o > signal_level_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepIssueF)) begin
      phase_lock_o <= diff_scaled > $signed(fraction_power_q);
    end
  end

  // ===========================================================================
  // Frequency filter and lock
  // ===========================================================================
  logic        [        DiscWidth-1:0] freq_magnitude;
  logic        [   FreqErrorWidth-1:0] freq_error;
  logic signed [LockFreqStepWidth-1:0] freq_step_q;
  logic        [    LockFreqWidth-1:0] freq_next;

  // |ef| of -32768 is 2^15, which the unsigned magnitude holds
  assign freq_magnitude = (fll_i < 0) ? $unsigned(-fll_i) : $unsigned(fll_i);
  assign freq_error = {freq_magnitude, 8'b0};
  assign freq_next = LockFreqWidth'($signed(
      LockFreqStepWidth'({1'b0, lf_i})
  ) + (freq_step_q >>> filter_shift_i));

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepFreqDiff)) begin
      freq_step_q <= $signed(LockFreqStepWidth'(freq_error)) - $signed(LockFreqStepWidth'(lf_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepFreqUpdate)) begin
      // The first valid FLL of a run loads the filter, so that an empty
      // filter never reads as frequency lock
      if (!fll_valid_i) begin
        lf_o <= lf_i;
      end else if (lf_i == '0) begin
        lf_o <= freq_error;
      end else begin
        lf_o <= freq_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepFreqLock)) begin
      freq_lock_o <= fll_valid_i && (lf_o[LockFreqWidth-1:8] < freq_level_i);
    end
  end

  // ===========================================================================
  // Stage machine
  // ===========================================================================
  logic [LockCountWidth-1:0] promote_count;
  logic [LockCountWidth-1:0] demote_count;
  logic [LockCountWidth-1:0] cp_next;
  logic [LockCountWidth-1:0] cd_next;
  logic [LockCountWidth-1:0] cl_next;
  logic                      stage_next;

  always_comb begin
    promote_count = (promote_i == '0) ? LockCountWidth'(1) : promote_i;
    demote_count  = (demote_i == '0) ? LockCountWidth'(1) : demote_i;

    cp_next       = freq_lock_o ? count_up(cp_i) : '0;
    cd_next       = (!freq_lock_o && !phase_lock_o) ? count_up(cd_i) : '0;
    cl_next       = !present_q ? count_up(cl_i) : '0;

    stage_next    = stage_i;
    if (auto_stage_i) begin
      if (!stage_i && (cp_next >= promote_count)) begin
        stage_next = 1'b1;
      end else if (stage_i && (cd_next >= demote_count)) begin
        stage_next = 1'b0;
      end
      if (stage_next != stage_i) begin
        cp_next = '0;
        cd_next = '0;
      end
    end else begin
      stage_next = force_stage_i;
      cp_next    = '0;
      cd_next    = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_at(active_i, step_i, StepStage)) begin
      stage_o <= stage_next;
      cp_o    <= cp_next;
      cd_o    <= cd_next;
      cl_o    <= cl_next;
      lost_o  <= cl_next >= demote_count;
    end
  end

endmodule
