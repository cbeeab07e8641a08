// =============================================================================
// bba_im_control_bind.sv : binds the control checker
// =============================================================================

bind bba_im_control bba_im_control_checker u_control_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .psel_i                   (psel_i),
    .penable_i                (penable_i),
    .pwrite_i                 (pwrite_i),
    .paddr_i                  (paddr_i),
    .pwdata_i                 (pwdata_i),
    .pstrb_i                  (pstrb_i),
    .prdata_o                 (prdata_o),
    .pready_o                 (pready_o),
    .pslverr_o                (pslverr_o),
    .irq_o                    (irq_o),
    .control_units_banks_o    (control_units_banks_o),
    .control_ingress_bank_o   (control_ingress_bank_o),
    .control_ingress_commit_o (control_ingress_commit_o),
    .control_ingress_restart_o(control_ingress_restart_o),
    .control_monitor_done_o   (control_monitor_done_o),
    .staging_bank             (staging_bank),
    .staging_restart          (staging_restart),
    .banks_lockout            (banks_lockout),
    .irq_status               (u_status.irq_status_q),
    .irq_enable               (u_status.irq_enable_q)
);
