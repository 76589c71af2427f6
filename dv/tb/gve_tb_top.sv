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
    env.decision = DECISION_RESTRICTED;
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

  // Pictures with partial CTUs at the right and bottom under random memory timing
  task automatic test_partial_ctu();
    gve_tb_env env = envs[0];
    set_profile(env.port, "random");
    env.configure();
    foreach (qps[q]) begin
      if (q % 2 == 1) continue;
      for (int s = 2; s < 4; s++) begin
        foreach (clips[c]) begin
          gve_tb_picture picture = env.new_picture(clips[c], widths[s], heights[s], q, FRAME_I);
          env.push_picture(picture, qps[q]);
        end
      end
    end
    begin
      gve_tb_picture picture = env.new_picture("scroll", 72, 40, 1, FRAME_I);
      env.push_picture(picture, 27, '{1, 2, 3});
    end
    env.drain();
    env.check_idle();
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
    env.hold_until = gve_tb_cycle() + 60000;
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
      "top_reset_mid_traffic": test_reset_mid_traffic();
      "top_two_instances": test_two_instances();
      "top_ring_full": test_ring_full();
      default: gve_tb_log::error($sformatf("unknown test %s", test_name));
    endcase

    gve_tb_update_cycles(envs);
    gve_tb_log::finish();
  end
endmodule
