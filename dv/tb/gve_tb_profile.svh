// Decision cycle profile

// Where the decision cycles of instance 0 go, enabled by +cycle_profile. The
// counters run from the first CTU's start of decision to the last CTU's commit.
localparam int PROFILE_TAGS = 1 << gve_pkg::TAG_W;
localparam int PROFILE_KINDS = 6;
localparam int PROFILE_STATES = 32;

typedef struct {
  int unsigned issue;
  int unsigned pred;
  int unsigned level;
  int unsigned gate_open;
  int unsigned rate;
  int unsigned distortion;
  int unsigned recon;
  int kind;
  bit seen_pred;
  bit seen_level;
  bit seen_gate;
} gve_tb_profile_job_t;

bit profile_on;
bit profile_active;
gve_tb_profile_job_t profile_jobs[PROFILE_TAGS];

// Sums and counts of the intervals of each job kind
int profile_sum[PROFILE_KINDS][6];
int unsigned profile_count[PROFILE_KINDS];
int unsigned profile_gate_wait[PROFILE_KINDS];
string profile_kind_name[PROFILE_KINDS] = '{
    "8x8 luma",
    "8x8 chroma",
    "16x16 luma",
    "16x16 chroma",
    "32x32 luma",
    "regen"
};

// State histogram of the decision sequencer
int unsigned profile_state[PROFILE_STATES];
string profile_state_name[23] = '{
    "idle",
    "start",
    "reset",
    "snap_ctu",
    "mark_ctu",
    "quad_start",
    "snap_quad",
    "mark_quad",
    "cu_start",
    "cu_issue",
    "cu_wait",
    "quad_wait",
    "quad_drain",
    "quad_regen",
    "quad_regen_wait",
    "quad_next",
    "ctu_wait",
    "ctu_drain",
    "ctu_regen",
    "ctu_regen_wait",
    "drain",
    "commit_region",
    "commit_ctu"
};

// 8x8 CU chain: first candidate issue to decision, and decision to the next
// CU's first issue inside a quadrant
int unsigned cu_issue_cycle;
int unsigned cu_decide_cycle;
int unsigned cu_luma_sum;
int unsigned cu_gap_sum;
int unsigned cu_count;
int unsigned cu_gap_count;

// Lanes, regenerations and issue stalls
int unsigned luma_lane_busy;
int unsigned chroma_lane_busy;
int unsigned luma_lane_bins;
int unsigned luma_lane_records;
int unsigned regen_quad_count;
int unsigned regen_ctu_count;
int unsigned regen_cycles;
int unsigned profile_stops;
int unsigned profile_stop_skipped;
int unsigned issue_wait_cycles;
int unsigned issue_block_pipe;
int unsigned issue_block_cost_only;
int unsigned level_stall_rate;
int unsigned level_stall_dec;
int unsigned slot_wait_current;
int unsigned slot_wait_ahead;
int unsigned slot_wait_chroma;
int unsigned ahead_issued;
int unsigned ahead_gate_wait;
int unsigned cost_only_in_pipe;
int unsigned stop_run_intra;
int unsigned stop_run_inter;
int unsigned profile_ctus;
int unsigned profile_start;
int unsigned profile_end;

function automatic int profile_kind(gve_pkg::rdo_job_t job);
  if (job.run == gve_pkg::RUN_REGEN) return 5;
  case (job.size)
    gve_pkg::CU_8: return job.chroma ? 1 : 0;
    gve_pkg::CU_16: return job.chroma ? 3 : 2;
    default: return 4;
  endcase
endfunction

function automatic void profile_reset();
  foreach (profile_sum[k, i]) profile_sum[k][i] = 0;
  foreach (profile_count[k]) begin
    profile_count[k] = 0;
    profile_gate_wait[k] = 0;
  end
  foreach (profile_state[s]) profile_state[s] = 0;
  cu_luma_sum = 0;
  cu_gap_sum = 0;
  cu_count = 0;
  cu_gap_count = 0;
  luma_lane_busy = 0;
  chroma_lane_busy = 0;
  luma_lane_bins = 0;
  luma_lane_records = 0;
  regen_quad_count = 0;
  regen_ctu_count = 0;
  regen_cycles = 0;
  profile_stops = 0;
  profile_stop_skipped = 0;
  issue_wait_cycles = 0;
  issue_block_pipe = 0;
  issue_block_cost_only = 0;
  level_stall_rate = 0;
  level_stall_dec = 0;
  slot_wait_current = 0;
  slot_wait_ahead = 0;
  slot_wait_chroma = 0;
  ahead_issued = 0;
  ahead_gate_wait = 0;
  cost_only_in_pipe = 0;
  profile_ctus = 0;
  profile_active = 0;
endfunction

// Close a job once its rate and distortion are both in
function automatic void profile_close(int tag);
  gve_tb_profile_job_t job = profile_jobs[tag];
  int unsigned done = (job.rate > job.distortion) ? job.rate : job.distortion;
  profile_count[job.kind]++;
  profile_sum[job.kind][0] += job.seen_pred ? int'(job.pred) - int'(job.issue) : 0;
  profile_sum[job.kind][1] += job.seen_level ? int'(job.level) - int'(job.issue) : 0;
  profile_sum[job.kind][2] += job.seen_gate ? int'(job.gate_open) - int'(job.issue) : 0;
  profile_sum[job.kind][3] += int'(job.rate) - int'(job.issue);
  profile_sum[job.kind][4] += int'(job.distortion) - int'(job.issue);
  profile_sum[job.kind][5] += int'(done) - int'(job.issue);
endfunction

always @(posedge clk) begin
  if (profile_on && g_instance[0].u_top.i_rst_n === 1'b1) profile_sample();
end

function automatic void profile_sample();
  int unsigned now = gve_tb_cycle();
  int state = int'(g_instance[0].u_top.u_dec.u_tree.state_r);
  gve_pkg::rdo_job_t job = g_instance[0].u_top.rdo_job;

  // Span of the watched slice
  if (g_instance[0].u_top.ctu_valid && g_instance[0].u_top.ctu_ready) begin
    if (g_instance[0].u_top.ctu.first) begin
      profile_reset();
      profile_active = 1;
      profile_start  = now;
    end
    profile_ctus++;
  end
  // Early stops of the whole run by slice type
  if (g_instance[0].u_top.u_dec.quad_stop) begin
    if (g_instance[0].u_top.u_dec.u_tree.inter_slice) stop_run_inter++;
    else stop_run_intra++;
  end
  if (!profile_active) return;
  if (g_instance[0].u_top.commit_valid && g_instance[0].u_top.commit_ready &&
      g_instance[0].u_top.commit.kind == gve_pkg::COMMIT_CTU_FINAL &&
      g_instance[0].u_top.commit.ctu.last) begin
    profile_end = now;
    profile_active = 0;
  end
  profile_state[state]++;

  // Jobs by tag
  if (g_instance[0].u_top.rdo_push) begin
    profile_jobs[job.tag] = '{
        issue: now,
        pred: 0,
        level: 0,
        gate_open: 0,
        rate: 0,
        distortion: 0,
        recon: 0,
        kind: profile_kind(job),
        seen_pred: 0,
        seen_level: 0,
        seen_gate: 0
    };
  end
  if (g_instance[0].u_top.pred_xfm_valid && g_instance[0].u_top.pred_xfm_ready &&
      !profile_jobs[g_instance[0].u_top.pred_xfm.tag].seen_pred) begin
    profile_jobs[g_instance[0].u_top.pred_xfm.tag].pred = now;
    profile_jobs[g_instance[0].u_top.pred_xfm.tag].seen_pred = 1;
  end
  if (g_instance[0].u_top.level_push && !profile_jobs[g_instance[0].u_top.level.tag].seen_level)
  begin
    profile_jobs[g_instance[0].u_top.level.tag].level = now;
    profile_jobs[g_instance[0].u_top.level.tag].seen_level = 1;
  end
  if (g_instance[0].u_top.u_rate.u_cost.o_freeze) begin
    profile_jobs[g_instance[0].u_top.u_rate.u_cost.i_job.tag].gate_open = now;
    profile_jobs[g_instance[0].u_top.u_rate.u_cost.i_job.tag].seen_gate = 1;
  end
  if (g_instance[0].u_top.u_rate.u_cost.state_r == 0 && g_instance[0].u_top.u_rate.u_cost.i_job_valid
      && g_instance[0].u_top.u_rate.u_cost.i_gate_valid && !g_instance[0].u_top.u_rate.u_cost.gate_open)
    profile_gate_wait[profile_kind(g_instance[0].u_top.u_rate.u_cost.i_job)]++;
  if (g_instance[0].u_top.rate_valid && g_instance[0].u_top.rate_ready) begin
    profile_jobs[g_instance[0].u_top.rate.tag].rate = now;
    if (profile_jobs[g_instance[0].u_top.rate.tag].distortion != 0)
      profile_close(int'(g_instance[0].u_top.rate.tag));
  end
  if (g_instance[0].u_top.dist_valid && g_instance[0].u_top.dist_ready) begin
    profile_jobs[g_instance[0].u_top.distortion.tag].distortion = now;
    if (profile_jobs[g_instance[0].u_top.distortion.tag].rate != 0)
      profile_close(int'(g_instance[0].u_top.distortion.tag));
  end

  // 8x8 CU chain
  if (g_instance[0].u_top.u_dec.u_tree.req_take[2] && g_instance[0].u_top.u_dec.u_tree.cand_r == 0)
  begin
    cu_issue_cycle = now;
    if (g_instance[0].u_top.u_dec.u_tree.zidx_r[1:0] != 0 && cu_count != 0) begin
      cu_gap_sum += now - cu_decide_cycle;
      cu_gap_count++;
    end
  end
  if (g_instance[0].u_top.u_dec.u_tree.decide8) begin
    cu_decide_cycle = now;
    cu_luma_sum += now - cu_issue_cycle;
    cu_count++;
  end

  // Replay lanes
  if (g_instance[0].u_top.u_rate.u_luma_lane.state_r != 0) luma_lane_busy++;
  if (g_instance[0].u_top.u_rate.u_chroma_lane.state_r != 0) chroma_lane_busy++;
  luma_lane_bins += $countones(g_instance[0].u_top.u_rate.u_luma_lane.o_update_valid);
  if (g_instance[0].u_top.u_rate.u_luma_lane.record_done) luma_lane_records++;

  // Regenerations, from the drain before them to the end of their wait
  if (state inside {12, 13, 14, 17, 18, 19}) regen_cycles++;
  if (g_instance[0].u_top.u_dec.u_tree.regen_start) begin
    if (state == 13) regen_quad_count++;
    else regen_ctu_count++;
  end

  // Early stops of quadrants
  if (stop_pulse === 1'b1) begin
    profile_stops++;
    profile_stop_skipped += int'(stop_skipped);
  end

  // 8x8 candidates waiting to issue, and why
  if (state == 9 && !g_instance[0].u_top.u_dec.u_tree.req_take[2]) begin
    issue_wait_cycles++;
    if (!g_instance[0].u_top.u_dec.i_job_ready_intra || !g_instance[0].u_top.u_dec.i_job_ready_xfm ||
        !g_instance[0].u_top.u_dec.i_job_ready_inv || !g_instance[0].u_top.u_dec.i_job_ready_rate ||
        !g_instance[0].u_top.u_dec.i_job_ready_nbr || !g_instance[0].u_top.u_dec.i_job_ready_fetch)
      issue_block_pipe++;
    if (g_instance[0].u_top.u_dec.u_tree.req_take[3] || g_instance[0].u_top.u_dec.u_tree.req_take[4])
      issue_block_cost_only++;
  end

  // Slot waits: a luma candidate of the CU in decision or of the next CU with
  // no free luma half, and a chroma job whose chroma half is still held
  if (!g_instance[0].u_top.u_dec.u_tree.u_issue.slot_free) begin
    if (g_instance[0].u_top.u_dec.u_tree.req_valid[2] ||
        (g_instance[0].u_top.u_dec.u_tree.req_valid[3] && state == 9))
      slot_wait_current++;
    if (g_instance[0].u_top.u_dec.u_tree.req_valid[3] && state == 10) slot_wait_ahead++;
  end
  if (g_instance[0].u_top.u_dec.u_tree.req_valid[0] &&
      g_instance[0].u_top.u_dec.u_tree.chroma_head.run == gve_pkg::RUN_STORE &&
      g_instance[0].u_top.u_dec.u_tree.u_issue.chroma_busy_r[
      g_instance[0].u_top.u_dec.u_tree.chroma_head.slot])
    slot_wait_chroma++;

  // Inter candidates of the next CU issued ahead, and their wait for the
  // hand-over and the luma replay
  if (g_instance[0].u_top.u_dec.u_tree.req_take[3] && state == 10) ahead_issued++;
  if (g_instance[0].u_top.u_rate.job_valid && g_instance[0].u_top.u_rate.mvp_late &&
      (g_instance[0].u_top.u_rate.mvp_wait || !g_instance[0].u_top.u_rate.u_cost.gate_open))
    ahead_gate_wait++;

  // Level broadcast stalls by consumer
  if (g_instance[0].u_top.u_xfm.level_valid) begin
    if (!g_instance[0].u_top.level_ready_rate) level_stall_rate++;
    if (!g_instance[0].u_top.level_ready_dec) level_stall_dec++;
  end
endfunction

function automatic void profile_report(string label);
  int unsigned span = profile_end - profile_start;
  string text;
  string stop_note = "";
  if (!profile_on) return;
  if (!STOP_IN_BUILD) stop_note = " (u_dec.quad_stop is not in this build)";
  if (profile_ctus == 0 || cu_count == 0) begin
    gve_tb_log::error($sformatf("profile %s: nothing observed", label));
    return;
  end
  text = $sformatf(
      "profile %s: %0d CTUs, %0d cycles per CTU, %0d 8x8 decisions (%0.1f per CTU)",
      label,
      profile_ctus,
      span / profile_ctus,
      cu_count,
      real'(cu_count) / profile_ctus
  );
  text = {
    text,
    $sformatf(
        "\n  8x8 CU chain (mean cycles): first candidate issue to decision %0.1f, decision to the next CU's first issue in the quadrant %0.1f",
        real'(cu_luma_sum) / cu_count,
        cu_gap_count == 0 ? 0.0 : real'(cu_gap_sum) / cu_gap_count
    )
  };
  for (int k = 0; k < PROFILE_KINDS; k++) begin
    if (profile_count[k] == 0) continue;
    text = {
      text,
      $sformatf(
          "\n  %-12s %5.1f per CTU, from issue: prediction %5.1f, levels %5.1f, gate open %5.1f, rate %5.1f, distortion %5.1f, cost %5.1f; gate wait %5.1f per CTU",
          profile_kind_name[k],
          real'(profile_count[k]) / profile_ctus,
          real'(profile_sum[k][0]) / profile_count[k],
          real'(profile_sum[k][1]) / profile_count[k],
          real'(profile_sum[k][2]) / profile_count[k],
          real'(profile_sum[k][3]) / profile_count[k],
          real'(profile_sum[k][4]) / profile_count[k],
          real'(profile_sum[k][5]) / profile_count[k],
          real'(profile_gate_wait[k]) / profile_ctus
      )
    };
  end
  text = {
    text,
    $sformatf(
        "\n  per CTU: luma lane busy %0d (%0d records, %0d context bins), chroma lane busy %0d",
        luma_lane_busy / profile_ctus,
        luma_lane_records / profile_ctus,
        luma_lane_bins / profile_ctus,
        chroma_lane_busy / profile_ctus
    )
  };
  text = {
    text,
    $sformatf(
        "\n  per CTU: regeneration states %0d (%0.2f quadrant and %0.2f CTU regenerations), 8x8 issue waits %0d (pipe full %0d, cost-only job taken %0d)",
        regen_cycles / profile_ctus,
        real'(regen_quad_count) / profile_ctus,
        real'(regen_ctu_count) / profile_ctus,
        issue_wait_cycles / profile_ctus,
        issue_block_pipe / profile_ctus,
        issue_block_cost_only / profile_ctus
    )
  };
  text = {
    text,
    $sformatf(
        "\n  per CTU: level stalls by rate %0d, decision %0d",
        level_stall_rate / profile_ctus,
        level_stall_dec / profile_ctus
    )
  };
  text = {
    text,
    $sformatf(
        "\n  per CTU: slot waits of the CU's candidates %0d, of candidates ahead %0d, of chroma jobs %0d; %0.1f inter candidates issued ahead, %0d cycles of theirs waiting at the rate gate",
        slot_wait_current / profile_ctus,
        slot_wait_ahead / profile_ctus,
        slot_wait_chroma / profile_ctus,
        real'(ahead_issued) / profile_ctus,
        ahead_gate_wait / profile_ctus
    )
  };
  text = {
    text,
    $sformatf(
        "\n  early stops: %0d quadrants (%0.2f per CTU), %0d 8x8 CUs skipped (%0.2f per CTU)%s",
        profile_stops,
        real'(profile_stops) / profile_ctus,
        profile_stop_skipped,
        real'(profile_stop_skipped) / profile_ctus,
        stop_note
    )
  };
  text = {text, "\n  sequencer states (cycles per CTU):"};
  for (int s = 0; s < PROFILE_STATES; s++) begin
    if (profile_state[s] != 0)
      text = {text, $sformatf(" %s %0d", profile_state_name[s], profile_state[s] / profile_ctus)};
  end
  gve_tb_log::info(text);
endfunction

// Report the early stops of the run, which every test can print
final begin
  if (profile_on)
    gve_tb_log::info($sformatf(
                     "profile: %0d early stops in I slices and %0d in P slices over the run",
                     stop_run_intra,
                     stop_run_inter
                     ));
end
