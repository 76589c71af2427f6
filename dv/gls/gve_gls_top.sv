// Gate-level top-level testbench

module gve_gls_top;
  import gve_job_pkg::*;
  import gve_tb_pkg::*;

  logic clk;
  logic reset_cycle;

  gve_tb_apb_if apb_if (.clk(clk));
  gve_tb_axi_if axi_if (.clk(clk));
  gve_tb_cand_if cand_if (.clk(clk));

  gve_tb_axi_mem mem;
  gve_tb_env env;
  gve_tb_watchdog watchdog;

  // Clock
  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  assign axi_if.rst_n = apb_if.rst_n;

  // Synthesized netlist or RTL, whichever the build reads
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

  // Check the outputs that must be low in every reset cycle
  initial reset_cycle = 1'b0;
  always @(posedge clk) begin
    if (reset_cycle === 1'b1 && (apb_if.pready !== 1'b0 || cand_if.tready !== 1'b0 ||
                                 apb_if.irq_done !== 1'b0 || apb_if.irq_error !== 1'b0))
      gve_tb_log::error("PREADY, TREADY or an interrupt not low in a reset cycle");
    if (reset_cycle === 1'b1 && (axi_if.awvalid !== 1'b0 || axi_if.wvalid !== 1'b0 ||
                                 axi_if.arvalid !== 1'b0 || axi_if.bready !== 1'b0 ||
                                 axi_if.rready !== 1'b0))
      gve_tb_log::error("an AXI valid or ready output not low in a reset cycle");
    reset_cycle <= (apb_if.rst_n !== 1'b1);
  end

  // Count the cycles in which the memory model holds a channel back, and find
  // the cycle of the done interrupt
  // The host model polls every 32 cycles or more, so the picture's cycle count
  // can be equal at two seeds. These counts show that the timing follows the seed.
  int unsigned stall_ar = 0;
  int unsigned stall_aw = 0;
  int unsigned stall_w = 0;
  int unsigned done_cycle = 0;
  int unsigned seed;

  always @(posedge clk) begin
    if (apb_if.rst_n === 1'b1) begin
      if (axi_if.arvalid === 1'b1 && axi_if.arready !== 1'b1) stall_ar++;
      if (axi_if.awvalid === 1'b1 && axi_if.awready !== 1'b1) stall_aw++;
      if (axi_if.wvalid === 1'b1 && axi_if.wready !== 1'b1) stall_w++;
      if (apb_if.irq_done === 1'b1 && done_cycle == 0) done_cycle = gve_tb_cycle();
    end
  end

  // Random memory timing of the top_partial_ctu test
  function automatic void set_random_profile(gve_tb_axi_port port);
    port.read_latency_min  = 1;
    port.read_latency_max  = 24;
    port.write_latency_min = 1;
    port.write_latency_max = 24;
    port.ar_ready_percent  = 70;
    port.aw_ready_percent  = 70;
    port.w_ready_percent   = 75;
    port.r_valid_percent   = 80;
    port.b_valid_percent   = 80;
    gve_tb_log::info($sformatf("%s: memory profile random", port.name));
  endfunction

  // One intra picture of the clip
  task automatic run_intra(string clip, int width, int height, int qp);
    int unsigned   start;
    gve_tb_picture picture;
    env.configure();
    start   = gve_tb_cycle();
    picture = env.new_picture(clip, width, height, 0, FRAME_I);
    env.push_picture(picture, qp);
    env.drain();
    env.check_idle();
    report_run(start, picture.ctu_total());
  endtask

  // An intra picture and one P picture predicted from it, with the
  // candidates of the testbench's stream
  task automatic run_inter(string clip, int width, int height, int qp);
    int unsigned start;
    gve_tb_picture intra;
    gve_tb_picture inter;
    longint inter_cus;
    env.configure(32'h0010_0000);
    env.cand.set_timing("random_gaps");
    start = gve_tb_cycle();
    intra = env.new_picture(clip, width, height, 0, FRAME_I);
    inter = env.new_picture(clip, width, height, 1, FRAME_P, intra);
    env.push_picture(intra, qp);
    env.push_picture(inter, qp + 5);
    env.drain();
    env.check_idle();
    report_run(start, intra.ctu_total() + inter.ctu_total());

    // Require inter CUs in the model's choice
    inter_cus = env.model_stats[STAT_INTER] + env.model_stats[STAT_INTER+1] +
        env.model_stats[STAT_INTER+2];
    gve_tb_log::info($sformatf(
                     "model chose %0d inter CUs, stream starved the block for %0d cycles",
                     inter_cus,
                     env.cand.starved_cycles
                     ));
    if (inter_cus == 0) gve_tb_log::error("the model coded no inter CU in the P picture");
  endtask

  // Print the counts of a run and check that every CTU completed
  function automatic void report_run(int unsigned start, int ctus);
    gve_tb_log::info(
        $sformatf("%0d CTUs checked in %0d cycles", env.scoreboard.ctus_done, gve_tb_cycle() - start
        ));
    gve_tb_log::info($sformatf(
                     "seed %0d: first done interrupt after %0d cycles, memory held AR %0d, AW %0d and W %0d cycles",
                     seed,
                     done_cycle - start,
                     stall_ar,
                     stall_aw,
                     stall_w
                     ));
    if (env.scoreboard.ctus_done != ctus)
      gve_tb_log::error($sformatf("%0d of %0d CTUs completed", env.scoreboard.ctus_done, ctus));
  endfunction

  initial begin
    string test_name;
    string case_dir;
    string clip;
    int width;
    int height;
    int qp;

    if (!$value$plusargs("test=%s", test_name)) test_name = "gls_intra";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/cases";
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("clip=%s", clip)) clip = "testsrc2";
    if (!$value$plusargs("width=%d", width)) width = 72;
    if (!$value$plusargs("height=%d", height)) height = 40;
    if (!$value$plusargs("qp=%d", qp)) qp = 22;
    gve_tb_log::test_name = test_name;
    $display("%s: seed %0d, clip %s %0dx%0d at QP %0d from %s", test_name, seed, clip, width,
             height, qp, case_dir);

    // Build the environment of one instance
    mem = new();
    watchdog = new(10 * 5200 + 2000, 2_000_000);
    env = new("inst0", 0, apb_if, axi_if, cand_if, mem, seed * 1000, case_dir);
    env.watchdog = watchdog;
    env.decision = DECISION_FULL;
    watchdog.envs.push_back(env);
    gve_tb_cand_clear();
    env.start_processes();
    fork
      watchdog.run(apb_if);
    join_none

    // Leave reset, then encode
    env.reset(4);
    set_random_profile(env.port);
    case (test_name)
      "gls_intra": run_intra(clip, width, height, qp);
      "gls_inter": run_inter(clip, width, height, qp);
      default: gve_tb_log::error($sformatf("no test named %s", test_name));
    endcase

    gve_tb_update_cycles('{env});
    gve_tb_log::finish();
  end

endmodule
