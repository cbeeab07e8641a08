// =============================================================================
// bba_trk_ingress_bind.sv : binds the checker into the ingress
// =============================================================================

bind bba_trk_ingress bba_trk_ingress_checker u_ingress_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .sample_valid_i         (sample_valid_i),
    .sample_i_i             (sample_i_i),
    .sample_q_i             (sample_q_i),
    .fifo_push              (fifo_push),
    .fifo_pop               (fifo_pop),
    .fifo_full              (fifo_full),
    .fifo_empty             (fifo_empty),
    .fifo_count             (fifo_count),
    .sweep_load             (sweep_load),
    .ingress_channel_sweep_o(ingress_channel_sweep_o),
    .ingress_control_count_o(ingress_control_count_o),
    .ingress_control_lost_o (ingress_control_lost_o)
);
