// Givors-VENC top-level testbench

module gve_tb_top;
  import gve_job_pkg::*;
  import gve_tb_pkg::*;

  parameter int INSTANCES = 1;

  logic clk;
  virtual gve_tb_apb_if apb_vifs[INSTANCES];
  virtual gve_tb_axi_if axi_vifs[INSTANCES];
  virtual gve_tb_cand_if cand_vifs[INSTANCES];

  // Clock
  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // Instances with their interfaces
  for (genvar i = 0; i < INSTANCES; i++) begin : g_instance
    gve_tb_apb_if apb_if (.clk(clk));
    gve_tb_axi_if axi_if (.clk(clk));
    gve_tb_cand_if cand_if (.clk(clk));

    assign axi_if.rst_n = apb_if.rst_n;

    gve_top u_top (
        .i_clk(clk),
        .i_rst_n(apb_if.rst_n),
        .i_apb_psel(apb_if.psel),
        .i_apb_penable(apb_if.penable),
        .i_apb_pwrite(apb_if.pwrite),
        .i_apb_paddr(apb_if.paddr),
        .i_apb_pwdata(apb_if.pwdata),
        .i_apb_pstrb(apb_if.pstrb),
        .i_apb_pprot(apb_if.pprot),
        .o_apb_prdata(apb_if.prdata),
        .o_apb_pready(apb_if.pready),
        .o_apb_pslverr(apb_if.pslverr),
        .o_axi_awid(axi_if.awid),
        .o_axi_awaddr(axi_if.awaddr),
        .o_axi_awlen(axi_if.awlen),
        .o_axi_awsize(axi_if.awsize),
        .o_axi_awburst(axi_if.awburst),
        .o_axi_awcache(axi_if.awcache),
        .o_axi_awprot(axi_if.awprot),
        .o_axi_awvalid(axi_if.awvalid),
        .i_axi_awready(axi_if.awready),
        .o_axi_wdata(axi_if.wdata),
        .o_axi_wstrb(axi_if.wstrb),
        .o_axi_wlast(axi_if.wlast),
        .o_axi_wvalid(axi_if.wvalid),
        .i_axi_wready(axi_if.wready),
        .i_axi_bid(axi_if.bid),
        .i_axi_bresp(axi_if.bresp),
        .i_axi_bvalid(axi_if.bvalid),
        .o_axi_bready(axi_if.bready),
        .o_axi_arid(axi_if.arid),
        .o_axi_araddr(axi_if.araddr),
        .o_axi_arlen(axi_if.arlen),
        .o_axi_arsize(axi_if.arsize),
        .o_axi_arburst(axi_if.arburst),
        .o_axi_arcache(axi_if.arcache),
        .o_axi_arprot(axi_if.arprot),
        .o_axi_arvalid(axi_if.arvalid),
        .i_axi_arready(axi_if.arready),
        .i_axi_rid(axi_if.rid),
        .i_axi_rdata(axi_if.rdata),
        .i_axi_rresp(axi_if.rresp),
        .i_axi_rlast(axi_if.rlast),
        .i_axi_rvalid(axi_if.rvalid),
        .o_axi_rready(axi_if.rready),
        .i_cand_tvalid(cand_if.tvalid),
        .o_cand_tready(cand_if.tready),
        .i_cand_tdata(cand_if.tdata),
        .i_cand_tuser(cand_if.tuser),
        .i_cand_tlast(cand_if.tlast),
        .o_irq_done(apb_if.irq_done),
        .o_irq_error(apb_if.irq_error)
    );

    initial begin
      apb_vifs[i]  = apb_if;
      axi_vifs[i]  = axi_if;
      cand_vifs[i] = cand_if;
    end

    // Check the outputs that must be low in every reset cycle
    logic reset_cycle = 1'b0;
    always @(posedge clk) begin
      if (reset_cycle === 1'b1 && (apb_if.pready !== 1'b0 || cand_if.tready !== 1'b0 ||
                                   apb_if.irq_done !== 1'b0 || apb_if.irq_error !== 1'b0))
        gve_tb_log::error(
            $sformatf("instance %0d: PREADY, TREADY or an interrupt not low in a reset cycle", i));
      reset_cycle <= (apb_if.rst_n !== 1'b1);
    end
  end

  gve_tb_axi_mem mem;
  gve_tb_env envs[$];
  gve_tb_watchdog watchdog;
  string test_name;
  string case_dir;
  int unsigned seed;

  // Clip sets
  string clips[$] = '{"testsrc2", "gradient", "noise", "scroll"};
  int widths[$] = '{64, 96, 72, 200};
  int heights[$] = '{64, 64, 40, 120};
  int qps[$] = '{22, 27, 32, 37};

  // Set a port's latency and backpressure profile
  function automatic void set_profile(gve_tb_axi_port port, string profile);
    case (profile)
      "random": begin
        port.read_latency_min  = 1;
        port.read_latency_max  = 24;
        port.write_latency_min = 1;
        port.write_latency_max = 24;
        port.ar_ready_percent  = 70;
        port.aw_ready_percent  = 70;
        port.w_ready_percent   = 75;
        port.r_valid_percent   = 80;
        port.b_valid_percent   = 80;
      end
      "write_heavy": begin
        port.read_latency_min = 2;
        port.read_latency_max = 16;
        port.write_latency_min = 10;
        port.write_latency_max = 80;
        port.aw_ready_percent = 30;
        port.w_ready_percent = 20;
        port.b_valid_percent = 40;
        port.max_writes = 3;
      end
      default: ;
    endcase
    gve_tb_log::info($sformatf("%s: memory profile %s", port.name, profile));
  endfunction

  // DC 8x8 on every clip and QP, then a frame of three slices
  task automatic test_intra_dc8();
    gve_tb_env env = envs[0];
    string all_clips[$] = {clips, "flat"};
    env.configure();
    foreach (qps[q]) begin
      foreach (widths[s]) begin
        foreach (all_clips[c]) begin
          gve_tb_picture picture = env.new_picture(
              all_clips[c], widths[s], heights[s], q % 3, FRAME_I
          );
          env.push_picture(picture, qps[q]);
        end
      end
    end
    begin
      gve_tb_picture picture = env.new_picture("testsrc2", 200, 120, 1, FRAME_I);
      env.push_picture(picture, 32, '{5, 11, 12});
    end
    env.drain();
    env.check_idle();
  endtask

  // Pictures with partial CTUs at the right and bottom, in I and P frames,
  // under random memory and stream timing
  task automatic test_partial_ctu();
    gve_tb_env env = envs[0];
    int sizes[4][2] = '{'{8, 8}, '{40, 24}, '{72, 40}, '{200, 120}};
    string inter_clips[2] = '{"scroll", "testsrc2"};
    set_profile(env.port, "random");
    env.configure(32'h0010_0000);
    void'(env.cand.choose_timing());

    // Intra frames, every clip at 200x120 once over the two QPs
    foreach (qps[q]) begin
      if (q % 2 == 1) continue;
      foreach (sizes[s]) begin
        foreach (clips[c]) begin
          gve_tb_picture picture;
          if (s == 3 && c % 2 != q / 2) continue;
          picture = env.new_picture(clips[c], sizes[s][0], sizes[s][1], q, FRAME_I);
          env.push_picture(picture, qps[q]);
        end
      end
    end
    begin
      gve_tb_picture picture = env.new_picture("scroll", 72, 40, 1, FRAME_I);
      env.push_picture(picture, 27, '{1, 2, 3});
    end

    // P frames, the intra frame coded by the model alone
    foreach (sizes[s]) begin
      foreach (inter_clips[c]) begin
        gve_tb_picture pictures[$];
        if (s == 3 && c == 1) continue;
        inter_sequence(env, inter_clips[c], sizes[s][0], sizes[s][1], 3, 1, 27, pictures);
        env.push_picture(pictures[1], 27);
        if (s < 3) env.push_picture(pictures[2], 37);
      end
    end
    env.drain();
    env.check_idle();
    gve_tb_log::info($sformatf("top_partial_ctu: %s", inter_stats(env)));
  endtask

  // Registers as they read in the first cycle after a reset
  task automatic test_reset_first_cycle();
    gve_tb_env env = envs[0];
    gve_tb_picture picture;
    gve_tb_job job;
    gve_tb_cand_packet packet;
    reg_offset_t offsets[$] = '{
        REG_ID,
        REG_VERSION,
        REG_CTRL,
        REG_STATUS,
        REG_INT_STATUS,
        REG_INT_ENABLE,
        REG_ERR_STATUS,
        REG_ERR_PUSH,
        REG_ERR_JOB,
        REG_ERR_ADDR,
        REG_RING_BASE,
        REG_RING_SIZE,
        REG_RING_WPTR,
        REG_RING_RPTR,
        REG_CPL_INFO,
        REG_CPL_LENGTH,
        REG_CPL_OFFSET,
        REG_JOB_SRC_Y_BASE,
        REG_JOB_SRC_Y_STRIDE,
        REG_JOB_SRC_CB_BASE,
        REG_JOB_SRC_CB_STRIDE,
        REG_JOB_SRC_CR_BASE,
        REG_JOB_SRC_CR_STRIDE,
        REG_JOB_REC_Y_BASE,
        REG_JOB_REC_Y_STRIDE,
        REG_JOB_REC_CB_BASE,
        REG_JOB_REC_CB_STRIDE,
        REG_JOB_REC_CR_BASE,
        REG_JOB_REC_CR_STRIDE,
        REG_JOB_PICTURE,
        REG_JOB_SLICE,
        REG_JOB_CODING,
        REG_JOB_FRAME,
        REG_JOB_PUSH
    };
    picture = env.new_picture("testsrc2", 64, 64, 0, FRAME_I);
    job = new();
    job.picture = picture;
    job.first_ctu = 0;
    job.ctu_count = 4;
    job.qp = 27;
    job.tag = 5;

    foreach (offsets[i]) begin
      logic [31:0] expected = (offsets[i] == REG_ID) ? ID_VALUE : (offsets[i] == REG_VERSION) ? VERSION_VALUE : 0;
      logic [31:0] value;

      // Leave state behind: a refused push, a queued job and set enables
      env.apb.write(REG_CTRL, 0);
      env.apb.write(REG_RING_BASE, env.ring_base);
      env.apb.write(REG_RING_SIZE, 0);
      env.stage(job);
      env.apb.write(REG_JOB_PUSH, 1, 1'b1);
      env.apb.read_check(REG_ERR_PUSH, 32'h1 << CHECK_RING_BIT, '1,
                         "ERR_PUSH after a push with no ring");
      env.apb.write(REG_RING_SIZE, 32'h4000);
      env.apb.write(REG_RING_RPTR, 32'h18);
      env.apb.write(REG_INT_ENABLE, 32'h3);
      env.apb.write(REG_JOB_PUSH, 1);
      env.apb.read_check(REG_STATUS, (32'h1 << STATUS_QUEUE_LEVEL_LSB) | (32'h1 << STATUS_BUSY_BIT),
                         32'hF << STATUS_QUEUE_LEVEL_LSB | 32'h1 << STATUS_BUSY_BIT,
                         "STATUS with one queued job");

      // Reset, then read in the first cycle after it
      env.reset(2 + i % 3);
      env.apb.read(offsets[i], value);
      if (value !== expected)
        gve_tb_log::error($sformatf(
                          "register 0x%03h reads 0x%08h in the first cycle after reset, expected 0x%08h",
                          offsets[i],
                          value,
                          expected
                          ));
    end
    gve_tb_log::info($sformatf("%0d registers read after resets", offsets.size()));

    // Unmapped offsets fail and read zero
    begin
      logic [31:0] value;
      env.reset(2);
      env.apb.read(12'h030, value, 1'b1);
      if (value !== 0) gve_tb_log::error($sformatf("unmapped offset 0x030 reads 0x%08h", value));
      env.apb.read(12'hFFC, value, 1'b1);
    end

    // A stream beat, a write and a job right after reset. The packet names no
    // allocated job, so the block must take and drop it.
    packet = env.cand.make_packet(238, 3, picture.source, 2);
    gve_tb_cand_clear();
    env.reset(3);
    env.cand.send(packet);
    env.configure();
    env.push_picture(picture, 27);
    env.drain();
    env.check_idle();
    if (!env.cand.empty()) gve_tb_log::error("the packet for an unknown tag was not taken");
  endtask

  // Stage a valid job and a ring, so that only a reset leaves push checks to fail
  task automatic stage_valid_push(gve_tb_env env, gve_tb_job job);
    env.apb.write(REG_RING_BASE, env.ring_base);
    env.apb.write(REG_RING_SIZE, 32'h4000);
    env.stage(job);
    env.apb.read_check(REG_STATUS, 0, '1, "STATUS before the reset");
  endtask

  // Read the push check and error bits that a refused push left
  task automatic check_push_refused(gve_tb_env env, logic [31:0] checks, string when);
    env.apb.read_check(REG_ERR_PUSH, checks, '1, $sformatf("ERR_PUSH after %s", when));
    env.apb.read_check(REG_ERR_STATUS, 32'h1 << ERR_PUSH_INVALID_BIT, '1, $sformatf(
                       "ERR_STATUS after %s", when));
    env.apb.read_check(REG_INT_STATUS, 32'h1 << INT_ERROR_BIT, '1, $sformatf(
                       "INT_STATUS after %s", when));
    env.apb.read_check(REG_STATUS, 0, '1, $sformatf("STATUS after %s", when));
  endtask

  // Pushes at and right after the edge that ends a reset, both refused on the reset values
  task automatic test_push_at_reset_edge();
    gve_tb_env env = envs[0];
    virtual gve_tb_apb_if vif = env.vif;
    gve_tb_job job = new();
    logic [31:0] reset_checks;
    logic last_pready;
    logic first_pready;
    logic first_pslverr;
    job.picture = env.new_picture("testsrc2", 64, 64, 0, FRAME_I);
    job.first_ctu = 0;
    job.ctu_count = 4;
    job.qp = 27;
    job.tag = 3;

    // Checks that fail on the reset values: WIDTH, HEIGHT and COUNT are 0, and so is RING_SIZE
    reset_checks = (32'h1 << CHECK_WIDTH_BIT) | (32'h1 << CHECK_HEIGHT_BIT) |
        (32'h1 << CHECK_COUNT_BIT) | (32'h1 << CHECK_RING_BIT);

    // Set up the push in the third of four reset cycles and start its access phase in the fourth
    stage_valid_push(env, job);
    env.apb.lock.get();
    vif.rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b1;
    vif.paddr <= REG_JOB_PUSH;
    vif.pwdata <= 32'h1;
    vif.pstrb <= 4'hF;
    vif.pprot <= 3'b000;
    @(posedge clk);
    vif.penable <= 1'b1;
    vif.rst_n   <= 1'b1;

    // Sample PREADY in the last reset cycle and the response in the first cycle after reset
    @(posedge clk);
    last_pready = vif.pready;
    @(posedge clk);
    first_pready  = vif.pready;
    first_pslverr = vif.pslverr;
    env.apb.idle();
    env.apb.lock.put();
    gve_tb_log::info($sformatf(
                     "push across the end of reset: PREADY %0d in the last reset cycle, %0d and PSLVERR %0d after it",
                     last_pready,
                     first_pready,
                     first_pslverr
                     ));
    if (last_pready !== 1'b0) gve_tb_log::error("PREADY high in the last reset cycle");
    if (first_pready !== 1'b1 || first_pslverr !== 1'b1)
      gve_tb_log::error("the push at the edge that ends the reset did not complete refused");
    check_push_refused(env, reset_checks, "a push at the edge that ends the reset");

    // Repeat the push one access later, in the first cycle after a reset
    stage_valid_push(env, job);
    env.reset(4);
    env.apb.write(REG_JOB_PUSH, 1, 1'b1);
    check_push_refused(env, reset_checks, "a push in the first cycle after reset");
    if (!env.port.idle()) gve_tb_log::error("AXI transactions open after the refused pushes");
  endtask

  // Reset in the middle of a write burst and of a read burst, each followed by a checked job
  task automatic test_reset_mid_traffic();
    gve_tb_env env = envs[0];
    gve_tb_picture picture;
    logic [31:0] status;
    int waited;
    string kind;
    set_profile(env.port, "random");
    for (int round = 0; round < 2; round++) begin
      env.configure();
      picture = env.new_picture("noise", 200, 120, round, FRAME_I);
      env.push_picture(picture, 22);
      waited = 0;
      while (!((round == 0) ? env.port.write_burst_open() : env.port.read_burst_open()) && waited < 400000) begin
        @(posedge clk);
        waited++;
      end
      kind = (round == 0) ? "write" : "read";
      if (waited >= 400000) begin
        gve_tb_log::error($sformatf("round %0d: no open %s burst to reset in", round, kind));
        return;
      end
      gve_tb_log::info($sformatf("round %0d: reset during an open %s burst", round, kind));
      env.reset(3 + round);
      env.apb.read_check(REG_STATUS, 0, '1, "STATUS in the first cycle after reset");
      env.apb.read_check(REG_CPL_INFO, 0, '1, "CPL_INFO after reset");

      // The next job must encode correctly
      env.configure();
      picture = env.new_picture(
          (round == 0) ? "testsrc2" : "scroll",
          (round == 0) ? 96 : 72,
          (round == 0) ? 64 : 40,
          2,
          FRAME_I
      );
      env.push_picture(picture, 27);
      env.drain();
      env.check_idle();
      env.apb.read(REG_STATUS, status);
    end
  endtask

  // Two instances on one memory with heavy write backpressure
  task automatic test_two_instances();
    if (envs.size() < 2) begin
      gve_tb_log::error("top_two_instances needs the two-instance build");
      return;
    end
    foreach (envs[i]) begin
      set_profile(envs[i].port, "write_heavy");
      envs[i].configure();
    end
    fork
      begin
        gve_tb_env env = envs[0];
        env.push_picture(env.new_picture("testsrc2", 200, 120, 0, FRAME_I), 27);
        env.push_picture(env.new_picture("scroll", 96, 64, 1, FRAME_I), 32);
        env.push_picture(env.new_picture("gradient", 72, 40, 2, FRAME_I), 22);
        env.drain();
      end
      begin
        gve_tb_env env = envs[1];
        env.push_picture(env.new_picture("noise", 200, 120, 0, FRAME_I), 32);
        env.push_picture(env.new_picture("testsrc2", 64, 64, 1, FRAME_I), 37);
        env.push_picture(env.new_picture("scroll", 200, 120, 2, FRAME_I), 27, '{10, 18});
        env.drain();
      end
    join
    foreach (envs[i]) envs[i].check_idle();
  endtask

  // A 4 KB ring held by the host, then released slowly
  task automatic test_ring_full();
    gve_tb_env env = envs[0];
    env.configure(32'h1000);
    env.ring_mode = RING_HOLD;
    env.hold_until = gve_tb_cycle() + 120000;
    env.ring_mode_after_hold = RING_THROTTLED;
    env.throttle_bytes = 512;
    env.throttle_cycles = 800;
    watchdog.paused = 1;
    env.push_picture(env.new_picture("noise", 200, 120, 0, FRAME_I), 22);
    env.push_picture(env.new_picture("testsrc2", 96, 64, 1, FRAME_I), 27);
    env.push_picture(env.new_picture("scroll", 200, 120, 2, FRAME_I), 32);
    env.drain();
    env.check_idle();
    gve_tb_log::info($sformatf("unread bytes at most %0d of %0d", env.max_unread, env.ring_size));
    if (env.max_unread < env.ring_size - 8 - 8 * AXI_MAX_BITSTREAM_BEATS)
      gve_tb_log::error(
          $sformatf(
          "the ring never filled: at most %0d of %0d bytes unread", env.max_unread, env.ring_size));
  endtask

  // Abort rounds

  localparam int ALLOW_OK = 1 << JOB_OK;
  localparam int ALLOW_ABORTED = 1 << JOB_ABORTED;
  localparam int ALLOW_DISCARDED = 1 << JOB_DISCARDED;

  // Clips of the jobs behind the two long ones
  string tail_clips[$] = '{"gradient", "scroll", "flat", "testsrc2", "scroll", "gradient"};
  int tail_widths[$] = '{64, 72, 96, 64, 96, 72};
  int tail_heights[$] = '{64, 40, 64, 64, 64, 40};

  function automatic int unsigned status_field(logic [31:0] status, int lsb);
    return int'((status >> lsb) & 32'hF);
  endfunction

  // Order of the codes in push order: done, then in flight, then queued
  function automatic int status_rank(int status);
    if (status == int'(JOB_OK)) return 0;
    if (status == int'(JOB_DISCARDED)) return 2;
    return 1;
  endfunction

  function automatic int first_allowed(int mask);
    for (int code = 0; code < 8; code++) if (mask[code]) return code;
    return int'(JOB_OK);
  endfunction

  // Create the picture of job n of an abort round
  function automatic gve_tb_picture round_picture(gve_tb_env env, int round, int n);
    if (n == 0) return env.new_picture("testsrc2", 96, 64, round % 3, FRAME_I);
    if (n == 1) return env.new_picture("noise", 200, 120, round % 3, FRAME_I);
    return env.new_picture(
        tail_clips[n-2], tail_widths[n-2], tail_heights[n-2], (round + n) % 3, FRAME_I
    );
  endfunction

  function automatic int round_qp(int n);
    return (n == 0) ? 32 : (n == 1) ? 27 : 22 + 3 * (n % 4);
  endfunction

  task automatic push_round_job(gve_tb_env env, gve_tb_picture picture, int qp,
                                ref gve_tb_job jobs[$]);
    gve_tb_job job;
    env.push(picture, 0, picture.ctu_total(), qp, job);
    jobs.push_back(job);
  endtask

  // Poll STATUS until the masked bits match
  task automatic wait_status(gve_tb_env env, logic [31:0] mask, logic [31:0] value,
                             int unsigned limit, string what, output logic [31:0] status);
    int unsigned start = gve_tb_cycle();
    forever begin
      env.apb.read(REG_STATUS, status);
      if ((status & mask) == value) return;
      if (gve_tb_cycle() - start > limit) begin
        gve_tb_log::error(
            $sformatf(
            "%s: %s not reached within %0d cycles, STATUS 0x%08h", env.name, what, limit, status));
        return;
      end
    end
  endtask

  // Check the queue after all pushes of a round
  task automatic check_queue_full(gve_tb_env env, int pushed);
    logic [31:0] status;
    int unsigned level;
    env.apb.read(REG_STATUS, status);
    level = status_field(status, STATUS_QUEUE_LEVEL_LSB);
    gve_tb_log::info($sformatf("%s: %0d jobs pushed, STATUS 0x%08h", env.name, pushed, status));
    if (level + status_field(status, STATUS_CPL_LEVEL_LSB) != pushed)
      gve_tb_log::error(
          $sformatf(
          "%s: QUEUE_LEVEL plus CPL_LEVEL is not %0d, STATUS 0x%08h", env.name, pushed, status));
    if (status[STATUS_QUEUE_FULL_BIT] != (level == QUEUE_DEPTH))
      gve_tb_log::error($sformatf("%s: QUEUE_FULL wrong, STATUS 0x%08h", env.name, status));
  endtask

  // Wait for the abort to end, then check the registers, the records and the
  // ring, and run the software sequence after an abort. The host ring model
  // is paused, so every record of the round is still in the FIFO.
  task automatic finish_abort(gve_tb_env env, gve_tb_job jobs[$], int allowed[$], bit enable,
                              logic [31:0] error_status, logic [31:0] error_job,
                              logic [31:0] error_addr, logic [31:0] error_optional = 0);
    logic [31:0] status;
    logic [31:0] expected;
    logic [31:0] wptr;
    logic [31:0] info;
    logic [31:0] length;
    logic [31:0] offset;
    gve_tb_record_t records[$];
    int unsigned slice_end = 0;
    int rank = 0;
    int stopped = 0;
    bit error_expected = (error_status != 0);

    wait_status(env, 32'h1 << STATUS_ABORTING_BIT, 0, 200000, "end of the abort", status);
    gve_tb_log::info($sformatf("%s: abort over, STATUS 0x%08h", env.name, status));

    // Idle block with every record waiting
    expected = (jobs.size() << STATUS_CPL_LEVEL_LSB) | (32'h1 << STATUS_CPL_VALID_BIT);
    if (status !== expected)
      gve_tb_log::error(
          $sformatf("%s: STATUS 0x%08h after the abort, expected 0x%08h", env.name, status, expected
          ));
    env.apb.read_check(REG_CTRL, 32'(enable) << CTRL_ENABLE_BIT, '1, "CTRL after the abort");
    env.apb.read_check(REG_INT_STATUS,
                       (32'(error_expected) << INT_ERROR_BIT) | (32'h1 << INT_DONE_BIT), '1,
                       "INT_STATUS after the abort");
    if (env.vif.irq_done !== 1'b1 || env.vif.irq_error !== error_expected)
      gve_tb_log::error($sformatf(
                        "%s: o_irq_done %b o_irq_error %b after the abort, expected 1 and %0d",
                        env.name,
                        env.vif.irq_done,
                        env.vif.irq_error,
                        error_expected
                        ));
    env.apb.read_check(REG_ERR_STATUS, error_status, ~error_optional, "ERR_STATUS after the abort");
    env.apb.read_check(REG_ERR_JOB, error_job, '1, "ERR_JOB after the abort");
    env.apb.read_check(REG_ERR_ADDR, error_addr, '1, "ERR_ADDR after the abort");
    env.apb.read_check(REG_ERR_PUSH, 0, '1, "ERR_PUSH after the abort");
    env.apb.read(REG_RING_WPTR, wptr);

    // Pop every record
    forever begin
      gve_tb_record_t record;
      env.apb.read(REG_CPL_INFO, info);
      if (!info[CPL_INFO_VALID_BIT] || records.size() > jobs.size()) break;
      env.apb.read(REG_CPL_LENGTH, length);
      env.apb.read(REG_CPL_OFFSET, offset);
      record.tag = int'(info[CPL_INFO_TAG_LSB+:TAG_WIDTH]);
      record.status = int'(info[CPL_INFO_STATUS_LSB+:STATUS_WIDTH]);
      record.length = length;
      record.offset = offset;
      record.cycle = gve_tb_cycle();
      records.push_back(record);
      env.records_seen++;
    end
    if (records.size() != jobs.size())
      gve_tb_log::error($sformatf(
                        "%s: %0d records after the abort, expected one per push (%0d)",
                        env.name,
                        records.size(),
                        jobs.size()
                        ));

    // Status of each job. An OK record needs RING_WPTR past the end of its slice.
    foreach (jobs[i]) begin
      int mask = allowed[i];
      slice_end += (jobs[i].expected.size() + 7) & ~32'h7;
      if (slice_end > wptr) mask &= ~ALLOW_OK;
      jobs[i].expected_status = job_status_e'(3'(first_allowed(mask)));
      if (i >= records.size()) continue;
      if (mask[records[i].status]) jobs[i].expected_status = job_status_e'(3'(records[i].status));
      gve_tb_log::info($sformatf(
                       "%s: record %0d: tag %0d status %0d, allowed mask 0x%02h for %s",
                       env.name,
                       i,
                       records[i].tag,
                       records[i].status,
                       mask,
                       jobs[i].label()
                       ));
      if (status_rank(records[i].status) < rank)
        gve_tb_log::error($sformatf(
                          "%s: record %0d has status %0d after a record of a later state",
                          env.name,
                          i,
                          records[i].status
                          ));
      if (status_rank(records[i].status) > rank) rank = status_rank(records[i].status);
      if (status_rank(records[i].status) == 1) stopped++;
    end
    if (stopped == 0) gve_tb_log::error($sformatf("%s: no job was stopped in flight", env.name));

    // Check the records, then drop the unfinished slices
    foreach (records[i]) env.scoreboard.add_record(records[i]);
    env.service_ring();
    env.scoreboard.check_records();
    if (env.scoreboard.pending() != 0 || env.scoreboard.records.size() != 0)
      gve_tb_log::error($sformatf(
                        "%s: %0d jobs and %0d records left unchecked after the abort",
                        env.name,
                        env.scoreboard.pending(),
                        env.scoreboard.records.size()
                        ));
    env.scoreboard.drop_unfinished();
    env.apb.read_check(REG_RING_RPTR, wptr, '1, "RING_RPTR moved to RING_WPTR");

    // Clear the sticky bits
    env.apb.write(REG_ERR_STATUS, (32'h1 << ERR_STATUS_WIDTH) - 1);
    env.apb.write(REG_INT_STATUS, (32'h1 << INT_DONE_BIT) | (32'h1 << INT_ERROR_BIT));
    env.apb.read_check(REG_ERR_STATUS, 0, '1, "ERR_STATUS after clearing");
    env.apb.read_check(REG_INT_STATUS, 0, '1, "INT_STATUS after clearing");
    env.apb.read_check(REG_STATUS, 0, '1, "STATUS after the records");
    if (env.vif.irq_done !== 1'b0 || env.vif.irq_error !== 1'b0)
      gve_tb_log::error($sformatf("%s: an interrupt is still high after clearing", env.name));
    if (!env.port.idle())
      gve_tb_log::error($sformatf("%s: AXI transactions open after the abort", env.name));
  endtask

  // Encode one job after an abort, which must match the model
  task automatic run_clean_job(gve_tb_env env, int round);
    gve_tb_picture picture;
    env.apb.write(REG_CTRL, 32'h1 << CTRL_ENABLE_BIT);
    env.resume_host();
    picture = env.new_picture((round == 0) ? "testsrc2" : "scroll", 72, 40, 2, FRAME_I);
    env.push_picture(picture, 27);
    env.drain();
    env.check_idle();
    gve_tb_log::info($sformatf("%s: round %0d, job after the abort checked", env.name, round));
  endtask

  // Host aborts with a full queue, first with CTRL.ENABLE cleared and then
  // with it held at 1
  task automatic test_abort_mid_frame();
    gve_tb_env env = envs[0];
    set_profile(env.port, "random");
    for (int round = 0; round < 2; round++) begin
      bit hold_enable = (round == 1);
      gve_tb_job jobs[$];
      gve_tb_job late;
      int allowed[$];
      logic [31:0] status;
      logic [31:0] wptr;
      int unsigned slice_end;
      int unsigned done;
      int unsigned in_flight;
      int unsigned start;
      logic [31:0] optional;

      gve_tb_log::info($sformatf("round %0d: host abort, CTRL.ENABLE %0d", round, hold_enable));
      env.configure();
      env.pause_host();
      for (int n = 0; n < QUEUE_DEPTH; n++)
      push_round_job(env, round_picture(env, round, n), round_qp(n), jobs);
      check_queue_full(env, QUEUE_DEPTH);

      // Stage a job that the abort must refuse
      late = new();
      late.picture = jobs[1].picture;
      late.first_ctu = 0;
      late.ctu_count = 1;
      late.qp = 30;
      late.tag = 250 - round;
      env.stage(late);

      // Wait for the second job: in flight with the first in round 0, past
      // its first bytes alone otherwise
      slice_end = (jobs[0].expected.size() + 7) & ~32'h7;
      start = gve_tb_cycle();
      forever begin
        env.apb.read(REG_STATUS, status);
        if (round == 0 && status_field(status, STATUS_IN_FLIGHT_LSB) >= 2) break;
        if (status_field(
                status, STATUS_CPL_LEVEL_LSB
            ) >= 1 && status_field(
                status, STATUS_IN_FLIGHT_LSB
            ) >= 1) begin
          env.apb.read(REG_RING_WPTR, wptr);
          if (wptr >= slice_end + 256) break;
        end
        if (gve_tb_cycle() - start > 2_000_000) begin
          gve_tb_log::error($sformatf(
                            "round %0d: the second job never ran, STATUS 0x%08h", round, status));
          return;
        end
      end
      gve_tb_log::info($sformatf("round %0d: abort point, STATUS 0x%08h", round, status));

      // With ENABLE cleared no job can start, so the queued jobs are known
      if (!hold_enable) begin
        env.apb.write(REG_CTRL, 0);
        env.apb.read(REG_STATUS, status);
        in_flight = status_field(status, STATUS_IN_FLIGHT_LSB);
      end else begin
        in_flight = QUEUE_DEPTH;
      end
      done = QUEUE_DEPTH - status_field(status, STATUS_QUEUE_LEVEL_LSB);
      optional = (done == 0) ? 32'h1 << ERR_PUSH_FULL_BIT : 0;
      foreach (jobs[i])
      allowed.push_back(
          (i < done) ? ALLOW_OK : (i < done + in_flight) ? ALLOW_OK | ALLOW_ABORTED :
                            ALLOW_DISCARDED);
      if (hold_enable) foreach (jobs[i]) if (i >= done) allowed[i] |= ALLOW_DISCARDED;
      gve_tb_log::info($sformatf("round %0d: STATUS 0x%08h before the abort", round, status));
      env.apb.write(REG_CTRL, (32'(hold_enable) << CTRL_ENABLE_BIT) | (32'h1 << CTRL_ABORT_BIT));

      // A push during the abort is refused. The queue can still be full at
      // its access edge, so PUSH_FULL may be set as well.
      env.apb.write(REG_JOB_PUSH, 1, 1'b1);
      env.apb.read(REG_STATUS, status);
      if (!status[STATUS_ABORTING_BIT])
        gve_tb_log::error(
            $sformatf("round %0d: ABORTING not set after the abort, STATUS 0x%08h", round, status));
      finish_abort(env, jobs, allowed, hold_enable, 32'h1 << ERR_PUSH_ABORT_BIT, 0, 0, optional);
      run_clean_job(env, round);
    end
  endtask

  // One error round: an error response on a burst of the second job. With
  // hold_enable clear, the jobs behind it are pushed while CTRL.ENABLE is 0.
  task automatic run_error_round(gve_tb_env env, int round, bit write, string target,
                                 logic [1:0] resp, bit hold_enable);
    gve_tb_job jobs[$];
    gve_tb_picture pictures[$];
    int allowed[$];
    logic [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    int unsigned start;
    job_status_e code = write ? JOB_WRITE_ERROR : JOB_READ_ERROR;
    logic [31:0] error_job;

    gve_tb_log::info($sformatf(
                     "round %0d: %s on %s, CTRL.ENABLE %0d",
                     round,
                     (resp == RESP_SLVERR) ? "SLVERR" : "DECERR",
                     target,
                     hold_enable
                     ));
    env.configure();
    env.pause_host();
    env.port.clear_errors();
    for (int n = 0; n < QUEUE_DEPTH; n++) pictures.push_back(round_picture(env, round, n));
    push_round_job(env, pictures[0], round_qp(0), jobs);

    // Error range inside the second job's buffers, away from its first CTU row
    case (target)
      "source luma": begin
        low  = pictures[1].src_base[0] + 64 * pictures[1].src_stride[0];
        high = pictures[1].src_base[0] + 96 * pictures[1].src_stride[0];
      end
      "source Cr": begin
        low  = pictures[1].src_base[2] + 16 * pictures[1].src_stride[2];
        high = pictures[1].src_base[2] + 32 * pictures[1].src_stride[2];
      end
      "recon luma": begin
        low  = pictures[1].rec_base[0] + 64 * pictures[1].rec_stride[0];
        high = pictures[1].rec_base[0] + 96 * pictures[1].rec_stride[0];
      end
      default: begin
        // Bursts are at most 128 bytes, so a burst that touches this range
        // carries bytes of the second slice only
        low  = env.ring_base + ((jobs[0].expected.size() + 7) & ~32'h7) + 512;
        high = low + 8;
      end
    endcase
    env.mem.add_error(write, env.index, low, high, resp, 1);
    push_round_job(env, pictures[1], round_qp(1), jobs);

    // Freeze the queue behind the second job
    if (!hold_enable) begin
      wait_status(env,
                  32'hF << STATUS_QUEUE_LEVEL_LSB | 32'hF << STATUS_IN_FLIGHT_LSB |
                  32'hF << STATUS_CPL_LEVEL_LSB,
                  32'h1 << STATUS_QUEUE_LEVEL_LSB |
                  32'h1 << STATUS_IN_FLIGHT_LSB | 32'h1 << STATUS_CPL_LEVEL_LSB,
                  2_000_000, "second job started, first done", status);
      env.apb.write(REG_CTRL, 0);
    end
    for (int n = 2; n < QUEUE_DEPTH; n++) push_round_job(env, pictures[n], round_qp(n), jobs);
    check_queue_full(env, QUEUE_DEPTH);
    env.apb.read_check(REG_ERR_STATUS, 0, '1, "ERR_STATUS before the error");

    // Wait for the error interrupt
    start = gve_tb_cycle();
    while (env.vif.irq_error !== 1'b1 && gve_tb_cycle() - start < 4_000_000) @(posedge clk);
    if (env.vif.irq_error !== 1'b1) begin
      gve_tb_log::error(
          $sformatf(
          "round %0d: no error interrupt, %0d error bursts sent", round, env.port.error_bursts));
      return;
    end
    gve_tb_log::info(
        $sformatf("round %0d: error interrupt, burst at 0x%08h", round, env.port.first_error_addr));
    if (env.port.error_bursts == 0 || env.port.first_error_write != write)
      gve_tb_log::error($sformatf("round %0d: the interrupt came without the injected error", round
                        ));

    foreach (jobs[i])
      allowed.push_back(
          (i == 0) ? ALLOW_OK | ALLOW_ABORTED : (i == 1) ? 1 << code :
                          hold_enable ? ALLOW_ABORTED | ALLOW_DISCARDED : ALLOW_DISCARDED);
    error_job = (jobs[1].tag << ERR_JOB_TAG_LSB) | (32'(code) << ERR_JOB_CODE_LSB) |
        (32'(resp) << ERR_JOB_RESP_LSB);
    finish_abort(env, jobs, allowed, hold_enable,
                 32'h1 << (write ? ERR_AXI_WRITE_BIT : ERR_AXI_READ_BIT), error_job,
                 env.port.first_error_addr);
    run_clean_job(env, round);
  endtask

  task automatic test_axi_error_read();
    set_profile(envs[0].port, "random");
    run_error_round(envs[0], 0, 0, "source luma", RESP_SLVERR, 0);
    run_error_round(envs[0], 1, 0, "source Cr", RESP_DECERR, 1);
  endtask

  task automatic test_axi_error_write();
    set_profile(envs[0].port, "random");
    run_error_round(envs[0], 0, 1, "recon luma", RESP_SLVERR, 0);
    run_error_round(envs[0], 1, 1, "bitstream", RESP_DECERR, 1);
  endtask

  `include "gve_tb_tests_periph.svh"
  `include "gve_tb_tests_full.svh"
  `include "gve_tb_tests_inter.svh"
  `include "gve_tb_tests_review.svh"
  `include "gve_tb_tests_cover.svh"
  `include "gve_tb_tests_stop.svh"
  `include "gve_tb_tests_gap.svh"
  `include "gve_tb_tests_sweep.svh"
  `include "gve_tb_tests_rule.svh"
  `include "gve_tb_tests_wrap.svh"
  `include "gve_tb_profile.svh"
  `include "gve_tb_cover.svh"

  initial begin
    int unsigned idle_limit;
    int unsigned total_limit;
    string decision;

    if (!$value$plusargs("test=%s", test_name)) test_name = "top_intra_dc8";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/cases";
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", idle_limit)) idle_limit = 10 * 5200 + 2000;
    if (!$value$plusargs("max_cycles=%d", total_limit)) total_limit = 30_000_000;
    gve_tb_log::test_name = test_name;
    profile_on = $test$plusargs("cycle_profile");
    $display("%s: seed %0d, %0d instance(s), clips from %s", test_name, seed, INSTANCES, case_dir);

    // Let the generate blocks publish their interfaces
    #1;
    mem = new();
    watchdog = new(idle_limit, total_limit);
    for (int i = 0; i < INSTANCES; i++) begin
      static gve_tb_env env;
      static string env_name;
      static int unsigned env_seed;
      env_name = $sformatf("inst%0d", i);
      env_seed = seed * 1000 + i * 100;
      env = new(env_name, i, apb_vifs[i], axi_vifs[i], cand_vifs[i], mem, env_seed, case_dir);
      env.watchdog = watchdog;
      if ($value$plusargs("decision=%s", decision))
        env.decision = (decision == "full") ? DECISION_FULL : DECISION_RESTRICTED;
      envs.push_back(env);
      watchdog.envs.push_back(env);
    end
    gve_tb_cand_clear();

    // Start every component and leave reset
    foreach (envs[i]) envs[i].start_processes();
    fork
      watchdog.run(apb_vifs[0]);
    join_none
    fork
      envs[0].reset(4);
      if (envs.size() > 1) envs[1].reset(4);
    join

    case (test_name)
      "top_intra_dc8": test_intra_dc8();
      "top_partial_ctu": test_partial_ctu();
      "top_reset_first_cycle": test_reset_first_cycle();
      "top_push_at_reset_edge": test_push_at_reset_edge();
      "top_reset_mid_traffic": test_reset_mid_traffic();
      "top_two_instances": test_two_instances();
      "top_ring_full": test_ring_full();
      "top_abort_mid_frame": test_abort_mid_frame();
      "top_axi_error_read": test_axi_error_read();
      "top_axi_error_write": test_axi_error_write();
      "top_coder_rate": test_coder_rate();
      "top_carry_chain": test_carry_chain();
      "top_reset_mid_read": test_reset_mid_read();
      "top_reset_mid_write": test_reset_mid_write();
      "top_full_decision": test_full_decision();
      "top_regen_cost_check": test_regen_cost_check();
      "top_cycles_qp_sweep": test_cycles_qp_sweep();
      "top_slow_fetch_preselect": test_slow_fetch_preselect();
      "top_slice_start_reset": test_slice_start_reset();
      "top_bank_snapshot_check": test_bank_snapshot_check();
      "top_inter_basic": test_inter_basic();
      "top_inter_decision": test_inter_decision();
      "top_inter_latency_sweep": test_inter_latency_sweep();
      "top_inter_stream_timing": test_inter_stream_timing();
      "top_inter_regen_quadrant": test_inter_regen_quadrant();
      "top_cycles_inter": test_cycles_inter();
      "top_cycles_inter_motion": test_cycles_inter_motion();
      "top_queued_packet_held": test_queued_packet_held();
      "top_abort_during_hold": test_abort_during_hold();
      "top_reset_mid_packet": test_reset_mid_packet();
      "top_malformed_packet": test_malformed_packet();
      "top_two_instances_inter": test_two_instances_inter();
      "top_ring_full_inter": test_ring_full_inter();
      "top_presel_slow_two": test_presel_slow_two();
      "top_abort_repeat_two": test_abort_repeat_two();
      "top_intra32_modes": test_intra32_modes();
      "top_carry_chain_mid": test_carry_chain_mid();
      "top_abort_owed_beats": test_abort_owed_beats();
      "top_abort_owed_response": test_abort_owed_response();
      "top_stop_quadrant": test_stop_quadrant();
      "top_stop_many_inter32": test_stop_many_inter32();
      "top_stop_equal_cost": test_stop_equal_cost();
      "top_stop_abort": test_stop_abort();
      "top_flat_intra": test_flat_intra();
      "top_job_gap": test_job_gap();
      "top_sweep": test_sweep();
      "top_random_traffic": test_random_traffic();
      "top_intra_candidate_rule": test_intra_candidate_rule();
      "top_plane_wrap": test_plane_wrap();
      default: gve_tb_log::error($sformatf("unknown test %s", test_name));
    endcase

    gve_tb_update_cycles(envs);
    gve_tb_log::finish();
  end

endmodule
