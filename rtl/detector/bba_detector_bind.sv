// =============================================================================
// bba_detector_bind.sv : checker binds of the detector unit
// =============================================================================

bind bba_detector bba_detector_checker u_detector_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fft_valid_i    (fft_detector_spectrum_i.valid),
    .map_take_i     (corner_detector_map_take_i),
    .map_busy_i     (detector_corner_map_busy_o),
    .sweep_map_req_i(sweep_map_req),
    .result_valid_i (detector_sequencer_result_valid_o),
    .result_ready_i (sequencer_detector_result_ready_i),
    .result_i       (detector_sequencer_result_o)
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
