// =============================================================================
// bba_im_notch_stage.sv : one notch stage, state and write-back
// =============================================================================

module bba_im_notch_stage
  import bba_im_pkg::*;
  import bba_im_notch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       run_i,
    input logic       [SlotWidth-1:0] step_i,
    input notch_cfg_t                 notch_stage_cfg_i,
    input logic                       blank_i,
    input logic                       restart_i,

    input  stage_value_t cascade_stage_x_i,
    output stage_value_t stage_cascade_x_o,
    output acc_value_t   stage_notch_take_o,
    input  acc_value_t   notch_stage_later_i,

    output mult_request_t  stage_mult_request_o,
    input  mult_result_t   mult_stage_result_i,
    output ratio_request_t stage_ratio_request_o,
    input  ratio_result_t  ratio_stage_result_i,

    output stage_state_t stage_notch_state_o
);

  // ===========================================================================
  // Steps and mode
  // ===========================================================================
  logic prepare;
  logic cascade;
  logic adapt;
  logic shift;
  logic candidate;
  logic power_sum;
  logic average_x;
  logic average_y;
  logic average_x_done;
  logic average_y_done;
  logic ratio;
  logic limit;
  logic filter;
  logic accumulate;
  logic accumulate_done;
  logic decide;
  logic predict;
  logic squares_xy;
  logic squares_za;

  assign prepare         = run_i && (step_i == SlotWidth'(StepPrepare));
  assign cascade         = run_i && (step_i == SlotWidth'(StepCascade));
  assign adapt           = run_i && (step_i == SlotWidth'(StepAdapt));
  assign shift           = run_i && (step_i == SlotWidth'(StepShift));
  assign squares_xy      = run_i && (step_i == SlotWidth'(StepSquaresXy));
  assign candidate       = run_i && (step_i == SlotWidth'(StepCandidate));
  assign power_sum       = run_i && (step_i == SlotWidth'(StepPowerSum));
  assign average_x       = run_i && (step_i == SlotWidth'(StepAverageX));
  assign average_y       = run_i && (step_i == SlotWidth'(StepAverageY));
  assign squares_za      = run_i && (step_i == SlotWidth'(StepSquaresZa));
  assign average_x_done  = run_i && (step_i == SlotWidth'(StepAverageXDone));
  assign average_y_done  = run_i && (step_i == SlotWidth'(StepAverageYDone));
  assign ratio           = run_i && (step_i == SlotWidth'(StepRatio));
  assign limit           = run_i && (step_i == SlotWidth'(StepLimit));
  assign filter          = run_i && (step_i == SlotWidth'(StepFilter));
  assign accumulate      = run_i && (step_i == SlotWidth'(StepAccumulate));
  assign accumulate_done = run_i && (step_i == SlotWidth'(StepAccumulateDone));
  assign decide          = run_i && (step_i == SlotWidth'(StepDecide));
  assign predict         = run_i && (step_i == SlotWidth'(StepPredict));

  logic active;
  logic update;
  logic init;

  assign active = (notch_stage_cfg_i.mode == ModeOn) || (notch_stage_cfg_i.mode == ModeAuto);
  assign update = active && !blank_i;
  assign init   = prepare && (restart_i || !active);

  // ===========================================================================
  // Stage state
  // ===========================================================================
  zero_value_t                   zero_q;
  acc_value_t                    last_a_q;
  acc_value_t                    predict_q;
  logic        [   AvgWidth-1:0] avg_x_q;
  logic        [   AvgWidth-1:0] avg_y_q;
  logic        [AccAvgWidth-1:0] avg_a_q;
  logic        [  WarmWidth-1:0] warm_q;
  logic                          warm_ready_q;
  logic                          engaged_q;
  logic                          change_q;

  zero_value_t                   zero_init;

  assign zero_init.re = {notch_stage_cfg_i.zero_i, SeedShift'(0)};
  assign zero_init.im = {notch_stage_cfg_i.zero_q, SeedShift'(0)};

  // ===========================================================================
  // Prepare: rnd(p, b), p - rnd(p, b), the step shift and later takes
  // ===========================================================================
  // A restart clears the state at the end of this step, so the prediction and
  // the |a|^2 average that this step reads are masked here.
  typedef logic signed [ShiftWidth+1:0] step_sum_t;
  typedef logic signed [AccWidth:0] rounding_t;

  acc_value_t                   predict_used;
  rounding_t                    rounding_half;
  rounding_t                    rounding_re;
  rounding_t                    rounding_im;
  acc_value_t                   shifted;
  acc_value_t                   pole;
  logic       [AccAvgWidth-1:0] avg_a_used;
  logic       [ ShiftWidth-1:0] lead;
  step_sum_t                    step_sum;
  acc_value_t                   shifted_q;
  acc_value_t                   pole_q;
  logic       [ ShiftWidth-1:0] step_shift_q;
  acc_value_t                   later_q;

  assign predict_used = restart_i ? '0 : predict_q;
  assign avg_a_used = restart_i ? '0 : avg_a_q;

  // p + 2^(b-1) is summed one bit wider, since it can leave the width of p
  assign rounding_half = rounding_t'(1) <<< (notch_stage_cfg_i.width - WidthFieldWidth'(1));
  assign rounding_re = rounding_t'(predict_used.re) + rounding_half;
  assign rounding_im = rounding_t'(predict_used.im) + rounding_half;
  assign shifted.re = AccWidth'(rounding_re >>> notch_stage_cfg_i.width);
  assign shifted.im = AccWidth'(rounding_im >>> notch_stage_cfg_i.width);
  assign pole.re = predict_used.re - shifted.re;
  assign pole.im = predict_used.im - shifted.im;

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = AvgFracWidth; bit_index < AccAvgWidth; bit_index++) begin
      if (avg_a_used[bit_index]) begin
        lead = ShiftWidth'(bit_index - AvgFracWidth);
      end
    end
  end

  assign step_sum = step_sum_t'(lead) + step_sum_t'(notch_stage_cfg_i.step) - step_sum_t'(StepBase);

  always_ff @(posedge clk_i) begin
    if (prepare) begin
      shifted_q <= shifted;
      pole_q <= pole;
      step_shift_q <= (step_sum < 0) ? '0 : step_sum[ShiftWidth-1:0];
      later_q <= notch_stage_later_i;
    end
  end

  // ===========================================================================
  // Cascade: a, y and the stage output
  // ===========================================================================
  localparam int unsigned WideWidth = AccWidth + 1;

  typedef logic signed [WideWidth-1:0] wide_t;

  stage_value_t x;
  wide_t        a_wide_re;
  wide_t        a_wide_im;
  wide_t        y_wide_re;
  wide_t        y_wide_im;
  acc_value_t   a;
  stage_value_t y;
  stage_value_t error;
  stage_value_t out;
  logic         pass_y;

  assign x = cascade_stage_x_i;

  assign a_wide_re = blank_i ? wide_t'(predict_q.re) : wide_t'(x.re) + wide_t'(pole_q.re);
  assign a_wide_im = blank_i ? wide_t'(predict_q.im) : wide_t'(x.im) + wide_t'(pole_q.im);
  assign y_wide_re = wide_t'(x.re) - wide_t'(shifted_q.re);
  assign y_wide_im = wide_t'(x.im) - wide_t'(shifted_q.im);

  assign a.re = a_wide_re[AccWidth-1:0];
  assign a.im = a_wide_im[AccWidth-1:0];
  assign y.re = y_wide_re[StageWidth-1:0];
  assign y.im = y_wide_im[StageWidth-1:0];

  // An engaged stage adapts on the bank output, which is its y less what the
  // later stages take away
  assign error.re = engaged_q ? y.re - StageWidth'(later_q.re) : y.re;
  assign error.im = engaged_q ? y.im - StageWidth'(later_q.im) : y.im;

  assign pass_y = (notch_stage_cfg_i.mode == ModeOn) || ((notch_stage_cfg_i.mode == ModeAuto) && engaged_q);

  // Earlier stages read the take before this stage's own prepare step, so it
  // is formed from the restart-masked prediction and the engagement held
  // from the previous sample.
  assign stage_notch_take_o = pass_y ? shifted : '0;

  always_comb begin
    if (blank_i) begin
      out = '0;
    end else if (pass_y) begin
      out = y;
    end else begin
      out = x;
    end
  end

  stage_value_t y_q;
  stage_value_t error_q;
  acc_value_t   a_q;
  stage_value_t out_q;

  always_ff @(posedge clk_i) begin
    if (cascade) begin
      y_q     <= y;
      error_q <= error;
      a_q     <= a;
      out_q   <= out;
    end
  end

  assign stage_cascade_x_o = out_q;

  // ===========================================================================
  // Multiplier requests
  // ===========================================================================
  // Every slot of the stage is issued in every mode, so the schedule never
  // depends on the settings. Unused products are dropped. The stage input
  // holds from the cascade step to the next entry, so the squares read x
  // straight from it.
  zero_value_t candidate_q;

  always_comb begin
    stage_mult_request_o = '0;
    if (adapt) begin
      stage_mult_request_o.valid    = 1'b1;
      stage_mult_request_o.subtract = 2'b10;
      stage_mult_request_o.left[0]  = operand_t'(error_q.re);
      stage_mult_request_o.right[0] = operand_t'(last_a_q.re);
      stage_mult_request_o.left[1]  = operand_t'(error_q.im);
      stage_mult_request_o.right[1] = operand_t'(last_a_q.im);
      stage_mult_request_o.left[2]  = operand_t'(error_q.im);
      stage_mult_request_o.right[2] = operand_t'(last_a_q.re);
      stage_mult_request_o.left[3]  = operand_t'(error_q.re);
      stage_mult_request_o.right[3] = operand_t'(last_a_q.im);
    end else if (squares_xy) begin
      stage_mult_request_o.valid    = 1'b1;
      stage_mult_request_o.left[0]  = operand_t'(x.re);
      stage_mult_request_o.right[0] = operand_t'(x.re);
      stage_mult_request_o.left[1]  = operand_t'(x.im);
      stage_mult_request_o.right[1] = operand_t'(x.im);
      stage_mult_request_o.left[2]  = operand_t'(y_q.re);
      stage_mult_request_o.right[2] = operand_t'(y_q.re);
      stage_mult_request_o.left[3]  = operand_t'(y_q.im);
      stage_mult_request_o.right[3] = operand_t'(y_q.im);
    end else if (squares_za) begin
      stage_mult_request_o.valid    = 1'b1;
      stage_mult_request_o.left[0]  = operand_t'(candidate_q.re);
      stage_mult_request_o.right[0] = operand_t'(candidate_q.re);
      stage_mult_request_o.left[1]  = operand_t'(candidate_q.im);
      stage_mult_request_o.right[1] = operand_t'(candidate_q.im);
      stage_mult_request_o.left[2]  = operand_t'(last_a_q.re);
      stage_mult_request_o.right[2] = operand_t'(last_a_q.re);
      stage_mult_request_o.left[3]  = operand_t'(last_a_q.im);
      stage_mult_request_o.right[3] = operand_t'(last_a_q.im);
    end else if (filter) begin
      stage_mult_request_o.valid    = 1'b1;
      stage_mult_request_o.subtract = 2'b01;
      stage_mult_request_o.round    = 1'b1;
      stage_mult_request_o.left[0]  = operand_t'(zero_q.re);
      stage_mult_request_o.right[0] = operand_t'(last_a_q.re);
      stage_mult_request_o.left[1]  = operand_t'(zero_q.im);
      stage_mult_request_o.right[1] = operand_t'(last_a_q.im);
      stage_mult_request_o.left[2]  = operand_t'(zero_q.re);
      stage_mult_request_o.right[2] = operand_t'(last_a_q.im);
      stage_mult_request_o.left[3]  = operand_t'(zero_q.im);
      stage_mult_request_o.right[3] = operand_t'(last_a_q.re);
    end
  end

  product_sum_t [MultSums-1:0] result_sum;

  assign result_sum = mult_stage_result_i.sum;

  // ===========================================================================
  // Adaptation: g = u conj(a'), then rnd(g, s) added to z
  // ===========================================================================
  typedef logic signed [ProductSumWidth:0] doubled_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [CandidateWidth-1:0] candidate_sum_t;

  // fdiv(2g, 2^s) is clamped to 27 bits. Beyond that z + rnd(g, s) saturates
  // either way, since |z| < 2^23.
  function automatic term_t clamp_term(doubled_t value);
    doubled_t high_limit;
    doubled_t low_limit;
    high_limit = doubled_t'({1'b0, {(TermWidth - 1) {1'b1}}});
    low_limit  = ~high_limit;
    if (value > high_limit) begin
      clamp_term = {1'b0, {(TermWidth - 1) {1'b1}}};
    end else if (value < low_limit) begin
      clamp_term = {1'b1, {(TermWidth - 1) {1'b0}}};
    end else begin
      clamp_term = value[TermWidth-1:0];
    end
  endfunction

  term_t term_re_q;
  term_t term_im_q;

  always_ff @(posedge clk_i) begin
    if (shift) begin
      term_re_q <= clamp_term($signed({result_sum[0], 1'b0}) >>> step_shift_q);
      term_im_q <= clamp_term($signed({result_sum[1], 1'b0}) >>> step_shift_q);
    end
  end

  // zc = sat(fdiv(2z + fdiv(2g, 2^s) + 1, 2)), which equals sat(z + rnd(g, s))
  function automatic logic signed [ZeroWidth-1:0] candidate_part(logic signed [ZeroWidth-1:0] zero,
                                                                 term_t term);
    candidate_sum_t sum;
    candidate_sum_t half;
    sum  = candidate_sum_t'($signed({zero, 1'b1})) + candidate_sum_t'(term);
    half = sum >>> 1;
    if (half > candidate_sum_t'($signed({1'b0, {(ZeroWidth - 1) {1'b1}}}))) begin
      candidate_part = {1'b0, {(ZeroWidth - 1) {1'b1}}};
    end else if (half < candidate_sum_t'($signed({1'b1, {(ZeroWidth - 1) {1'b0}}}))) begin
      candidate_part = {1'b1, {(ZeroWidth - 1) {1'b0}}};
    end else begin
      candidate_part = half[ZeroWidth-1:0];
    end
  endfunction

  always_ff @(posedge clk_i) begin
    if (candidate) begin
      candidate_q.re <= candidate_part(zero_q.re, term_re_q);
      candidate_q.im <= candidate_part(zero_q.im, term_im_q);
    end
  end

  // ===========================================================================
  // Zero limit
  // ===========================================================================
  logic        [ZeroPowerWidth-1:0] candidate_power;
  logic                             candidate_inside;
  zero_value_t                      zero_shrunk;

  assign candidate_power  = ZeroPowerWidth'(result_sum[0]);
  assign candidate_inside = candidate_power <= ZeroPowerLimit;
  assign zero_shrunk.re   = zero_q.re - (zero_q.re >>> ShrinkShift);
  assign zero_shrunk.im   = zero_q.im - (zero_q.im >>> ShrinkShift);

  // ===========================================================================
  // Powers and averages
  // ===========================================================================
  logic [StagePowerWidth-1:0] power_x_q;
  logic [StagePowerWidth-1:0] power_y_q;
  logic [  AccPowerWidth-1:0] power_a_q;

  always_ff @(posedge clk_i) begin
    if (power_sum) begin
      power_x_q <= StagePowerWidth'(result_sum[0]);
      power_y_q <= StagePowerWidth'(result_sum[1]);
    end
    if (limit) begin
      power_a_q <= AccPowerWidth'(result_sum[1]);
    end
  end

  // One average unit per stage takes Ax, Ay and Aa in three different steps
  logic                     average_start;
  logic [  AccAvgWidth-1:0] average_old;
  logic [AccPowerWidth-1:0] average_power;
  logic [  AccAvgWidth-1:0] average_new;

  assign average_start = average_x || average_y || accumulate;

  always_comb begin
    if (accumulate) begin
      average_old   = avg_a_q;
      average_power = power_a_q;
    end else if (average_y) begin
      average_old   = AccAvgWidth'(avg_y_q);
      average_power = AccPowerWidth'(power_y_q);
    end else begin
      average_old   = AccAvgWidth'(avg_x_q);
      average_power = AccPowerWidth'(power_x_q);
    end
  end

  bba_im_notch_average #(
      .Width      (AccAvgWidth),
      .SquareWidth(AccPowerWidth)
  ) u_average (
      .clk_i                (clk_i),
      .stage_average_start_i(average_start),
      .stage_average_old_i  (average_old),
      .stage_average_power_i(average_power),
      .stage_average_shift_i(notch_stage_cfg_i.average),
      .average_stage_new_o  (average_new)
  );

  // ===========================================================================
  // Warm count and engagement
  // ===========================================================================
  localparam logic [WarmWidth-1:0] WarmMax = WarmWidth'(4) << AverageMax;

  logic [WarmWidth-1:0] warm_next;
  logic [WarmWidth-1:0] warm_needed;
  logic                 engaged_next;

  assign warm_next   = (warm_q >= WarmMax) ? WarmMax : warm_q + WarmWidth'(1);
  assign warm_needed = WarmWidth'(4) << notch_stage_cfg_i.average;

  always_comb begin
    stage_ratio_request_o = '0;
    if (ratio) begin
      stage_ratio_request_o.valid = 1'b1;
      stage_ratio_request_o.avg_x = avg_x_q;
      stage_ratio_request_o.avg_y = avg_y_q;
      stage_ratio_request_o.ratio = engaged_q ? notch_stage_cfg_i.release_ratio : notch_stage_cfg_i.engage;
    end
  end

  always_comb begin
    engaged_next = engaged_q;
    if (warm_ready_q) begin
      if (engaged_q) begin
        engaged_next = !ratio_stage_result_i.below;
      end else begin
        engaged_next = ratio_stage_result_i.above;
      end
    end
  end

  // ===========================================================================
  // Prediction for the next sample
  // ===========================================================================
  acc_value_t predict_next;

  assign predict_next.re = AccWidth'(result_sum[0] >>> PredictShift);
  assign predict_next.im = AccWidth'(result_sum[1] >>> PredictShift);

  // ===========================================================================
  // State write-back
  // ===========================================================================
  logic write_zero;
  logic write_last_a;
  logic write_avg_x;
  logic write_avg_y;
  logic write_avg_a;
  logic write_engaged;

  assign write_zero    = init || (limit && update);
  assign write_last_a  = init || (adapt && active);
  assign write_avg_x   = init || (average_x_done && update);
  assign write_avg_y   = init || (average_y_done && update);
  assign write_avg_a   = init || (accumulate_done && update);
  assign write_engaged = init || (decide && update);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= '0;
    end else if (write_zero) begin
      if (init) begin
        zero_q <= zero_init;
      end else if (candidate_inside) begin
        zero_q <= candidate_q;
      end else begin
        zero_q <= zero_shrunk;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_a_q <= '0;
    end else if (write_last_a) begin
      last_a_q <= init ? '0 : a_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      predict_q <= '0;
    end else if (init || predict) begin
      predict_q <= init ? '0 : predict_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_x_q <= '0;
    end else if (write_avg_x) begin
      avg_x_q <= init ? '0 : average_new[AvgWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_y_q      <= '0;
      warm_q       <= '0;
      warm_ready_q <= 1'b0;
    end else if (write_avg_y) begin
      avg_y_q      <= init ? '0 : average_new[AvgWidth-1:0];
      warm_q       <= init ? '0 : warm_next;
      warm_ready_q <= !init && (warm_next >= warm_needed);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_a_q <= '0;
    end else if (write_avg_a) begin
      avg_a_q <= init ? '0 : average_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engaged_q <= 1'b0;
    end else if (write_engaged) begin
      engaged_q <= !init && engaged_next;
    end
  end

  // The change flag belongs to the sample, so it is cleared at every prepare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= 1'b0;
    end else if (prepare || (decide && update)) begin
      change_q <= decide && (engaged_next != engaged_q);
    end
  end

  assign stage_notch_state_o.zero    = zero_q;
  assign stage_notch_state_o.engaged = engaged_q;
  assign stage_notch_state_o.change  = change_q;
  assign stage_notch_state_o.avg_x   = avg_x_q;
  assign stage_notch_state_o.avg_y   = avg_y_q;

  logic unused_inputs;
  assign unused_inputs = ^{mult_stage_result_i.valid, ratio_stage_result_i.valid};

endmodule
