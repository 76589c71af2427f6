// Full-decision top-level tests

import "DPI-C" function int gve_tb_ctx_capture(
  input chandle src,
  input int first_ctu,
  input int ctu_count,
  input int qp,
  input int decision
);
import "DPI-C" function int gve_tb_ctx_capture_addr(input int index);
import "DPI-C" function int gve_tb_ctx_capture_value(
  input int index,
  input int ctx_index
);

localparam int FULL_CYCLE_LIMIT = 5200;
localparam int NUM_CONTEXTS = gve_pkg::NUM_CTX;
localparam int NUM_LUMA_CONTEXTS = gve_pkg::NUM_CTX_LUMA;

typedef logic [16:0] gve_tb_ctx_value_t;
typedef gve_tb_ctx_value_t gve_tb_bank_t[NUM_CONTEXTS];

// Decision span of one slice, from its first CTU's start to its last commit
typedef struct {
  int unsigned start_cycle;
  int unsigned end_cycle;
  int unsigned ctus_started;
  bit started;
  bit ended;
} gve_tb_span_t;

// Context state at one CTU start
typedef struct {
  int tag;
  int addr;
  bit slice_first;
  gve_tb_bank_t values;
} gve_tb_ctu_bank_t;

// Internal events of instance 0
gve_tb_span_t spans[int];
int unsigned replay_beats;
int unsigned replay_overlaps;
int unsigned fetch_waits;
int current_job = -1;
int replay_job = -1;

// Source read beats of the one slice that top_slow_fetch_preselect runs at a time
int unsigned read_beats;
int fetch_width;
int fetch_height;
int fetch_first = -1;

// Bank and coder records of top_bank_snapshot_check
bit bank_watch;
gve_tb_bank_t rate_bank_previous;
gve_tb_bank_t rate_luma_log[$];
gve_tb_bank_t rate_chroma_log[$];
gve_tb_ctu_bank_t coder_log[$];
gve_tb_ctu_bank_t model_log[$];
int coder_job = -1;
int coder_addr = -1;

// Handshake fields sampled by the monitor
gve_pkg::ctu_tag_t start_ctu;
gve_pkg::ctu_tag_t commit_ctu;
int start_tag;
int commit_tag;

// Source read beats of CTUs first to last of the watched picture: one 8-byte
// beat per 8 luma samples of a row segment, and per started 8 chroma samples
function automatic int unsigned source_beats(int first, int last);
  int width_ctu = (fetch_width + CTU_SIZE - 1) / CTU_SIZE;
  int unsigned beats = 0;
  for (int addr = first; addr <= last; addr++) begin
    int x0 = (addr % width_ctu) * CTU_SIZE;
    int y0 = (addr / width_ctu) * CTU_SIZE;
    int columns = (fetch_width - x0 < CTU_SIZE) ? fetch_width - x0 : CTU_SIZE;
    int rows = (fetch_height - y0 < CTU_SIZE) ? fetch_height - y0 : CTU_SIZE;
    if (y0 >= fetch_height) break;
    beats += rows * (columns / 8) + rows * ((columns / 2 + 7) / 8);
  end
  return beats;
endfunction

function automatic int tag_of_job(int job);
  return int'(g_instance[0].u_top.job_table[job].tag);
endfunction

// Follow the fetch-to-decision, commit, replay and bin handshakes
always @(posedge clk) begin
  if (g_instance[0].u_top.i_rst_n !== 1'b1) begin
    current_job = -1;
    replay_job  = -1;
    coder_job   = -1;
    coder_addr  = -1;
  end else begin
    // Start of decision of a CTU
    if (g_instance[0].u_top.ctu_valid && g_instance[0].u_top.ctu_ready) begin
      start_ctu = g_instance[0].u_top.ctu;
      start_tag = tag_of_job(int'(start_ctu.job));
      if (start_ctu.first) begin
        spans[start_tag] = '{
            start_cycle: gve_tb_cycle(),
            end_cycle: 0,
            ctus_started: 0,
            started: 1,
            ended: 0
        };
        current_job = int'(start_ctu.job);
      end
      if (spans.exists(start_tag)) spans[start_tag].ctus_started++;
    end
    if (g_instance[0].u_top.i_axi_rvalid && g_instance[0].u_top.o_axi_rready) read_beats++;

    // Commit of a whole CTU
    if (g_instance[0].u_top.commit_valid && g_instance[0].u_top.commit_ready &&
        g_instance[0].u_top.commit.kind == gve_pkg::COMMIT_CTU_FINAL) begin
      commit_ctu = g_instance[0].u_top.commit.ctu;
      commit_tag = tag_of_job(int'(commit_ctu.job));
      if (commit_ctu.last && spans.exists(commit_tag)) begin
        spans[commit_tag].end_cycle = gve_tb_cycle();
        spans[commit_tag].ended = 1;
      end
      if (!commit_ctu.last && fetch_first >= 0 && read_beats < source_beats(
              fetch_first, int'(commit_ctu.addr) + 1
          ))
        fetch_waits++;
    end

    // Replay beats of an earlier slice after the next slice has started
    if (g_instance[0].u_top.replay_valid && g_instance[0].u_top.replay_ready) begin
      replay_beats++;
      if (!g_instance[0].u_top.replay.is_group)
        replay_job = int'(g_instance[0].u_top.replay.header.ctu.job);
      if (replay_job >= 0 && current_job >= 0 && replay_job != current_job) replay_overlaps++;
    end

    if (bank_watch) watch_banks();
  end
end

// Log the rate estimator's CTU bank per half whenever it changes, and the
// coder's contexts at the first bin of every CTU
function automatic void watch_banks();
  gve_tb_bank_t now;
  bit luma_changed = 0;
  bit chroma_changed = 0;
  for (int c = 0; c < NUM_CONTEXTS; c++) begin
    now[c] = g_instance[0].u_top.u_rate.u_banks.ctu_r[c];
    if (now[c] != rate_bank_previous[c]) begin
      if (c < NUM_LUMA_CONTEXTS) luma_changed = 1;
      else chroma_changed = 1;
    end
  end
  if (luma_changed) rate_luma_log.push_back(now);
  if (chroma_changed) rate_chroma_log.push_back(now);
  rate_bank_previous = now;

  if (g_instance[0].u_top.bin_valid && g_instance[0].u_top.bin_ready) begin
    gve_pkg::bin_t bin = g_instance[0].u_top.bin;
    if (bin.ctx_reset || int'(bin.ctu.job) != coder_job || int'(bin.ctu.addr) != coder_addr) begin
      gve_tb_ctu_bank_t entry;
      entry.tag = tag_of_job(int'(bin.ctu.job));
      entry.addr = int'(bin.ctu.addr);
      entry.slice_first = bin.ctx_reset;
      for (int c = 0; c < NUM_CONTEXTS; c++)
      entry.values[c] = g_instance[0].u_top.u_cabac.u_ctx.store_r[c];
      coder_log.push_back(entry);
      coder_job  = int'(bin.ctu.job);
      coder_addr = int'(bin.ctu.addr);
    end
  end
endfunction

// Start watching the banks from the state left by reset
function automatic void start_bank_watch();
  for (int c = 0; c < NUM_CONTEXTS; c++)
  rate_bank_previous[c] = g_instance[0].u_top.u_rate.u_banks.ctu_r[c];
  rate_luma_log.delete();
  rate_chroma_log.delete();
  rate_luma_log.push_back(rate_bank_previous);
  rate_chroma_log.push_back(rate_bank_previous);
  coder_log.delete();
  model_log.delete();
  bank_watch = 1;
endfunction

// The model's decision in these tests. Running them with
// +full_tests_model=restricted checks the monitors on the restricted RTL.
function automatic int full_model_decision();
  string value;
  if ($value$plusargs("full_tests_model=%s", value) && value == "restricted")
    return DECISION_RESTRICTED;
  return DECISION_FULL;
endfunction

// Cut a picture into slices that start in the middle of CTU rows
function automatic void mid_row_slices(gve_tb_picture picture, ref int counts[$]);
  int width_ctu = picture.width_ctu();
  int total = picture.ctu_total();
  counts.delete();
  if (width_ctu >= 3 && total > 2 * width_ctu) begin
    counts.push_back(width_ctu / 2);
    counts.push_back(width_ctu + 1);
    counts.push_back(total - width_ctu / 2 - width_ctu - 1);
  end else if (width_ctu >= 2 && total > 3) begin
    counts.push_back(1);
    counts.push_back(2);
    counts.push_back(total - 3);
  end else begin
    counts.push_back(total);
  end
endfunction

// Every clip at every size, slices starting mid-row, a queue of jobs of changing QP
task automatic test_full_decision();
  gve_tb_env env = envs[0];
  int sizes[6][2] = '{'{8, 8}, '{32, 64}, '{64, 96}, '{72, 40}, '{200, 120}, '{256, 144}};
  int job_qps[$] = '{22, 37, 27, 32, 30, 25, 35};
  int pushed = 0;
  env.decision = full_model_decision();
  env.configure(32'h0010_0000);
  foreach (sizes[s]) begin
    foreach (clips[c]) begin
      gve_tb_picture picture = env.new_picture(
          clips[c], sizes[s][0], sizes[s][1], (s + c) % 3, FRAME_I
      );
      int counts[$];
      mid_row_slices(picture, counts);
      env.push_picture(picture, job_qps[pushed%job_qps.size()], counts);
      pushed++;
    end
    gve_tb_log::info($sformatf("top_full_decision: %0dx%0d pushed", sizes[s][0], sizes[s][1]));
  end
  env.drain();
  env.check_idle();
  gve_tb_log::info($sformatf(
                   "top_full_decision: %0d slices matched the model of %0d checked",
                   env.scoreboard.slices_matched,
                   env.scoreboard.records_checked
                   ));
endtask

// Regenerated 16x16 and 32x32 winners of instance 0 that reach the two cost
// assertions of gve_dec_choice, by slice type (I, P) and node (16x16, 32x32)
int unsigned regen_luma_checked  [2][2];
int unsigned regen_chroma_checked[2][2];

always @(posedge clk) begin
  if (g_instance[0].u_top.i_rst_n === 1'b1 && g_instance[0].u_top.u_dec.i_flush !== 1'b1) begin
    automatic int slice = int'(g_instance[0].u_top.u_dec.u_tree.inter_slice);
    automatic int node = g_instance[0].u_top.u_dec.u_tree.u_choice.regen_node_quad_r ? 0 : 1;
    if (g_instance[0].u_top.u_dec.u_tree.u_choice.cost_take &&
        g_instance[0].u_top.u_dec.u_tree.u_choice.i_result.kind == gve_dec_pkg::RESULT_REGEN &&
        g_instance[0].u_top.u_dec.u_tree.u_choice.i_result.index == 2'd0)
      regen_luma_checked[slice][node]++;
    if (g_instance[0].u_top.u_dec.u_tree.u_choice.o_regen_chroma)
      regen_chroma_checked[slice][node]++;
  end
end

function automatic string regen_counts();
  string text = "";
  string slice_name[2] = '{"I", "P"};
  string node_name [2] = '{"16x16", "32x32"};
  foreach (regen_luma_checked[slice, node]) begin
    if (text != "") text = {text, ", "};
    text = {
      text,
      $sformatf(
          "%s %s %0d luma and %0d chroma",
          slice_name[slice],
          node_name[node],
          regen_luma_checked[slice][node],
          regen_chroma_checked[slice][node]
      )
    };
  end
  return text;
endfunction

// Flat and scrolling content at high QP, where 16x16 and 32x32 winners are
// regenerated often, under random memory and stream timing. Every round
// drains first, so that its memory profile covers all of its jobs.
task automatic test_regen_cost_check();
  gve_tb_env env = envs[0];
  string memory[3] = '{"random", "write_heavy", "slow_read"};
  string intra_clips[2] = '{"gradient", "testsrc2"};
  string inter_clips[2] = '{"scroll", "testsrc2"};
  int intra_qps[3] = '{27, 32, 37};
  int inter_qps[3] = '{32, 37, 27};
  int round = 0;
  int intra_ctus = $size(intra_clips) * $size(intra_qps) * 6;
  int inter_ctus = $size(inter_clips) * $size(inter_qps) * 2 * 6;
  env.decision = DECISION_FULL;
  env.configure(32'h0010_0000);
  foreach (regen_luma_checked[slice, node]) begin
    regen_luma_checked[slice][node]   = 0;
    regen_chroma_checked[slice][node] = 0;
  end
  arm_inter_watchdog(intra_ctus + inter_ctus);

  // Code I frames of each clip at three QPs
  foreach (intra_clips[c]) begin
    foreach (intra_qps[q]) begin
      gve_tb_picture picture = env.new_picture(intra_clips[c], 96, 64, q, FRAME_I);
      int counts[$];
      env.drain();
      inter_memory(env.port, memory[round%3]);
      mid_row_slices(picture, counts);
      env.push_picture(picture, intra_qps[q], counts);
      gve_tb_log::info($sformatf(
                       "top_regen_cost_check: round %0d, %s at QP %0d pushed; checked so far %s",
                       round,
                       picture.label(),
                       intra_qps[q],
                       regen_counts()
                       ));
      round++;
    end
  end

  // Code two P frames of each clip at three QPs, with 0 to 2 candidates on testsrc2
  foreach (inter_clips[c]) begin
    gve_tb_picture pictures[$];
    env.cand_vary_seed = (c == 1) ? int'(seed) * 11 + 3 : 0;
    inter_sequence(env, inter_clips[c], 96, 64, 3, 1, 32, pictures);
    foreach (inter_qps[q]) begin
      string timing;
      env.drain();
      inter_memory(env.port, memory[round%3]);
      timing = env.cand.choose_timing();
      env.push_picture(pictures[1], inter_qps[q]);
      env.push_picture(pictures[2], inter_qps[q]);
      gve_tb_log::info($sformatf(
                       "top_regen_cost_check: round %0d, %s P frames at QP %0d with %s stream pushed; checked so far %s",
                       round,
                       inter_clips[c],
                       inter_qps[q],
                       timing,
                       regen_counts()
                       ));
      round++;
    end
  end
  env.cand_vary_seed = 0;
  env.drain();
  inter_memory(env.port, "zero");
  env.check_idle();

  // Require every kind of regeneration
  gve_tb_log::info($sformatf(
                   "top_regen_cost_check: %0d slices matched the model; regenerations checked: %s",
                   env.scoreboard.slices_matched,
                   regen_counts()
                   ));
  foreach (regen_luma_checked[slice, node]) begin
    if (regen_luma_checked[slice][node] == 0 || regen_chroma_checked[slice][node] == 0)
      gve_tb_log::error($sformatf(
                        "no %s-slice %s regeneration was checked, so the case was not reached",
                        slice == 0 ? "I" : "P",
                        node == 0 ? "16x16" : "32x32"
                        ));
  end
endtask

// Cycles per CTU at each QP with no memory stalls. The limit is judged at
// 256x160, where every CTU is of full height, and the 256x144 figure, whose
// last CTU row is 16 lines high, is reported beside it.
localparam int CYCLE_SIZES[2][2] = '{'{256, 160}, '{256, 144}};

// Run the reported size of the cycle tests only when asked, because only the
// first size is judged
function automatic bit cycle_report_size();
  return $test$plusargs("cycle_report_size");
endfunction

function automatic bit cycle_size_skipped(int size);
  return size > 0 && !cycle_report_size();
endfunction

// Cycles per CTU of one slice, measured three ways
typedef struct {
  int unsigned decision;
  int unsigned whole;
  int unsigned recon;
} gve_tb_cycles_t;

// CTU of a recon write address in any plane of the picture, or -1
function automatic int recon_ctu(gve_tb_picture picture, bit [31:0] addr);
  for (int plane = 0; plane < 3; plane++) begin
    bit [31:0] offset = addr - picture.rec_base[plane];
    int shift = (plane == 0) ? 0 : 1;
    if (offset < picture.rec_stride[plane] * picture.source.plane_height(plane)) begin
      int x = int'(offset % picture.rec_stride[plane]) << shift;
      int y = int'(offset / picture.rec_stride[plane]) << shift;
      return (y / CTU_SIZE) * picture.width_ctu() + x / CTU_SIZE;
    end
  end
  return -1;
endfunction

// Mean spacing of the first recon writes of consecutive CTUs at the AXI
// port, from the first CTU's first write to the last CTU's
function automatic int unsigned recon_spacing(gve_tb_env env, gve_tb_job job, string label);
  int unsigned first_write[int];
  int last = job.first_ctu + job.ctu_count - 1;
  foreach (env.port.recon_addrs[i]) begin
    int ctu = recon_ctu(job.picture, env.port.recon_addrs[i]);
    if (ctu >= 0 && !first_write.exists(ctu)) first_write[ctu] = env.port.recon_cycles[i];
  end
  if (job.ctu_count < 2 || first_write.num() != job.ctu_count || !first_write.exists(
          job.first_ctu
      ) || !first_write.exists(
          last
      )) begin
    gve_tb_log::error(
        $sformatf(
        "%s: recon writes seen for %0d CTUs, expected %0d", label, first_write.num(), job.ctu_count
        ));
    return 0;
  end
  return (first_write[last] - first_write[job.first_ctu]) / (job.ctu_count - 1);
endfunction

// Code one slice and return its cycles per CTU: in decision, as a whole
// slice from push to record, and between the recon writes of its CTUs
task automatic cycles_slice(gve_tb_env env, gve_tb_picture picture, int qp, string label,
                            output gve_tb_cycles_t cycles);
  gve_tb_job job;
  cycles = '{default: 0};
  env.port.recon_cycles.delete();
  env.port.recon_addrs.delete();
  env.port.recon_watch = 1;
  env.push(picture, 0, picture.ctu_total(), qp, job);
  env.drain();
  env.port.recon_watch = 0;
  cycles.recon = recon_spacing(env, job, label);
  if (!spans.exists(job.tag) || !spans[job.tag].ended) begin
    gve_tb_log::error($sformatf("%s: no decision span observed", label));
    return;
  end
  if (spans[job.tag].ctus_started != job.ctu_count)
    gve_tb_log::error($sformatf(
                      "%s: %0d CTUs started decision, expected %0d",
                      label,
                      spans[job.tag].ctus_started,
                      job.ctu_count
                      ));
  cycles.decision = (spans[job.tag].end_cycle - spans[job.tag].start_cycle) / job.ctu_count;
  cycles.whole = (env.scoreboard.last_record_cycle - job.push_cycle) / job.ctu_count;
  profile_report(label);
endtask

// Check that the ring never filled, so that no slice waited for ring space
function automatic void cycles_ring_check(gve_tb_env env);
  if (env.max_unread > env.ring_size / 2)
    gve_tb_log::error($sformatf("the ring held %0d unread bytes", env.max_unread));
endfunction

// Judge the worst cycles per CTU of a test against the limit as its figure
function automatic void cycles_figure(int unsigned best, int unsigned worst, string worst_label,
                                      string measure, int unsigned limit);
  if (worst == 0) begin
    gve_tb_log::error("no slice was measured, so the cycle figure has no value");
    return;
  end
  gve_tb_log::figure("cycles", worst <= limit, $sformatf(
                     "%s to %s cycles per CTU %s at 256x160, worst %s, limit %s",
                     gve_tb_count(
                         best
                     ),
                     gve_tb_count(
                         worst
                     ),
                     measure,
                     worst_label,
                     gve_tb_count(
                         limit
                     )
                     ));
endfunction

task automatic test_cycles_qp_sweep();
  gve_tb_env env = envs[0];
  string cycle_clips[$] = {clips, "uniform", "waves", "binary"};
  int unsigned best = 0;
  int unsigned worst = 0;
  string worst_label = "";
  string summary = "";
  string only_clip;
  int only_qp;
  env.decision = full_model_decision();
  env.configure(32'h0010_0000);
  gve_tb_log::info(
      "top_cycles_qp_sweep: decision span from the fetch-to-decision handshake of a slice's first CTU");
  gve_tb_log::info(
      "top_cycles_qp_sweep: to the CTU_FINAL commit of its last CTU; whole slice from push to record");
  if (!$value$plusargs("sweep_clip=%s", only_clip)) only_clip = "";
  if (!$value$plusargs("sweep_qp=%d", only_qp)) only_qp = 0;
  foreach (cycle_clips[c]) begin
    foreach (qps[q]) begin
      gve_tb_cycles_t cycles[2];
      if ((only_clip != "" && only_clip != cycle_clips[c]) || (only_qp != 0 && only_qp != qps[q]))
        continue;
      foreach (CYCLE_SIZES[s]) begin
        gve_tb_picture picture;
        string label;
        if (cycle_size_skipped(s)) continue;
        picture = env.new_picture(cycle_clips[c], CYCLE_SIZES[s][0], CYCLE_SIZES[s][1], 0, FRAME_I);
        label = $sformatf("%s %0dx%0d QP %0d", cycle_clips[c], CYCLE_SIZES[s][0], CYCLE_SIZES[s][1],
                          qps[q]);
        cycles_slice(env, picture, qps[q], label, cycles[s]);
      end
      if (cycles[0].decision > worst) begin
        worst = cycles[0].decision;
        worst_label = $sformatf("%s at QP %0d", cycle_clips[c], qps[q]);
      end
      if (best == 0 || cycles[0].decision < best) best = cycles[0].decision;
      summary = {
        summary,
        $sformatf(
            "\n  %-9s QP %0d: %5d cycles/CTU in decision, %5d whole slice, %5d between recon writes",
            cycle_clips[c],
            qps[q],
            cycles[0].decision,
            cycles[0].whole,
            cycles[0].recon
        )
      };
      if (cycle_report_size())
        summary = {
          summary,
          $sformatf(
              "; 256x144 %5d, %5d and %5d", cycles[1].decision, cycles[1].whole, cycles[1].recon
          )
        };
    end
  end
  gve_tb_log::info($sformatf("top_cycles_qp_sweep: cycles per CTU at 256x160%s", summary));
  cycles_figure(best, worst, worst_label, "in decision", FULL_CYCLE_LIMIT);

  // No memory stall: the ring never filled and every AXI channel was ready
  cycles_ring_check(env);
  env.check_idle();
endtask

// Noisy intra frame at QP 22 with slow reads
task automatic test_slow_fetch_preselect();
  gve_tb_env env = envs[0];
  gve_tb_picture picture;
  env.decision = full_model_decision();
  env.port.read_latency_min = 120;
  env.port.read_latency_max = 400;
  env.port.ar_ready_percent = 40;
  env.port.r_valid_percent = 30;
  env.port.max_reads = 2;
  gve_tb_log::info(
      "top_slow_fetch_preselect: reads 120 to 400 cycles, AR 40%, R 30%, 2 outstanding");
  env.configure();

  // One slice at a time, so that every read beat belongs to the watched slice
  for (int round = 0; round < 2; round++) begin
    gve_tb_job job;
    picture = env.new_picture("noise", (round == 0) ? 256 : 200, (round == 0) ? 144 : 120, round,
                              FRAME_I);
    fetch_width = picture.width;
    fetch_height = picture.height;
    fetch_first = (round == 0) ? 0 : 3;
    read_beats = 0;
    env.push(picture, fetch_first, picture.ctu_total() - fetch_first, 22, job);
    env.drain();
    if (read_beats != source_beats(fetch_first, picture.ctu_total() - 1))
      gve_tb_log::error($sformatf(
                        "%s: %0d source read beats, expected %0d",
                        job.label(),
                        read_beats,
                        source_beats(
                            fetch_first, picture.ctu_total() - 1
                        )
                        ));
  end
  fetch_first = -1;
  env.check_idle();
  gve_tb_log::info(
      $sformatf(
      "top_slow_fetch_preselect: decision waited for the next CTU's fetch %0d times", fetch_waits));
  if (fetch_waits == 0)
    gve_tb_log::error(
        "decision never ended before the next CTU was fetched, so the case was not reached");
endtask

// Back-to-back slices whose first CTU starts while the last replays run
task automatic test_slice_start_reset();
  gve_tb_env env = envs[0];
  int counts[$] = '{1, 1, 2, 1, 3, 1, 1, 2, 2, 1, 4, 1, 1, 3};
  env.decision = full_model_decision();
  env.configure();
  begin
    gve_tb_picture picture = env.new_picture("noise", 256, 144, 2, FRAME_I);
    env.push_picture(picture, 22, counts);
  end
  begin
    gve_tb_picture picture = env.new_picture("testsrc2", 200, 120, 0, FRAME_I);
    env.push_picture(picture, 27, '{1, 1, 1, 2, 1});
  end
  env.drain();
  env.check_idle();
  gve_tb_log::info($sformatf(
                   "top_slice_start_reset: %0d of %0d replay beats were of a slice after the next slice started",
                   replay_overlaps,
                   replay_beats
                   ));
  if (replay_overlaps == 0)
    gve_tb_log::error(
        "no replay of a slice ran after the next slice started, so the case was not reached");
endtask

// Compare one half of a bank with the model, return the first differing context or -1
function automatic int first_difference(gve_tb_bank_t actual, gve_tb_bank_t expected, int low,
                                        int high);
  for (int c = low; c < high; c++) if (actual[c] != expected[c]) return c;
  return -1;
endfunction

// Check a half's sequence of CTU banks against the contexts at CTU starts
function automatic void check_rate_half(string half, string source, gve_tb_bank_t log[$],
                                        gve_tb_bank_t starts[$], int low, int high);
  gve_tb_bank_t expected[$];
  int offset = 0;
  int count;
  foreach (starts[i]) begin
    if (expected.size() == 0 || first_difference(expected[$], starts[i], low, high) >= 0)
      expected.push_back(starts[i]);
  end
  if (log.size() > 0 && expected.size() > 0 && first_difference(
          log[0], expected[0], low, high
      ) >= 0)
    offset = 1;
  count = log.size() - offset;
  gve_tb_log::info($sformatf(
                   "top_bank_snapshot_check: %s half of the CTU bank took %0d values, %s %0d",
                   half,
                   count,
                   source,
                   expected.size()
                   ));
  for (int i = 0; i < expected.size(); i++) begin
    int c;
    if (i >= count) begin
      gve_tb_log::error($sformatf(
                        "%s CTU bank took %0d values, the %s's CTU starts give %0d",
                        half,
                        count,
                        source,
                        expected.size()
                        ));
      return;
    end
    c = first_difference(log[i+offset], expected[i], low, high);
    if (c >= 0) begin
      gve_tb_log::error($sformatf(
                        "%s CTU bank value %0d: context %0d is 0x%05h, %s 0x%05h",
                        half,
                        i,
                        c,
                        log[i+offset][c],
                        source,
                        expected[i][c]
                        ));
      return;
    end
  end
  if (count > expected.size())
    gve_tb_log::error($sformatf(
                      "%s CTU bank took %0d values, %s %0d", half, count, source, expected.size()));
endfunction

// The rate estimator's CTU bank and the coder's contexts at every CTU start
task automatic test_bank_snapshot_check();
  gve_tb_env env = envs[0];
  gve_tb_picture pictures[$];
  int qps_used[$] = '{27, 22, 32};
  int slices[3][3] = '{'{5, 9, 14}, '{2, 4, 0}, '{40, 0, 0}};
  gve_tb_bank_t model_starts[$];
  gve_tb_bank_t coder_starts[$];
  int coder_index = 0;
  int coder_checked = 0;
  int mismatched_ctus = 0;
  env.decision = full_model_decision();
  env.configure();
  start_bank_watch();
  gve_tb_log::info(
      "top_bank_snapshot_check: reads u_rate.u_banks.ctu_r and u_cabac.u_ctx.store_r of instance 0");
  pictures.push_back(env.new_picture("testsrc2", 200, 120, 0, FRAME_I));
  pictures.push_back(env.new_picture("noise", 72, 40, 1, FRAME_I));
  pictures.push_back(env.new_picture("scroll", 256, 144, 2, FRAME_I));

  // Push every slice with the model's contexts at each of its CTU starts
  foreach (pictures[p]) begin
    int first = 0;
    for (int s = 0; s < 3 && slices[p][s] > 0; s++) begin
      gve_tb_job job;
      int count = slices[p][s];
      int captured;
      env.push(pictures[p], first, count, qps_used[p], job);
      captured =
          gve_tb_ctx_capture(pictures[p].source.handle, first, count, qps_used[p], env.decision);
      if (captured != count)
        gve_tb_log::error(
            $sformatf("model gave %0d CTU starts for %s, expected %0d", captured, job.label(), count
            ));
      for (int i = 0; i < captured; i++) begin
        gve_tb_ctu_bank_t entry;
        entry.tag = job.tag;
        entry.addr = gve_tb_ctx_capture_addr(i);
        entry.slice_first = (i == 0);
        for (int c = 0; c < NUM_CONTEXTS; c++)
        entry.values[c] = 17'(gve_tb_ctx_capture_value(i, c));
        model_log.push_back(entry);
      end
      first += count;
    end
  end
  env.drain();
  env.check_idle();
  bank_watch = 0;

  // Coder contexts at the first bin of every CTU but a slice's first
  foreach (model_log[i]) begin
    int c;
    if (coder_index >= coder_log.size()) begin
      gve_tb_log::error(
          $sformatf("the coder started %0d CTUs, the model %0d", coder_log.size(), model_log.size()
          ));
      break;
    end
    if (coder_log[coder_index].tag != model_log[i].tag ||
        coder_log[coder_index].addr != model_log[i].addr) begin
      gve_tb_log::error($sformatf(
                        "coder CTU %0d is tag %0d CTU %0d, model tag %0d CTU %0d",
                        coder_index,
                        coder_log[coder_index].tag,
                        coder_log[coder_index].addr,
                        model_log[i].tag,
                        model_log[i].addr
                        ));
      break;
    end
    if (!model_log[i].slice_first) begin
      c = first_difference(coder_log[coder_index].values, model_log[i].values, 0, NUM_CONTEXTS);
      coder_checked++;
      if (c >= 0) begin
        if (mismatched_ctus == 0)
          gve_tb_log::error($sformatf(
                            "coder contexts at tag %0d CTU %0d: context %0d is 0x%05h, model 0x%05h",
                            model_log[i].tag,
                            model_log[i].addr,
                            c,
                            coder_log[coder_index].values[c],
                            model_log[i].values[c]
                            ));
        mismatched_ctus++;
      end
    end
    coder_index++;
  end
  gve_tb_log::info($sformatf(
                   "top_bank_snapshot_check: coder contexts at %0d CTU starts, %0d differ from the model",
                   coder_checked,
                   mismatched_ctus
                   ));

  // Rate estimator CTU bank against the coder and the model, halves apart.
  // The coder's contexts at a slice's first CTU are the initial values.
  foreach (model_log[i]) model_starts.push_back(model_log[i].values);
  foreach (coder_log[i]) begin
    gve_tb_bank_t values = coder_log[i].values;
    if (coder_log[i].slice_first)
      for (int c = 0; c < NUM_CONTEXTS; c++) values[c] = {gve_pkg::CTX_INIT[c], 7'd0, 2'd0};
    coder_starts.push_back(values);
  end
  check_rate_half("luma", "coder", rate_luma_log, coder_starts, 0, NUM_LUMA_CONTEXTS);
  check_rate_half("chroma", "coder", rate_chroma_log, coder_starts, NUM_LUMA_CONTEXTS,
                  NUM_CONTEXTS);
  check_rate_half("luma", "model", rate_luma_log, model_starts, 0, NUM_LUMA_CONTEXTS);
  check_rate_half("chroma", "model", rate_chroma_log, model_starts, NUM_LUMA_CONTEXTS,
                  NUM_CONTEXTS);
endtask
