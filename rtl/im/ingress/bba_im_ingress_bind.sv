// =============================================================================
// bba_im_ingress_bind.sv : binds the checker into the ingress
// =============================================================================

bind bba_im_ingress bba_im_ingress_checker u_ingress_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .sample_valid_i           (sample_valid_i),
    .sample_i_i               (sample_i_i),
    .sample_q_i               (sample_q_i),
    .control_ingress_bank_i   (control_ingress_bank_i),
    .control_ingress_commit_i (control_ingress_commit_i),
    .control_ingress_restart_i(control_ingress_restart_i),
    .control_units_banks_i    (control_units_banks_i),
    .fifo_push                (fifo_push),
    .fifo_pop                 (fifo_pop),
    .fifo_full                (fifo_full),
    .fifo_empty               (fifo_empty),
    .fifo_count               (fifo_count),
    .sweep_load               (sweep_load),
    .lost_count_q             (lost_count_q),
    .ingress_blanker_sweep_o  (ingress_blanker_sweep_o),
    .ingress_control_count_o  (ingress_control_count_o),
    .ingress_control_lost_o   (ingress_control_lost_o)
);
