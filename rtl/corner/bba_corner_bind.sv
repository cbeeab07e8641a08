// =============================================================================
// bba_corner_bind.sv : binds the checker into the corner turn
// =============================================================================

bind bba_corner_turn bba_corner_checker u_corner_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .dump_i          (correlator_corner_dump_i),
    .point_i         (corner_fft_point_o),
    .map_busy_i      (detector_corner_map_busy_i),
    .map_take_i      (corner_detector_map_take_o),
    .state_i         (u_state.state_q),
    .take_i          (writer_state_take),
    .take_buffer_i   (writer_state_take_buffer),
    .handoff_i       (writer_state_handoff),
    .handoff_buffer_i(writer_state_handoff_buffer),
    .release_i       (reader_state_release),
    .release_buffer_i(reader_state_release_buffer),
    .ram_req_i       (ram_req),
    .ram_we_i        (ram_we)
);
