// =============================================================================
// bba_im_notch_bind.sv : binds the notch bank and stage checkers
// =============================================================================

bind bba_im_notch bba_im_notch_checker u_notch_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .blanker_notch_sample_i(blanker_notch_sample_i),
    .notch_requant_sample_o(notch_requant_sample_o),
    .notch_monitor_snapshot_o(notch_monitor_snapshot_o),
    .busy_q(busy_q),
    .phase_q(phase_q),
    .finish(finish),
    .sample_q(sample_q),
    .cfg(cfg),
    .stage_mult_request(stage_mult_request),
    .stage_ratio_request(stage_ratio_request),
    .mult_stage_result(mult_stage_result),
    .ratio_stage_result(ratio_stage_result),
    .stage_notch_state(stage_notch_state),
    .stage_shift({
      gen_stage[3].u_stage.shift,
      gen_stage[2].u_stage.shift,
      gen_stage[1].u_stage.shift,
      gen_stage[0].u_stage.shift
    }),
    .stage_power_sum({
      gen_stage[3].u_stage.power_sum,
      gen_stage[2].u_stage.power_sum,
      gen_stage[1].u_stage.power_sum,
      gen_stage[0].u_stage.power_sum
    }),
    .stage_predict({
      gen_stage[3].u_stage.predict,
      gen_stage[2].u_stage.predict,
      gen_stage[1].u_stage.predict,
      gen_stage[0].u_stage.predict
    }),
    .stage_decide({
      gen_stage[3].u_stage.decide,
      gen_stage[2].u_stage.decide,
      gen_stage[1].u_stage.decide,
      gen_stage[0].u_stage.decide
    }),
    .stage_limit({
      gen_stage[3].u_stage.limit,
      gen_stage[2].u_stage.limit,
      gen_stage[1].u_stage.limit,
      gen_stage[0].u_stage.limit
    })
);

bind bba_im_notch_stage bba_im_notch_stage_checker u_stage_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .run_i               (run_i),
    .mult_stage_result_i (mult_stage_result_i),
    .ratio_stage_result_i(ratio_stage_result_i),
    .prepare             (prepare),
    .width_b             (notch_stage_cfg_i.width),
    .rounding_re         (rounding_re),
    .rounding_im         (rounding_im),
    .cascade             (cascade),
    .squares_xy          (squares_xy),
    .x                   (x),
    .shift               (shift),
    .power_sum           (power_sum),
    .limit               (limit),
    .decide              (decide),
    .predict             (predict),
    .a_wide_re           (a_wide_re),
    .a_wide_im           (a_wide_im),
    .y_wide_re           (y_wide_re),
    .y_wide_im           (y_wide_im),
    .engaged_q           (engaged_q),
    .later_q             (later_q),
    .zero_q              (zero_q),
    .result_sum          (result_sum)
);
