// =============================================================================
// bba_im_monitor_bind.sv : binds the checker into the monitor
// =============================================================================

bind bba_im_monitor bba_im_monitor_checker u_monitor_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .requant_monitor_sample_i  (requant_monitor_sample_i),
    .blanker_monitor_floor_i   (blanker_monitor_floor_i),
    .notch_monitor_snapshot_i  (notch_monitor_snapshot_i),
    .control_monitor_done_i    (control_monitor_done_i),
    .monitor_control_snapshot_o(monitor_control_snapshot_o),
    .monitor_control_events_o  (monitor_control_events_o),
    .monitor_control_live_o    (monitor_control_live_o),
    .monitor_control_missed_o  (monitor_control_missed_o)
);
