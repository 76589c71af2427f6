// Transform and quantizer

module gve_xfm
  import gve_pkg::*;
  import gve_xfm_pkg::*;
#(
    parameter int JOB_DEPTH = 4
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_flush,
    input  logic          i_job_push,
    output logic          o_job_ready,
    input  rdo_job_t      i_job,
    input  logic          i_src_valid,
    output logic          o_src_ready,
    input  row_beat_t     i_src,
    input  logic          i_pred_intra_valid,
    output logic          o_pred_intra_ready,
    input  row_beat_t     i_pred_intra,
    input  logic          i_pred_cand_valid,
    output logic          o_pred_cand_ready,
    input  row_beat_t     i_pred_cand,
    output logic          o_level_push,
    output level_group_t  o_level,
    input  logic          i_level_ready_rate,
    input  logic          i_level_ready_dec,
    output logic          o_store_valid,
    output logic          o_store_empty,
    output tag_t          o_store_tag,
    output comp_e         o_store_comp,
    input  store_column_t i_store_column,
    input  logic          i_store_pair,
    input  logic          i_store_final,
    input  logic          i_store_release,
    output level_column_t o_store_levels
);

  // Level broadcast and prediction source
  logic     level_valid;
  logic     level_ready;
  logic     pred_valid;
  logic     pred_ready;
  pix_row_t pred;

  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);

  // Descriptor FIFO
  logic                                                    job_valid;
  logic                                                    job_ready;
  rdo_job_t                                                job;
  logic         [     JOB_COUNT_W-1:0]                     job_count;

  // Residual rows
  logic                                                    residual_valid;
  logic                                                    residual_ready;
  res_beat_t                                               residual;
  beat_meta_t                                              residual_meta;

  // Lines of both passes
  logic                                                    row_valid;
  logic                                                    row_ready;
  logic         [            HALF-1:0][         FOLD1_W:0] row_even;
  logic         [            HALF-1:0][       FOLD1_W-1:0] row_odd;
  logic         [            HALF-1:0][EVEN_OPERAND_W-1:0] row_even_wide;
  logic         [            HALF-1:0][     OPERAND_W-1:0] row_odd_wide;
  line_meta_t                                              row_meta;
  logic                                                    column_beat_valid;
  logic                                                    column_beat_ready;
  coef_beat_t                                              column_beat;
  beat_meta_t                                              column_beat_meta;
  logic                                                    column_valid;
  logic                                                    column_ready;
  logic         [            HALF-1:0][         FOLD2_W:0] column_even;
  logic         [            HALF-1:0][       FOLD2_W-1:0] column_odd;
  line_meta_t                                              column_meta;

  // Transpose slots
  logic                                                    slot_ok;
  logic         [    SLOT_INDEX_W-1:0]                     slot_id;
  logic                                                    slot_alloc;
  logic                                                    bank_ok;
  logic                                                    bank_alloc;

  // Datapath results
  logic                                                    result_valid;
  coef_beat_t                                              result;
  result_meta_t                                            result_meta;

  // Level buffers
  logic         [   LEVEL_BUFFERS-1:0]                     level_free;
  logic                                                    large_ok;
  logic         [2*LARGE_QUARTERS-1:0]                     column_free;
  logic                                                    level_alloc;
  logic         [    SLOT_INDEX_W-1:0]                     level_id;
  block_meta_t                                             level_meta;
  logic                                                    quant_valid;
  level_beat_t                                             quant_levels;
  result_meta_t                                            quant_meta;

  // Queue job descriptors
  gve_fifo #(
      .WIDTH($bits(rdo_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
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

  // Take the prediction of the job at the head from its own source. With no
  // job at the head the other source may already offer a beat, which must not
  // count as offered.
  assign pred_valid = job_valid && (job.intra ? i_pred_intra_valid : i_pred_cand_valid);
  assign pred = job.intra ? i_pred_intra.samples : i_pred_cand.samples;
  assign o_pred_intra_ready = job_valid && job.intra && pred_ready;
  assign o_pred_cand_ready = job_valid && !job.intra && pred_ready;

  // Row ends are implied by the block size
  logic unused_row_last;
  assign unused_row_last = ^{i_src.last, i_pred_intra.last, i_pred_cand.last};

  // Push levels only when every consumer has room
  assign level_ready = i_level_ready_rate && i_level_ready_dec;
  assign o_level_push = level_valid && level_ready;

  // Form residual rows
  gve_xfm_resid u_resid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_job_valid (job_valid),
      .o_job_ready (job_ready),
      .i_job       (job),
      .i_src_valid (i_src_valid),
      .o_src_ready (o_src_ready),
      .i_src       (i_src.samples),
      .i_pred_valid(pred_valid),
      .o_pred_ready(pred_ready),
      .i_pred      (pred),
      .o_beat_valid(residual_valid),
      .i_beat_ready(residual_ready),
      .o_beat      (residual),
      .o_beat_meta (residual_meta)
  );

  // Fold rows for the first pass
  gve_xfm_line #(
      .IN_W(RES_W)
  ) u_row_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_beat_valid(residual_valid),
      .o_beat_ready(residual_ready),
      .i_beat      (residual),
      .i_beat_meta (residual_meta),
      .o_line_valid(row_valid),
      .i_line_ready(row_ready),
      .o_even      (row_even),
      .o_odd       (row_odd),
      .o_line_meta (row_meta)
  );

  // Fold columns for the second pass
  gve_xfm_line #(
      .IN_W(COEF_W)
  ) u_column_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_beat_valid(column_beat_valid),
      .o_beat_ready(column_beat_ready),
      .i_beat      (column_beat),
      .i_beat_meta (column_beat_meta),
      .o_line_valid(column_valid),
      .i_line_ready(column_ready),
      .o_even      (column_even),
      .o_odd       (column_odd),
      .o_line_meta (column_meta)
  );

  // Widen the first-pass operands
  always_comb begin
    for (int n = 0; n < HALF; n++) begin
      row_even_wide[n] = EVEN_OPERAND_W'($signed(row_even[n]));
      row_odd_wide[n]  = OPERAND_W'($signed(row_odd[n]));
    end
  end

  // Transform both passes
  gve_xfm_mac u_mac (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_row_valid   (row_valid),
      .o_row_ready   (row_ready),
      .i_row_even    (row_even_wide),
      .i_row_odd     (row_odd_wide),
      .i_row_meta    (row_meta),
      .i_slot_ok     (slot_ok),
      .i_slot_id     (slot_id),
      .o_slot_alloc  (slot_alloc),
      .i_bank_ok     (bank_ok),
      .o_bank_alloc  (bank_alloc),
      .i_level_free  (level_free),
      .i_large_ok    (large_ok),
      .i_column_free (column_free),
      .o_level_alloc (level_alloc),
      .o_level_id    (level_id),
      .o_level_meta  (level_meta),
      .i_column_valid(column_valid),
      .o_column_ready(column_ready),
      .i_column_even (column_even),
      .i_column_odd  (column_odd),
      .i_column_meta (column_meta),
      .o_result_valid(result_valid),
      .o_result      (result),
      .o_result_meta (result_meta)
  );

  // Transpose between the passes
  gve_xfm_tpose u_tpose (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_row_size    (row_meta.block.size),
      .o_slot_ok     (slot_ok),
      .o_slot_id     (slot_id),
      .i_slot_alloc  (slot_alloc),
      .o_bank_ok     (bank_ok),
      .i_bank_alloc  (bank_alloc),
      .i_write_valid (result_valid && !result_meta.pass),
      .i_write       (result),
      .i_write_meta  (result_meta),
      .o_column_valid(column_beat_valid),
      .i_column_ready(column_beat_ready),
      .o_column      (column_beat),
      .o_column_meta (column_beat_meta)
  );

  // Quantize the second-pass results
  gve_xfm_quant u_quant (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (result_valid && result_meta.pass),
      .i_coef  (result),
      .i_meta  (result_meta),
      .o_valid (quant_valid),
      .o_levels(quant_levels),
      .o_meta  (quant_meta)
  );

  // Trim and send level groups
  gve_xfm_scan u_scan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_alloc        (level_alloc),
      .i_alloc_id     (level_id),
      .i_alloc_meta   (level_meta),
      .o_free         (level_free),
      .o_large_ok     (large_ok),
      .o_column_free  (column_free),
      .i_level_valid  (quant_valid),
      .i_levels       (quant_levels),
      .i_level_meta   (quant_meta),
      .o_group_valid  (level_valid),
      .i_group_ready  (level_ready),
      .o_group        (o_level),
      .o_store_valid  (o_store_valid),
      .o_store_empty  (o_store_empty),
      .o_store_tag    (o_store_tag),
      .o_store_comp   (o_store_comp),
      .i_store_column (i_store_column),
      .i_store_pair   (i_store_pair),
      .i_store_final  (i_store_final),
      .i_store_release(i_store_release),
      .o_store_levels (o_store_levels)
  );

  // Assertions
`ifndef SYNTHESIS
  // Tags of accepted jobs, checked against the blocks that leave
  tag_t expected_tag_r[JOB_DEPTH*4];
  logic [$clog2(JOB_DEPTH*4)-1:0] expected_write_r;
  logic [$clog2(JOB_DEPTH*4)-1:0] expected_read_r;
  logic [$clog2(JOB_DEPTH*4):0] expected_count_r;
  logic job_accept;
  logic job_leave;

  assign job_accept = i_job_push && o_job_ready;
  assign job_leave  = level_valid && level_ready && o_level.last && (o_level.comp != COMP_CB);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      expected_write_r <= '0;
      expected_read_r  <= '0;
      expected_count_r <= '0;
    end else begin
      if (job_accept) begin
        expected_tag_r[expected_write_r] <= i_job.tag;
        expected_write_r <= expected_write_r + 1'b1;
      end
      if (job_leave) begin
        expected_read_r <= expected_read_r + 1'b1;
      end
      expected_count_r <= expected_count_r + ($clog2(
          JOB_DEPTH * 4
      ) + 1)'(job_accept) - ($clog2(
          JOB_DEPTH * 4
      ) + 1)'(job_leave);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      level_valid |-> expected_count_r != '0 && o_level.tag == expected_tag_r[expected_read_r])
  else $error("gve_xfm: level group out of job order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) expected_count_r <= ($clog2(
      JOB_DEPTH * 4
  ) + 1)'(JOB_DEPTH * 4))
  else $error("gve_xfm: more jobs in flight than tracked");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_valid && !level_ready && !i_flush |=> level_valid && $stable(
      o_level
  ))
  else $error("gve_xfm: level group changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_push && !o_job_ready && !i_flush |=> i_job_push && $stable(
      i_job
  ))
  else $error("gve_xfm: job descriptor changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_count <= JOB_COUNT_W'(JOB_DEPTH))
  else $error("gve_xfm: descriptor FIFO overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_ready |-> job_valid)
  else $error("gve_xfm: descriptor FIFO underflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      job_valid && i_src_valid |-> i_src.tag == job.tag)
  else $error("gve_xfm: source row of another job");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      job_valid && pred_valid |-> (job.intra ? i_pred_intra.tag : i_pred_cand.tag) == job.tag)
  else $error("gve_xfm: prediction row of another job");

`endif

endmodule
