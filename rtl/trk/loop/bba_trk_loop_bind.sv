// =============================================================================
// bba_trk_loop_bind.sv : binds the loop processor checker
// =============================================================================

bind bba_trk_loop bba_trk_loop_checker u_loop_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .corr_loop_valid_i    (corr_loop_valid_i),
    .corr_loop_entry_i    (corr_loop_entry_i),
    .loop_corr_ready_o    (loop_corr_ready_o),
    .loop_channel_update_o(loop_channel_update_o),
    .loop_record_valid_o  (loop_record_valid_o),
    .loop_record_record_o (loop_record_record_o),
    .record_loop_ready_i  (record_loop_ready_i),
    .loop_control_change_o(loop_control_change_o)
);
