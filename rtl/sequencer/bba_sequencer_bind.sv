// =============================================================================
// bba_sequencer_bind.sv : binds the sequencer checkers
// =============================================================================

bind bba_sequencer bba_apb_checker u_apb_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .replica_req_o(sequencer_window_replica_o),
    .replica_ack_i(window_sequencer_replica_ack_i)
);

bind bba_sequencer bba_axis_checker u_axis_checker (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tvalid_o(m_axis_tvalid_o),
    .tready_i(m_axis_tready_i),
    .tdata_o (m_axis_tdata_o),
    .tlast_o (m_axis_tlast_o)
);

bind bba_sequencer bba_report_checker #(
    .NeighborhoodEnable(NeighborhoodEnable)
) u_report_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .submit_i    (regs_records_submit),
    .submit_tag_i(regs_records_desc.tag),
    .free_i      (report_records_free),
    .tvalid_i    (m_axis_tvalid_o),
    .tready_i    (m_axis_tready_i),
    .tdata_i     (m_axis_tdata_o),
    .tlast_i     (m_axis_tlast_o)
);

bind bba_job_records bba_records_checker u_records_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .state_q      (state_q),
    .status_q     (status_q),
    .desc_q       (desc_q),
    .eligible_mask(eligible_mask),
    .taking_q     (taking_q),
    .stopping_q   (stopping_q),
    .stop_request (stop_request),
    .stop_o       (records_ingress_stop_o),
    .flush_o      (records_flush_o),
    .oldest_ptr_q (oldest_ptr_q),
    .newest_ptr_q (newest_ptr_q),
    .first_valid  (first_valid),
    .first_record (first_record),
    .head_q       (head_q),
    .event_i      (ingress_records_event_i),
    .submit_i     (regs_records_submit_i),
    .free_i       (report_records_free_i)
);
