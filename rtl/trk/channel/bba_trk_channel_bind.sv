// =============================================================================
// bba_trk_channel_bind.sv : binds the checker into the channel pipeline
// =============================================================================

bind bba_trk_channel bba_trk_channel_checker u_channel_checker (
    .clk_i                           (clk_i),
    .rst_ni                          (rst_ni),
    .ingress_channel_sweep_i         (ingress_channel_sweep_i),
    .control_channel_command_i       (control_channel_command_i),
    .channel_store_fetch_o           (channel_store_fetch_o),
    .store_channel_fetch_i           (store_channel_fetch_i),
    .channel_corr_op_o               (channel_corr_op_o),
    .record_channel_stopped_i        (record_channel_stopped_i),
    .record_channel_stopped_channel_i(record_channel_stopped_channel_i),
    .channel_control_state_o         (channel_control_state_o),
    .channel_control_error_o         (channel_control_error_o),
    .phase                           (u_table.phase_q),
    .front_start                     (u_table.front_start),
    .front_process                   (u_table.front_process),
    .front_stop                      (u_table.front_stop),
    .load_issue                      (u_fetch.load_issue),
    .advance_issue                   (u_fetch.advance_issue),
    .fetch_channel                   (u_fetch.fetch_channel_q),
    .load_count                      (u_fetch.load_count_q),
    .start_request                   (u_remainder.start_request_q),
    .remainder_busy                  (u_remainder.busy_q),
    .remainder_channel               (u_remainder.job_channel_q)
);
