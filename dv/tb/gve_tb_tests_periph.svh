// Coder rate, carry chain and burst reset tests

import "DPI-C" function void gve_carry_run_clear();
import "DPI-C" function int gve_carry_run_longest();

// Coder handshake monitor

bit coder_monitor_on;
bit coder_window_open;
int unsigned coder_first_cycle;
int unsigned coder_last_cycle;
int unsigned coder_context_bins;
int unsigned coder_bypass_beats;
int unsigned coder_bypass_bins;
int unsigned coder_term_bins;
int unsigned coder_stalls;
int unsigned coder_held_stalls;
int unsigned binarizer_stalls;
int unsigned syntax_headers;
int unsigned syntax_groups;
int unsigned syntax_refills;
int unsigned syntax_empty_idle;
int unsigned syntax_empty_idle_at_last;
bit syntax_valid_before;
int unsigned coder_stalls_at_last;
int unsigned coder_held_at_last;
int unsigned binarizer_stalls_at_last;
bit packer_held_before;

// Sample the bin handshake between gve_bin and gve_cabac of instance 0. A
// context bin held in a cycle where the packer holds the coder's output, or
// held it in the cycle before, is charged to the packer.
always @(posedge clk) begin
  if (coder_monitor_on) begin
    bit bin_valid;
    bit bin_ready;
    bit syntax_valid;
    bit packer_held;
    gve_pkg::bin_kind_e kind;
    bin_valid = (g_instance[0].u_top.bin_valid === 1'b1);
    bin_ready = (g_instance[0].u_top.bin_ready === 1'b1);
    syntax_valid = (g_instance[0].u_top.syntax_valid === 1'b1);
    packer_held = (g_instance[0].u_top.run_valid === 1'b1) && (g_instance[0].u_top.run_ready !== 1'b1);
    kind = g_instance[0].u_top.bin.kind;

    if (bin_valid && !coder_window_open) begin
      coder_window_open = 1;
      coder_first_cycle = gve_tb_cycle();
    end
    if (coder_window_open) begin
      if (bin_valid && !bin_ready && kind == gve_pkg::BIN_CTX) begin
        if (packer_held || packer_held_before) coder_held_stalls++;
        else coder_stalls++;
      end
      if (syntax_valid && bin_ready && !bin_valid) binarizer_stalls++;
      if (syntax_valid && !syntax_valid_before) syntax_refills++;
      if (!syntax_valid && !bin_valid) syntax_empty_idle++;
      if (syntax_valid && g_instance[0].u_top.syntax_ready === 1'b1) begin
        if (g_instance[0].u_top.syntax.is_group) syntax_groups++;
        else syntax_headers++;
      end
    end

    // Count the bins of each kind and mark the last transfer
    if (bin_valid && bin_ready) begin
      case (kind)
        gve_pkg::BIN_CTX: coder_context_bins++;
        gve_pkg::BIN_BYPASS: begin
          coder_bypass_beats++;
          coder_bypass_bins += int'(g_instance[0].u_top.bin.bypass_count);
        end
        default: coder_term_bins++;
      endcase
      coder_last_cycle = gve_tb_cycle();
      coder_stalls_at_last = coder_stalls;
      coder_held_at_last = coder_held_stalls;
      binarizer_stalls_at_last = binarizer_stalls;
      syntax_empty_idle_at_last = syntax_empty_idle;
    end
    packer_held_before  = packer_held;
    syntax_valid_before = syntax_valid;
  end
end

// Noise at QP 22 as one slice, with a ring large enough never to fill
task automatic test_coder_rate();
  gve_tb_env env = envs[0];
  gve_tb_picture picture;
  int unsigned window;
  real rate;
  string clip;
  int width;
  int height;

  // Take another clip or size from the plusargs
  if (!$value$plusargs("coder_clip=%s", clip)) clip = "noise";
  if (!$value$plusargs("coder_width=%d", width)) width = 200;
  if (!$value$plusargs("coder_height=%d", height)) height = 120;
  gve_tb_log::info($sformatf("top_coder_rate: %s %0dx%0d at QP 22", clip, width, height));
  env.configure(32'h0004_0000);
  picture = env.new_picture(clip, width, height, 0, FRAME_I);
  coder_monitor_on = 1;
  env.push_picture(picture, 22);
  env.drain();
  coder_monitor_on = 0;
  env.check_idle();

  if (!coder_window_open || coder_context_bins == 0) begin
    gve_tb_log::error("no context bin crossed the bin handshake");
    return;
  end
  window = coder_last_cycle - coder_first_cycle + 1;
  rate   = real'(coder_context_bins) / real'(window);
  gve_tb_log::info($sformatf(
                   "coding time %0d cycles: %0d context bins, %0d bypass bins in %0d beats, %0d terminate bins",
                   window,
                   coder_context_bins,
                   coder_bypass_bins,
                   coder_bypass_beats,
                   coder_term_bins
                   ));
  gve_tb_log::info($sformatf(
                   "coder stalls %0d, coder stalls behind the packer %0d, binarizer stalls %0d, idle with no syntax %0d",
                   coder_stalls_at_last,
                   coder_held_at_last,
                   binarizer_stalls_at_last,
                   syntax_empty_idle_at_last
                   ));
  gve_tb_log::info($sformatf(
                   "syntax beats taken by gve_bin: %0d CU headers, %0d level groups, %0d refills after an empty FIFO",
                   syntax_headers,
                   syntax_groups,
                   syntax_refills
                   ));
  $display("coder rate: %.3f context bins per cycle (%0d context bins, %0d bin beats, %0d cycles)",
           rate, coder_context_bins, coder_context_bins + coder_bypass_beats + coder_term_bins,
           window);
  gve_tb_log::info($sformatf(
                   "%0d bin beats per CTU over %0d CTUs",
                   (coder_context_bins + coder_bypass_beats + coder_term_bins) / picture.ctu_total(),
                   picture.ctu_total()
                   ));
  gve_tb_log::info($sformatf("ring: at most %0d of %0d bytes unread", env.max_unread, env.ring_size
                   ));

  if (env.max_unread > env.ring_size / 2)
    gve_tb_log::error($sformatf("the ring filled to %0d bytes during the rate run", env.max_unread
                      ));
  // A beat that arrives after the FIFO ran empty is captured in one cycle and
  // registered as a bin in the next, so only those two cycles may pass idle.
  if (binarizer_stalls_at_last > 2 * syntax_refills)
    gve_tb_log::error($sformatf(
                      "gve_bin offered no bin in %0d cycles with syntax waiting, bound %0d for %0d refills",
                      binarizer_stalls_at_last,
                      2 * syntax_refills,
                      syntax_refills
                      ));
  if (coder_stalls_at_last != 0)
    gve_tb_log::error($sformatf(
                      "gve_cabac held a context bin in %0d cycles, target one context bin per cycle",
                      coder_stalls_at_last
                      ));
endtask

localparam int CARRY_RUN_UNBOUNDED = 32'h7FFF_FFFF;

// Input from the case search whose slice has a pending 0xFF run of run_min
// to run_max bytes resolved by a carry
task automatic run_carry_case(string case_name, int run_min, int run_max);
  gve_tb_env env = envs[0];
  gve_tb_picture picture;
  gve_tb_job job;
  string mode = (env.decision == DECISION_FULL) ? "full" : "restricted";
  string path = $sformatf("%s/%s_64x64.txt", case_dir, case_name);
  string line;
  string name;
  int fd;
  int qp = -1;
  int searched = -1;
  int frame = (env.decision == DECISION_FULL) ? 1 : 0;
  int run;
  int zeros = 0;
  int longest_zeros = 0;

  // Read the QP that the search chose for this decision mode
  fd = $fopen(path, "r");
  if (fd == 0) begin
    gve_tb_log::error($sformatf("cannot read %s", path));
    return;
  end
  while ($fgets(
      line, fd
  ) > 0) begin
    int value_qp;
    int value_run;
    if ($sscanf(line, "%s %d %d", name, value_qp, value_run) == 3 && name == mode) begin
      qp = value_qp;
      searched = value_run;
    end
  end
  $fclose(fd);
  if (qp < 0) begin
    gve_tb_log::error($sformatf("%s has no line for the %s decision", path, mode));
    return;
  end
  gve_tb_log::info($sformatf("%s decision: QP %0d, search found a run of %0d", mode, qp, searched));

  // Encode in the model, measuring its longest resolved run
  env.configure();
  picture = env.new_picture(case_name, 64, 64, frame, FRAME_I);
  gve_carry_run_clear();
  env.push(picture, 0, picture.ctu_total(), qp, job);
  run = gve_carry_run_longest();

  // The resolved run shows in the bytes as zeros after the incremented byte
  foreach (job.expected[i]) begin
    zeros = (job.expected[i] == 0) ? zeros + 1 : 0;
    if (zeros > longest_zeros) longest_zeros = zeros;
  end
  $display(
      "carry chain: longest carry-resolved 0xFF run %0d bytes, longest 0x00 run in the slice %0d bytes",
      run, longest_zeros);
  if (run < run_min || run > run_max)
    gve_tb_log::error($sformatf(
                      "longest carry-resolved 0xFF run is %0d bytes, wanted %0d to %0d (%0d meaning no limit)",
                      run,
                      run_min,
                      run_max,
                      CARRY_RUN_UNBOUNDED
                      ));
  if (longest_zeros < run)
    gve_tb_log::error($sformatf("slice holds no 0x00 run of %0d bytes for the resolved run", run));

  env.drain();
  env.check_idle();
endtask

// The case of 32 bytes or more, and one of 16 to 31 bytes
task automatic test_carry_chain();
  run_carry_case("carry", 16, CARRY_RUN_UNBOUNDED);
endtask

task automatic test_carry_chain_mid();
  run_carry_case("carry_mid", 16, 31);
endtask

// Reset the instance right after a chosen beat of a multi-beat burst, check
// the first cycle after the reset, then run a job that must match the model
task automatic reset_in_burst(gve_tb_env env, int round, bit write, int unsigned beat, int id,
                              int unsigned skip);
  gve_tb_picture picture;
  gve_tb_picture next;
  gve_tb_cand_packet packet;
  int unsigned start;
  string channel = write ? "W" : "R";
  int unsigned requested;

  // Long job that keeps both channels busy
  env.configure();
  picture = env.new_picture("noise", 200, 120, round % 3, FRAME_I);
  next = env.new_picture((round % 2 == 0) ? "testsrc2" : "scroll", 72, 40, 2 - round % 3, FRAME_I);
  packet = env.cand.make_packet(240 + round, 1, next.source, 2);
  gve_tb_cand_clear();
  env.port.arm_reset_point(write, beat, id, skip);
  env.push_picture(picture, 22);

  // Wait for the beat
  start = gve_tb_cycle();
  while (!env.port.reset_point_reached && env.scoreboard.pending() > 0 &&
         gve_tb_cycle() - start < 2_000_000)
    @(posedge clk);
  if (!env.port.reset_point_reached) begin
    gve_tb_log::error(
        $sformatf(
        "round %0d: the job ended with no %s burst to reset after beat %0d", round, channel, beat));
    return;
  end

  // Reset, then an APB access and a stream beat in the first cycle after it
  requested = gve_tb_cycle();
  env.reset(2 + round % 3);
  gve_tb_log::info($sformatf(
                   "round %0d: reset %0d cycles after %s beat %0d of %0d, held %0d cycles",
                   round,
                   requested - env.port.reset_point_cycle,
                   channel,
                   beat,
                   env.port.reset_point_beats,
                   2 + round % 3
                   ));
  env.cand.send(packet);
  env.apb.read_check(REG_STATUS, 0, '1, "STATUS in the first cycle after reset");
  env.apb.read_check(REG_RING_WPTR, 0, '1, "RING_WPTR after reset");
  env.apb.read_check(REG_CPL_INFO, 0, '1, "CPL_INFO after reset");
  if (!env.port.idle())
    gve_tb_log::error($sformatf("round %0d: AXI transactions survived the reset", round));

  // A new job must match the model and decode
  env.configure();
  env.push_picture(next, 27);
  env.drain();
  env.check_idle();
  if (!env.cand.empty())
    gve_tb_log::error($sformatf(
                      "round %0d: the stream packet for an unknown tag was not taken", round));
  gve_tb_log::info($sformatf("round %0d: job after the reset checked", round));
endtask

// Source reads are at most four beats, so the rounds cut after the first,
// second and third beat, at the start of the job and further in
task automatic test_reset_mid_read();
  gve_tb_env env = envs[0];
  int unsigned skips[$] = '{0, 60, 400};
  set_profile(env.port, "random");
  foreach (skips[i]) reset_in_burst(env, i, 0, i, -1, skips[i]);
endtask

// Bitstream bursts after their first, second and eighth beat, then the first
// beat of a recon burst
task automatic test_reset_mid_write();
  gve_tb_env env = envs[0];
  int unsigned beats[$] = '{0, 1, 7};
  int unsigned skips[$] = '{0, 4, 20};
  set_profile(env.port, "random");
  foreach (beats[i]) reset_in_burst(env, i, 1, beats[i], int'(AXI_ID_BITSTREAM), skips[i]);
  reset_in_burst(env, 3, 1, 0, int'(AXI_ID_RECON), 30);
endtask
