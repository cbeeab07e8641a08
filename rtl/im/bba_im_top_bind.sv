// =============================================================================
// bba_im_top_bind.sv : binds the front end top checker
// =============================================================================

bind bba_im_top bba_im_top_checker u_top_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_sync_n),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .sample_valid_o(sample_valid_o),
    .sample_i_o    (sample_i_o),
    .sample_q_o    (sample_q_o),
    .irq_o         (irq_o),
    .sweep_start   (ingress_blanker_sweep.valid && ingress_blanker_sweep.slot == '0)
);
