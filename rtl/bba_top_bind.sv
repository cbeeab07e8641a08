// =============================================================================
// bba_top_bind.sv : binds the top-level job checker
// =============================================================================

bind bba_top bba_top_checker #(
    .NeighborhoodEnable(NeighborhoodEnable)
) u_top_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_n),
    .sample_valid_i           (sample_valid_i),
    .psel_i                   (psel_i),
    .penable_i                (penable_i),
    .pwrite_i                 (pwrite_i),
    .paddr_i                  (paddr_i),
    .pwdata_i                 (pwdata_i),
    .pstrb_i                  (pstrb_i),
    .pready_o                 (pready_o),
    .pslverr_o                (pslverr_o),
    .m_axis_tvalid_o          (m_axis_tvalid_o),
    .m_axis_tready_i          (m_axis_tready_i),
    .m_axis_tdata_o           (m_axis_tdata_o),
    .m_axis_tlast_o           (m_axis_tlast_o),
    .sequencer_head           (sequencer_head),
    .ingress_job_event        (ingress_job_event),
    .ingress_sequencer_running(ingress_sequencer_running)
);
