// Early stop and flat frame cases

import "DPI-C" function int gve_tb_stop_node_count();
import "DPI-C" function int gve_tb_stop_node(
  input int index,
  input int field
);
import "DPI-C" function int gve_tb_stop_presel(input int field);

localparam int STOP_NODE_CTU = 0;
localparam int STOP_NODE_X = 1;
localparam int STOP_NODE_Y = 2;
localparam int STOP_NODE_CODED = 3;
localparam int STOP_NODE_WHOLE = 4;
localparam int STOP_NODE_REACH = 5;
localparam int STOP_NODE_EQUAL = 6;

localparam int CAND_BLOCKS = 48;

// What the model's trace allows for one CTU: at most one stop per 16x16
// node that loses to its unsplit side, and no more CUs skipped than remain
// after the first point at which the split side reaches the unsplit cost
typedef struct {
  int frame_type;
  int whole;
  int early;
  int skip_bound;
  bit equal;
} stop_expect_t;

stop_expect_t stop_expected[$];
bit stop_checking;

// Stop counts of instance 0
int unsigned stop_total;
int unsigned stop_intra;
int unsigned stop_inter;
int unsigned stop_busy_intra;
int unsigned stop_busy_inter;
int unsigned stop_skipped_total;
int unsigned stop_slots_max;
int unsigned stop_blocks_max;
int unsigned stop_ctus_checked;
int unsigned stop_ctu_most;
int unsigned stop_many_inter;
int unsigned stop_equal_ctus;
int unsigned stop_equal_stopped;
int unsigned stop_expected_early;
int unsigned stop_ctu_count;
int unsigned stop_ctu_skipped;
int unsigned stop_final_slots_max;

// The stop nets come with the early stop, so the testbench reads them only
// when gve_dec has them
`ifdef GVE_TB_QUAD_STOP
localparam bit STOP_IN_BUILD = 1'b1;
wire stop_pulse = g_instance[0].u_top.u_dec.quad_stop;
wire [2:0] stop_skipped = g_instance[0].u_top.u_dec.quad_stop_skipped;
`else
localparam bit STOP_IN_BUILD = 1'b0;
wire stop_pulse = 1'b0;
wire [2:0] stop_skipped = 3'd0;
`endif

wire [gve_pkg::DEC_SLOTS-1:0] stop_slot_busy = g_instance[0].u_top.u_dec.u_tree.slot_busy;
wire [CAND_BLOCKS-1:0] stop_free_map = g_instance[0].u_top.u_fetch.u_cand.u_buf.free_map_r;
wire stop_final_commit = g_instance[0].u_top.commit_valid && g_instance[0].u_top.commit_ready &&
    g_instance[0].u_top.commit.kind == gve_pkg::COMMIT_CTU_FINAL;

always @(posedge clk) begin
  if (g_instance[0].u_top.i_rst_n !== 1'b1 || !stop_checking) begin
    stop_ctu_count   <= 0;
    stop_ctu_skipped <= 0;
  end else begin
    automatic int unsigned ctu_stops = stop_ctu_count;
    automatic int unsigned ctu_skipped = stop_ctu_skipped;
    automatic bit inter = stop_expected.size() > 0 && stop_expected[0].frame_type == int'(FRAME_P);

    // Count each stop with the slots and blocks held at it
    if (stop_pulse === 1'b1) begin
      automatic int unsigned slots = $countones(stop_slot_busy);
      automatic int unsigned blocks = CAND_BLOCKS - $countones(stop_free_map);
      stop_total++;
      stop_skipped_total += int'(stop_skipped);
      ctu_stops++;
      if (int'(stop_skipped) > int'(ctu_skipped)) ctu_skipped = int'(stop_skipped);
      if (stop_skipped > 3) gve_tb_log::error($sformatf("quad_stop_skipped is %0d", stop_skipped));
      if (slots > stop_slots_max) stop_slots_max = slots;
      if (blocks > stop_blocks_max) stop_blocks_max = blocks;
      if (inter) begin
        stop_inter++;
        if (slots >= 2) stop_busy_inter++;
      end else begin
        stop_intra++;
        if (slots >= 2) stop_busy_intra++;
      end
    end

    // Check the slots and the stops of each CTU at its final commit
    if (stop_final_commit) begin
      automatic int unsigned slots = $countones(stop_slot_busy);
      if (slots > stop_final_slots_max) stop_final_slots_max = slots;
      if (stop_slot_busy != 0)
        gve_tb_log::error($sformatf(
                          "slots 0x%02h held at the final commit of CTU %0d",
                          stop_slot_busy,
                          g_instance[0].u_top.commit.ctu.addr
                          ));
      if (stop_expected.size() == 0) begin
        gve_tb_log::error(
            $sformatf(
            "final commit of CTU %0d with no CTU expected", g_instance[0].u_top.commit.ctu.addr));
      end else begin
        automatic stop_expect_t entry = stop_expected.pop_front();
        stop_ctus_checked++;
        if (ctu_stops > stop_ctu_most) stop_ctu_most = ctu_stops;
        if (ctu_stops > entry.whole)
          gve_tb_log::error($sformatf(
                            "CTU %0d: %0d stops, but 16x16 beats its split in only %0d quadrants",
                            g_instance[0].u_top.commit.ctu.addr,
                            ctu_stops,
                            entry.whole
                            ));
        if (ctu_stops > 0 && ctu_skipped > entry.skip_bound)
          gve_tb_log::error($sformatf(
                            "CTU %0d: a stop skipped %0d CUs, at most %0d remain after the stop point",
                            g_instance[0].u_top.commit.ctu.addr,
                            ctu_skipped,
                            entry.skip_bound
                            ));
        if (entry.frame_type == int'(FRAME_P) && ctu_stops >= 3) stop_many_inter++;
        if (entry.equal) begin
          stop_equal_ctus++;
          if (ctu_stops > 0) stop_equal_stopped++;
        end
      end
      ctu_stops   = 0;
      ctu_skipped = 0;
    end
    stop_ctu_count   <= ctu_stops;
    stop_ctu_skipped <= ctu_skipped;
  end
end

// Append the model's stop points of the last encoded slice
function automatic void stop_expect_slice(int ctu_count, int frame_type);
  stop_expect_t ctus[$];
  for (int c = 0; c < ctu_count; c++) ctus.push_back('{frame_type, 0, 0, 0, 1'b0});
  for (int n = 0; n < gve_tb_stop_node_count(); n++) begin
    int ctu = gve_tb_stop_node(n, STOP_NODE_CTU);
    int coded = gve_tb_stop_node(n, STOP_NODE_CODED);
    int reach = gve_tb_stop_node(n, STOP_NODE_REACH);
    if (ctu < 0 || ctu >= ctu_count || gve_tb_stop_node(n, STOP_NODE_WHOLE) != 1) continue;
    ctus[ctu].whole++;
    if (reach > 0 && coded - reach > ctus[ctu].skip_bound) ctus[ctu].skip_bound = coded - reach;
    if (reach > 0 && reach < coded) begin
      ctus[ctu].early++;
      stop_expected_early++;
      if (gve_tb_stop_node(n, STOP_NODE_EQUAL) == 1) ctus[ctu].equal = 1'b1;
    end
  end
  foreach (ctus[c]) stop_expected.push_back(ctus[c]);
endfunction

// Push a picture's slices and note the stop points of each
task automatic stop_push(gve_tb_env env, gve_tb_picture picture, int qp, int slice_counts[$] = {});
  gve_tb_job job;
  int first = 0;
  int total = picture.ctu_total();
  if (slice_counts.size() == 0) slice_counts.push_back(total);
  foreach (slice_counts[i]) begin
    int count = (i == slice_counts.size() - 1) ? total - first : slice_counts[i];
    env.push(picture, first, count, qp, job);
    stop_expect_slice(count, picture.frame_type);
    first += count;
  end
endtask

// Check that every candidate block is free once the jobs are done
task automatic stop_check_blocks(gve_tb_env env, string where);
  int unsigned start = gve_tb_cycle();
  while (!env.cand.empty() && gve_tb_cycle() - start < 200_000) @(posedge clk);
  repeat (64) @(posedge clk);
  if (!env.cand.empty()) gve_tb_log::error($sformatf("%s: the stream still holds packets", where));
  if (stop_free_map != '1)
    gve_tb_log::error($sformatf(
                      "%s: %0d candidate blocks not free, map 0x%012h",
                      where,
                      CAND_BLOCKS - $countones(
                          stop_free_map
                      ),
                      stop_free_map
                      ));
  if (stop_slot_busy != 0)
    gve_tb_log::error($sformatf("%s: slots 0x%02h held with no job", where, stop_slot_busy));
endtask

function automatic void stop_start();
  stop_checking = 1'b1;
  gve_tb_log::info(
      $sformatf("%s: early stop nets %s this build", test_name, STOP_IN_BUILD ? "in" : "not in"));
endfunction

function automatic string stop_stats();
  return $sformatf(
      "%0d CTUs checked, %0d stops (%0d in I slices, %0d in P slices), %0d CUs skipped, model stop points %0d, most stops in a CTU %0d, stops with two or more slots held %0d in I and %0d in P, at most %0d slots and %0d candidate blocks held at a stop",
      stop_ctus_checked,
      stop_total,
      stop_intra,
      stop_inter,
      stop_skipped_total,
      stop_expected_early,
      stop_ctu_most,
      stop_busy_intra,
      stop_busy_inter,
      stop_slots_max,
      stop_blocks_max
  );
endfunction

// Fail a test that needs stops when none were seen
function automatic void stop_require(bit met, string what);
  if (met) return;
  if (!STOP_IN_BUILD)
    gve_tb_log::error($sformatf(
                      "no early stop seen: %s, and u_dec.quad_stop is not in this build", what));
  else gve_tb_log::error($sformatf("no early stop seen: %s", what));
endfunction

// Set every sample of the source, in the model and in memory
function automatic void paint_sample(gve_tb_env env, gve_tb_picture picture, int plane, int x,
                                     int y, int value);
  picture.source.set(plane, x, y, value);
  env.mem.write_byte(picture.src_base[plane] + y * picture.src_stride[plane] + x, 8'(value));
endfunction

function automatic void paint_color(gve_tb_env env, gve_tb_picture picture, int luma, int cb,
                                    int cr);
  int values[3] = '{luma, cb, cr};
  for (int plane = 0; plane < 3; plane++)
  for (int y = 0; y < picture.source.plane_height(plane); y++)
  for (int x = 0; x < picture.source.plane_width(plane); x++)
  paint_sample(env, picture, plane, x, y, values[plane]);
  picture.clip = $sformatf("color %0d %0d %0d", luma, cb, cr);
endfunction

// Paint flat 16x16 luma squares and flat chroma drawn from the seed, in
// the model's frame only
function automatic void paint_squares(gve_tb_picture picture, int unsigned seed, ref int values[$]);
  gve_tb_rng rng = new(seed);
  values.delete();
  for (int by = 0; by < picture.height / 16; by++)
  for (int bx = 0; bx < picture.width / 16; bx++) values.push_back(rng.below(256));
  values.push_back(rng.below(256));
  values.push_back(rng.below(256));
  for (int y = 0; y < picture.height; y++)
  for (int x = 0; x < picture.width; x++)
  picture.source.set(0, x, y, values[(y/16)*(picture.width/16)+x/16]);
  for (int plane = 1; plane < 3; plane++)
  for (int y = 0; y < picture.height / 2; y++)
  for (int x = 0; x < picture.width / 2; x++)
  picture.source.set(plane, x, y, values[values.size()-3+plane]);
endfunction

// A quadrant stops with candidates, a chroma job and look-ahead candidates
// in flight, in I and P slices, under random stream and memory timing
task automatic test_stop_quadrant();
  gve_tb_env env = envs[0];
  gve_tb_picture pictures[$];
  gve_tb_picture picture;
  env.decision = DECISION_FULL;
  set_profile(env.port, "random");
  env.configure(32'h0010_0000);
  void'(env.cand.choose_timing());
  arm_inter_watchdog(40);
  stop_start();

  // Intra slices, flat and mixed
  stop_push(env, env.new_picture("flat", 72, 40, 0, FRAME_I), 27);
  stop_push(env, env.new_picture("testsrc2", 72, 40, 1, FRAME_I), 37);
  stop_push(env, env.new_picture("gradient", 64, 64, 0, FRAME_I), 32);
  env.drain();
  stop_check_blocks(env, "after the intra slices");

  // P slices of scroll and flat, the intra frames coded by the model alone
  inter_sequence(env, "scroll", 72, 40, 3, 1, 32, pictures);
  stop_push(env, pictures[1], 32);
  stop_push(env, pictures[2], 37, '{2});
  inter_sequence(env, "flat", 64, 64, 2, 1, 27, pictures);
  stop_push(env, pictures[1], 27);
  env.drain();
  stop_check_blocks(env, "after the P slices");
  env.check_idle();

  gve_tb_log::info($sformatf("%s: %s; %s", test_name, stop_stats(), inter_stats(env)));
  stop_require(stop_busy_intra > 0, "no stop in an I slice with two or more slots held");
  stop_require(stop_busy_inter > 0, "no stop in a P slice with two or more slots held");
endtask

// CTUs of P slices in which three or four quadrants stop, each followed by
// its 32x32 inter record
task automatic test_stop_many_inter32();
  gve_tb_env env = envs[0];
  gve_tb_picture pictures[$];
  env.decision = DECISION_FULL;
  set_profile(env.port, "random");
  env.configure(32'h0010_0000);
  void'(env.cand.choose_timing());
  arm_inter_watchdog(16);
  stop_start();
  inter_sequence(env, "flat", 64, 64, 3, 1, 32, pictures);
  stop_push(env, pictures[1], 32);
  stop_push(env, pictures[2], 37);
  inter_sequence(env, "gradient", 64, 64, 2, 1, 37, pictures);
  stop_push(env, pictures[1], 37);
  env.drain();
  stop_check_blocks(env, "after the P slices");
  env.check_idle();
  gve_tb_log::info($sformatf(
                   "%s: %s, %0d P CTUs with three or more stops; %s",
                   test_name,
                   stop_stats(),
                   stop_many_inter,
                   inter_stats(
                       env
                   )
                   ));
  if (env.model_stats[STAT_INTER+2] == 0)
    gve_tb_log::error("the model coded no 32x32 inter CU, so no 32x32 inter record was needed");
  stop_require(stop_many_inter > 0, "no P CTU with three or more stops before its 32x32 record");
endtask

// Content whose split side equals the unsplit cost exactly at the stop
// point. The search paints flat 16x16 squares and takes the first picture
// in which the model's trace shows such a node.
task automatic test_stop_equal_cost();
  gve_tb_env env = envs[0];
  gve_tb_picture picture;
  int values[$];
  int found = -1;
  int qp = 22;
  int tie_ctu = -1;
  int tie_reach = 0;
  env.decision = DECISION_FULL;
  set_profile(env.port, "random");
  env.configure();
  stop_start();
  picture = env.new_picture("flat", 64, 64, 0, FRAME_I);
  for (int i = 0; i < 400 && found < 0; i++) begin
    qp = (i % 2 == 0) ? 22 : 27;
    paint_squares(picture, 5000 + i, values);
    if (gve_tb_encode(
            picture.source.handle,
            null,
            picture.model_recon.handle,
            0,
            picture.ctu_total(),
            int'(FRAME_I),
            qp,
            0,
            0,
            DECISION_FULL
        ) < 0) begin
      gve_tb_log::error("the model cannot encode a search picture");
      return;
    end
    for (int n = 0; n < gve_tb_stop_node_count(); n++)
    if (gve_tb_stop_node(
            n, STOP_NODE_EQUAL
        ) == 1 && gve_tb_stop_node(
            n, STOP_NODE_WHOLE
        ) == 1 && gve_tb_stop_node(
            n, STOP_NODE_REACH
        ) < gve_tb_stop_node(
            n, STOP_NODE_CODED
        )) begin
      found = i;
      tie_ctu = gve_tb_stop_node(n, STOP_NODE_CTU);
      tie_reach = gve_tb_stop_node(n, STOP_NODE_REACH);
      gve_tb_log::info($sformatf(
                       "%s: picture %0d at QP %0d, node at %0d,%0d reaches the unsplit cost exactly after %0d CUs",
                       test_name,
                       i,
                       qp,
                       gve_tb_stop_node(
                           n, STOP_NODE_X
                       ),
                       gve_tb_stop_node(
                           n, STOP_NODE_Y
                       ),
                       tie_reach
                       ));
      break;
    end
  end
  if (found < 0) begin
    gve_tb_log::error("no searched picture gives equal costs at a stop point");
    return;
  end

  // Write the found picture to memory and code it
  for (int plane = 0; plane < 3; plane++)
    for (int y = 0; y < picture.source.plane_height(plane); y++)
      for (int x = 0; x < picture.source.plane_width(plane); x++)
        paint_sample(env, picture, plane, x, y, picture.source.get(plane, x, y));
  picture.clip = $sformatf("squares %0d", found);
  stop_push(env, picture, qp);
  env.drain();
  stop_check_blocks(env, "after the slice");
  env.check_idle();
  gve_tb_log::info($sformatf(
                   "%s: %s, %0d CTUs with an equal stop point, %0d of them stopped",
                   test_name,
                   stop_stats(),
                   stop_equal_ctus,
                   stop_equal_stopped
                   ));
  if (stop_equal_ctus == 0) gve_tb_log::error("no CTU with an equal stop point was coded");
  stop_require(stop_equal_stopped > 0, $sformatf(
               "CTU %0d, with costs equal at the stop point", tie_ctu));
endtask

// A host abort while a stopped quadrant drains, in an I slice and in a P
// slice, then a clean job
task automatic test_stop_abort();
  gve_tb_env env = envs[0];
  set_profile(env.port, "random");
  env.decision = DECISION_FULL;
  arm_inter_watchdog(60);
  stop_start();
  for (int round = 0; round < 2; round++) begin
    gve_tb_job jobs[$];
    gve_tb_picture pictures[$];
    int allowed[$];
    int unsigned start;
    int unsigned stops_before = stop_total;
    int unsigned commits = 0;
    int unsigned slots = 0;
    env.configure(32'h0010_0000);
    env.pause_host();
    if (round == 0) begin
      pictures.push_back(env.new_picture("flat", 200, 120, 0, FRAME_I));
    end else begin
      inter_sequence(env, "flat", 200, 120, 2, 1, 27, pictures);
      void'(pictures.pop_front());
    end
    pictures.push_back(env.new_picture("testsrc2", 72, 40, 1, FRAME_I));
    foreach (pictures[i]) begin
      push_round_job(env, pictures[i], 32 - 5 * i, jobs);
      stop_expect_slice(pictures[i].ctu_total(), pictures[i].frame_type);
    end

    // Abort in the cycle after a stop, or after the third CTU without one
    start = gve_tb_cycle();
    forever begin
      @(posedge clk);
      if (stop_total > stops_before + 2) break;
      if (stop_final_commit) commits++;
      if (!STOP_IN_BUILD && commits == 3) break;
      if (gve_tb_cycle() - start > 400_000) break;
    end
    slots = $countones(stop_slot_busy);
    gve_tb_log::info($sformatf(
                     "round %0d: abort after %0d stops and %0d CTU commits, %0d slots held",
                     round,
                     stop_total - stops_before,
                     commits,
                     slots
                     ));
    env.apb.write(REG_CTRL, 32'h1 << CTRL_ABORT_BIT);
    foreach (jobs[i]) allowed.push_back(ALLOW_OK | ALLOW_ABORTED | ALLOW_DISCARDED);
    stop_expected.delete();
    finish_abort(env, jobs, allowed, 0, 0, 0, 0);
    env.cand.flush();
    stop_check_blocks(env, $sformatf("round %0d after the abort", round));
    stop_require(stop_total > stops_before, $sformatf(
                 "round %0d, abort not placed after a stop", round));
    stop_checking = 1'b0;
    run_clean_job(env, round);
    stop_checking = 1'b1;
  end
  env.check_idle();
  gve_tb_log::info($sformatf("%s: %s", test_name, stop_stats()));
endtask

// Flat and single-colour intra frames at every QP, on which every 8x8 CU
// ranks planar and DC first
task automatic test_flat_intra();
  gve_tb_env env = envs[0];
  int colors[4][3] = '{'{128, 128, 128}, '{255, 255, 255}, '{16, 128, 128}, '{100, 90, 160}};
  int lists8 = 0;
  int planar_dc = 0;
  int lists16 = 0;
  int modes16 = 99;
  int cands16 = 0;
  env.decision = DECISION_FULL;
  set_profile(env.port, "random");
  env.configure();
  stop_start();
  foreach (qps[q]) begin
    for (int n = 0; n < 2; n++) begin
      gve_tb_picture picture;
      if (n == 0) begin
        picture = env.new_picture("flat", 72, 40, q % 3, FRAME_I);
      end else begin
        picture = env.new_picture("flat", 64, 64, 0, FRAME_I);
        paint_color(env, picture, colors[q][0], colors[q][1], colors[q][2]);
      end
      stop_push(env, picture, qps[q]);
      lists8 += gve_tb_stop_presel(0);
      planar_dc += gve_tb_stop_presel(1);
      lists16 += gve_tb_stop_presel(2);
      if (gve_tb_stop_presel(2) > 0 && gve_tb_stop_presel(3) < modes16)
        modes16 = gve_tb_stop_presel(3);
      cands16 += gve_tb_stop_presel(4);
      if (gve_tb_stop_presel(1) != gve_tb_stop_presel(0))
        gve_tb_log::error($sformatf(
                          "%s at QP %0d: %0d of %0d 8x8 CUs rank planar and DC first, not every one",
                          picture.clip,
                          qps[q],
                          gve_tb_stop_presel(
                              1
                          ),
                          gve_tb_stop_presel(
                              0
                          )
                          ));
    end
  end
  env.drain();
  env.check_idle();
  gve_tb_log::info($sformatf(
                   "%s: %0d of %0d 8x8 lists rank planar and DC first; %0d 16x16 lists of at least %0d modes, %0d 16x16 intra candidates costed; %s",
                   test_name,
                   planar_dc,
                   lists8,
                   lists16,
                   modes16,
                   cands16,
                   stop_stats()
                   ));
endtask
