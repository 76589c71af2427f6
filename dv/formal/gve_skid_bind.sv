// Order checker on every skid buffer

bind gve_skid gve_order_check #(
    .WIDTH(WIDTH),
    .CAPACITY(2),
    .HAS_COUNT(1'b0)
) u_order_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_push_valid(i_valid),
    .i_push_ready(o_ready),
    .i_push_data (i_data),
    .i_pop_valid (o_valid),
    .i_pop_ready (i_ready),
    .i_pop_data  (o_data),
    .i_count     ('0)
);
