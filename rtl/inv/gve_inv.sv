// Inverse path: dequantizer, inverse transform, reconstruction and SSD

module gve_inv
  import gve_pkg::*;
  import gve_inv_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_job_push,
    output logic               o_job_ready,
    input  rdo_job_t           i_job,
    input  logic               i_store_valid,
    input  logic               i_store_empty,
    input  tag_t               i_store_tag,
    input  comp_e              i_store_comp,
    output logic         [3:0] o_store_column,
    output logic               o_store_pair,
    output logic               o_store_final,
    output logic               o_store_release,
    input  level_vec_t         i_store_levels,
    input  logic               i_pred_intra_valid,
    output logic               o_pred_intra_ready,
    input  row_beat_t          i_pred_intra,
    input  logic               i_pred_cand_valid,
    output logic               o_pred_cand_ready,
    input  row_beat_t          i_pred_cand,
    input  logic               i_src_valid,
    output logic               o_src_ready,
    input  row_beat_t          i_src,
    output logic               o_recon_valid,
    input  logic               i_recon_ready,
    output row_beat_t          o_recon,
    output logic               o_dist_valid,
    input  logic               i_dist_ready,
    output dist_result_t       o_dist
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned BLK_DEPTH = 8;

  logic job_valid;
  logic job_ready;
  logic pred_valid;
  logic pred_ready;
  pix_row_t pred;
  logic recon_valid;
  logic recon_ready;
  logic recon_keep;
  rdo_job_t job;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  logic fill_blk_valid;
  logic fill_blk_ready;
  blk_t fill_blk;
  logic recon_blk_valid;
  logic recon_blk_ready;
  blk_t recon_blk;
  logic [$clog2(BLK_DEPTH+1)-1:0] blk_count;

  logic store_full;
  blk_t store_blk;
  logic store_release;

  op_t issue_op;
  op_t dp_op;
  vec_t dp_vec;
  op_t done_op;
  out_half_t done_low;
  out_half_t done_high;
  vec_t ff_vec;
  logic [BANKS-1:0][XF_W-1:0] ram_rdata;

  logic [ROB_COUNT_W-1:0] rob_free;
  logic [ROB_PTR_W-1:0] rob_alloc_beat;
  logic rob_alloc;
  logic [2:0] rob_alloc_beats;
  logic rob_valid;
  res_row_t rob_head;
  logic rob_pop;

  // Job descriptors
  gve_fifo #(
      .WIDTH($bits(rdo_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_job_push),
      .o_push_ready(o_job_ready),
      .i_push_data (i_job),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_ready),
      .o_pop_data  (job),
      .o_count     (job_count)
  );

  // Block intake
  gve_inv_fill u_fill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_job_valid    (job_valid),
      .o_job_ready    (job_ready),
      .i_job          (job),
      .i_block_valid  (i_store_valid),
      .i_block_empty  (i_store_empty),
      .i_block_tag    (i_store_tag),
      .i_block_comp   (i_store_comp),
      .o_block_release(o_store_release),
      .o_blk_valid    (fill_blk_valid),
      .i_blk_ready    (fill_blk_ready),
      .o_blk          (fill_blk),
      .o_store_full   (store_full),
      .o_store_blk    (store_blk),
      .i_store_release(store_release)
  );

  // Level columns of the first pass, read from the transform unit's level block
  assign o_store_column = (issue_op.size == TB_4) ? {issue_op.vec[2:0], 1'b0} : issue_op.vec[3:0];
  assign o_store_pair = (issue_op.size == TB_4);
  assign o_store_final = issue_op.valid && (issue_op.pass == PASS_COL)
      && (issue_op.phase == last_phase_of(
      issue_op.size
  ));

  // Block records in coding order
  gve_fifo #(
      .WIDTH($bits(blk_t)),
      .DEPTH(BLK_DEPTH)
  ) u_blk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(fill_blk_valid),
      .o_push_ready(fill_blk_ready),
      .i_push_data (fill_blk),
      .o_pop_valid (recon_blk_valid),
      .i_pop_ready (recon_blk_ready),
      .o_pop_data  (recon_blk),
      .o_count     (blk_count)
  );

  // Pass schedule
  gve_inv_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_store_full     (store_full),
      .i_store_blk      (store_blk),
      .o_store_release  (store_release),
      .i_rob_free       (rob_free),
      .i_rob_alloc_beat (rob_alloc_beat),
      .o_rob_alloc      (rob_alloc),
      .o_rob_alloc_beats(rob_alloc_beats),
      .i_done_op        (done_op),
      .o_op             (issue_op)
  );

  // Operand fetch and datapath
  gve_inv_front u_front (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_op       (issue_op),
      .i_col      (i_store_levels),
      .i_ff_vec   (ff_vec),
      .i_ram_rdata(ram_rdata),
      .o_op       (dp_op),
      .o_vec      (dp_vec)
  );

  gve_inv_dp u_dp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_op   (dp_op),
      .i_vec  (dp_vec),
      .o_op   (done_op),
      .o_low  (done_low),
      .o_high (done_high)
  );

  // Transpose buffers
  gve_inv_tbuf u_tbuf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_op    (issue_op),
      .o_ff_vec   (ff_vec),
      .o_ram_rdata(ram_rdata),
      .i_wr_op    (done_op),
      .i_wr_low   (done_low),
      .i_wr_high  (done_high)
  );

  // Residual rows in raster order
  gve_inv_rob u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_alloc      (rob_alloc),
      .i_alloc_beats(rob_alloc_beats),
      .o_alloc_beat (rob_alloc_beat),
      .o_free       (rob_free),
      .i_wr_op      (done_op),
      .i_wr_low     (done_low),
      .i_wr_high    (done_high),
      .o_head_valid (rob_valid),
      .o_head       (rob_head),
      .i_head_pop   (rob_pop)
  );

  // Take the prediction of the head block from its own source. With no block
  // at the head the other source may already offer a beat, which must not
  // count as offered, or it would seem withdrawn when an intra block arrives.
  assign pred_valid = recon_blk_valid && (recon_blk.intra ? i_pred_intra_valid : i_pred_cand_valid);
  assign pred = recon_blk.intra ? i_pred_intra.samples : i_pred_cand.samples;
  assign o_pred_intra_ready = recon_blk_valid && recon_blk.intra && pred_ready;
  assign o_pred_cand_ready = recon_blk_valid && !recon_blk.intra && pred_ready;

  // Send reconstruction only for jobs whose recon is kept
  assign o_recon_valid = recon_valid && recon_keep;
  assign recon_ready = recon_keep ? i_recon_ready : 1'b1;

  // Reconstruction and distortion
  gve_inv_recon u_recon (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_blk_valid  (recon_blk_valid),
      .o_blk_ready  (recon_blk_ready),
      .i_blk        (recon_blk),
      .i_rob_valid  (rob_valid),
      .i_rob        (rob_head),
      .o_rob_pop    (rob_pop),
      .i_pred_valid (pred_valid),
      .o_pred_ready (pred_ready),
      .i_pred       (pred),
      .i_src_valid  (i_src_valid),
      .o_src_ready  (o_src_ready),
      .i_src        (i_src.samples),
      .o_recon_valid(recon_valid),
      .i_recon_ready(recon_ready),
      .o_recon      (o_recon.samples),
      .o_recon_tag  (o_recon.tag),
      .o_recon_last (o_recon.last),
      .o_recon_keep (recon_keep),
      .o_dist_valid (o_dist_valid),
      .i_dist_ready (i_dist_ready),
      .o_dist       (o_dist)
  );

  logic unused_counts;
  assign unused_counts = ^{job_count, blk_count, i_src.last, i_pred_intra.last, i_pred_cand.last,
      i_pred_intra.tag, i_pred_cand.tag};

  // Assertions
`ifndef SYNTHESIS
  // Tags of accepted jobs, kept for the result order check
  localparam int unsigned ORDER_DEPTH = 64;
  tag_t order_tag[ORDER_DEPTH];
  int unsigned order_write;
  int unsigned order_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      order_write <= 0;
      order_read  <= 0;
    end else begin
      if (i_job_push && o_job_ready) begin
        order_tag[order_write%ORDER_DEPTH] <= i_job.tag;
        order_write <= order_write + 1;
      end
      if (o_dist_valid && i_dist_ready) begin
        order_read <= order_read + 1;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dist_valid && i_dist_ready |-> order_read != order_write &&
      o_dist.tag == order_tag[order_read%ORDER_DEPTH])
  else $error("gve_inv: distortion result out of issue order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_job_push |-> o_job_ready)
  else $error("gve_inv: job pushed without room");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      issue_op.valid && (issue_op.pass == PASS_COL) |-> store_full)
  else $error("gve_inv: first pass without a held level block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      recon_blk_valid && i_src_valid |-> i_src.tag == recon_blk.tag)
  else $error("gve_inv: source row of another job");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_recon_valid |-> !$isunknown(o_recon))
  else $error("gve_inv: unknown recon sample");
`endif

endmodule
