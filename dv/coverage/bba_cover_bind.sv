// =============================================================================
// bba_cover_bind.sv : binds the cover points into bba_top
// =============================================================================

bind bba_top bba_cover u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .m_axis_tvalid_o  (m_axis_tvalid_o),
    .m_axis_tready_i  (m_axis_tready_i),
    .m_axis_tdata_o   (m_axis_tdata_o),
    .m_axis_tlast_o   (m_axis_tlast_o),
    .irq_o            (irq_o),
    .sequencer_head   (sequencer_head),
    .ingress_job_event(ingress_job_event),
    .ingress_sweep    (ingress_sweep),
    .input_fifo_full  (u_ingress.fifo_full),
    .record_status    (u_sequencer.u_records.status_q),
    .walk_produce     (u_code_window.u_window_preload.walk_produce),
    .walk_pos         (u_code_window.u_window_preload.walk_pos_q),
    .walk_last        (u_code_window.u_window_preload.walk_last),
    .fetch_consume    (u_code_window.consume),
    .fetch_pos        (u_code_window.u_chip_fetch.next_pos_q),
    .fetch_setup      (u_code_window.active_setup_q)
);
