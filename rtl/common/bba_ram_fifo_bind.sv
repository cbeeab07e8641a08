// =============================================================================
// bba_ram_fifo_bind.sv : binds the checker into every RAM FIFO
// =============================================================================

bind bba_ram_fifo bba_ram_fifo_checker #(
    .Depth(Depth),
    .Width(Width)
) u_ram_fifo_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (push_i),
    .push_data_i   (push_data_i),
    .pop_valid_o   (pop_valid_o),
    .pop_data_o    (pop_data_o),
    .pop_ready_i   (pop_ready_i),
    .count_o       (count_o),
    .stored_q      (stored_q),
    .read_en       (read_en),
    .read_pending_q(read_pending_q),
    .head_valid_q  (head_valid_q),
    .spare_valid_q (spare_valid_q)
);
