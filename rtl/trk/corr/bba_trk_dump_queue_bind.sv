// =============================================================================
// bba_trk_dump_queue_bind.sv : binds the checker into the dump queue
// =============================================================================

bind bba_trk_dump_queue bba_trk_dump_queue_checker #(
    .Depth(Depth)
) u_dump_queue_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (push_i),
    .push_entry_i  (push_entry_i),
    .pop_valid_o   (pop_valid_o),
    .pop_entry_o   (pop_entry_o),
    .pop_ready_i   (pop_ready_i),
    .stored_q      (stored_q),
    .count_q       (count_q),
    .read_en       (read_en),
    .read_pending_q(read_pending_q),
    .head_valid_q  (head_valid_q),
    .spare_valid_q (spare_valid_q)
);
