// =============================================================================
// bba_im_requant_bind.sv : binds the checker into the requantizer
// =============================================================================

bind bba_im_requant bba_im_requant_checker u_requant_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .notch_requant_sample_i  (notch_requant_sample_i),
    .entry_gain              (entry_gain),
    .entry_agc               (entry_agc),
    .sample_agc              (sample_agc),
    .requant_port_valid_o    (requant_port_valid_o),
    .requant_port_i_o        (requant_port_i_o),
    .requant_port_q_o        (requant_port_q_o),
    .requant_monitor_sample_o(requant_monitor_sample_o)
);
