// Intra prediction core

module gve_intra_core
  import gve_pkg::*;
  import gve_nbr_pkg::*;
  import gve_intra_pkg::*;
#(
    parameter int unsigned REPLY_ROOM = 6
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  logic      i_job_valid,
    input  rdo_job_t  i_job,
    output logic      o_job_pop,
    output logic      o_ref_req_valid,
    output ref_req_t  o_ref_req,
    input  logic      i_ref_req_ready,
    input  logic      i_ref_valid,
    input  ref_beat_t i_ref,
    output logic      o_ref_ready,
    output logic      o_pred_valid,
    output row_beat_t o_pred,
    input  logic      i_pred_ready
);

  logic lines_free;
  logic block_valid;
  logic block_ready;
  tag_t block_tag;
  intra_mode_t block_mode;
  logic [2:0] block_log2_size;
  logic block_smooth;
  pix_t block_dc;
  pix_t [SIDE_MAX-1:0] left;
  pix_t [SIDE_MAX-1:0] top;
  pix_t corner;

  // Reference fetch and substitution
  gve_intra_line #(
      .REPLY_ROOM(REPLY_ROOM)
  ) u_line (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_job_valid      (i_job_valid),
      .i_job            (i_job),
      .o_job_pop        (o_job_pop),
      .o_ref_req_valid  (o_ref_req_valid),
      .o_ref_req        (o_ref_req),
      .i_ref_req_ready  (i_ref_req_ready),
      .i_ref_valid      (i_ref_valid),
      .i_ref            (i_ref),
      .o_ref_ready      (o_ref_ready),
      .i_lines_free     (lines_free),
      .o_block_valid    (block_valid),
      .o_block_tag      (block_tag),
      .o_block_mode     (block_mode),
      .o_block_log2_size(block_log2_size),
      .o_block_smooth   (block_smooth),
      .o_block_dc       (block_dc),
      .i_block_ready    (block_ready),
      .o_left           (left),
      .o_top            (top),
      .o_corner         (corner)
  );

  // Planar, DC and angular samples, 8 a cycle
  gve_intra_pred u_pred (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_block_valid    (block_valid),
      .i_block_tag      (block_tag),
      .i_block_mode     (block_mode),
      .i_block_log2_size(block_log2_size),
      .i_block_smooth   (block_smooth),
      .i_block_dc       (block_dc),
      .o_block_ready    (block_ready),
      .i_left           (left),
      .i_top            (top),
      .i_corner         (corner),
      .o_lines_free     (lines_free),
      .o_pred_valid     (o_pred_valid),
      .o_pred           (o_pred),
      .i_pred_ready     (i_pred_ready)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ref_req_valid && o_ref_ready))
  else $error("gve_intra_core: reference beat taken while a request is pending");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ref_req_valid && !i_ref_req_ready && !i_flush |=> i_flush || o_ref_req_valid)
  else $error("gve_intra_core: reference request withdrawn");
`endif

endmodule
