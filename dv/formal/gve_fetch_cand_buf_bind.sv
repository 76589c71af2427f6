// Block ownership checker on the candidate buffer

bind gve_fetch_cand_buf gve_fetch_cand_buf_check u_block_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_flush         (i_flush),
    .i_allocate      (write_fire && block_start),
    .i_allocate_table(i_beat.table_idx),
    .i_allocate_chain(write_chain),
    .i_allocate_block(write_block),
    .i_free          (walk_step),
    .i_free_table    (walk_table_r),
    .i_free_chain    (walk_chain),
    .i_free_block    (walk_block_r),
    .i_free_last     (walk_left_r == 5'd1),
    .i_release       (release_hit),
    .i_free_map      (free_map_r)
);
