// Candidate cost

module gve_dec_cost
  import gve_pkg::*;
  import gve_rate_tables_pkg::LAMBDA_TAB;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  qp_t                       i_qp,
    // Results in issue order
    input  logic                      i_dist_valid,
    output logic                      o_dist_ready,
    input  dist_result_t              i_dist,
    input  logic                      i_rate_valid,
    output logic                      o_rate_ready,
    input  rate_result_t              i_rate,
    // Cost J of each job
    output logic                      o_cost_valid,
    input  logic                      i_cost_ready,
    output logic         [COST_W-1:0] o_cost,
    output tag_t                      o_cost_tag,
    output logic                      o_cbf,
    output logic                      o_cbf_cr,
    output logic         [COST_W-1:0] o_split_cost
);

  localparam int unsigned PRODUCT_W = LAMBDA_W + RATE_W;
  localparam int unsigned FLAG_PRODUCT_W = LAMBDA_W + FLAG_RATE_W;

  // Join rate and distortion
  logic dist_valid;
  logic rate_valid;
  dist_result_t dist_head;
  rate_result_t rate_head;
  logic result_join;
  logic [1:0] dist_count;
  logic [1:0] rate_count;

  gve_fifo #(
      .WIDTH($bits(dist_result_t)),
      .DEPTH(2)
  ) u_dist_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_dist_valid),
      .o_push_ready(o_dist_ready),
      .i_push_data (i_dist),
      .o_pop_valid (dist_valid),
      .i_pop_ready (result_join),
      .o_pop_data  (dist_head),
      .o_count     (dist_count)
  );

  gve_fifo #(
      .WIDTH($bits(rate_result_t)),
      .DEPTH(2)
  ) u_rate_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_rate_valid),
      .o_push_ready(o_rate_ready),
      .i_push_data (i_rate),
      .o_pop_valid (rate_valid),
      .i_pop_ready (result_join),
      .o_pop_data  (rate_head),
      .o_count     (rate_count)
  );

  // The lambda multiply has a stage of its own, then the add
  logic product_valid_r;
  logic [PRODUCT_W-1:0] product_r;
  logic [DIST_W-1:0] product_dist_r;
  tag_t product_tag_r;
  logic product_cbf_r;
  logic product_cbf_cr_r;
  logic [FLAG_PRODUCT_W-1:0] product_split_r;
  logic cost_valid_r;
  logic [COST_W-1:0] cost_r;
  tag_t cost_tag_r;
  logic cost_cbf_r;
  logic cost_cbf_cr_r;
  logic [COST_W-1:0] split_cost_r;
  logic product_move;
  logic cost_take;

  assign cost_take = cost_valid_r && i_cost_ready;
  assign product_move = product_valid_r && (!cost_valid_r || cost_take);
  assign result_join = dist_valid && rate_valid && (!product_valid_r || product_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      product_valid_r <= 1'b0;
      cost_valid_r <= 1'b0;
    end else begin
      if (result_join) product_valid_r <= 1'b1;
      else if (product_move) product_valid_r <= 1'b0;
      if (product_move) cost_valid_r <= 1'b1;
      else if (cost_take) cost_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_join) begin
      product_r <= PRODUCT_W'(LAMBDA_TAB[i_qp]) * PRODUCT_W'(rate_head.rate);
      product_dist_r <= dist_head.distortion;
      product_tag_r <= rate_head.tag;
      product_cbf_r <= rate_head.cbf;
      product_cbf_cr_r <= rate_head.cbf_cr;
      product_split_r <= FLAG_PRODUCT_W'(LAMBDA_TAB[i_qp]) * FLAG_PRODUCT_W'(rate_head.split_rate);
    end
    if (product_move) begin
      cost_r <= (COST_W'(product_dist_r) << COST_FRAC) + COST_W'(product_r);
      cost_tag_r <= product_tag_r;
      cost_cbf_r <= product_cbf_r;
      cost_cbf_cr_r <= product_cbf_cr_r;
      split_cost_r <= COST_W'(product_split_r);
    end
  end

  assign o_cost_valid = cost_valid_r;
  assign o_cost = cost_r;
  assign o_cost_tag = cost_tag_r;
  assign o_cbf = cost_cbf_r;
  assign o_cbf_cr = cost_cbf_cr_r;
  assign o_split_cost = split_cost_r;

  logic unused_counts;
  assign unused_counts = ^{dist_count, rate_count};

  // Assertions
`ifndef SYNTHESIS
  a_result_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      result_join |-> dist_head.tag == rate_head.tag)
  else $error("rate and distortion results of different jobs");

  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      product_move && cost_valid_r |-> product_tag_r == cost_tag_r + 1'b1)
  else $error("job results out of issue order");

  a_cost_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_cost_valid && !i_cost_ready |=> o_cost_valid && $stable(
      o_cost
  ) && $stable(
      o_cost_tag
  ))
  else $error("cost changed while stalled");
`endif

endmodule
