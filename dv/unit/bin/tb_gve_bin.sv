// Binarizer testbench

module tb_gve_bin #(
    parameter int SEED = 1,
    parameter int WATCHDOG = 20000
);

  import gve_pkg::*;

  import "DPI-C" function int tb_bin_slice(
    input int seed,
    input int width,
    input int height,
    input int first_ctu,
    input int ctu_count,
    input int frame_type,
    input int job,
    input int density,
    input int large_cus
  );
  import "DPI-C" function int tb_bin_bin_count();
  import "DPI-C" function void tb_bin_beat(
    input  int index,
    output int field[32]
  );
  import "DPI-C" function void tb_bin_expect(
    input  int index,
    output int field[5]
  );
  import "DPI-C" function int tb_bin_coverage();

  // Field positions of a syntax beat from the stimulus generator
  localparam int F_IS_GROUP = 0;
  localparam int F_JOB = 1;
  localparam int F_ADDR = 2;
  localparam int F_CTU_X = 3;
  localparam int F_CTU_Y = 4;
  localparam int F_FIRST = 5;
  localparam int F_LAST = 6;
  localparam int F_SIZE = 7;
  localparam int F_ZIDX = 8;
  localparam int F_SPLIT0_CODED = 9;
  localparam int F_SPLIT0 = 10;
  localparam int F_SPLIT0_INC = 11;
  localparam int F_SPLIT1_CODED = 12;
  localparam int F_SPLIT1 = 13;
  localparam int F_SPLIT1_INC = 14;
  localparam int F_INTER_SLICE = 15;
  localparam int F_INTRA = 16;
  localparam int F_MPM_FLAG = 17;
  localparam int F_MPM_IDX = 18;
  localparam int F_REM_MODE = 19;
  localparam int F_MVD_X = 20;
  localparam int F_MVD_Y = 21;
  localparam int F_CBF_LUMA = 22;
  localparam int F_CBF_CB = 23;
  localparam int F_CBF_CR = 24;
  localparam int F_CTU_END = 25;
  localparam int G_COMP = 2;
  localparam int G_CODED_SIZE = 3;
  localparam int G_FIRST = 5;
  localparam int G_LAST = 6;
  localparam int G_GROUP = 7;
  localparam int G_LAST_X = 8;
  localparam int G_LAST_Y = 9;
  localparam int G_LEVELS = 10;

  // Kinds of expected bins, as the model's trace gives them
  localparam int KIND_CONTEXT = 0;
  localparam int KIND_BYPASS = 1;
  localparam int KIND_TERM = 2;

  localparam int FRAME_I = 0;
  localparam int FRAME_P = 1;
  localparam int DENSITY_SPARSE = 0;
  localparam int DENSITY_DENSE = 1;
  localparam int DENSITY_MIXED = 2;
  localparam int DENSITY_LARGE = 3;

  typedef struct {
    int       kind;
    int       ctx;
    logic     value;
    logic     reset;
    ctu_tag_t ctu;
  } expected_bin_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = !clk;

  // Design ports
  logic syntax_valid;
  logic syntax_ready;
  syntax_beat_t syntax;
  logic bin_valid;
  logic bin_ready;
  bin_t bin;

  gve_bin u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_syntax_valid(syntax_valid),
      .o_syntax_ready(syntax_ready),
      .i_syntax      (syntax),
      .o_bin_valid   (bin_valid),
      .i_bin_ready   (bin_ready),
      .o_bin         (bin)
  );

  // Testbench state
  syntax_beat_t source_queue[$];
  expected_bin_t expect_queue[$];
  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  logic in_reset = 1'b1;
  int source_stall = 0;
  int sink_stall = 0;
  logic source_hold = 1'b0;
  logic source_junk = 1'b0;
  logic sink_hold = 1'b0;
  int stimulus_seed = 0;
  int run_seed = SEED;
  int slices_run = 0;
  int ready_in_reset = 0;

  // Checked totals
  longint unsigned beats_sent = 0;
  longint unsigned bins_checked = 0;
  longint unsigned context_bins = 0;
  longint unsigned bypass_bins = 0;
  longint unsigned term_bins = 0;
  longint unsigned handshakes = 0;
  int bypass_width[5] = '{default: 0};

  // Rate window
  logic measure = 1'b0;
  longint unsigned measure_first = 0;
  longint unsigned measure_last = 0;
  longint unsigned measure_handshakes = 0;
  longint unsigned measure_bins = 0;
  longint unsigned measure_context = 0;
  longint unsigned measure_idle = 0;
  logic measure_started = 1'b0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic void progress();
    last_progress = cycle;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset <= !rst_n;
  end

  function automatic syntax_beat_t noise_beat();
    logic [10*32-1:0] noise;
    noise = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    return syntax_beat_t'(noise[$bits(syntax_beat_t)-1:0]);
  endfunction

  // Syntax source with random gaps; a beat stays valid until it is taken
  initial begin : source
    logic taken;
    logic junk;
    taken = 1'b0;
    junk = 1'b0;
    syntax_valid = 1'b0;
    syntax = '0;
    forever begin
      @(negedge clk);
      if (taken || junk || source_hold) syntax_valid = 1'b0;
      junk = source_junk;
      if (junk) begin
        syntax_valid = 1'b1;
        syntax = noise_beat();
      end else if (!source_hold && !syntax_valid && source_queue.size() > 0 && $urandom_range(
              0, 99
          ) >= source_stall) begin
        syntax_valid = 1'b1;
        syntax = source_queue.pop_front();
      end
      #1;
      taken = syntax_valid && syntax_ready;
      if (in_reset && syntax_ready) ready_in_reset++;
      if (taken && !in_reset) begin
        beats_sent++;
        progress();
      end
    end
  end

  // Compare one transferred bin beat with the model's bins
  task automatic check_bin(input bin_t actual);
    expected_bin_t expected;
    int count;
    int kind;
    string label;

    handshakes++;
    progress();
    case (actual.kind)
      BIN_CTX: begin
        count = 1;
        kind  = KIND_CONTEXT;
        context_bins++;
      end
      BIN_BYPASS: begin
        count = int'(actual.bypass_count);
        kind  = KIND_BYPASS;
        if (count < 1 || count > BYPASS_LANES) begin
          fail($sformatf("bypass beat with a count of %0d", count));
          return;
        end
        bypass_width[count]++;
        bypass_bins += longint'(count);
      end
      BIN_TERM: begin
        count = 1;
        kind  = KIND_TERM;
        term_bins++;
      end
      default: begin
        fail($sformatf("bin beat of unknown kind %0d", actual.kind));
        return;
      end
    endcase

    if (measure) begin
      if (!measure_started) measure_first = cycle;
      measure_started = 1'b1;
      measure_last = cycle;
      measure_handshakes++;
      measure_bins += longint'(count);
      if (kind == KIND_CONTEXT) measure_context++;
    end

    for (int i = 0; i < count; i++) begin
      logic value;
      value = (kind == KIND_BYPASS) ? actual.bypass[BYPASS_LANES-1-i] : actual.value;
      if (expect_queue.size() == 0) begin
        fail($sformatf(
             "bin %0d of kind %0d, value %0d, with none expected", bins_checked, kind, value));
        return;
      end
      expected = expect_queue.pop_front();
      label = $sformatf("bin %0d (CTU %0d)", bins_checked, expected.ctu.addr);
      if (i == 0) begin
        if (actual.ctu != expected.ctu) begin
          fail($sformatf("%s: CTU tag %p, expected %p", label, actual.ctu, expected.ctu));
        end
        if (actual.ctx_reset != expected.reset) begin
          fail($sformatf("%s: ctx_reset %0d, expected %0d", label, actual.ctx_reset, expected.reset
               ));
        end
      end
      if (kind != expected.kind) begin
        fail($sformatf(
             "%s: kind %0d value %0d, expected kind %0d ctx %0d value %0d",
             label,
             kind,
             value,
             expected.kind,
             expected.ctx,
             expected.value
             ));
      end else if (kind == KIND_CONTEXT && int'(actual.ctx) != expected.ctx) begin
        fail($sformatf(
             "%s: context %0d value %0d, expected context %0d value %0d",
             label,
             actual.ctx,
             value,
             expected.ctx,
             expected.value
             ));
      end else if (value != expected.value) begin
        fail($sformatf(
             "%s: kind %0d ctx %0d value %0d, expected %0d",
             label,
             kind,
             expected.ctx,
             value,
             expected.value
             ));
      end
      bins_checked++;
    end
  endtask

  // Bin sink with random backpressure and handshake checks
  initial begin : sink
    logic holding;
    bin_t held;
    holding = 1'b0;
    held = '0;
    bin_ready = 1'b0;
    forever begin
      @(negedge clk);
      bin_ready = !sink_hold && ($urandom_range(0, 99) >= sink_stall);
      #1;
      if (in_reset || flush) begin
        if (in_reset && bin_valid) fail("o_bin_valid high in a reset cycle");
        holding = 1'b0;
      end else begin
        if (holding && !bin_valid) fail("o_bin_valid dropped before the bin was taken");
        else if (holding && bin != held) fail("o_bin changed before the bin was taken");
        holding = bin_valid && !bin_ready;
        held = bin;
        if (bin_valid && bin_ready) check_bin(bin);
        if (measure && measure_started && !bin_valid && expect_queue.size() > 0) measure_idle++;
      end
    end
  end

  // Stop a run that makes no progress
  initial begin : watchdog
    forever begin
      @(posedge clk);
      if (cycle - last_progress > longint'(WATCHDOG)) begin
        $display(
            "FAIL tb_gve_bin: watchdog, no handshake for %0d cycles (%0d beats and %0d bins waiting)",
            WATCHDOG, source_queue.size(), expect_queue.size());
        $finish;
      end
    end
  end

  // Turn one generated beat into the FIFO's read-side format
  function automatic syntax_beat_t make_beat(input int field[32]);
    syntax_beat_t beat;

    // Fill the unused half with noise, since only is_group selects the valid half
    beat = noise_beat();
    beat.is_group = field[F_IS_GROUP][0];
    if (field[F_IS_GROUP] != 0) begin
      beat.group.comp = comp_e'(field[G_COMP]);
      beat.group.coded_size = tb_size_e'(field[G_CODED_SIZE]);
      beat.group.first = field[G_FIRST][0];
      beat.group.last = field[G_LAST][0];
      beat.group.group = GROUP_IDX_W'(field[G_GROUP]);
      beat.group.last_x = 4'(field[G_LAST_X]);
      beat.group.last_y = 4'(field[G_LAST_Y]);
      for (int n = 0; n < GROUP_SIZE; n++) beat.group.levels[n] = LEVEL_W'(field[G_LEVELS+n]);
    end else begin
      beat.header.ctu.job = job_idx_t'(field[F_JOB]);
      beat.header.ctu.addr = CTU_ADDR_W'(field[F_ADDR]);
      beat.header.ctu.x = CTU_COORD_W'(field[F_CTU_X]);
      beat.header.ctu.y = CTU_COORD_W'(field[F_CTU_Y]);
      beat.header.ctu.first = field[F_FIRST][0];
      beat.header.ctu.last = field[F_LAST][0];
      beat.header.size = cu_size_e'(field[F_SIZE]);
      beat.header.zidx = ZIDX_W'(field[F_ZIDX]);
      beat.header.split0_coded = field[F_SPLIT0_CODED][0];
      beat.header.split0 = field[F_SPLIT0][0];
      beat.header.split0_inc = 2'(field[F_SPLIT0_INC]);
      beat.header.split1_coded = field[F_SPLIT1_CODED][0];
      beat.header.split1 = field[F_SPLIT1][0];
      beat.header.split1_inc = 2'(field[F_SPLIT1_INC]);
      beat.header.inter_slice = field[F_INTER_SLICE][0];
      beat.header.intra = field[F_INTRA][0];
      beat.header.mpm_flag = field[F_MPM_FLAG][0];
      beat.header.mpm_idx = 2'(field[F_MPM_IDX]);
      beat.header.rem_mode = 5'(field[F_REM_MODE]);
      beat.header.mvd.x = MVD_W'(field[F_MVD_X]);
      beat.header.mvd.y = MVD_W'(field[F_MVD_Y]);
      beat.header.cbf_luma = field[F_CBF_LUMA][0];
      beat.header.cbf_cb = field[F_CBF_CB][0];
      beat.header.cbf_cr = field[F_CBF_CR][0];
      beat.header.ctu_end = field[F_CTU_END][0];
    end
    return beat;
  endfunction

  // Generate one slice with the model and queue its beats and bins
  task automatic load_slice(input string name, input int width, input int height, input int first,
                            input int count, input int frame_type, input int density,
                            input logic large_cus = 1'b0);
    int beats;
    int total;
    int job;
    int field[32];
    int expect_field[5];
    ctu_tag_t beat_ctu[];

    job = $urandom_range(0, 7);
    stimulus_seed++;
    beats = tb_bin_slice(
        run_seed * 1000 + stimulus_seed,
        width,
        height,
        first,
        count,
        frame_type,
        job,
        density,
        int'(large_cus)
    );
    if (beats <= 0) begin
      fail($sformatf("%s: the stimulus generator refused %0dx%0d", name, width, height));
      return;
    end
    beat_ctu = new[beats];
    for (int i = 0; i < beats; i++) begin
      syntax_beat_t beat;
      tb_bin_beat(i, field);
      beat = make_beat(field);
      beat_ctu[i] = beat.header.ctu;
      source_queue.push_back(beat);
    end
    total = tb_bin_bin_count();
    for (int i = 0; i < total; i++) begin
      expected_bin_t expected;
      tb_bin_expect(i, expect_field);
      expected.kind  = expect_field[0];
      expected.ctx   = expect_field[1];
      expected.value = expect_field[2][0];
      expected.reset = expect_field[3][0];
      expected.ctu   = beat_ctu[expect_field[4]];
      expect_queue.push_back(expected);
    end
    slices_run++;
    $display("tb_gve_bin: %s: %0dx%0d %s slice, CTUs %0d to %0d, %0d beats, %0d bins", name, width,
             height, frame_type == FRAME_P ? "P" : "I", first, first + count - 1, beats, total);
  endtask

  task automatic drain();
    wait (source_queue.size() == 0 && expect_queue.size() == 0);
    repeat (4) @(posedge clk);
  endtask

  task automatic run_slice(input string name, input int width, input int height, input int first,
                           input int count, input int frame_type, input int density,
                           input logic large_cus = 1'b0);
    load_slice(name, width, height, first, count, frame_type, density, large_cus);
    drain();
  endtask

  // Random picture and slice of up to eight CTUs
  task automatic run_random_slice(input int index);
    int width;
    int height;
    int ctus;
    int first;
    int count;
    width  = 8 * $urandom_range(1, 24);
    height = 8 * $urandom_range(1, 16);
    ctus   = ((width + 31) / 32) * ((height + 31) / 32);
    first  = $urandom_range(0, ctus - 1);
    count  = $urandom_range(1, (ctus - first < 8) ? ctus - first : 8);
    run_slice($sformatf("random %0d", index), width, height, first, count, $urandom_range(0, 1),
              $urandom_range(0, 3));
  endtask

  // Cut a slice short with a flush or a reset once part of its bins are out
  task automatic interrupt_slice(input string name, input logic use_reset);
    int total;
    load_slice(name, 64, 64, 0, 4, FRAME_P, DENSITY_MIXED);
    total = expect_queue.size();
    wait (expect_queue.size() < total * 6 / 10);
    @(posedge clk);
    #1;
    source_hold = 1'b1;
    sink_hold   = 1'b1;
    @(negedge clk);
    if (use_reset) begin
      rst_n = 1'b0;
      source_junk = 1'b1;
    end else begin
      flush = 1'b1;
    end
    @(negedge clk);
    flush = 1'b0;
    source_queue.delete();
    $display("tb_gve_bin: %s: %0d of %0d bins out when the %s arrived", name,
             total - expect_queue.size(), total, use_reset ? "reset" : "flush");
    expect_queue.delete();
    if (use_reset) begin
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      source_junk = 1'b0;
    end else begin
      #1;
      if (bin_valid) fail("o_bin_valid high after the flush");
      repeat (3) begin
        @(negedge clk);
        #1;
        if (bin_valid) fail("o_bin_valid high after the flush");
      end
    end
    source_hold = 1'b0;
    sink_hold   = 1'b0;
    progress();

    // The next slice starts in the first cycle after the reset or flush
    run_slice({name, ", next slice"}, 96, 64, 1, 5, FRAME_P, DENSITY_MIXED);
  endtask

  initial begin : script
    int  seed;
    int  missing;
    real cycles;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    run_seed = seed;
    $display("tb_gve_bin: seed %0d", seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    progress();

    // Directed slices under random stalls on both sides
    source_stall = 30;
    sink_stall   = 40;
    $display("tb_gve_bin: stalls of %0d%% at the syntax source and %0d%% at the bin sink",
             source_stall, sink_stall);
    run_slice("intra 64x64", 64, 64, 0, 4, FRAME_I, DENSITY_MIXED);
    run_slice("partial CTUs", 72, 40, 0, 6, FRAME_P, DENSITY_MIXED);
    run_slice("mid-row start", 200, 120, 9, 10, FRAME_P, DENSITY_SPARSE);
    run_slice("one 8x8 CU", 8, 8, 0, 1, FRAME_I, DENSITY_DENSE);
    run_slice("large levels", 40, 24, 0, 2, FRAME_P, DENSITY_LARGE);
    run_slice("dense inter", 96, 64, 2, 4, FRAME_P, DENSITY_DENSE);
    run_slice("narrow picture", 32, 96, 1, 2, FRAME_P, DENSITY_MIXED);
    run_slice("sparse inter", 128, 64, 0, 8, FRAME_P, DENSITY_SPARSE);
    run_slice("dense intra", 64, 32, 0, 2, FRAME_I, DENSITY_DENSE);
    run_slice("large intra CUs", 128, 96, 0, 12, FRAME_I, DENSITY_MIXED, 1'b1);
    run_slice("large inter CUs", 128, 64, 0, 8, FRAME_P, DENSITY_MIXED, 1'b1);

    // Back-to-back slices, loaded together so that slice edges meet in flight
    load_slice("back-to-back 1", 64, 64, 2, 2, FRAME_I, DENSITY_SPARSE);
    load_slice("back-to-back 2", 64, 64, 0, 1, FRAME_P, DENSITY_MIXED);
    load_slice("back-to-back 3", 16, 16, 0, 1, FRAME_P, DENSITY_DENSE);
    drain();

    for (int i = 0; i < 16; i++) run_random_slice(i);

    // Rate with no backpressure on either side
    source_stall = 0;
    sink_stall   = 0;
    load_slice("rate, dense", 96, 64, 0, 6, FRAME_P, DENSITY_DENSE);
    load_slice("rate, sparse", 128, 64, 0, 8, FRAME_I, DENSITY_SPARSE);
    load_slice("rate, large levels", 64, 32, 0, 2, FRAME_P, DENSITY_LARGE);
    load_slice("rate, mixed", 200, 120, 3, 8, FRAME_P, DENSITY_MIXED);
    measure = 1'b1;
    drain();
    measure = 1'b0;
    cycles  = real'(measure_last - measure_first + 1);
    $display("tb_gve_bin: no backpressure: %0d bins (%0d context) in %0d beats over %0d cycles",
             measure_bins, measure_context, measure_handshakes, measure_last - measure_first + 1);
    $display(
        "tb_gve_bin: no backpressure: %.3f bins, %.3f context bins and %.3f beats per cycle, %0d idle cycles",
        real'(measure_bins) / cycles, real'(measure_context) / cycles,
        real'(measure_handshakes) / cycles, measure_idle);
    if (measure_idle != 0) begin
      fail($sformatf(
           "%0d cycles without a bin while syntax was waiting and the sink was ready", measure_idle
           ));
    end

    // Flush and reset in the middle of a slice
    source_stall = 20;
    sink_stall   = 20;
    interrupt_slice("flush", 1'b0);
    interrupt_slice("reset", 1'b1);

    $display(
        "tb_gve_bin: %0d slices, %0d beats sent, %0d bins checked (%0d context, %0d bypass, %0d terminating)",
        slices_run, beats_sent, bins_checked, context_bins, bypass_bins, term_bins);
    $display("tb_gve_bin: bypass beats of 1, 2, 3 and 4 bins: %0d %0d %0d %0d", bypass_width[1],
             bypass_width[2], bypass_width[3], bypass_width[4]);
    $display("tb_gve_bin: o_syntax_ready high in %0d reset cycles", ready_in_reset);
    if (ready_in_reset != 0) fail("o_syntax_ready high in a reset cycle");
    missing = tb_bin_coverage();
    if (missing != 0) fail($sformatf("%0d coverage items never hit", missing));
    if (errors == 0) $display("PASS tb_gve_bin");
    else $display("FAIL tb_gve_bin: %0d errors", errors);
    $finish;
  end

endmodule
