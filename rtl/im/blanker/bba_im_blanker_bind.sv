// =============================================================================
// bba_im_blanker_bind.sv : binds the checker into the blanker
// =============================================================================

bind bba_im_blanker bba_im_blanker_checker u_blanker_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .ingress_blanker_sweep_i(ingress_blanker_sweep_i),
    .control_units_banks_i  (control_units_banks_i),
    .entry_line_write       (entry_line_write),
    .entry_line_sample      (entry_line_sample),
    .entry_line_mark        (entry_line_mark),
    .entry_line_pre         (entry_line_pre),
    .floor_q                (u_entry.floor_q),
    .suspended_q            (u_entry.suspended_q),
    .run_count_q            (u_entry.run_count_q),
    .post_open_q            (u_entry.post_open_q),
    .blanker_notch_sample_o (blanker_notch_sample_o),
    .blanker_monitor_floor_o(blanker_monitor_floor_o)
);
