// =============================================================================
// bba_im_formal_sva_bind.sv : binds the proof properties into the front end
// =============================================================================

bind bba_im_top bba_im_formal_sva u_formal_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .sample_valid_i  (sample_valid_i),
    .sample_i_i      (sample_i_i),
    .sample_q_i      (sample_q_i),
    .lost_i          (ingress_control_lost),
    .arrival_tag_i   (u_ingress.port_sample.tag),
    .banks_i         (control_units_banks),
    .bank_i          (control_ingress_bank),
    .commit_i        (control_ingress_commit),
    .restart_i       (control_ingress_restart),
    .sweep_i         (ingress_blanker_sweep),
    .blanker_sample_i(blanker_notch_sample),
    .notch_sample_i  (notch_requant_sample),
    .monitor_sample_i(requant_monitor_sample),
    .sample_valid_o  (sample_valid_o),
    .irq_status_i    (u_control.status_irq_status),
    .snapshot_i      (monitor_control_snapshot),
    .events_i        (monitor_control_events),
    .missed_i        (monitor_control_missed)
);
