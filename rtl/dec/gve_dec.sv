// Decision controller

module gve_dec
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_rate_pkg::bank_op_t;
  import gve_rate_pkg::record_part_e;
  import gve_dec_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  job_desc_t          i_job_table        [8],
    input  logic         [7:0] i_job_valid,
    // CTUs from the fetch unit
    input  logic               i_ctu_valid,
    output logic               o_ctu_ready,
    input  ctu_tag_t           i_ctu,
    output logic               o_src_release,
    // RDO job broadcast
    output logic               o_job_push,
    output rdo_job_t           o_job,
    input  logic               i_job_ready_fetch,
    input  logic               i_job_ready_intra,
    input  logic               i_job_ready_xfm,
    input  logic               i_job_ready_inv,
    input  logic               i_job_ready_rate,
    input  logic               i_job_ready_nbr,
    // Levels, distortion and rate
    input  logic               i_level_push,
    input  level_group_t       i_level,
    output logic               o_level_ready,
    input  logic               i_dist_valid,
    output logic               o_dist_ready,
    input  dist_result_t       i_dist,
    input  logic               i_rate_valid,
    output logic               o_rate_ready,
    input  rate_result_t       i_rate,
    // Pre-selection
    input  logic               i_presel_valid,
    output logic               o_presel_ready,
    input  presel_t            i_presel,
    // Neighbour store
    output logic               o_commit_valid,
    input  logic               i_commit_ready,
    output commit_t            o_commit,
    output logic               o_query_valid,
    input  logic               i_query_ready,
    output nbr_query_t         o_query,
    input  logic               i_info_valid,
    output logic               o_info_ready,
    input  nbr_info_t          i_info,
    // Rate estimator replay and banks
    output logic               o_replay_valid,
    input  logic               i_replay_ready,
    output syntax_beat_t       o_replay,
    output record_part_e       o_replay_part,
    output logic               o_bank_valid,
    input  logic               i_bank_ready,
    output bank_op_t           o_bank_op,
    // Committed records to the binarizer
    output logic               o_syntax_valid,
    input  logic               i_syntax_ready,
    output syntax_beat_t       o_syntax,
    // Motion vector predictor hand-over to the rate estimator
    output logic               o_mvp_valid,
    output mvp_hand_t          o_mvp,
    // Inter candidates from fetch, their frees and the 32x32 luma winner
    input  logic               i_cu_cand_valid,
    input  cu_cand_t           i_cu_cand,
    output logic               o_cu_cand_ready,
    output logic               o_cand_free_valid,
    output cand_free_t         o_cand_free,
    input  logic               i_cand_free_ready,
    output logic               o_cand_winner_valid,
    output cand_winner_t       o_cand_winner,
    // Split-path store jobs in flight are dropped by an early stop
    output logic               o_drop
);

  // Every consumer of the job broadcast must have room
  logic job_ready;

  assign job_ready = i_job_ready_fetch && i_job_ready_intra && i_job_ready_xfm &&
      i_job_ready_inv && i_job_ready_rate && i_job_ready_nbr;

  logic unused_inputs;
  assign unused_inputs = ^i_job_valid;

  // Sequencer
  logic info_valid;
  logic info_ready;
  job_info_t info;
  tag_t info_tag;
  logic clear_valid;
  logic clear_chroma;
  logic [SLOT_W-1:0] clear_slot;
  logic record_valid;
  logic record_ready;
  record_cmd_t record;
  logic record_done;
  logic record_done_chroma;
  logic [SLOT_W-1:0] record_done_slot;
  logic record_idle;
  logic region_valid;
  region_op_e region_op;

  // Early stop of a quadrant's split path, and its CUs that no job reached
  logic quad_stop;
  logic [2:0] quad_stop_skipped;

  gve_dec_tree u_tree (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_flush             (i_flush),
      .i_job_table         (i_job_table),
      .i_ctu_valid         (i_ctu_valid),
      .o_ctu_ready         (o_ctu_ready),
      .i_ctu               (i_ctu),
      .o_src_release       (o_src_release),
      .i_presel_valid      (i_presel_valid),
      .o_presel_ready      (o_presel_ready),
      .i_presel            (i_presel),
      .o_job_push          (o_job_push),
      .o_job               (o_job),
      .i_job_ready         (job_ready),
      .o_bank_valid        (o_bank_valid),
      .o_bank_op           (o_bank_op),
      .i_bank_ready        (i_bank_ready),
      .o_info_valid        (info_valid),
      .i_info_ready        (info_ready),
      .o_info              (info),
      .o_info_tag          (info_tag),
      .o_clear_valid       (clear_valid),
      .o_clear_chroma      (clear_chroma),
      .o_clear_slot        (clear_slot),
      .i_dist_valid        (i_dist_valid),
      .o_dist_ready        (o_dist_ready),
      .i_dist              (i_dist),
      .i_rate_valid        (i_rate_valid),
      .o_rate_ready        (o_rate_ready),
      .i_rate              (i_rate),
      .o_query_valid       (o_query_valid),
      .i_query_ready       (i_query_ready),
      .o_query             (o_query),
      .i_info_nbr_valid    (i_info_valid),
      .o_info_nbr_ready    (o_info_ready),
      .i_info_nbr          (i_info),
      .o_commit_valid      (o_commit_valid),
      .i_commit_ready      (i_commit_ready),
      .o_commit            (o_commit),
      .o_record_valid      (record_valid),
      .i_record_ready      (record_ready),
      .o_record            (record),
      .i_record_done       (record_done),
      .i_record_done_chroma(record_done_chroma),
      .i_record_done_slot  (record_done_slot),
      .i_record_idle       (record_idle),
      .o_region_valid      (region_valid),
      .o_region_op         (region_op),
      .i_cu_cand_valid     (i_cu_cand_valid),
      .o_cu_cand_ready     (o_cu_cand_ready),
      .i_cu_cand           (i_cu_cand),
      .o_cand_free_valid   (o_cand_free_valid),
      .o_cand_free         (o_cand_free),
      .i_cand_free_ready   (i_cand_free_ready),
      .o_cand_winner_valid (o_cand_winner_valid),
      .o_cand_winner       (o_cand_winner),
      .o_mvp_valid         (o_mvp_valid),
      .o_mvp               (o_mvp),
      .o_quad_stop         (quad_stop),
      .o_quad_stop_skipped (quad_stop_skipped),
      .o_drop              (o_drop)
  );

  logic unused_stop;
  assign unused_stop = ^{quad_stop, quad_stop_skipped};

  // Level slots
  logic [SLOTS-1:0] luma_done;
  logic [SLOTS-1:0] chroma_done;
  logic [SLOTS-1:0][GROUP_IDX_W-1:0] luma_top;
  logic [SLOT_W-1:0] read_slot;
  logic [2:0] read_entry;
  level_group_t read_group;
  logic regen_valid;
  logic regen_ready;
  level_group_t regen_group;

  gve_dec_slots u_slots (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_level_push  (i_level_push),
      .i_level       (i_level),
      .o_level_ready (o_level_ready),
      .i_info_valid  (info_valid),
      .o_info_ready  (info_ready),
      .i_info        (info),
      .i_info_tag    (info_tag),
      .i_clear_valid (clear_valid),
      .i_clear_chroma(clear_chroma),
      .i_clear_slot  (clear_slot),
      .o_luma_done   (luma_done),
      .o_chroma_done (chroma_done),
      .o_luma_top    (luma_top),
      .i_read_slot   (read_slot),
      .i_read_entry  (read_entry),
      .o_read_group  (read_group),
      .o_regen_valid (regen_valid),
      .i_regen_ready (regen_ready),
      .o_regen_group (regen_group)
  );

  // Record writer
  logic write_valid;
  logic write_ready;
  syntax_beat_t write_beat;
  record_part_e write_part;

  gve_dec_record u_record (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_cmd_valid  (record_valid),
      .o_cmd_ready  (record_ready),
      .i_cmd        (record),
      .i_luma_done  (luma_done),
      .i_chroma_done(chroma_done),
      .i_luma_top   (luma_top),
      .o_read_slot  (read_slot),
      .o_read_entry (read_entry),
      .i_read_group (read_group),
      .i_regen_valid(regen_valid),
      .o_regen_ready(regen_ready),
      .i_regen_group(regen_group),
      .o_write_valid(write_valid),
      .i_write_ready(write_ready),
      .o_write      (write_beat),
      .o_write_part (write_part),
      .o_done_valid (record_done),
      .o_done_chroma(record_done_chroma),
      .o_done_slot  (record_done_slot),
      .o_idle       (record_idle)
  );

  // Syntax FIFO
  logic uncommitted;

  gve_dec_sfifo u_sfifo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_write_valid (write_valid),
      .o_write_ready (write_ready),
      .i_write       (write_beat),
      .i_write_part  (write_part),
      .i_region_valid(region_valid),
      .i_region_op   (region_op),
      .o_uncommitted (uncommitted),
      .o_syntax_valid(o_syntax_valid),
      .i_syntax_ready(i_syntax_ready),
      .o_syntax      (o_syntax),
      .o_replay_valid(o_replay_valid),
      .i_replay_ready(i_replay_ready),
      .o_replay      (o_replay),
      .o_replay_part (o_replay_part)
  );

  // Assertions
`ifndef SYNTHESIS
  a_job_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_job_push |-> job_ready)
  else $error("job pushed while a consumer was full");

  a_level_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_level_push |-> o_level_ready)
  else $error("level group pushed into a full FIFO");

  a_ctu_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_src_release |-> !uncommitted)
  else $error("source released with uncommitted records");

  a_final_slots_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_commit_valid && i_commit_ready && o_commit.kind == COMMIT_CTU_FINAL |->
      u_tree.slot_busy == '0)
  else $error("slot held at the final commit of a CTU");

  a_replay_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_replay_valid && !i_replay_ready |=> o_replay_valid && $stable(
      o_replay
  ))
  else $error("replay beat changed while stalled");
`endif

endmodule
