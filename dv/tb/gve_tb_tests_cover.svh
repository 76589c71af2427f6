// Cover point tests

// Frame n of the stripes clip is drawn along the angle of intra mode
// stripe_modes[n], which the model picks for 32x32 CUs at QP 37
int stripe_modes[$] = '{8, 12, 16, 17, 18, 19, 24, 28, 29};
localparam int STRIPE_QP = 37;

// Count the 32x32 intra CUs of one mode in the model's decisions of a job
function automatic int count_cu32_mode(gve_tb_job job, int mode);
  int count = 0;
  if (job.decisions == null) return 0;
  foreach (job.decisions.events[i]) begin
    int value = job.decisions.events[i];
    if ((value >> 28) == 0 && ((value >> 16) & 32'hFFF) == 32 && !value[8] && (value & 32'hFF) == mode)
      count++;
  end
  return count;
endfunction

// Intra modes at 32x32 that no natural clip makes win
task automatic test_intra32_modes();
  gve_tb_env env = envs[0];
  env.decision = full_model_decision();
  env.configure();
  foreach (stripe_modes[n]) begin
    gve_tb_picture picture = env.new_picture("stripes", 96, 64, n, FRAME_I);
    gve_tb_job job;
    int wins;
    string mode;
    env.push(picture, 0, picture.ctu_total(), STRIPE_QP, job);
    wins = count_cu32_mode(job, stripe_modes[n]);
    mode = $sformatf("mode %0d", stripe_modes[n]);
    gve_tb_log::info($sformatf(
                     "stripes frame %0d: the model codes %0d 32x32 CUs with %s", n, wins, mode));
    if (wins == 0)
      gve_tb_log::error($sformatf("stripes frame %0d: %s wins no 32x32 CU in the model", n, mode));
  end
  env.drain();
  env.check_idle();
endtask

// Abort with writes owed

localparam int OWED_HOLD_CYCLES = 400;
// The abort bound of 10 cycles from idle units, plus two cycles for their
// idle reports and four for the polling STATUS read
localparam int OWED_END_BOUND = 16;

// Port activity from the access edge of the abort write to the end of the abort
bit owed_watch;
bit owed_started;
bit owed_aw_live;
bit owed_ar_live;
int unsigned owed_abort_cycle;
int unsigned owed_last_busy;
int unsigned owed_new_requests;

// Instance 0 only. An AR or AW presented in cycle 0 may stay until its
// handshake, and any request raised later is a new one.
always @(posedge clk) begin
  if (owed_watch) begin
    virtual gve_tb_apb_if apb;
    virtual gve_tb_axi_if axi;
    int unsigned cycle;
    apb   = apb_vifs[0];
    axi   = axi_vifs[0];
    cycle = gve_tb_cycle();
    if (!owed_started) begin
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b1 &&
          apb.paddr == REG_CTRL && apb.pwdata[CTRL_ABORT_BIT] === 1'b1) begin
        owed_started = 1;
        owed_abort_cycle = cycle;
        owed_aw_live = axi.awvalid === 1'b1 && axi.awready !== 1'b1;
        owed_ar_live = axi.arvalid === 1'b1 && axi.arready !== 1'b1;
        owed_last_busy = cycle;
      end
    end else begin
      if (axi.awvalid === 1'b1 && !owed_aw_live) begin
        owed_new_requests++;
        gve_tb_log::error($sformatf(
                          "AW at 0x%08h presented %0d cycles after the abort started",
                          axi.awaddr,
                          cycle - owed_abort_cycle
                          ));
      end
      if (axi.arvalid === 1'b1 && !owed_ar_live) begin
        owed_new_requests++;
        gve_tb_log::error($sformatf(
                          "AR at 0x%08h presented %0d cycles after the abort started",
                          axi.araddr,
                          cycle - owed_abort_cycle
                          ));
      end
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) owed_aw_live = 0;
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) owed_ar_live = 0;
      if (!envs[0].port.idle()) owed_last_busy = cycle;
    end
  end
end

// Host abort while the memory holds back W beats of an accepted AW
// (beats set) or the B responses of bursts whose W beats were all taken.
// The sequence must wait for every one of them, end within its bound, and
// leave the block ready for a job that matches the model.
task automatic abort_with_owed_writes(bit beats);
  gve_tb_env env = envs[0];
  gve_tb_axi_port port = env.port;
  gve_tb_job jobs[$];
  int allowed[$];
  logic [31:0] status;
  int unsigned start;
  int unsigned bursts;
  int unsigned done;
  int unsigned in_flight;
  int unsigned ended;
  string owed = beats ? "W beats" : "B responses";

  env.configure();
  env.pause_host();
  push_round_job(env, env.new_picture("noise", 200, 120, 0, FRAME_I), 22, jobs);
  push_round_job(env, env.new_picture("testsrc2", 96, 64, 1, FRAME_I), 32, jobs);
  push_round_job(env, env.new_picture("scroll", 72, 40, 2, FRAME_I), 27, jobs);

  // Let the first job write for a while
  bursts = port.write_bursts;
  start  = gve_tb_cycle();
  while (port.write_bursts < bursts + 40 && gve_tb_cycle() - start < 2_000_000) @(posedge clk);
  if (port.write_bursts < bursts + 40) begin
    gve_tb_log::error("the first job never wrote 40 bursts");
    return;
  end

  // Hold back the W beats, or the B responses with no new AW taken
  if (beats) begin
    port.w_ready_percent = 0;
    while (port.write_beats_owed() == 0 && gve_tb_cycle() - start < 2_000_000) @(posedge clk);
  end else begin
    port.b_valid_percent = 0;
    while (port.responses_owed() == 0 && gve_tb_cycle() - start < 2_000_000) @(posedge clk);
    port.aw_ready_percent = 0;
    while (port.write_beats_owed() > 0 && gve_tb_cycle() - start < 2_000_000) @(posedge clk);
  end
  gve_tb_log::info($sformatf(
                   "memory holds %s: %0d W beats and %0d B responses owed",
                   owed,
                   port.write_beats_owed(),
                   port.responses_owed()
                   ));

  // Freeze the queue so that the queued jobs are known, then abort
  env.apb.write(REG_CTRL, 0);
  env.apb.read(REG_STATUS, status);
  in_flight = status_field(status, STATUS_IN_FLIGHT_LSB);
  done = jobs.size() - status_field(status, STATUS_QUEUE_LEVEL_LSB);
  foreach (jobs[i])
    allowed.push_back(
        (i < done) ? ALLOW_OK : (i < done + in_flight) ? ALLOW_OK | ALLOW_ABORTED : ALLOW_DISCARDED);
  if (beats ? port.write_beats_owed() == 0 : port.responses_owed() == 0 || port.write_beats_owed() > 0)
    gve_tb_log::error($sformatf("no longer only %s owed at the abort", owed));
  owed_started = 0;
  owed_new_requests = 0;
  owed_watch = 1;
  gve_tb_log::info($sformatf("abort with STATUS 0x%08h", status));
  env.apb.write(REG_CTRL, 32'h1 << CTRL_ABORT_BIT);

  // The abort must wait as long as the memory holds
  repeat (OWED_HOLD_CYCLES) @(posedge clk);
  if (!owed_started) gve_tb_log::error("the abort write was not seen at the APB port");
  env.apb.read(REG_STATUS, status);
  if (!status[STATUS_ABORTING_BIT])
    gve_tb_log::error($sformatf(
                      "ABORTING fell while %0d W beats and %0d B responses were owed, STATUS 0x%08h",
                      port.write_beats_owed(),
                      port.responses_owed(),
                      status
                      ));
  gve_tb_log::info($sformatf(
                   "after %0d cycles of hold: STATUS 0x%08h, %0d W beats and %0d B responses owed",
                   OWED_HOLD_CYCLES,
                   status,
                   port.write_beats_owed(),
                   port.responses_owed()
                   ));

  // Release the memory and time the end of the abort
  port.w_ready_percent = 100;
  port.b_valid_percent = 100;
  port.aw_ready_percent = 100;
  start = gve_tb_cycle();
  forever begin
    env.apb.read(REG_STATUS, status);
    if (!status[STATUS_ABORTING_BIT]) break;
    if (gve_tb_cycle() - start > 200000) begin
      gve_tb_log::error($sformatf("the abort never ended, STATUS 0x%08h", status));
      return;
    end
  end
  ended = gve_tb_cycle();
  owed_watch = 0;
  if (!port.idle()) gve_tb_log::error("ABORTING fell with AXI transactions still owed");
  gve_tb_log::info($sformatf(
                   "abort over %0d cycles after the last owed transfer, %0d after its start",
                   ended - owed_last_busy,
                   ended - owed_abort_cycle
                   ));
  if (ended - owed_last_busy > OWED_END_BOUND)
    gve_tb_log::error($sformatf(
                      "ABORTING read 1 until %0d cycles after the last owed transfer, bound %0d",
                      ended - owed_last_busy,
                      OWED_END_BOUND
                      ));

  finish_abort(env, jobs, allowed, 0, 0, 0, 0);
  run_clean_job(env, beats ? 0 : 1);
endtask

task automatic test_abort_owed_beats();
  abort_with_owed_writes(1);
endtask

task automatic test_abort_owed_response();
  abort_with_owed_writes(0);
endtask
