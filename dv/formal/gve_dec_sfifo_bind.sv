// Commit and rollback checker on the syntax FIFO

bind gve_dec_sfifo gve_dec_sfifo_check u_region_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_flush       (i_flush),
    .i_write_valid (i_write_valid),
    .i_write_ready (o_write_ready),
    .i_write       (i_write),
    .i_write_part  (i_write_part),
    .i_region_valid(i_region_valid),
    .i_region_op   (i_region_op),
    .i_uncommitted (o_uncommitted),
    .i_syntax_valid(o_syntax_valid),
    .i_syntax_ready(i_syntax_ready),
    .i_syntax      (o_syntax)
);
