// Decided neighbours and most probable modes

module gve_dec_mpm
  import gve_pkg::*;
  import gve_dec_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    // CTU start
    input  logic                                 i_start,
    input  ctu_tag_t                             i_ctu,
    output logic                                 o_ready,
    // Neighbour store
    output logic                                 o_query_valid,
    input  logic                                 i_query_ready,
    output nbr_query_t                           o_query,
    input  logic                                 i_info_valid,
    output logic                                 o_info_ready,
    input  nbr_info_t                            i_info,
    // Decided CUs of the CTU
    input  logic                                 i_set_valid,
    input  cu_size_e                             i_set_size,
    input  logic        [ZIDX_W-1:0]             i_set_zidx,
    input  logic                                 i_set_intra,
    input  intra_mode_t                          i_set_mode,
    input  mv_t                                  i_set_mv,
    // Most probable modes of the 8x8 CU, the quadrant and the CTU
    input  logic        [ZIDX_W-1:0]             i_cu_zidx,
    input  logic        [       1:0]             i_quad,
    output logic        [       2:0][MODE_W-1:0] o_cu_mpm,
    output logic        [       2:0][MODE_W-1:0] o_quad_mpm,
    output logic        [       2:0][MODE_W-1:0] o_ctu_mpm,
    // Motion vector predictors of the same CUs
    output mv_t                                  o_cu_mvp,
    output mv_t                                  o_quad_mvp,
    output mv_t                                  o_ctu_mvp,
    // Split flag context increments of the quadrant and CTU nodes
    output logic        [       1:0]             o_quad_split_inc,
    output logic        [       1:0]             o_ctu_split_inc
);

  localparam int unsigned BLOCKS = 16;
  localparam int unsigned EDGE = 4;
  localparam int unsigned WALK = 7;

  // Queries along the top row, then down the left column
  logic [2:0] issue_r;
  logic [2:0] answer_r;
  logic walking_r;
  logic [1:0] query_x;
  logic [1:0] query_y;
  logic [1:0] answer_x;
  logic [1:0] answer_y;

  always_comb begin
    query_x  = (issue_r < 3'd4) ? issue_r[1:0] : 2'd0;
    query_y  = (issue_r < 3'd4) ? 2'd0 : 2'(issue_r - 3'd3);
    answer_x = (answer_r < 3'd4) ? answer_r[1:0] : 2'd0;
    answer_y = (answer_r < 3'd4) ? 2'd0 : 2'(answer_r - 3'd3);
  end

  assign o_query_valid = walking_r && (issue_r < 3'(WALK));
  assign o_query = '{ctu: i_ctu, size: CU_8, zidx: zorder_index(query_x, query_y)};
  assign o_info_ready = walking_r;
  assign o_ready = !walking_r && !i_start;

  // Neighbours outside the CTU
  nbr_side_t left_r [EDGE];
  nbr_side_t above_r[EDGE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_r   <= '0;
      answer_r  <= '0;
      walking_r <= 1'b0;
    end else if (i_start) begin
      issue_r   <= '0;
      answer_r  <= '0;
      walking_r <= 1'b1;
    end else begin
      if (o_query_valid && i_query_ready) issue_r <= issue_r + 3'd1;
      if (walking_r && i_info_valid) begin
        answer_r <= answer_r + 3'd1;
        if (answer_r == 3'(WALK - 1)) walking_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walking_r && i_info_valid) begin
      if (answer_y == 2'd0) above_r[answer_x] <= side_of(i_info.above);
      if (answer_x == 2'd0) left_r[answer_y] <= side_of(i_info.left);
    end
  end

  // Decided CUs inside the CTU, per 8x8 block
  cu_state_t blocks_r[BLOCKS];

  always_ff @(posedge i_clk) begin
    if (i_set_valid) begin
      for (int z = 0; z < BLOCKS; z++) begin
        if (i_set_size == CU_8 ? ZIDX_W'(z) == i_set_zidx :
            i_set_size == CU_16 ? ZIDX_W'(z) >> 2 == i_set_zidx >> 2 : 1'b1) begin
          blocks_r[z] <= '{
              depth: 2'd2 - 2'(i_set_size),
              intra: i_set_intra,
              mode: i_set_mode,
              mv: i_set_mv
          };
        end
      end
    end
  end

  // Left and above neighbours of a block
  function automatic nbr_side_t left_of(input logic [ZIDX_W-1:0] zidx);
    logic [1:0] bx;
    logic [1:0] by;
    cu_state_t inner;
    bx = zorder_x(zidx);
    by = zorder_y(zidx);
    if (bx == 2'd0) return left_r[by];
    inner = blocks_r[zorder_index(bx-2'd1, by)];
    return
    '{available: 1'b1, intra: inner.intra, depth: inner.depth, mode: inner.mode, mv: inner.mv}
    ;
  endfunction

  function automatic nbr_side_t above_of(input logic [ZIDX_W-1:0] zidx);
    logic [1:0] bx;
    logic [1:0] by;
    cu_state_t inner;
    bx = zorder_x(zidx);
    by = zorder_y(zidx);
    if (by == 2'd0) return above_r[bx];
    inner = blocks_r[zorder_index(bx, by-2'd1)];
    return
    '{available: 1'b1, intra: inner.intra, depth: inner.depth, mode: inner.mode, mv: inner.mv}
    ;
  endfunction

  // Each function reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0][MODE_W-1:0] mpm_of(input nbr_side_t left, input nbr_side_t above);
    intra_mode_t cand_left;
    intra_mode_t cand_above;
    cand_left  = (left.available && left.intra) ? left.mode : MODE_W'(MODE_DC);
    cand_above = (above.available && above.intra) ? above.mode : MODE_W'(MODE_DC);
    return mpm_list(cand_left, cand_above);
  endfunction

  function automatic logic [1:0] split_inc_of(input nbr_side_t left, input nbr_side_t above,
                                              input logic [1:0] depth);
    return 2'(left.available && left.depth > depth) + 2'(above.available && above.depth > depth);
  endfunction

  function automatic mv_t mvp_of(input nbr_side_t left, input nbr_side_t above);
    if (left.available && !left.intra) return left.mv;
    if (above.available && !above.intra) return above.mv;
    return '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lists and increments
  nbr_side_t cu_left;
  nbr_side_t cu_above;
  nbr_side_t quad_left;
  nbr_side_t quad_above;
  nbr_side_t ctu_left;
  nbr_side_t ctu_above;

  always_comb begin
    cu_left = left_of(i_cu_zidx);
    cu_above = above_of(i_cu_zidx);
    quad_left = left_of({i_quad, 2'b00});
    quad_above = above_of({i_quad, 2'b00});
    ctu_left = left_r[0];
    ctu_above = above_r[0];
  end

  assign o_cu_mpm = mpm_of(cu_left, cu_above);
  assign o_quad_mpm = mpm_of(quad_left, quad_above);
  assign o_ctu_mpm = mpm_of(ctu_left, ctu_above);
  assign o_cu_mvp = mvp_of(cu_left, cu_above);
  assign o_quad_mvp = mvp_of(quad_left, quad_above);
  assign o_ctu_mvp = mvp_of(ctu_left, ctu_above);
  assign o_quad_split_inc = split_inc_of(quad_left, quad_above, 2'd1);
  assign o_ctu_split_inc = split_inc_of(ctu_left, ctu_above, 2'd0);

  // Assertions
`ifndef SYNTHESIS
  a_query_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_query_valid && !i_query_ready && !i_start |=> o_query_valid && $stable(
      o_query
  ))
  else $error("query changed while stalled");

  a_info_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_info_valid |-> walking_r)
  else $error("neighbour information without a query");
`endif

endmodule
