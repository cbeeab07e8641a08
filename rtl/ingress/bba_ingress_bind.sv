// =============================================================================
// bba_ingress_bind.sv : binds the ingress checker
// =============================================================================

bind bba_ingress bba_ingress_checker u_ingress_checker (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .sample_valid_i              (sample_valid_i),
    .fifo_push                   (fifo_push),
    .fifo_full                   (fifo_full),
    .fifo_pop_s0                 (fifo_pop_s0),
    .fifo_empty                  (fifo_empty),
    .fifo_pop_index              (fifo_head_s0.index),
    .sequencer_ingress_stop_i    (sequencer_ingress_stop_i),
    .mixer_valid_s5              (mixer_valid_s5),
    .ingress_job_event_o         (ingress_job_event_o),
    .ingress_sweep_o             (ingress_sweep_o),
    .ingress_sequencer_count_o   (ingress_sequencer_count_o),
    .ingress_sequencer_overflow_o(ingress_sequencer_overflow_o),
    .ingress_sequencer_running_o (ingress_sequencer_running_o)
);
