// =============================================================================
// bba_correlator_bind.sv : binds the checker into the correlator
// =============================================================================

bind bba_correlator bba_correlator_checker u_correlator_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .ingress_correlator_sweep_i(ingress_correlator_sweep_i),
    .correlator_corner_dump_o  (correlator_corner_dump_o)
);
