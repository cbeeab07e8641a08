// =============================================================================
// bba_corner_bind.sv : binds the checker into the corner turn
// =============================================================================

bind bba_corner_turn bba_corner_checker u_corner_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .dump_i           (correlator_corner_dump_i),
    .event_i          (ingress_corner_event_i),
    .flush_i          (sequencer_corner_flush_i),
    .point_i          (corner_fft_point_o),
    .map_busy_i       (detector_corner_map_busy_i),
    .map_take_i       (corner_detector_map_take_o),
    .map_record_i     (corner_detector_map_record_o),
    .state_i          (u_state.state_q),
    .desc_i           (u_state.desc_q),
    .take_i           (writer_state_take),
    .take_buffer_i    (writer_state_take_buffer),
    .take_record_i    (writer_state_take_record),
    .handoff_i        (writer_state_handoff),
    .handoff_buffer_i (writer_state_handoff_buffer),
    .handoff_desc_i   (writer_state_handoff_desc),
    .return_i         (writer_state_return),
    .return_buffer_i  (writer_state_return_buffer),
    .release_i        (reader_state_release),
    .release_buffer_i (reader_state_release_buffer),
    .owned_i          (u_writer.owned_q),
    .owned_buffer_i   (u_writer.buffer_q),
    .owned_record_i   (u_writer.desc_q.record),
    .busy_i           (reader_state_busy),
    .busy_buffer_i    (reader_state_busy_buffer),
    .busy_record_i    (u_reader.desc_q.record),
    .ram_req_i        (ram_req),
    .ram_we_i         (ram_we),
    .exponent_update_i(writer_exponent_update)
);
