// Write drain checker on the packer's write channel

bind gve_pack_axi gve_pack_axi_check u_axi_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_flush          (i_flush),
    .i_stop           (i_stop),
    .i_awvalid        (o_axi_awvalid),
    .i_awready        (i_axi_awready),
    .i_awid           (o_axi_awid),
    .i_wvalid         (o_axi_wvalid),
    .i_wready         (i_axi_wready),
    .i_wlast          (o_axi_wlast),
    .i_bvalid         (i_axi_bvalid),
    .i_bready         (o_axi_bready),
    .i_bid            (i_axi_bid),
    .i_idle           (o_idle),
    .i_stream_open    (stream_outstanding_r),
    .i_recon_open     (recon_outstanding_r),
    .i_order_count    (order_count),
    .i_order_read_ptr (u_order_fifo.read_ptr_r),
    .i_order_write_ptr(u_order_fifo.write_ptr_r),
    .i_order_head_len (order_head.len),
    .i_order          (u_order_fifo.storage),
    .i_aw_recon       (aw_source_r),
    .i_w_beat         (w_beat_r)
);
