// =============================================================================
// bba_trk_correlator_bind.sv : binds the checker into the correlators
// =============================================================================

bind bba_trk_correlator bba_trk_correlator_checker #(
    .ChannelCount(ChannelCount)
) u_correlator_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .channel_corr_op_i(channel_corr_op_i),
    .corr_loop_valid_o(corr_loop_valid_o),
    .corr_loop_entry_o(corr_loop_entry_o),
    .loop_corr_ready_i(loop_corr_ready_i)
);
