// Registered-head FIFO checker binding

bind wp_fifo_head wp_fifo_head_checker #(
    .data_t(data_t),
    .DEPTH (DEPTH)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .push_valid     (push_valid),
    .push_ready     (push_ready),
    .pop_valid      (pop_valid),
    .pop_ready      (pop_ready),
    .pop_data       (pop_data),
    .count          (count),
    .tail_push_valid(tail_push_valid),
    .tail_push_ready(unused_tail_push_ready),
    .tail_pop_valid (tail_pop_valid),
    .tail_count     (unused_tail_count)
);
