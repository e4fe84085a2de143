// Asynchronous FIFO checker binding

bind wp_async_fifo wp_async_fifo_checker #(
    .data_t(data_t),
    .DEPTH (DEPTH),
    .PTR_W (PTR_W)
) u_checker (
    .push_clk(push_clk),
    .push_rst_n(push_rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_running(push_running),
    .push_clear(push_clear),
    .push_phase(push_phase),
    .push_ptr_bin_q(push_ptr_bin_q),
    .push_ptr_gray_q(push_ptr_gray_q),
    .pop_ptr_gray_push(pop_ptr_gray_push),
    .pop_clk(pop_clk),
    .pop_rst_n(pop_rst_n),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .pop_data(pop_data),
    .pop_running(pop_running),
    .pop_clear(pop_clear),
    .pop_phase(pop_phase),
    .pop_ptr_bin_q(pop_ptr_bin_q),
    .pop_ptr_gray_q(pop_ptr_gray_q),
    .push_ptr_gray_pop(push_ptr_gray_pop)
);
