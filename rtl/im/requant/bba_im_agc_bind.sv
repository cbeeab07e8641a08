// =============================================================================
// bba_im_agc_bind.sv : binds the checker into the AGC
// =============================================================================

bind bba_im_agc bba_im_agc_checker u_agc_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .requant_agc_cfg_i        (requant_agc_cfg_i),
    .requant_agc_restart_i    (requant_agc_restart_i),
    .requant_agc_gain_i       (requant_agc_gain_i),
    .requant_agc_count_i      (requant_agc_count_i),
    .gain_q                   (gain_q),
    .stepped_s7               (stepped_s7),
    .samples_q                (samples_q),
    .level_q                  (level_q),
    .valid_s7                 (requant_agc_update_i),
    .window_end_s7            (window_end_s7),
    .agc_requant_next_gain_o  (agc_requant_next_gain_o),
    .agc_requant_limit_o      (agc_requant_limit_o),
    .agc_requant_limit_event_o(agc_requant_limit_event_o)
);
