// =============================================================================
// bba_trk_control_bind.sv : binds the control checker
// =============================================================================

bind bba_trk_control bba_trk_control_checker #(
    .ChannelCount(ChannelCount)
) u_control_checker (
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
    .ingress_control_count_i  (ingress_control_count_i),
    .control_channel_command_o(control_channel_command_o),
    .control_channel_cfg_o    (control_channel_cfg_o),
    .channel_control_state_i  (channel_control_state_i),
    .control_store_access_o   (control_store_access_o),
    .store_control_ready_i    (store_control_ready_i)
);
