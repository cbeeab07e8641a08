// =============================================================================
// bba_fifo_bind.sv : binds the checker into every FIFO
// =============================================================================

bind bba_fifo bba_fifo_checker #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .push_data_i(push_data_i),
    .full_o     (full_o),
    .pop_i      (pop_i),
    .pop_data_o (pop_data_o),
    .empty_o    (empty_o),
    .count_o    (count_o)
);
