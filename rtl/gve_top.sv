// Givors-VENC top level

module gve_top
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::job_status_e;
  import gve_job_pkg::cand_cause_e;
  import gve_job_pkg::QUEUE_DEPTH;
  import gve_rate_pkg::bank_op_t;
  import gve_nbr_pkg::ref_req_t;
  import gve_nbr_pkg::ref_beat_t;
  import gve_xfm_pkg::store_column_t;
  import gve_xfm_pkg::level_column_t;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // APB4
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,
    // AXI4 manager
    output logic [ 1:0] o_axi_awid,
    output logic [31:0] o_axi_awaddr,
    output logic [ 7:0] o_axi_awlen,
    output logic [ 2:0] o_axi_awsize,
    output logic [ 1:0] o_axi_awburst,
    output logic [ 3:0] o_axi_awcache,
    output logic [ 2:0] o_axi_awprot,
    output logic        o_axi_awvalid,
    input  logic        i_axi_awready,
    output logic [63:0] o_axi_wdata,
    output logic [ 7:0] o_axi_wstrb,
    output logic        o_axi_wlast,
    output logic        o_axi_wvalid,
    input  logic        i_axi_wready,
    input  logic [ 1:0] i_axi_bid,
    input  logic [ 1:0] i_axi_bresp,
    input  logic        i_axi_bvalid,
    output logic        o_axi_bready,
    output logic [ 1:0] o_axi_arid,
    output logic [31:0] o_axi_araddr,
    output logic [ 7:0] o_axi_arlen,
    output logic [ 2:0] o_axi_arsize,
    output logic [ 1:0] o_axi_arburst,
    output logic [ 3:0] o_axi_arcache,
    output logic [ 2:0] o_axi_arprot,
    output logic        o_axi_arvalid,
    input  logic        i_axi_arready,
    input  logic [ 1:0] i_axi_rid,
    input  logic [63:0] i_axi_rdata,
    input  logic [ 1:0] i_axi_rresp,
    input  logic        i_axi_rlast,
    input  logic        i_axi_rvalid,
    output logic        o_axi_rready,
    // Candidate stream
    input  logic        i_cand_tvalid,
    output logic        o_cand_tready,
    input  logic [63:0] i_cand_tdata,
    input  logic        i_cand_tuser,
    input  logic        i_cand_tlast,
    // Interrupts
    output logic        o_irq_done,
    output logic        o_irq_error
);

  // Jobs, abort and errors
  job_desc_t                                     job_table         [QUEUE_DEPTH];
  logic                        [QUEUE_DEPTH-1:0] job_valid;
  logic                                          start_valid;
  job_idx_t                                      start_job;
  logic                                          start_ready;
  logic                                          done_valid;
  job_idx_t                                      done_job;
  job_status_e                                   done_status;
  logic                        [           31:0] done_length;
  logic                        [           31:0] done_offset;
  logic                        [           31:0] ring_base;
  logic                        [           31:0] ring_size;
  logic                        [           31:0] ring_rdptr;
  logic                        [           31:0] ring_wrptr;
  logic                                          ring_restart;
  logic                                          err_read_valid;
  job_idx_t                                      err_read_job;
  logic                        [            1:0] err_read_resp;
  logic                        [           31:0] err_read_addr;
  logic                                          err_write_valid;
  job_idx_t                                      err_write_job;
  logic                        [            1:0] err_write_resp;
  logic                        [           31:0] err_write_addr;
  logic                                          err_stream_valid;
  job_idx_t                                      err_stream_job;
  cand_cause_e                                   err_stream_cause;
  logic                                          stop;
  logic                                          fetch_idle;
  logic                                          pack_idle;
  logic                                          flush;

  // CTUs and the RDO job broadcast
  logic                                          ctu_valid;
  ctu_tag_t                                      ctu;
  logic                                          ctu_ready;
  logic                                          src_release;
  logic                                          rdo_push;
  rdo_job_t                                      rdo_job;
  logic                                          rdo_ready_fetch;
  logic                                          rdo_ready_intra;
  logic                                          rdo_ready_xfm;
  logic                                          rdo_ready_inv;
  logic                                          rdo_ready_rate;
  logic                                          rdo_ready_nbr;

  // Source, prediction and reconstruction rows
  logic                                          src_xfm_valid;
  row_beat_t                                     src_xfm;
  logic                                          src_xfm_ready;
  logic                                          src_inv_valid;
  row_beat_t                                     src_inv;
  logic                                          src_inv_ready;
  logic                                          cand_xfm_valid;
  row_beat_t                                     cand_xfm;
  logic                                          cand_xfm_ready;
  logic                                          cand_inv_valid;
  row_beat_t                                     cand_inv;
  logic                                          cand_inv_ready;
  logic                                          cu_cand_valid;
  cu_cand_t                                      cu_cand;
  logic                                          cu_cand_ready;
  logic                                          cand_free_valid;
  cand_free_t                                    cand_free;
  logic                                          cand_free_ready;
  logic                                          cand_winner_valid;
  cand_winner_t                                  cand_winner;
  logic                                          mvp_valid;
  mvp_hand_t                                     mvp;
  logic                                          dec_drop;
  logic                                          src_pre_valid;
  row_beat_t                                     src_pre;
  logic                                          src_pre_ready;
  logic                                          src_pre_req_valid;
  gve_fetch_pkg::src_pre_req_t                   src_pre_req;
  logic                                          pre_ctu_valid;
  ctu_tag_t                                      pre_ctu;
  logic                                          pre_ctu_ready;
  logic                                          pre_done;
  logic                                          src_pre_req_ready;
  logic                                          pred_xfm_valid;
  row_beat_t                                     pred_xfm;
  logic                                          pred_xfm_ready;
  logic                                          pred_inv_valid;
  row_beat_t                                     pred_inv;
  logic                                          pred_inv_ready;
  logic                                          recon_valid;
  row_beat_t                                     recon;
  logic                                          recon_ready;

  // Reference samples
  logic                                          ref_fwd_req_valid;
  ref_req_t                                      ref_fwd_req;
  logic                                          ref_fwd_req_ready;
  logic                                          ref_fwd_valid;
  ref_beat_t                                     ref_fwd;
  logic                                          ref_fwd_ready;
  logic                                          ref_rec_req_valid;
  ref_req_t                                      ref_rec_req;
  logic                                          ref_rec_req_ready;
  logic                                          ref_rec_valid;
  ref_beat_t                                     ref_rec;
  logic                                          ref_rec_ready;
  logic                                          ref_pre_req_valid;
  ref_req_t                                      ref_pre_req;
  logic                                          ref_pre_req_ready;
  logic                                          ref_pre_valid;
  ref_beat_t                                     ref_pre;
  logic                                          ref_pre_ready;

  // Levels, results and decisions
  logic                                          level_push;
  level_group_t                                  level;
  logic                                          level_ready_rate;
  logic                                          level_ready_dec;
  logic                                          store_valid;
  logic                                          store_empty;
  tag_t                                          store_tag;
  comp_e                                         store_comp;
  store_column_t                                 store_column;
  logic                                          store_pair;
  logic                                          store_final;
  logic                                          store_release;
  level_column_t                                 store_levels;
  logic                                          dist_valid;
  dist_result_t                                  distortion;
  logic                                          dist_ready;
  logic                                          rate_valid;
  rate_result_t                                  rate;
  logic                                          rate_ready;
  logic                                          presel_valid;
  presel_t                                       presel;
  logic                                          presel_ready;
  logic                                          commit_valid;
  commit_t                                       commit;
  logic                                          commit_ready;
  logic                                          query_valid;
  nbr_query_t                                    query;
  logic                                          query_ready;
  logic                                          info_valid;
  nbr_info_t                                     info;
  logic                                          info_ready;
  logic                                          replay_valid;
  syntax_beat_t                                  replay;
  gve_rate_pkg::record_part_e                    replay_part;
  logic                                          replay_ready;
  logic                                          bank_valid;
  bank_op_t                                      bank_op;
  logic                                          bank_ready;

  // Coding back end
  logic                                          syntax_valid;
  syntax_beat_t                                  syntax;
  logic                                          syntax_ready;
  logic                                          bin_valid;
  bin_t                                          bin;
  logic                                          bin_ready;
  logic                                          run_valid;
  byte_run_t                                     run;
  logic                                          run_ready;
  logic                                          wout_valid;
  writeout_beat_t                                wout;
  logic                                          wout_ready;

  // Job and register unit
  gve_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_apb_psel        (i_apb_psel),
      .i_apb_penable     (i_apb_penable),
      .i_apb_pwrite      (i_apb_pwrite),
      .i_apb_paddr       (i_apb_paddr),
      .i_apb_pwdata      (i_apb_pwdata),
      .i_apb_pstrb       (i_apb_pstrb),
      .i_apb_pprot       (i_apb_pprot),
      .o_apb_prdata      (o_apb_prdata),
      .o_apb_pready      (o_apb_pready),
      .o_apb_pslverr     (o_apb_pslverr),
      .o_irq_done        (o_irq_done),
      .o_irq_error       (o_irq_error),
      .o_job_table       (job_table),
      .o_job_valid       (job_valid),
      .o_start_valid     (start_valid),
      .o_start_job       (start_job),
      .i_start_ready     (start_ready),
      .i_done_valid      (done_valid),
      .i_done_job        (done_job),
      .i_done_status     (done_status),
      .i_done_length     (done_length),
      .i_done_offset     (done_offset),
      .o_ring_base       (ring_base),
      .o_ring_size       (ring_size),
      .o_ring_rdptr      (ring_rdptr),
      .o_ring_restart    (ring_restart),
      .i_ring_wrptr      (ring_wrptr),
      .i_err_read_valid  (err_read_valid),
      .i_err_read_job    (err_read_job),
      .i_err_read_resp   (err_read_resp),
      .i_err_read_addr   (err_read_addr),
      .i_err_write_valid (err_write_valid),
      .i_err_write_job   (err_write_job),
      .i_err_write_resp  (err_write_resp),
      .i_err_write_addr  (err_write_addr),
      .i_err_stream_valid(err_stream_valid),
      .i_err_stream_job  (err_stream_job),
      .i_err_stream_cause(err_stream_cause),
      .o_stop            (stop),
      .i_fetch_idle      (fetch_idle),
      .i_pack_idle       (pack_idle),
      .o_flush           (flush)
  );

  // Fetch unit
  gve_fetch u_fetch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .o_axi_arcache      (o_axi_arcache),
      .o_axi_arprot       (o_axi_arprot),
      .o_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (i_axi_rlast),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (o_axi_rready),
      .i_cand_tvalid      (i_cand_tvalid),
      .o_cand_tready      (o_cand_tready),
      .i_cand_tdata       (i_cand_tdata),
      .i_cand_tuser       (i_cand_tuser),
      .i_cand_tlast       (i_cand_tlast),
      .i_job_table        (job_table),
      .i_job_valid        (job_valid),
      .i_start_valid      (start_valid),
      .i_start_job        (start_job),
      .o_start_ready      (start_ready),
      .o_ctu_valid        (ctu_valid),
      .o_ctu              (ctu),
      .i_ctu_ready        (ctu_ready),
      .i_src_release      (src_release),
      .o_pre_ctu_valid    (pre_ctu_valid),
      .o_pre_ctu          (pre_ctu),
      .i_pre_ctu_ready    (pre_ctu_ready),
      .i_pre_done         (pre_done),
      .i_job_push         (rdo_push),
      .i_job              (rdo_job),
      .o_job_ready        (rdo_ready_fetch),
      .o_src_xfm_valid    (src_xfm_valid),
      .o_src_xfm          (src_xfm),
      .i_src_xfm_ready    (src_xfm_ready),
      .o_src_inv_valid    (src_inv_valid),
      .o_src_inv          (src_inv),
      .i_src_inv_ready    (src_inv_ready),
      .o_cand_xfm_valid   (cand_xfm_valid),
      .o_cand_xfm         (cand_xfm),
      .i_cand_xfm_ready   (cand_xfm_ready),
      .o_cand_inv_valid   (cand_inv_valid),
      .o_cand_inv         (cand_inv),
      .i_cand_inv_ready   (cand_inv_ready),
      .o_cu_cand_valid    (cu_cand_valid),
      .o_cu_cand          (cu_cand),
      .i_cu_cand_ready    (cu_cand_ready),
      .i_cand_free_valid  (cand_free_valid),
      .i_cand_free        (cand_free),
      .o_cand_free_ready  (cand_free_ready),
      .i_cand_winner_valid(cand_winner_valid),
      .i_cand_winner      (cand_winner),
      .o_src_pre_valid    (src_pre_valid),
      .o_src_pre          (src_pre),
      .i_src_pre_ready    (src_pre_ready),
      .i_src_pre_req_valid(src_pre_req_valid),
      .i_src_pre_req      (src_pre_req),
      .o_src_pre_req_ready(src_pre_req_ready),
      .i_stop             (stop),
      .o_idle             (fetch_idle),
      .o_err_read_valid   (err_read_valid),
      .o_err_read_job     (err_read_job),
      .o_err_read_resp    (err_read_resp),
      .o_err_read_addr    (err_read_addr),
      .o_err_stream_valid (err_stream_valid),
      .o_err_stream_job   (err_stream_job),
      .o_err_stream_cause (err_stream_cause)
  );

  // Neighbour store
  gve_nbr u_nbr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush),
      .i_job_table        (job_table),
      .i_job_valid        (job_valid),
      .i_job_push         (rdo_push),
      .i_job              (rdo_job),
      .o_job_ready        (rdo_ready_nbr),
      .i_recon_valid      (recon_valid),
      .i_recon            (recon),
      .o_recon_ready      (recon_ready),
      .i_commit_valid     (commit_valid),
      .i_commit           (commit),
      .o_commit_ready     (commit_ready),
      .i_query_valid      (query_valid),
      .i_query            (query),
      .o_query_ready      (query_ready),
      .o_info_valid       (info_valid),
      .o_info             (info),
      .i_info_ready       (info_ready),
      .i_ref_fwd_req_valid(ref_fwd_req_valid),
      .i_ref_fwd_req      (ref_fwd_req),
      .o_ref_fwd_req_ready(ref_fwd_req_ready),
      .o_ref_fwd_valid    (ref_fwd_valid),
      .o_ref_fwd          (ref_fwd),
      .i_ref_fwd_ready    (ref_fwd_ready),
      .i_ref_rec_req_valid(ref_rec_req_valid),
      .i_ref_rec_req      (ref_rec_req),
      .o_ref_rec_req_ready(ref_rec_req_ready),
      .o_ref_rec_valid    (ref_rec_valid),
      .o_ref_rec          (ref_rec),
      .i_ref_rec_ready    (ref_rec_ready),
      .i_ref_pre_req_valid(ref_pre_req_valid),
      .i_ref_pre_req      (ref_pre_req),
      .o_ref_pre_req_ready(ref_pre_req_ready),
      .o_ref_pre_valid    (ref_pre_valid),
      .o_ref_pre          (ref_pre),
      .i_ref_pre_ready    (ref_pre_ready),
      .o_wout_valid       (wout_valid),
      .o_wout             (wout),
      .i_wout_ready       (wout_ready)
  );

  // Intra unit
  gve_intra u_intra (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush),
      .i_job_table        (job_table),
      .i_job_valid        (job_valid),
      .i_job_push         (rdo_push),
      .i_job              (rdo_job),
      .o_job_ready        (rdo_ready_intra),
      .o_ref_fwd_req_valid(ref_fwd_req_valid),
      .o_ref_fwd_req      (ref_fwd_req),
      .i_ref_fwd_req_ready(ref_fwd_req_ready),
      .i_ref_fwd_valid    (ref_fwd_valid),
      .i_ref_fwd          (ref_fwd),
      .o_ref_fwd_ready    (ref_fwd_ready),
      .o_ref_rec_req_valid(ref_rec_req_valid),
      .o_ref_rec_req      (ref_rec_req),
      .i_ref_rec_req_ready(ref_rec_req_ready),
      .i_ref_rec_valid    (ref_rec_valid),
      .i_ref_rec          (ref_rec),
      .o_ref_rec_ready    (ref_rec_ready),
      .o_ref_pre_req_valid(ref_pre_req_valid),
      .o_ref_pre_req      (ref_pre_req),
      .i_ref_pre_req_ready(ref_pre_req_ready),
      .i_ref_pre_valid    (ref_pre_valid),
      .i_ref_pre          (ref_pre),
      .o_ref_pre_ready    (ref_pre_ready),
      .o_pred_xfm_valid   (pred_xfm_valid),
      .o_pred_xfm         (pred_xfm),
      .i_pred_xfm_ready   (pred_xfm_ready),
      .o_pred_inv_valid   (pred_inv_valid),
      .o_pred_inv         (pred_inv),
      .i_pred_inv_ready   (pred_inv_ready),
      .i_pre_ctu_valid    (pre_ctu_valid),
      .i_pre_ctu          (pre_ctu),
      .o_pre_ctu_ready    (pre_ctu_ready),
      .o_pre_done         (pre_done),
      .i_src_pre_valid    (src_pre_valid),
      .i_src_pre          (src_pre),
      .o_src_pre_ready    (src_pre_ready),
      .o_src_pre_req_valid(src_pre_req_valid),
      .o_src_pre_req      (src_pre_req),
      .i_src_pre_req_ready(src_pre_req_ready),
      .o_presel_valid     (presel_valid),
      .o_presel           (presel),
      .i_presel_ready     (presel_ready)
  );

  // Transform and quantizer
  gve_xfm u_xfm (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (flush),
      .i_job_push        (rdo_push),
      .o_job_ready       (rdo_ready_xfm),
      .i_job             (rdo_job),
      .i_src_valid       (src_xfm_valid),
      .o_src_ready       (src_xfm_ready),
      .i_src             (src_xfm),
      .i_pred_intra_valid(pred_xfm_valid),
      .o_pred_intra_ready(pred_xfm_ready),
      .i_pred_intra      (pred_xfm),
      .i_pred_cand_valid (cand_xfm_valid),
      .o_pred_cand_ready (cand_xfm_ready),
      .i_pred_cand       (cand_xfm),
      .o_level_push      (level_push),
      .o_level           (level),
      .i_level_ready_rate(level_ready_rate),
      .i_level_ready_dec (level_ready_dec),
      .o_store_valid     (store_valid),
      .o_store_empty     (store_empty),
      .o_store_tag       (store_tag),
      .o_store_comp      (store_comp),
      .i_store_column    (store_column),
      .i_store_pair      (store_pair),
      .i_store_final     (store_final),
      .i_store_release   (store_release),
      .o_store_levels    (store_levels)
  );

  // Inverse path
  gve_inv u_inv (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (flush),
      .i_job_push        (rdo_push),
      .o_job_ready       (rdo_ready_inv),
      .i_job             (rdo_job),
      .i_store_valid     (store_valid),
      .i_store_empty     (store_empty),
      .i_store_tag       (store_tag),
      .i_store_comp      (store_comp),
      .o_store_column    (store_column),
      .o_store_pair      (store_pair),
      .o_store_final     (store_final),
      .o_store_release   (store_release),
      .i_store_levels    (store_levels),
      .i_pred_intra_valid(pred_inv_valid),
      .o_pred_intra_ready(pred_inv_ready),
      .i_pred_intra      (pred_inv),
      .i_pred_cand_valid (cand_inv_valid),
      .o_pred_cand_ready (cand_inv_ready),
      .i_pred_cand       (cand_inv),
      .i_src_valid       (src_inv_valid),
      .o_src_ready       (src_inv_ready),
      .i_src             (src_inv),
      .o_recon_valid     (recon_valid),
      .i_recon_ready     (recon_ready),
      .o_recon           (recon),
      .o_dist_valid      (dist_valid),
      .i_dist_ready      (dist_ready),
      .o_dist            (distortion)
  );

  // Rate estimator
  gve_rate u_rate (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_job_table   (job_table),
      .i_job_push    (rdo_push),
      .i_job         (rdo_job),
      .o_job_ready   (rdo_ready_rate),
      .i_level_push  (level_push),
      .i_level       (level),
      .o_level_ready (level_ready_rate),
      .o_rate_valid  (rate_valid),
      .i_rate_ready  (rate_ready),
      .o_rate        (rate),
      .i_replay_valid(replay_valid),
      .i_replay      (replay),
      .i_replay_part (replay_part),
      .o_replay_ready(replay_ready),
      .i_bank_valid  (bank_valid),
      .i_bank_op     (bank_op),
      .o_bank_ready  (bank_ready),
      .i_mvp_valid   (mvp_valid),
      .i_mvp         (mvp),
      .i_drop        (dec_drop)
  );

  // Decision controller
  gve_dec u_dec (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush),
      .i_job_table        (job_table),
      .i_job_valid        (job_valid),
      .i_ctu_valid        (ctu_valid),
      .o_ctu_ready        (ctu_ready),
      .i_ctu              (ctu),
      .o_src_release      (src_release),
      .o_job_push         (rdo_push),
      .o_job              (rdo_job),
      .i_job_ready_fetch  (rdo_ready_fetch),
      .i_job_ready_intra  (rdo_ready_intra),
      .i_job_ready_xfm    (rdo_ready_xfm),
      .i_job_ready_inv    (rdo_ready_inv),
      .i_job_ready_rate   (rdo_ready_rate),
      .i_job_ready_nbr    (rdo_ready_nbr),
      .i_level_push       (level_push),
      .i_level            (level),
      .o_level_ready      (level_ready_dec),
      .i_dist_valid       (dist_valid),
      .o_dist_ready       (dist_ready),
      .i_dist             (distortion),
      .i_rate_valid       (rate_valid),
      .o_rate_ready       (rate_ready),
      .i_rate             (rate),
      .i_presel_valid     (presel_valid),
      .o_presel_ready     (presel_ready),
      .i_presel           (presel),
      .o_commit_valid     (commit_valid),
      .i_commit_ready     (commit_ready),
      .o_commit           (commit),
      .o_query_valid      (query_valid),
      .i_query_ready      (query_ready),
      .o_query            (query),
      .i_info_valid       (info_valid),
      .o_info_ready       (info_ready),
      .i_info             (info),
      .o_replay_valid     (replay_valid),
      .i_replay_ready     (replay_ready),
      .o_replay           (replay),
      .o_replay_part      (replay_part),
      .o_bank_valid       (bank_valid),
      .i_bank_ready       (bank_ready),
      .o_bank_op          (bank_op),
      .o_syntax_valid     (syntax_valid),
      .i_syntax_ready     (syntax_ready),
      .o_syntax           (syntax),
      .o_mvp_valid        (mvp_valid),
      .o_mvp              (mvp),
      .i_cu_cand_valid    (cu_cand_valid),
      .i_cu_cand          (cu_cand),
      .o_cu_cand_ready    (cu_cand_ready),
      .o_cand_free_valid  (cand_free_valid),
      .o_cand_free        (cand_free),
      .i_cand_free_ready  (cand_free_ready),
      .o_cand_winner_valid(cand_winner_valid),
      .o_cand_winner      (cand_winner),
      .o_drop             (dec_drop)
  );

  // Binarizer
  gve_bin u_bin (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_syntax_valid(syntax_valid),
      .o_syntax_ready(syntax_ready),
      .i_syntax      (syntax),
      .o_bin_valid   (bin_valid),
      .i_bin_ready   (bin_ready),
      .o_bin         (bin)
  );

  // Arithmetic coder
  gve_cabac u_cabac (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_bin_valid(bin_valid),
      .o_bin_ready(bin_ready),
      .i_bin      (bin),
      .o_run_valid(run_valid),
      .i_run_ready(run_ready),
      .o_run      (run)
  );

  // Packer
  gve_pack u_pack (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush),
      .i_run_valid      (run_valid),
      .o_run_ready      (run_ready),
      .i_run            (run),
      .i_wout_valid     (wout_valid),
      .o_wout_ready     (wout_ready),
      .i_wout           (wout),
      .i_job_table      (job_table),
      .o_axi_awid       (o_axi_awid),
      .o_axi_awaddr     (o_axi_awaddr),
      .o_axi_awlen      (o_axi_awlen),
      .o_axi_awsize     (o_axi_awsize),
      .o_axi_awburst    (o_axi_awburst),
      .o_axi_awcache    (o_axi_awcache),
      .o_axi_awprot     (o_axi_awprot),
      .o_axi_awvalid    (o_axi_awvalid),
      .i_axi_awready    (i_axi_awready),
      .o_axi_wdata      (o_axi_wdata),
      .o_axi_wstrb      (o_axi_wstrb),
      .o_axi_wlast      (o_axi_wlast),
      .o_axi_wvalid     (o_axi_wvalid),
      .i_axi_wready     (i_axi_wready),
      .i_axi_bid        (i_axi_bid),
      .i_axi_bresp      (i_axi_bresp),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (o_axi_bready),
      .o_ring_wrptr     (ring_wrptr),
      .i_ring_base      (ring_base),
      .i_ring_size      (ring_size),
      .i_ring_rdptr     (ring_rdptr),
      .i_ring_restart   (ring_restart),
      .o_done_valid     (done_valid),
      .o_done_job       (done_job),
      .o_done_status    (done_status),
      .o_done_length    (done_length),
      .o_done_offset    (done_offset),
      .i_stop           (stop),
      .o_idle           (pack_idle),
      .o_err_write_valid(err_write_valid),
      .o_err_write_job  (err_write_job),
      .o_err_write_resp (err_write_resp),
      .o_err_write_addr (err_write_addr)
  );

endmodule
