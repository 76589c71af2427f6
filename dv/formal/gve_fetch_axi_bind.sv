// Read drain checker on the fetch unit's read channel

bind gve_fetch_axi gve_fetch_axi_check #(
    .INFO_W(INFO_W)
) u_axi_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_flush         (i_flush),
    .i_stop          (i_stop),
    .i_arvalid       (o_axi_arvalid),
    .i_arready       (i_axi_arready),
    .i_arlen         (o_axi_arlen),
    .i_rid           (i_axi_rid),
    .i_rlast         (i_axi_rlast),
    .i_rvalid        (i_axi_rvalid),
    .i_rready        (o_axi_rready),
    .i_idle          (o_idle),
    .i_reads         (reads_r),
    .i_index         (index_r),
    .i_info          (u_info.storage),
    .i_info_read_ptr (u_info.read_ptr_r),
    .i_info_write_ptr(u_info.write_ptr_r),
    .i_info_count    (info_count)
);
