// Gap between queued jobs

// Start of decision of instance 0 against the microarchitecture's rule: the
// decision of a CTU other than the first after a reset starts at the edge
// max(C + 3, P + 1), C being the final commit of the CTU before it and P the
// first edge at which pre_done is high for the CTU
bit gap_checking;
int unsigned gap_commit_edge;
int unsigned gap_presel_edge;
bit gap_commit_seen;
bit gap_presel_seen;
bit gap_commit_last;
int unsigned gap_commit_x;
int unsigned gap_commit_y;
int unsigned gap_starts;
int unsigned gap_boundaries;
int unsigned gap_boundaries_exact;
int unsigned gap_boundaries_late;
int unsigned gap_most;
int unsigned gap_errors;

always @(posedge clk) begin
  if (g_instance[0].u_top.i_rst_n !== 1'b1 || !gap_checking) begin
    gap_commit_seen <= 1'b0;
    gap_presel_seen <= 1'b0;
  end else begin
    automatic int unsigned now = gve_tb_cycle();
    automatic bit presel_seen = gap_presel_seen;
    automatic int unsigned presel_edge = gap_presel_edge;

    // First edge of pre_done for the next CTU
    if (g_instance[0].u_top.pre_done && !presel_seen) begin
      presel_seen = 1'b1;
      presel_edge = now;
    end

    // Start of decision against the rule
    if (g_instance[0].u_top.ctu_valid && g_instance[0].u_top.ctu_ready) begin
      if (gap_commit_seen) begin
        automatic int unsigned expected = gap_commit_edge + 3;
        if (presel_seen && presel_edge + 1 > expected) expected = presel_edge + 1;
        gap_starts++;
        if (!presel_seen) begin
          gap_errors++;
          gve_tb_log::error($sformatf(
                            "CTU %0d starts decision with no pre_done since the last start",
                            g_instance[0].u_top.ctu.addr
                            ));
        end else if (now != expected) begin
          gap_errors++;
          gve_tb_log::error($sformatf(
                            "CTU %0d starts decision at edge %0d, expected %0d (commit %0d, pre_done %0d)",
                            g_instance[0].u_top.ctu.addr,
                            now,
                            expected,
                            gap_commit_edge,
                            presel_edge
                            ));
        end

        // The first CTU of a job behind the last CTU of the job before. A
        // result that was ready before the commit is handed over, and pre_done
        // seen, two edges after it.
        if (g_instance[0].u_top.ctu.first && gap_commit_last) begin
          gap_boundaries++;
          if (now - gap_commit_edge > gap_most) gap_most = now - gap_commit_edge;
          gve_tb_log::info($sformatf(
                           "job boundary: final commit of the CTU at %0d,%0d at edge %0d, pre_done at %0d, start at %0d, gap %0d cycles",
                           gap_commit_x,
                           gap_commit_y,
                           gap_commit_edge,
                           presel_edge,
                           now,
                           now - gap_commit_edge
                           ));
          if (presel_edge <= gap_commit_edge + 2) begin
            gap_boundaries_exact++;
            if (now - gap_commit_edge != 3)
              gve_tb_log::error($sformatf(
                                "gap of %0d cycles between jobs with the pre-selection done by the commit, expected 3",
                                now - gap_commit_edge
                                ));
          end else begin
            gap_boundaries_late++;
          end
        end
      end
      presel_seen = 1'b0;
    end

    // Final commit of a CTU
    if (g_instance[0].u_top.commit_valid && g_instance[0].u_top.commit_ready &&
        g_instance[0].u_top.commit.kind == gve_pkg::COMMIT_CTU_FINAL) begin
      gap_commit_seen <= 1'b1;
      gap_commit_edge <= now;
      gap_commit_last <= g_instance[0].u_top.commit.ctu.last;
      gap_commit_x <= int'(g_instance[0].u_top.commit.ctu.x);
      gap_commit_y <= int'(g_instance[0].u_top.commit.ctu.y);
    end
    gap_presel_seen <= presel_seen;
    gap_presel_edge <= presel_edge;
  end
end

// Queues of small jobs of either frame type, pushed while CTRL.ENABLE is 0
// so that every job is queued before the first starts, with zero-stall and
// random memory
task automatic test_job_gap();
  gve_tb_env env = envs[0];
  string round_memory[2] = '{"zero", "random"};
  env.decision = DECISION_FULL;
  arm_inter_watchdog(120);
  for (int round = 0; round < 2; round++) begin
    gve_tb_picture scroll [$];
    gve_tb_picture testsrc[$];
    inter_memory(env.port, round_memory[round]);
    env.configure(32'h0010_0000);
    env.cand.set_timing("back_to_back");
    gap_checking = 1'b1;
    env.apb.write(REG_CTRL, 0);
    inter_sequence(env, "scroll", 72, 40, 3, 1, 27, scroll);
    inter_sequence(env, "testsrc2", 40, 24, 2, 1, 32, testsrc);
    env.push_picture(env.new_picture("noise", 64, 64, round, FRAME_I), 22 + 15 * round);
    env.push_picture(env.new_picture("gradient", 64, 64, 1, FRAME_I), 37 - 10 * round);
    env.push_picture(scroll[1], 32);
    env.push_picture(env.new_picture("testsrc2", 64, 64, 0, FRAME_I), 27);
    env.push_picture(env.new_picture("flat", 40, 24, 0, FRAME_I), 27);
    env.push_picture(testsrc[1], 22);
    env.push_picture(scroll[2], 27, '{2, 4});
    env.apb.write(REG_CTRL, 32'h1 << CTRL_ENABLE_BIT);
    env.drain();

    // Leave out the first start of the next round, which waits for its push
    gap_checking = 1'b0;
    gve_tb_log::info($sformatf(
                     "round %0d: %0d starts checked, %0d job boundaries, %0d with the pre-selection done by the commit, %0d after it, longest gap %0d cycles",
                     round,
                     gap_starts,
                     gap_boundaries,
                     gap_boundaries_exact,
                     gap_boundaries_late,
                     gap_most
                     ));
  end
  inter_memory(env.port, "zero");
  env.check_idle();
  if (gap_boundaries_exact == 0)
    gve_tb_log::error(
        "no job boundary with the pre-selection done by the commit, so the gap of 3 cycles was not measured");
  if (gap_starts == 0) gve_tb_log::error("no start of decision was checked");
endtask
