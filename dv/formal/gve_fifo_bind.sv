// Order checker on every FIFO

bind gve_fifo gve_order_check #(
    .WIDTH(WIDTH),
    .CAPACITY(DEPTH),
    .HAS_COUNT(1'b1)
) u_order_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_push_valid(i_push_valid),
    .i_push_ready(o_push_ready),
    .i_push_data (i_push_data),
    .i_pop_valid (o_pop_valid),
    .i_pop_ready (i_pop_ready),
    .i_pop_data  (o_pop_data),
    .i_count     (o_count)
);
