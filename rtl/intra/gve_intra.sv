// Intra unit

module gve_intra
  import gve_pkg::*;
  import gve_nbr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input gve_job_pkg::job_desc_t i_job_table[gve_job_pkg::QUEUE_DEPTH],
    input logic [gve_job_pkg::QUEUE_DEPTH-1:0] i_job_valid,
    input logic i_job_push,
    input rdo_job_t i_job,
    output logic o_job_ready,
    output logic o_ref_fwd_req_valid,
    output ref_req_t o_ref_fwd_req,
    input logic i_ref_fwd_req_ready,
    input logic i_ref_fwd_valid,
    input ref_beat_t i_ref_fwd,
    output logic o_ref_fwd_ready,
    output logic o_ref_rec_req_valid,
    output ref_req_t o_ref_rec_req,
    input logic i_ref_rec_req_ready,
    input logic i_ref_rec_valid,
    input ref_beat_t i_ref_rec,
    output logic o_ref_rec_ready,
    output logic o_ref_pre_req_valid,
    output ref_req_t o_ref_pre_req,
    input logic i_ref_pre_req_ready,
    input logic i_ref_pre_valid,
    input ref_beat_t i_ref_pre,
    output logic o_ref_pre_ready,
    output logic o_pred_xfm_valid,
    output row_beat_t o_pred_xfm,
    input logic i_pred_xfm_ready,
    output logic o_pred_inv_valid,
    output row_beat_t o_pred_inv,
    input logic i_pred_inv_ready,
    input logic i_pre_ctu_valid,
    input ctu_tag_t i_pre_ctu,
    output logic o_pre_ctu_ready,
    output logic o_pre_done,
    input logic i_src_pre_valid,
    input row_beat_t i_src_pre,
    output logic o_src_pre_ready,
    output logic o_src_pre_req_valid,
    output gve_fetch_pkg::src_pre_req_t o_src_pre_req,
    input logic i_src_pre_req_ready,
    output logic o_presel_valid,
    output presel_t o_presel,
    input logic i_presel_ready
);

  localparam int unsigned JOB_FIFO_DEPTH = 4;
  // Reference beats that the neighbour store queue and the skid below hold
  // for a core whose line is still in use
  localparam int unsigned REPLY_ROOM = 6;
  localparam int unsigned CORES = 2;
  localparam int unsigned CORE_FWD = 0;
  localparam int unsigned CORE_REC = 1;

  logic [CORES-1:0] fifo_ready;
  logic [CORES-1:0] fifo_valid;
  rdo_job_t [CORES-1:0] fifo_job;
  logic [CORES-1:0] fifo_pop;
  logic [CORES-1:0][$clog2(JOB_FIFO_DEPTH+1)-1:0] fifo_count;
  logic [CORES-1:0] ref_req_valid;
  ref_req_t [CORES-1:0] ref_req;
  logic [CORES-1:0] ref_req_ready;
  logic [CORES-1:0] ref_valid;
  ref_beat_t [CORES-1:0] ref_beat;
  logic [CORES-1:0] ref_ready;
  logic [CORES-1:0] pred_valid;
  row_beat_t [CORES-1:0] pred;
  logic [CORES-1:0] pred_ready;
  logic [CORES-1:0] ref_in_valid;
  ref_beat_t [CORES-1:0] ref_in;
  logic [CORES-1:0] ref_in_ready;
  logic unused_inputs;
  logic presel_result_valid;
  gve_intra_pkg::presel_result_t presel_result;

  // Every job goes to both cores so that each keeps the pipe order
  assign o_job_ready = &fifo_ready;

  assign ref_req_ready = {i_ref_rec_req_ready, i_ref_fwd_req_ready};
  assign ref_in_valid = {i_ref_rec_valid, i_ref_fwd_valid};
  assign ref_in = {i_ref_rec, i_ref_fwd};
  assign pred_ready = {i_pred_inv_ready, i_pred_xfm_ready};
  assign o_ref_fwd_req_valid = ref_req_valid[CORE_FWD];
  assign o_ref_fwd_req = ref_req[CORE_FWD];
  assign o_ref_fwd_ready = ref_in_ready[CORE_FWD];
  assign o_ref_rec_req_valid = ref_req_valid[CORE_REC];
  assign o_ref_rec_req = ref_req[CORE_REC];
  assign o_ref_rec_ready = ref_in_ready[CORE_REC];
  assign o_pred_xfm_valid = pred_valid[CORE_FWD];
  assign o_pred_xfm = pred[CORE_FWD];
  assign o_pred_inv_valid = pred_valid[CORE_REC];
  assign o_pred_inv = pred[CORE_REC];

  for (genvar core = 0; core < CORES; core++) begin : g_core
    gve_fifo #(
        .WIDTH($bits(rdo_job_t)),
        .DEPTH(JOB_FIFO_DEPTH)
    ) u_job_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(i_job_push),
        .o_push_ready(fifo_ready[core]),
        .i_push_data (i_job),
        .o_pop_valid (fifo_valid[core]),
        .i_pop_ready (fifo_pop[core]),
        .o_pop_data  (fifo_job[core]),
        .o_count     (fifo_count[core])
    );

    // Register the ready of the reference beats
    gve_skid #(
        .WIDTH($bits(ref_beat_t))
    ) u_ref_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(ref_in_valid[core]),
        .o_ready(ref_in_ready[core]),
        .i_data (ref_in[core]),
        .o_valid(ref_valid[core]),
        .i_ready(ref_ready[core]),
        .o_data (ref_beat[core])
    );

    gve_intra_core #(
        .REPLY_ROOM(REPLY_ROOM)
    ) u_core (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_flush        (i_flush),
        .i_job_valid    (fifo_valid[core]),
        .i_job          (fifo_job[core]),
        .o_job_pop      (fifo_pop[core]),
        .o_ref_req_valid(ref_req_valid[core]),
        .o_ref_req      (ref_req[core]),
        .i_ref_req_ready(ref_req_ready[core]),
        .i_ref_valid    (ref_valid[core]),
        .i_ref          (ref_beat[core]),
        .o_ref_ready    (ref_ready[core]),
        .o_pred_valid   (pred_valid[core]),
        .o_pred         (pred[core]),
        .i_pred_ready   (pred_ready[core])
    );
  end

  // Pre-selection core
  gve_intra_presel u_presel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_job_table    (i_job_table),
      .i_ctu_valid    (i_pre_ctu_valid),
      .i_ctu          (i_pre_ctu),
      .o_ctu_ready    (o_pre_ctu_ready),
      .o_ctu_done     (o_pre_done),
      .o_src_req_valid(o_src_pre_req_valid),
      .o_src_req      (o_src_pre_req),
      .i_src_req_ready(i_src_pre_req_ready),
      .i_src_valid    (i_src_pre_valid),
      .i_src          (i_src_pre),
      .o_src_ready    (o_src_pre_ready),
      .o_ref_req_valid(o_ref_pre_req_valid),
      .o_ref_req      (o_ref_pre_req),
      .i_ref_req_ready(i_ref_pre_req_ready),
      .i_ref_valid    (i_ref_pre_valid),
      .i_ref          (i_ref_pre),
      .o_ref_ready    (o_ref_pre_ready),
      .o_presel_valid (o_presel_valid),
      .o_presel       (o_presel),
      .i_presel_ready (i_presel_ready),
      .o_result_valid (presel_result_valid),
      .o_result       (presel_result)
  );

  assign unused_inputs = ^{i_job_valid, fifo_count, presel_result_valid, presel_result};

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_push |-> o_job_ready)
  else $error("gve_intra: job pushed while a queue is full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_pop[CORE_FWD] |-> fifo_valid[CORE_FWD])
  else $error("gve_intra: forward core popped an empty queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_pop[CORE_REC] |-> fifo_valid[CORE_REC])
  else $error("gve_intra: reconstruction core popped an empty queue");
`endif

endmodule
