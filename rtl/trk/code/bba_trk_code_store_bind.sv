// =============================================================================
// bba_trk_code_store_bind.sv : binds the checker into the code store
// =============================================================================

bind bba_trk_code_store bba_trk_code_store_checker u_code_store_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .channel_store_fetch_i (channel_store_fetch_i),
    .store_channel_fetch_o (store_channel_fetch_o),
    .control_store_access_i(control_store_access_i),
    .store_control_ready_o (store_control_ready_o),
    .store_control_rdata_o (store_control_rdata_o),
    .ram_req               (ram_req),
    .ram_write             (ram_write),
    .access_read_issue     (access_read_issue),
    .access_write_issue    (access_write_issue)
);
