// =============================================================================
// bba_trk_formal_sva_bind.sv : binds the proof properties into the bank top
// =============================================================================

bind bba_trk_top bba_trk_formal_sva #(
    .ChannelCount(ChannelCount)
) u_formal_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_sync_n),
    .sample_valid_i(sample_valid_i),
    .count_i       (ingress_control_count),
    .lost_i        (ingress_control_lost),
    .command_i     (control_channel_command),
    .state_i       (channel_control_state),
    .op_i          (channel_corr_op),
    .push_i        (u_correlator.push_s2),
    .push_entry_i  (u_correlator.entry_s2),
    .pop_i         (corr_loop_valid && loop_corr_ready),
    .pop_entry_i   (corr_loop_entry),
    .update_i      (loop_channel_update),
    .record_valid_i(loop_record_valid),
    .record_i      (loop_record_record),
    .record_ready_i(record_loop_ready),
    .write_last_i  (u_record.push && u_record.last_beat),
    .dropped_i     (record_control_dropped),
    .error_i       (channel_control_error)
);
