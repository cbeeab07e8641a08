// =============================================================================
// bba_trk_top_bind.sv : binds the tracking top checker
// =============================================================================

bind bba_trk_top bba_trk_top_checker u_top_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_sync_n),
    .psel_i               (psel_i),
    .penable_i            (penable_i),
    .pready_o             (pready_o),
    .pslverr_o            (pslverr_o),
    .m_axis_tvalid_o      (m_axis_tvalid_o),
    .m_axis_tready_i      (m_axis_tready_i),
    .m_axis_tdata_o       (m_axis_tdata_o),
    .m_axis_tlast_o       (m_axis_tlast_o),
    .irq_o                (irq_o),
    .channel_control_error(channel_control_error)
);
