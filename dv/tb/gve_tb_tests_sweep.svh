// Random picture sweep

localparam string SWEEP_CLIPS[5] = '{"testsrc2", "gradient", "noise", "scroll", "flat"};
localparam int SWEEP_SOURCE_WIDTH = 256;
localparam int SWEEP_SOURCE_HEIGHT = 160;
localparam int SWEEP_MAX_WIDTH = 320;
localparam int SWEEP_MAX_HEIGHT = 192;

// Reflect a coordinate into 0 to size - 1, so that windows past the clip's
// edge still read natural content
function automatic int sweep_reflect(int position, int size);
  int period = 2 * size;
  int folded = position % period;
  return (folded < size) ? folded : period - 1 - folded;
endfunction

// Draw a picture dimension, a multiple of 8 with extra weight on 8
function automatic int sweep_dimension(gve_tb_rng rng, int limit);
  if (rng.percent(12)) return 8;
  return 8 * rng.between(1, limit / 8);
endfunction

function automatic int sweep_plusarg(string name, int fallback);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic string sweep_string_plusarg(string name, string fallback);
  string value;
  if ($value$plusargs({name, "=%s"}, value)) return value;
  return fallback;
endfunction

// Cut a window of one clip frame into a new picture placed in memory
function automatic gve_tb_picture sweep_picture(
    gve_tb_env env, string clip, int width, int height, int x0, int y0, int frame_index,
    frame_type_e frame_type, gve_tb_picture ref_picture);
  gve_tb_picture picture = new();
  gve_tb_frame full = new(SWEEP_SOURCE_WIDTH, SWEEP_SOURCE_HEIGHT);
  string path = $sformatf(
      "%s/%s_%0dx%0d.yuv", env.case_dir, clip, SWEEP_SOURCE_WIDTH, SWEEP_SOURCE_HEIGHT
  );
  picture.clip = $sformatf("%s_%0dx%0d_at_%0d_%0d", clip, width, height, x0, y0);
  picture.frame_index = frame_index;
  picture.width = width;
  picture.height = height;
  picture.frame_type = int'(frame_type);
  picture.frame_number = frame_index;
  picture.ref_picture = ref_picture;
  picture.source = new(width, height);
  picture.model_recon = new(width, height);
  picture.decoded = new(width, height);
  picture.model_recon.fill(0);
  picture.decoded.fill(0);
  if (!full.load(path, frame_index)) begin
    gve_tb_log::fatal($sformatf("cannot read frame %0d of %s", frame_index, path));
    return picture;
  end

  // Copy the window
  for (int plane = 0; plane < 3; plane++) begin
    int shift = (plane == 0) ? 0 : 1;
    for (int y = 0; y < picture.source.plane_height(plane); y++)
    for (int x = 0; x < picture.source.plane_width(plane); x++)
    picture.source.set(plane, x, y, full.get(
                       plane,
                       sweep_reflect(
                           (x0 >> shift) + x, full.plane_width(plane)
                       ),
                       sweep_reflect(
                           (y0 >> shift) + y, full.plane_height(plane))
                       ));
  end
  gve_tb_frame_free(full.handle);

  env.place_picture(picture);
  return picture;
endfunction

// Cut a picture into slices: one, the mid-row cut, or random counts
function automatic void sweep_slices(gve_tb_rng rng, gve_tb_picture picture, ref int counts[$]);
  int total = picture.ctu_total();
  int left = total;
  int kind = rng.below(3);
  counts.delete();
  if (kind == 1) begin
    mid_row_slices(picture, counts);
    return;
  end
  if (kind == 2) begin
    while (left > 1 && counts.size() < 3 && rng.percent(
        70
    )) begin
      int count = rng.between(1, left - 1);
      counts.push_back(count);
      left -= count;
    end
  end
  counts.push_back(left);
endfunction

function automatic string sweep_counts(int counts[$]);
  string text = "";
  foreach (counts[i]) text = {text, (i == 0) ? "" : "/", $sformatf("%0d", counts[i])};
  return text;
endfunction

// Start the block and the stop checks for one or more sweep cases, with the
// watchdog's base margin. Each case adds its own CTUs to the limit.
task automatic sweep_start(gve_tb_env env);
  env.decision = DECISION_FULL;
  env.configure(32'h0010_0000);
  stop_start();
  arm_inter_watchdog(0);
endtask

// Draw one case from its seed and push its frames: clip window, size, QPs,
// frame types, slices, memory and stream timing, each set by a plusarg if
// given. The memory and stream profiles take effect at once, so they also
// cover the tail of any jobs still queued.
task automatic sweep_case(gve_tb_env env, int unsigned case_seed, string title);
  gve_tb_rng rng = new(case_seed * 7919 + 3);
  gve_tb_picture pictures[$];
  string clip;
  string memory;
  string timing;
  string candidates;
  string frame_text = "";
  int width;
  int height;
  int x0;
  int y0;
  int frames;
  int fixed_qp;
  bit model_first;
  int vary;
  int ctus;
  int frame_qps[3];
  int slice_counts[3][$];

  // Draw the case
  clip = sweep_string_plusarg("sweep_clip", SWEEP_CLIPS[rng.below($size(SWEEP_CLIPS))]);
  width = sweep_plusarg("sweep_width", sweep_dimension(rng, SWEEP_MAX_WIDTH));
  height = sweep_plusarg("sweep_height", sweep_dimension(rng, SWEEP_MAX_HEIGHT));
  x0 = sweep_plusarg("sweep_x", 8 * rng.below(SWEEP_SOURCE_WIDTH / 8));
  y0 = sweep_plusarg("sweep_y", 8 * rng.below(SWEEP_SOURCE_HEIGHT / 8));
  frames = sweep_plusarg("sweep_frames", rng.between(1, 3));
  fixed_qp = sweep_plusarg("sweep_qp", -1);
  model_first = 1'(sweep_plusarg("sweep_model_first", (frames > 1) && rng.percent(30)));
  memory = sweep_string_plusarg("sweep_memory", INTER_MEMORY[rng.below($size(INTER_MEMORY))]);
  timing = sweep_string_plusarg("sweep_timing", CAND_TIMINGS[rng.below($size(CAND_TIMINGS))]);
  vary = sweep_plusarg("sweep_vary", rng.percent(50) ? int'(case_seed) * 13 + 1 : 0);
  if (width < 8 || width > 1920 || width % 8 != 0 || height < 8 || height > 1080 || height % 8 != 0 ||
      frames < 1 || frames > 3 || fixed_qp > 51) begin
    gve_tb_log::error(
        $sformatf(
        "sweep: no such case, %0dx%0d with %0d frames at QP %0d", width, height, frames, fixed_qp));
    return;
  end

  // Set the memory and stream timing
  inter_memory(env.port, memory);
  env.cand.set_timing(timing);
  env.cand_vary_seed = vary;

  // Create the frames, each P frame predicted from the one before
  for (int f = 0; f < frames; f++)
    pictures.push_back(sweep_picture(
                       env,
                       clip,
                       width,
                       height,
                       x0,
                       y0,
                       f,
                       (f == 0) ? FRAME_I : FRAME_P,
                       (f == 0) ? null : pictures[f-1]
                       ));
  ctus = frames * pictures[0].ctu_total();
  watchdog.total_limit += ctus * inter_ctu_budget();

  // Draw each frame's QP and slices
  foreach (pictures[f]) begin
    frame_qps[f] = (fixed_qp >= 0) ? fixed_qp : rng.below(52);
    if (f == 0 && model_first) begin
      slice_counts[f].push_back(pictures[f].ctu_total());
      frame_text = {frame_text, $sformatf(" I(model) QP %0d", frame_qps[f])};
    end else begin
      int counts[$];
      sweep_slices(rng, pictures[f], counts);
      slice_counts[f] = counts;
      frame_text = {
        frame_text,
        $sformatf(
            " %s QP %0d slices %s",
            (f == 0) ? "I" : "P",
            frame_qps[f],
            sweep_counts(
                slice_counts[f]
            )
        )
      };
    end
  end
  candidates = "2";
  if (vary != 0) candidates = "0 to 2";
  gve_tb_log::info($sformatf(
                   "%s: %s %0dx%0d at %0d,%0d,%s, memory %s, stream %s, candidates %s",
                   title,
                   clip,
                   width,
                   height,
                   x0,
                   y0,
                   frame_text,
                   memory,
                   timing,
                   candidates
                   ));
  gve_tb_log::info($sformatf(
                   "%s: %0d CTUs, watchdog now at cycle %0d", title, ctus, watchdog.total_limit));

  // Push every frame, or code frame 0 in the model alone
  foreach (pictures[f]) begin
    if (f == 0 && model_first) env.model_only(pictures[f], frame_qps[f]);
    else stop_push(env, pictures[f], frame_qps[f], slice_counts[f]);
  end
endtask

// Wait for the records and check that nothing is left held
task automatic sweep_finish(gve_tb_env env, string where);
  env.drain();
  stop_check_blocks(env, where);
  env.check_idle();
  gve_tb_log::info($sformatf(
                   "%s: %0d slices matched the model; %s; %s",
                   test_name,
                   env.scoreboard.slices_matched,
                   stop_stats(),
                   inter_stats(
                       env
                   )
                   ));
endtask

// One random case drawn from the run's seed
task automatic test_sweep();
  gve_tb_env env = envs[0];
  sweep_start(env);
  sweep_case(env, seed, "sweep case");
  sweep_finish(env, "after the sweep case");
endtask

// Several sweep cases on fixed seeds, each pushed as soon as the job queue
// has room, so that the cases run back to back
localparam int unsigned RANDOM_TRAFFIC_SEEDS[4] = '{301, 302, 303, 304};

task automatic test_random_traffic();
  gve_tb_env env = envs[0];
  sweep_start(env);
  foreach (RANDOM_TRAFFIC_SEEDS[c])
    sweep_case(env, RANDOM_TRAFFIC_SEEDS[c], $sformatf(
               "random traffic case %0d of %0d (case seed %0d)",
               c + 1,
               $size(
                   RANDOM_TRAFFIC_SEEDS
               ),
               RANDOM_TRAFFIC_SEEDS[c]
               ));
  sweep_finish(env, "after the random traffic");
endtask
