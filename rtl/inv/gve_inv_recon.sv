// Reconstruction and distortion

module gve_inv_recon
  import gve_pkg::*;
  import gve_inv_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_blk_valid,
    output logic         o_blk_ready,
    input  blk_t         i_blk,
    input  logic         i_rob_valid,
    input  res_row_t     i_rob,
    output logic         o_rob_pop,
    input  logic         i_pred_valid,
    output logic         o_pred_ready,
    input  pix_row_t     i_pred,
    input  logic         i_src_valid,
    output logic         o_src_ready,
    input  pix_row_t     i_src,
    output logic         o_recon_valid,
    input  logic         i_recon_ready,
    output pix_row_t     o_recon,
    output tag_t         o_recon_tag,
    output logic         o_recon_last,
    output logic         o_recon_keep,
    output logic         o_dist_valid,
    input  logic         i_dist_ready,
    output dist_result_t o_dist
);

  localparam int unsigned DIST_DEPTH = 4;
  localparam int unsigned DIST_COUNT_W = $clog2(DIST_DEPTH + 1);
  localparam int unsigned DIFF_W = PIX_W + 1;
  localparam int unsigned SQUARE_W = 2 * PIX_W;
  localparam int unsigned BEAT_SUM_W = SQUARE_W + 3;

  typedef struct packed {
    pix_row_t recon;
    tag_t     tag;
    logic     last;
    logic     keep;
  } recon_beat_t;

  logic [BLOCK_BEAT_W-1:0] beat_r;
  logic [BLOCK_BEAT_W-1:0] beat_nxt;
  logic block_end;
  logic job_end;
  logic residual_ok;
  logic recon_ready;
  logic dist_ok;
  logic fire;
  pix_row_t recon;
  recon_beat_t recon_beat;

  // Distortion pipe
  logic s1_valid_r;
  logic s1_end_r;
  tag_t s1_tag_r;
  pix_row_t s1_src_r;
  pix_row_t s1_recon_r;
  logic s2_valid_r;
  logic s2_end_r;
  tag_t s2_tag_r;
  logic [LANES-1:0][SQUARE_W-1:0] s2_square_r;
  logic s3_valid_r;
  logic s3_end_r;
  tag_t s3_tag_r;
  logic [BEAT_SUM_W-1:0] s3_sum_r;
  logic signed [DIFF_W-1:0] diff[LANES];
  logic [LANES-1:0][SQUARE_W-1:0] square;
  logic [BEAT_SUM_W-1:0] beat_sum;
  logic [DIST_W-1:0] acc_r;
  logic [DIST_W-1:0] acc_nxt;
  logic [DIST_W-1:0] acc_total;
  logic [1:0] ends_in_pipe;
  logic dist_push;
  logic dist_push_ready;
  dist_result_t dist_in;
  logic [DIST_COUNT_W-1:0] dist_count;

  // Beat handshake across block record, residual, prediction and source
  assign block_end = beat_r == last_beat_of(i_blk.size);
  assign job_end = block_end && i_blk.job_last;
  assign residual_ok = i_blk.empty || i_rob_valid;
  assign ends_in_pipe = 2'(s1_valid_r && s1_end_r) + 2'(s2_valid_r && s2_end_r) +
      2'(s3_valid_r && s3_end_r);
  assign dist_ok = (32'(dist_count) + 32'(ends_in_pipe)) < DIST_DEPTH;

  assign o_pred_ready = i_blk_valid && residual_ok && i_src_valid && recon_ready && dist_ok;
  assign o_src_ready = i_blk_valid && residual_ok && i_pred_valid && recon_ready && dist_ok;
  assign fire = i_pred_valid && o_pred_ready;
  assign o_rob_pop = fire && !i_blk.empty;
  assign o_blk_ready = fire && block_end;

  // Add the prediction and clip
  always_comb begin
    for (int m = 0; m < LANES; m++) begin
      logic signed [RES_W+1:0] sum;
      sum = $signed({2'b00, i_pred[m]}) + (i_blk.empty ? '0 : (RES_W + 2)'($signed(i_rob[m])));
      if (sum < 0) begin
        recon[m] = '0;
      end else if (sum > 255) begin
        recon[m] = 8'd255;
      end else begin
        recon[m] = sum[PIX_W-1:0];
      end
    end
  end

  assign recon_beat.recon = recon;
  assign recon_beat.tag   = i_blk.tag;
  assign recon_beat.last  = block_end;
  assign recon_beat.keep  = i_blk.keep;

  gve_skid #(
      .WIDTH($bits(recon_beat_t))
  ) u_recon_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(fire),
      .o_ready(recon_ready),
      .i_data (recon_beat),
      .o_valid(o_recon_valid),
      .i_ready(i_recon_ready),
      .o_data ({o_recon, o_recon_tag, o_recon_last, o_recon_keep})
  );

  // Beat counter
  always_comb begin
    beat_nxt = beat_r;
    if (fire) begin
      beat_nxt = block_end ? '0 : beat_r + 1'b1;
    end
    if (i_flush) begin
      beat_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else begin
      beat_r <= beat_nxt;
    end
  end

  // Squared differences, their sum and the job total
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      acc_r      <= '0;
    end else if (i_flush) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      acc_r      <= '0;
    end else begin
      s1_valid_r <= fire;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      acc_r      <= acc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_end_r <= job_end;
    s1_tag_r <= i_blk.tag;
    s1_src_r <= i_src;
    s1_recon_r <= recon;
    s2_end_r <= s1_end_r;
    s2_tag_r <= s1_tag_r;
    s3_end_r <= s2_end_r;
    s3_tag_r <= s2_tag_r;
    s2_square_r <= square;
    s3_sum_r <= beat_sum;
  end

  always_comb begin
    beat_sum = '0;
    for (int m = 0; m < LANES; m++) begin
      diff[m]   = $signed({1'b0, s1_src_r[m]}) - $signed({1'b0, s1_recon_r[m]});
      square[m] = SQUARE_W'(diff[m] * diff[m]);
      beat_sum  = beat_sum + BEAT_SUM_W'(s2_square_r[m]);
    end
  end

  assign acc_total = acc_r + DIST_W'(s3_sum_r);
  assign dist_push = s3_valid_r && s3_end_r;

  always_comb begin
    acc_nxt = acc_r;
    if (s3_valid_r) begin
      acc_nxt = s3_end_r ? '0 : acc_total;
    end
  end

  assign dist_in.tag = s3_tag_r;
  assign dist_in.distortion = acc_total;

  gve_fifo #(
      .WIDTH($bits(dist_result_t)),
      .DEPTH(DIST_DEPTH)
  ) u_dist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(dist_push),
      .o_push_ready(dist_push_ready),
      .i_push_data (dist_in),
      .o_pop_valid (o_dist_valid),
      .i_pop_ready (i_dist_ready),
      .o_pop_data  (o_dist),
      .o_count     (dist_count)
  );

  logic unused_block_fields;
  assign unused_block_fields = ^{i_blk.qp_div, i_blk.qp_mod, i_blk.intra};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dist_push |-> dist_push_ready)
  else $error("gve_inv_recon: distortion result lost");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> i_src_valid && i_blk_valid)
  else $error("gve_inv_recon: beat taken without its source or block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pred_valid && !o_pred_ready && !i_flush |=> i_flush || (i_pred_valid && $stable(
      i_pred
  )))
  else $error("gve_inv_recon: prediction withdrawn or changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_src_valid && !o_src_ready && !i_flush |=> i_flush || (i_src_valid && $stable(
      i_src
  )))
  else $error("gve_inv_recon: source withdrawn or changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_recon_valid && !i_recon_ready && !i_flush |=> o_recon_valid && $stable(
      o_recon
  ) && $stable(
      o_recon_tag
  ))
  else $error("gve_inv_recon: recon output changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dist_valid && !i_dist_ready && !i_flush |=> o_dist_valid && $stable(
      o_dist
  ))
  else $error("gve_inv_recon: distortion output changed while stalled");
`endif

endmodule
