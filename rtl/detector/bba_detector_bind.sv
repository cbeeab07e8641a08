// =============================================================================
// bba_detector_bind.sv : checker binds of the detector unit
// =============================================================================

bind bba_detector bba_detector_checker u_detector_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .spectrum_valid_i (fft_detector_spectrum_i.valid),
    .spectrum_first_i (fft_detector_spectrum_i.tag.frame_first),
    .spectrum_record_i(fft_detector_spectrum_i.tag.record),
    .spectrum_lane_i  (fft_detector_spectrum_i.tag.point[bba_detector_pkg::LaneWidth-1:0]),
    .kept_valid_i     (drop_power_spectrum.valid),
    .power_valid_i    (detector_power_check_o.valid),
    .power_record_i   (detector_power_check_o.tag.record),
    .start_i          (ingress_detector_event_i.start),
    .start_record_i   (ingress_detector_event_i.record),
    .flush_i          (sequencer_detector_flush_i),
    .map_take_i       (corner_detector_map_take_i),
    .map_busy_i       (detector_corner_map_busy_o),
    .map_record_i     (map_record_q),
    .map_write_i      (accum_map_write.req),
    .sweep_active_i   (sweep_active_q),
    .sweep_map_req_i  (sweep_map_req),
    .result_valid_i   (detector_sequencer_result_valid_o),
    .result_ready_i   (sequencer_detector_result_ready_i),
    .result_i         (detector_sequencer_result_o)
);

bind bba_nc_map bba_nc_map_checker u_nc_map_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .bank_read_i (bank_read),
    .bank_write_i(bank_write),
    .bank_sweep_i(bank_sweep)
);

bind bba_nc_accum bba_nc_accum_checker u_nc_accum_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .read_access_i    (read_access),
    .write_access_i   (write_access_q5),
    .align_valid_i    (align_valid_q4),
    .align_lane_last_i(align_tag_q4.point[LaneWidth-1:0] == '1),
    .align_first_i    (align_tag_q4.segment_first),
    .update_sum_i     (update_sum)
);

bind bba_detector_sweep bba_detector_sweep_checker u_sweep_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (scan_sweep_start_i),
    .idle_i       (state_q == SweepIdle),
    .count_valid_i(read_valid_q5 && (state_q != SweepPrepare)),
    .crossings_i  (crossings_q)
);
