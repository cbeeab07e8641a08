// =============================================================================
// bba_trk_record_fifo_bind.sv : binds the checker into the record FIFO
// =============================================================================

bind bba_trk_record_fifo bba_trk_record_fifo_checker #(
    .Depth(Depth)
) u_record_fifo_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (push_i),
    .push_data_i    (push_data_i),
    .push_last_i    (push_last_i),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .beats_o        (beats_o),
    .stored_q       (stored_q),
    .read_en        (read_en),
    .read_pending_q (read_pending_q),
    .head_valid_q   (head_valid_q),
    .spare_valid_q  (spare_valid_q)
);
