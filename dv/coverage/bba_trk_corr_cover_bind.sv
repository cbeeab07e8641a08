// =============================================================================
// bba_trk_corr_cover_bind.sv : binds the cover points into bba_trk_correlator
// =============================================================================

bind bba_trk_correlator bba_trk_corr_cover u_corr_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .accumulate_s1(op_flags_s1.accumulate),
    .clip_i       (clip_i),
    .clip_q       (clip_q)
);
