// =============================================================================
// bba_trk_record_bind.sv : binds the checker into the record unit
// =============================================================================

bind bba_trk_record bba_trk_record_checker #(
    .ChannelCount(ChannelCount)
) u_record_checker (
    .clk_i                           (clk_i),
    .rst_ni                          (rst_ni),
    .loop_record_valid_i             (loop_record_valid_i),
    .loop_record_record_i            (loop_record_record_i),
    .record_loop_ready_o             (record_loop_ready_o),
    .control_record_tags_i           (control_record_tags_i),
    .record_channel_stopped_o        (record_channel_stopped_o),
    .record_channel_stopped_channel_o(record_channel_stopped_channel_o),
    .m_axis_tvalid_o                 (m_axis_tvalid_o),
    .m_axis_tready_i                 (m_axis_tready_i),
    .m_axis_tdata_o                  (m_axis_tdata_o),
    .m_axis_tlast_o                  (m_axis_tlast_o),
    .record_control_beats_o          (record_control_beats_o),
    .record_control_dropped_o        (record_control_dropped_o)
);
