// Range bound checker on the coder's range stage

bind gve_cabac_range gve_cabac_range_check u_range_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_advance    (i_advance),
    .i_valid      (i_valid),
    .i_bin        (i_bin),
    .i_lps_scale  (i_lps_scale),
    .i_range      (range_r),
    .i_range_coded(range_coded),
    .i_bits_left  (bits_left_r)
);
