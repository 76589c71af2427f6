// Design review cases without a test of their own

// Set the slow read profile of the pre-selection cases
function automatic void slow_reads(gve_tb_axi_port port);
  port.read_latency_min = 120;
  port.read_latency_max = 400;
  port.ar_ready_percent = 40;
  port.r_valid_percent = 30;
  port.max_reads = 2;
endfunction

// Noisy and flat intra frames at QP 22 and 37 with slow reads, on two
// instances that share the memory model. Pre-selection of the next CTU then
// outlasts the decision of the current one, and its latched left column and
// above-left samples must still give the model's bitstream.
task automatic test_presel_slow_two();
  string clips_first[$] = '{"noise", "flat", "noise", "flat"};
  string clips_second[$] = '{"flat", "noise", "flat", "noise"};
  int qps_first[$] = '{22, 37, 37, 22};
  if (envs.size() < 2) begin
    gve_tb_log::error("top_presel_slow_two needs the two-instance build");
    return;
  end

  // Slow reads on both ports
  foreach (envs[i]) begin
    envs[i].decision = full_model_decision();
    slow_reads(envs[i].port);
    envs[i].configure();
  end
  gve_tb_log::info("top_presel_slow_two: reads 120 to 400 cycles, AR 40%, R 30%, 2 outstanding");

  // Push the same clip list in a different order on each instance
  fork
    begin
      gve_tb_env env = envs[0];
      foreach (clips_first[n]) begin
        gve_tb_picture picture = env.new_picture(
            clips_first[n], (n < 2) ? 256 : 200, (n < 2) ? 144 : 120, n % 3, FRAME_I
        );
        env.push_picture(picture, qps_first[n]);
      end
      env.drain();
    end
    begin
      gve_tb_env env = envs[1];
      foreach (clips_second[n]) begin
        gve_tb_picture picture = env.new_picture(
            clips_second[n], (n < 2) ? 200 : 256, (n < 2) ? 120 : 144, n % 3, FRAME_I
        );
        env.push_picture(picture, 59 - qps_first[n]);
      end
      env.drain();
    end
  join
  foreach (envs[i]) envs[i].check_idle();
  foreach (envs[i])
    gve_tb_log::info(
        $sformatf(
        "%s: %0d slices equal to the model", envs[i].name, envs[i].scoreboard.slices_matched));
endtask

// A host abort of instance 0 requested again while it runs, first with memory
// traffic still owed and then once records are being written, while instance
// 1 keeps encoding. The interface specification ignores the repeated
// requests, so every push still gets exactly one record.
task automatic test_abort_repeat_two();
  gve_tb_env env;
  gve_tb_job jobs[$];
  int allowed[$];
  logic [31:0] status;
  int unsigned done;
  int unsigned in_flight;
  int unsigned records_before;
  int unsigned start;
  int repeats = 0;
  bit writing;
  if (envs.size() < 2) begin
    gve_tb_log::error("top_abort_repeat_two needs the two-instance build");
    return;
  end
  env = envs[0];
  foreach (envs[i]) begin
    set_profile(envs[i].port, "random");
    envs[i].configure();
  end

  fork
    // Keep instance 1 encoding throughout
    begin
      gve_tb_env other = envs[1];
      other.push_picture(other.new_picture("testsrc2", 200, 120, 0, FRAME_I), 27);
      other.push_picture(other.new_picture("scroll", 96, 64, 1, FRAME_I), 32);
      other.drain();
    end

    begin
      // Fill the queue and wait for two jobs in flight
      env.pause_host();
      for (int n = 0; n < QUEUE_DEPTH; n++)
      push_round_job(env, round_picture(env, 0, n), round_qp(n), jobs);
      start = gve_tb_cycle();
      forever begin
        env.apb.read(REG_STATUS, status);
        if (status_field(status, STATUS_IN_FLIGHT_LSB) >= 2) break;
        if (gve_tb_cycle() - start > 2_000_000) begin
          gve_tb_log::error($sformatf("two jobs never ran together, STATUS 0x%08h", status));
          break;
        end
      end

      // Freeze the queue so that the queued jobs are known, then abort
      env.apb.write(REG_CTRL, 0);
      env.apb.read(REG_STATUS, status);
      in_flight = status_field(status, STATUS_IN_FLIGHT_LSB);
      done = QUEUE_DEPTH - status_field(status, STATUS_QUEUE_LEVEL_LSB);
      records_before = status_field(status, STATUS_CPL_LEVEL_LSB);
      foreach (jobs[i])
      allowed.push_back(
          (i < done) ? ALLOW_OK : (i < done + in_flight) ? ALLOW_OK | ALLOW_ABORTED : ALLOW_DISCARDED);
      gve_tb_log::info($sformatf("abort with STATUS 0x%08h", status));
      env.apb.write(REG_CTRL, 32'h1 << CTRL_ABORT_BIT);

      // Request it again while ABORTING reads 1
      forever begin
        env.apb.read(REG_STATUS, status);
        if (!status[STATUS_ABORTING_BIT]) break;
        writing = status_field(status, STATUS_CPL_LEVEL_LSB) > records_before;
        if (repeats == 0 || (repeats == 1 && writing)) begin
          env.apb.write(REG_CTRL, 32'h1 << CTRL_ABORT_BIT);
          gve_tb_log::info($sformatf("abort requested again, STATUS 0x%08h", status));
          repeats++;
          if (repeats == 2) break;
        end
      end
      if (repeats == 0) gve_tb_log::error("the abort ended before it could be requested again");
      finish_abort(env, jobs, allowed, 0, 0, 0, 0);
      run_clean_job(env, 0);
    end
  join
  foreach (envs[i]) envs[i].check_idle();
endtask
