// =============================================================================
// bba_code_window_bind.sv : binds the checker into the code window
// =============================================================================

bind bba_code_window bba_code_window_checker u_code_window_checker (
    .clk_i                          (clk_i),
    .rst_ni                         (rst_ni),
    .sequencer_window_head_i        (sequencer_window_head_i),
    .ingress_window_event_i         (ingress_window_event_i),
    .ingress_window_sweep_i         (ingress_window_sweep_i),
    .sequencer_window_replica_i     (sequencer_window_replica_i),
    .window_sequencer_replica_ack_o (window_sequencer_replica_ack_o),
    .window_ingress_preload_done_o  (window_ingress_preload_done_o),
    .window_ingress_preload_record_o(window_ingress_preload_record_o),
    .window_correlator_bits_o       (window_correlator_bits_o),
    .swap                           (swap),
    .shadow_claimed                 (shadow_claimed),
    .shadow_ctx                     (shadow_ctx),
    .shadow_state                   (u_window_preload.shadow_state_q),
    .shadow_load                    (u_window_preload.shadow_load),
    .active_rows                    (active_rows),
    .shadow_cells                   (shadow_cells),
    .consume                        (consume),
    .next_pending                   (u_chip_fetch.next_pending_q)
);
