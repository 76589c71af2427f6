// Rate estimator

module gve_rate
  import gve_pkg::*;
  import gve_job_pkg::job_desc_t;
  import gve_rate_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  job_desc_t    i_job_table   [8],
    // RDO job broadcast
    input  logic         i_job_push,
    input  rdo_job_t     i_job,
    output logic         o_job_ready,
    // Level broadcast
    input  logic         i_level_push,
    input  level_group_t i_level,
    output logic         o_level_ready,
    // Results to the decision controller
    output logic         o_rate_valid,
    input  logic         i_rate_ready,
    output rate_result_t o_rate,
    // Records written to the syntax FIFO
    input  logic         i_replay_valid,
    input  syntax_beat_t i_replay,
    input  record_part_e i_replay_part,
    output logic         o_replay_ready,
    // Gates and bank operations
    input  logic         i_bank_valid,
    input  bank_op_t     i_bank_op,
    output logic         o_bank_ready,
    // Motion vector predictor hand-over, a one-cycle pulse taken in every cycle
    input  logic         i_mvp_valid,
    input  mvp_hand_t    i_mvp,
    // Split-path store jobs in flight are dropped by an early stop
    input  logic         i_drop
);

  // A gate enters and leaves with its job, so it needs no more entries than
  // the job FIFO. A quadrant snapshot can wait for the chroma job of the CU
  // before it, and a job is pushed only while every bank FIFO has room, so an
  // operation FIFO needs an entry beyond that snapshot.
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned GATE_DEPTH = JOB_DEPTH;
  localparam int unsigned OP_DEPTH = 3;
  localparam int unsigned LANE_DEPTH = 4;
  localparam int unsigned LEVEL_DEPTH = 2;

  // Job parameters travel in the descriptor
  logic unused_table;
  assign unused_table = ^{i_job_table[0], i_job_table[1], i_job_table[2], i_job_table[3],
                          i_job_table[4], i_job_table[5], i_job_table[6], i_job_table[7]};

  // Descriptors
  // A late job does not use its mvd field, so it carries its motion vector
  // there and the queue holds no mv field.
  logic job_valid;
  logic job_pop;
  rdo_job_t job_in;
  rdo_job_t job;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  always_comb begin
    job_in = i_job;
    if (i_job.mvp_late && !i_job.intra && !i_job.chroma) begin
      job_in.mvd.x = mvd_comp_t'(i_job.mv.x);
      job_in.mvd.y = mvd_comp_t'(i_job.mv.y);
    end
  end

  gve_fifo #(
      .WIDTH($bits(rdo_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_job_push),
      .o_push_ready(o_job_ready),
      .i_push_data (job_in),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_pop),
      .o_pop_data  (job),
      .o_count     (job_count)
  );

  // Levels
  // The FIFO stores a group without its job tag. Simulation keeps the tags in
  // a FIFO of their own for the cost engine's order check, and synthesis
  // passes a zero tag.
  localparam int unsigned LEVEL_BODY_W = $bits(level_body_t);

  if (LEVEL_BODY_W + $bits(tag_t) != $bits(level_group_t)) begin : g_level_width_check
    $error("gve_rate: level_body_t differs in width from level_group_t without its tag");
  end

  logic level_valid;
  logic level_pop;
  level_group_t level;
  level_body_t level_stored;
  tag_t level_tag;
  logic [$clog2(LEVEL_DEPTH+1)-1:0] level_count;

  gve_fifo #(
      .WIDTH(LEVEL_BODY_W),
      .DEPTH(LEVEL_DEPTH)
  ) u_level_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_level_push),
      .o_push_ready(o_level_ready),
      .i_push_data (level_body(i_level)),
      .o_pop_valid (level_valid),
      .i_pop_ready (level_pop),
      .o_pop_data  (level_stored),
      .o_count     (level_count)
  );

  assign level = level_join(level_tag, level_stored);

  // Bank channel: gates to the cost engine, operations to each half
  logic gate_push;
  logic luma_op_push;
  logic chroma_op_push;
  logic gate_ready;
  logic luma_op_ready;
  logic chroma_op_ready;

  assign o_bank_ready = gate_ready && luma_op_ready && chroma_op_ready;
  assign gate_push = i_bank_valid && (i_bank_op.kind == BANK_GATE);
  assign luma_op_push = i_bank_valid && (i_bank_op.kind != BANK_GATE) && i_bank_op.luma;
  assign chroma_op_push = i_bank_valid && (i_bank_op.kind != BANK_GATE) && i_bank_op.chroma;

  logic gate_valid;
  bank_op_t gate;
  logic [$clog2(GATE_DEPTH+1)-1:0] gate_count;

  gve_fifo #(
      .WIDTH($bits(bank_op_t)),
      .DEPTH(GATE_DEPTH)
  ) u_gate_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(gate_push),
      .o_push_ready(gate_ready),
      .i_push_data (i_bank_op),
      .o_pop_valid (gate_valid),
      .i_pop_ready (job_pop),
      .o_pop_data  (gate),
      .o_count     (gate_count)
  );

  logic luma_op_valid;
  logic luma_op_pop;
  bank_op_t luma_op;
  logic [$clog2(OP_DEPTH+1)-1:0] luma_op_count;
  logic chroma_op_valid;
  logic chroma_op_pop;
  bank_op_t chroma_op;
  logic [$clog2(OP_DEPTH+1)-1:0] chroma_op_count;

  gve_fifo #(
      .WIDTH($bits(bank_op_t)),
      .DEPTH(OP_DEPTH)
  ) u_luma_op_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(luma_op_push),
      .o_push_ready(luma_op_ready),
      .i_push_data (i_bank_op),
      .o_pop_valid (luma_op_valid),
      .i_pop_ready (luma_op_pop),
      .o_pop_data  (luma_op),
      .o_count     (luma_op_count)
  );

  gve_fifo #(
      .WIDTH($bits(bank_op_t)),
      .DEPTH(OP_DEPTH)
  ) u_chroma_op_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(chroma_op_push),
      .o_push_ready(chroma_op_ready),
      .i_push_data (i_bank_op),
      .o_pop_valid (chroma_op_valid),
      .i_pop_ready (chroma_op_pop),
      .o_pop_data  (chroma_op),
      .o_count     (chroma_op_count)
  );

  // Replay: headers to the lanes of their part, groups to the lane of their
  // component
  logic luma_beat_ready;
  logic chroma_beat_ready;
  logic luma_beat_push;
  logic chroma_beat_push;

  assign o_replay_ready = luma_beat_ready && chroma_beat_ready;
  assign luma_beat_push = i_replay_valid && o_replay_ready &&
      (i_replay.is_group ? i_replay.group.comp == COMP_Y : i_replay_part != PART_CHROMA);
  assign chroma_beat_push = i_replay_valid && o_replay_ready &&
      (i_replay.is_group ? i_replay.group.comp != COMP_Y : i_replay_part != PART_LUMA);

  replay_beat_t replay_narrowed;
  logic luma_beat_valid;
  logic luma_beat_pop;
  replay_beat_t luma_narrow;
  syntax_beat_t luma_beat;
  logic [2:0] luma_beat_count;
  logic chroma_beat_valid;
  logic chroma_beat_pop;
  replay_beat_t chroma_narrow;
  syntax_beat_t chroma_beat;
  logic [2:0] chroma_beat_count;

  // Keep only what the lanes walk
  assign replay_narrowed = replay_narrow(i_replay);

  gve_fifo #(
      .WIDTH($bits(replay_beat_t)),
      .DEPTH(LANE_DEPTH)
  ) u_luma_beat_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(luma_beat_push),
      .o_push_ready(luma_beat_ready),
      .i_push_data (replay_narrowed),
      .o_pop_valid (luma_beat_valid),
      .i_pop_ready (luma_beat_pop),
      .o_pop_data  (luma_narrow),
      .o_count     (luma_beat_count)
  );

  gve_fifo #(
      .WIDTH($bits(replay_beat_t)),
      .DEPTH(LANE_DEPTH)
  ) u_chroma_beat_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(chroma_beat_push),
      .o_push_ready(chroma_beat_ready),
      .i_push_data (replay_narrowed),
      .o_pop_valid (chroma_beat_valid),
      .i_pop_ready (chroma_beat_pop),
      .o_pop_data  (chroma_narrow),
      .o_count     (chroma_beat_count)
  );

  assign luma_beat   = replay_widen(luma_narrow);
  assign chroma_beat = replay_widen(chroma_narrow);

  // Regeneration jobs frozen ahead of their records, per half
  // A regenerated record is written before its jobs are costed, so each lane
  // holds it after its header until the job of its half has frozen.
  logic [1:0] luma_regen_r;
  logic [1:0] chroma_regen_r;
  logic luma_regen_freeze;
  logic chroma_regen_freeze;
  logic luma_whole_take;
  logic chroma_whole_take;

  // Replay lanes
  localparam int unsigned LUMA_LANE_BINS = 2;
  localparam int unsigned CHROMA_LANE_BINS = 1;

  logic luma_op_apply;
  bank_kind_e luma_op_kind;
  logic [LUMA_LANE_BINS-1:0] luma_update_valid;
  ctx_bin_t [LUMA_LANE_BINS-1:0] luma_update;
  seq_t luma_count;
  logic chroma_op_apply;
  bank_kind_e chroma_op_kind;
  logic [CHROMA_LANE_BINS-1:0] chroma_update_valid;
  ctx_bin_t [CHROMA_LANE_BINS-1:0] chroma_update;
  seq_t chroma_count;

  gve_rate_lane #(
      .CHROMA(1'b0),
      .BINS  (LUMA_LANE_BINS)
  ) u_luma_lane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_beat_valid  (luma_beat_valid),
      .o_beat_ready  (luma_beat_pop),
      .i_beat        (luma_beat),
      .i_op_valid    (luma_op_valid),
      .o_op_ready    (luma_op_pop),
      .i_op          (luma_op),
      .o_op_apply    (luma_op_apply),
      .o_op_kind     (luma_op_kind),
      .o_update_valid(luma_update_valid),
      .o_update      (luma_update),
      .i_whole_ready (luma_regen_r != '0),
      .o_whole_take  (luma_whole_take),
      .o_count       (luma_count)
  );

  gve_rate_lane #(
      .CHROMA(1'b1),
      .BINS  (CHROMA_LANE_BINS)
  ) u_chroma_lane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_beat_valid  (chroma_beat_valid),
      .o_beat_ready  (chroma_beat_pop),
      .i_beat        (chroma_beat),
      .i_op_valid    (chroma_op_valid),
      .o_op_ready    (chroma_op_pop),
      .i_op          (chroma_op),
      .o_op_apply    (chroma_op_apply),
      .o_op_kind     (chroma_op_kind),
      .o_update_valid(chroma_update_valid),
      .o_update      (chroma_update),
      .i_whole_ready (chroma_regen_r != '0),
      .o_whole_take  (chroma_whole_take),
      .o_count       (chroma_count)
  );

  // Banks
  logic freeze;
  bank_e freeze_bank;
  logic freeze_chroma;
  logic [NUM_CTX_LUMA-1:0][PROB_W-1:0] frozen;

  gve_rate_banks #(
      .LUMA_BINS  (LUMA_LANE_BINS),
      .CHROMA_BINS(CHROMA_LANE_BINS)
  ) u_banks (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_flush              (i_flush),
      .i_luma_update_valid  (luma_update_valid),
      .i_luma_update        (luma_update),
      .i_chroma_update_valid(chroma_update_valid),
      .i_chroma_update      (chroma_update),
      .i_luma_op_valid      (luma_op_apply),
      .i_luma_op            (luma_op_kind),
      .i_chroma_op_valid    (chroma_op_apply),
      .i_chroma_op          (chroma_op_kind),
      .i_freeze             (freeze),
      .i_freeze_bank        (freeze_bank),
      .i_freeze_chroma      (freeze_chroma),
      .o_frozen             (frozen)
  );

  // Count the regeneration jobs frozen and not yet matched by their records
  assign luma_regen_freeze   = freeze && (job.run == RUN_REGEN) && !job.chroma;
  assign chroma_regen_freeze = freeze && (job.run == RUN_REGEN) && job.chroma;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      luma_regen_r   <= '0;
      chroma_regen_r <= '0;
    end else begin
      luma_regen_r   <= luma_regen_r + 2'(luma_regen_freeze) - 2'(luma_whole_take);
      chroma_regen_r <= chroma_regen_r + 2'(chroma_regen_freeze) - 2'(chroma_whole_take);
    end
  end

  // Last motion vector predictor hand-over
  // One register is enough: the hand-over for a CU comes at the decision of
  // the CU before it, and the next one only at that CU's own decision, which
  // needs the costs of every luma job of the CU.
  logic mvp_valid_r;
  job_idx_t mvp_job_r;
  logic [CTU_ADDR_W-1:0] mvp_addr_r;
  logic [ZIDX_W-1:0] mvp_zidx_r;
  mv_t mvp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) mvp_valid_r <= 1'b0;
    else if (i_mvp_valid) mvp_valid_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_mvp_valid) begin
      mvp_job_r  <= i_mvp.ctu.job;
      mvp_addr_r <= i_mvp.ctu.addr;
      mvp_zidx_r <= i_mvp.zidx;
      mvp_r      <= i_mvp.mvp;
    end
  end

  // Dropped job
  // A stopped quadrant's inter candidate issued ahead waits for a luma replay
  // and a hand-over that never come, and its levels block the regeneration's
  // behind it. While the stop drops the quadrant's jobs, no store job that is
  // kept is in flight, so every store job passes its gate and its predictor.
  logic job_dropped;

  assign job_dropped = i_drop && (job.run == RUN_STORE);

  // Late predictor of an inter luma job
  // A job whose hand-over has not come is held ahead of its freeze. The wait
  // ends because the hand-over is sent at the decision of the CU before, and
  // every luma job of that CU entered the queue ahead of this one.
  logic mvp_late;
  logic mvp_match;
  logic mvp_wait;
  rdo_job_t cost_job;

  assign mvp_late = job.mvp_late && !job.intra && !job.chroma;
  assign mvp_match = mvp_valid_r && (mvp_job_r == job.ctu.job) && (mvp_addr_r == job.ctu.addr) &&
      (mvp_zidx_r == job.zidx);
  assign mvp_wait = mvp_late && !mvp_match && !job_dropped;

  always_comb begin
    cost_job = job;
    if (mvp_late) begin
      cost_job.mvd.x = job.mvd.x - mvd_comp_t'(mvp_r.x);
      cost_job.mvd.y = job.mvd.y - mvd_comp_t'(mvp_r.y);
    end
  end

  logic unused_mvp;
  assign unused_mvp = ^{i_mvp.ctu.x, i_mvp.ctu.y, i_mvp.ctu.first, i_mvp.ctu.last};

  // Cost engine
  gve_rate_cost u_cost (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_job_valid      (job_valid && !mvp_wait),
      .i_job            (cost_job),
      .i_gate_valid     (gate_valid),
      .i_gate           (gate),
      .i_gate_pass      (job_dropped),
      .o_job_pop        (job_pop),
      .i_level_valid    (level_valid),
      .i_level          (level),
      .o_level_pop      (level_pop),
      .i_luma_count     (luma_count),
      .i_chroma_count   (chroma_count),
      .i_luma_op_valid  (luma_op_valid),
      .i_luma_op_seq    (luma_op.seq),
      .i_chroma_op_valid(chroma_op_valid),
      .i_chroma_op_seq  (chroma_op.seq),
      .o_freeze         (freeze),
      .o_freeze_bank    (freeze_bank),
      .o_freeze_chroma  (freeze_chroma),
      .i_frozen         (frozen),
      .o_rate_valid     (o_rate_valid),
      .i_rate_ready     (i_rate_ready),
      .o_rate           (o_rate)
  );

  logic unused_counts;
  assign unused_counts = ^{job_count, level_count, gate_count, luma_op_count, chroma_op_count,
                           luma_beat_count, chroma_beat_count};

  // Assertions
`ifdef SYNTHESIS
  assign level_tag = '0;
`else
  // Keep the tags of the queued level groups
  logic level_tag_ready;
  logic level_tag_valid;
  logic [$clog2(LEVEL_DEPTH+1)-1:0] level_tag_count;

  gve_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(LEVEL_DEPTH)
  ) u_level_tag_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_level_push),
      .o_push_ready(level_tag_ready),
      .i_push_data (i_level.tag),
      .o_pop_valid (level_tag_valid),
      .i_pop_ready (level_pop),
      .o_pop_data  (level_tag),
      .o_count     (level_tag_count)
  );

  a_level_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      level_tag_count == level_count && level_tag_ready == o_level_ready &&
      level_tag_valid == level_valid)
  else $error("level tag FIFO out of step with the level FIFO");

  a_job_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_job_push |-> o_job_ready)
  else $error("RDO job pushed into a full FIFO");

  a_level_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_level_push |-> o_level_ready)
  else $error("level group pushed into a full FIFO");

  a_bank_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_bank_valid |-> o_bank_ready)
  else $error("bank entry pushed into a full FIFO");

  a_gate_with_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) gate_push == i_job_push)
  else $error("gate and RDO job pushed apart");

  // The predictor must not change between the freeze and the header
  a_mvp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      freeze && mvp_late |-> !i_mvp_valid ##1 !i_mvp_valid)
  else $error("predictor hand-over while a late job is being costed");

  a_replay_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_replay_valid && i_replay.is_group |-> i_replay_part == PART_WHOLE ||
      (i_replay_part == PART_LUMA) == (i_replay.group.comp == COMP_Y))
  else $error("replay group outside the part of its record");

  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rate_valid && i_rate_ready |-> job_valid && o_rate.tag == job.tag)
  else $error("rate result out of issue order");

  a_regen_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(luma_regen_freeze && !luma_whole_take && luma_regen_r == 2'd3) &&
      !(chroma_regen_freeze && !chroma_whole_take && chroma_regen_r == 2'd3))
  else $error("regeneration freeze count overflow");

  a_drop_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      job_valid && job_dropped && gate_valid |-> !mvp_wait && u_cost.gate_open)
  else $error("dropped job held at its gate");
`endif

endmodule
