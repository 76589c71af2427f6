// Transform unit testbench

module tb_gve_xfm;

  import gve_pkg::*;
  import gve_dpi_pkg::*;
  import gve_xfm_pkg::STORE_COLUMN_W;
  import gve_xfm_pkg::level_column_t;

  parameter int SEED = 1;
  parameter int RANDOM_JOBS = 600;
  parameter int THROUGHPUT_JOBS = 96;

  localparam int MAX_SAMPLES = 1024;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam longint STALL_LIMIT = 20_000;
  localparam int TARGET_8X8_CYCLES = 16;
  localparam int TARGET_16X16_CYCLES = 64;
  localparam int TARGET_32X32_CYCLES = 192;
  localparam int LEVEL_STALL_PERCENT = 10;

  typedef enum int {
    PATTERN_RANDOM,
    PATTERN_SMALL,
    PATTERN_EXTREME,
    PATTERN_SIGNED_EXTREME,
    PATTERN_FLAT,
    PATTERN_ZERO,
    PATTERN_GRADIENT,
    PATTERN_SPARSE,
    PATTERN_COUNT
  } pattern_e;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  logic   flush;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Device under test
  logic job_valid;
  logic job_ready;
  rdo_job_t job;
  logic src_valid;
  logic src_ready;
  pix_row_t src;
  logic pred_valid;
  logic pred_ready;
  logic pred_intra;
  tag_t src_tag;
  tag_t pred_tag;
  logic pred_intra_ready;
  logic pred_cand_ready;
  pix_row_t pred;
  logic level_push;
  logic level_ready;
  level_group_t level;

  // Level block port of the inverse path
  logic store_valid;
  logic store_empty;
  tag_t store_tag;
  comp_e store_comp;
  logic [STORE_COLUMN_W-1:0] store_column;
  logic store_pair;
  logic store_final;
  logic store_release;
  level_column_t store_levels;

  assign pred_ready = pred_intra ? pred_intra_ready : pred_cand_ready;

  gve_xfm u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_flush           (flush),
      .i_job_push        (job_valid && job_ready),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .i_src_valid       (src_valid),
      .o_src_ready       (src_ready),
      .i_src             ('{tag: src_tag, samples: src, last: 1'b0}),
      .i_pred_intra_valid(pred_valid && pred_intra),
      .o_pred_intra_ready(pred_intra_ready),
      .i_pred_intra      ('{tag: pred_tag, samples: pred, last: 1'b0}),
      .i_pred_cand_valid (pred_valid && !pred_intra),
      .o_pred_cand_ready (pred_cand_ready),
      .i_pred_cand       ('{tag: pred_tag, samples: pred, last: 1'b0}),
      .o_level_push      (level_push),
      .o_level           (level),
      .i_level_ready_rate(level_ready),
      .i_level_ready_dec (level_ready),
      .o_store_valid     (store_valid),
      .o_store_empty     (store_empty),
      .o_store_tag       (store_tag),
      .o_store_comp      (store_comp),
      .i_store_column    (store_column),
      .i_store_pair      (store_pair),
      .i_store_final     (store_final),
      .i_store_release   (store_release),
      .o_store_levels    (store_levels)
  );

  // Stimulus and expected beats
  rdo_job_t job_queue[$];
  pix_row_t src_queue[$];
  pix_row_t pred_queue[$];
  bit pred_intra_queue[$];
  tag_t src_tag_queue[$];
  tag_t pred_tag_queue[$];
  level_group_t expect_queue[$];

  // Trimmed levels of each block in raster order, as the inverse path reads them
  typedef struct {
    tag_t  tag;
    comp_e comp;
    int    log2n;
    bit    empty;
    int    levels[256];
  } store_block_t;

  store_block_t store_queue[$];
  int store_blocks_read;

  int input_stall;
  int output_stall;
  int errors;
  int beats_checked;
  int blocks_checked;
  int jobs_queued;
  longint last_progress;
  longint block_end_cycle[$];

  // Stall draws from per-port xorshift generators, so the seed alone fixes them
  int unsigned stall_state[4];

  function automatic bit stall_draw(logic [1:0] port, int percent);
    int unsigned value;
    value = stall_state[port];
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    stall_state[port] = value;
    return (value % 100) < percent;
  endfunction

  // Drive descriptors, source and prediction with random gaps
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      job_valid  <= 1'b0;
      src_valid  <= 1'b0;
      pred_valid <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        job_valid <= 1'b0;
      end
      if ((!job_valid || job_ready) && job_queue.size() > 0 && !stall_draw(0, input_stall)) begin
        job       <= job_queue.pop_front();
        job_valid <= 1'b1;
      end

      if (src_valid && src_ready) begin
        src_valid <= 1'b0;
      end
      if ((!src_valid || src_ready) && src_queue.size() > 0 && !stall_draw(1, input_stall)) begin
        src       <= src_queue.pop_front();
        src_tag   <= src_tag_queue.pop_front();
        src_valid <= 1'b1;
      end

      if (pred_valid && pred_ready) begin
        pred_valid <= 1'b0;
      end
      if ((!pred_valid || pred_ready) && pred_queue.size() > 0 && !stall_draw(2, input_stall)) begin
        pred       <= pred_queue.pop_front();
        pred_intra <= pred_intra_queue.pop_front();
        pred_tag   <= pred_tag_queue.pop_front();
        pred_valid <= 1'b1;
      end
    end
  end

  // Check every level group against the model
  always @(posedge clk) begin
    if (!rst_n) begin
      level_ready <= 1'b0;
    end else begin
      level_ready <= !stall_draw(3, output_stall);
      if (level_push && !flush) begin
        check_beat(level);
        last_progress <= cycle;
      end
    end
  end

  // Read each block as the inverse path does: every column once per phase,
  // phase by phase, with the release on the last read. Each read is checked
  // against the model's levels.
  typedef enum int {
    STORE_IDLE,
    STORE_READ,
    STORE_AFTER
  } store_state_e;

  store_state_e store_state;
  store_block_t store_block;
  int store_step;
  int store_steps;
  int store_wait;
  logic store_checking;

  function automatic int store_phases(int log2n);
    return (log2n == 5) ? 4 : (log2n == 4) ? 2 : 1;
  endfunction

  function automatic int store_columns(int log2n);
    return (log2n >= 4) ? 16 : (log2n == 3) ? 8 : 2;
  endfunction

  task automatic check_store_column(store_block_t block, logic [STORE_COLUMN_W-1:0] column,
                                    logic pair, level_column_t actual);
    int coded;
    coded = 1 << ((block.log2n > 4) ? 4 : block.log2n);
    for (int k = 0; k < 2 * LANES; k++) begin
      int x;
      int y;
      level_t expected;
      x = int'(column);
      y = k;
      if (pair && k >= LANES) begin
        x = x + 1;
        y = k - LANES;
      end
      expected = (x < coded && y < coded) ? LEVEL_W'(block.levels[y*coded+x]) : '0;
      if (actual[k] != expected) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR xfm: cycle %0d tag %0d column read (%0d,%0d) expected %0d actual %0d",
                   cycle, block.tag, x, y, $signed(expected), $signed(actual[k]));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      store_state    <= STORE_IDLE;
      store_release  <= 1'b0;
      store_final    <= 1'b0;
      store_checking <= 1'b0;
      store_column   <= '0;
      store_pair     <= 1'b0;
      store_wait     <= 0;
    end else begin
      if (store_checking) begin
        check_store_column(store_block, store_column, store_pair, store_levels);
      end
      store_release  <= 1'b0;
      store_final    <= 1'b0;
      store_checking <= 1'b0;
      case (store_state)
        STORE_IDLE: begin
          if (store_valid && store_wait > 0) begin
            store_wait <= store_wait - 1;
          end else if (store_valid) begin
            if (store_queue.size() == 0) begin
              $display("ERROR xfm: level block offered to the inverse path, none expected");
              errors++;
            end else begin
              store_block = store_queue.pop_front();
              if (store_tag != store_block.tag || store_comp != store_block.comp
                  || store_empty != store_block.empty) begin
                $display(
                    "ERROR xfm: cycle %0d block tag %0d comp %0d empty %0d, expected %0d %0d %0d",
                    cycle, store_tag, store_comp, store_empty, store_block.tag, store_block.comp,
                    store_block.empty);
                errors++;
              end
              store_blocks_read++;
              if (store_empty) begin
                store_release <= 1'b1;
                store_state   <= STORE_AFTER;
              end else begin
                store_steps = store_phases(store_block.log2n) * store_columns(store_block.log2n);
                store_step  = 0;
                store_state <= STORE_READ;
              end
            end
          end
        end
        STORE_READ: begin
          int columns;
          columns = store_columns(store_block.log2n);
          store_pair <= (store_block.log2n == 2);
          store_column   <= (store_block.log2n == 2) ? STORE_COLUMN_W'(2 * (store_step % columns))
              : STORE_COLUMN_W'(store_step % columns);
          store_final <= (store_step >= store_steps - columns);
          store_checking <= 1'b1;
          if (store_step == store_steps - 1) begin
            store_release <= 1'b1;
            store_state   <= STORE_AFTER;
          end
          store_step = store_step + 1;
        end
        default: begin
          store_state <= STORE_IDLE;
          store_wait  <= stall_draw(3, output_stall) ? 2 : 0;
        end
      endcase
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL xfm: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (expect_queue.size() > 0 && cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL xfm: no level group for %0d cycles, %0d beats outstanding", STALL_LIMIT,
               expect_queue.size());
      $finish;
    end
  end

  task automatic check_beat(level_group_t actual);
    level_group_t expected;
    bit mismatch;

    if (expect_queue.size() == 0) begin
      $display("ERROR xfm: unexpected level group, tag %0d", actual.tag);
      errors++;
      return;
    end

    expected = expect_queue.pop_front();
    mismatch = (actual.tag != expected.tag) || (actual.comp != expected.comp)
        || (actual.coded_size != expected.coded_size) || (actual.empty != expected.empty)
        || (actual.first != expected.first) || (actual.last != expected.last)
        || (actual.group != expected.group) || (actual.levels != expected.levels);
    if (expected.first) begin
      mismatch = mismatch || (actual.last_x != expected.last_x)
          || (actual.last_y != expected.last_y);
    end

    if (mismatch) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR xfm: cycle %0d tag %0d comp %0d group %0d", cycle, expected.tag,
                 expected.comp, expected.group);
        $display("  expected empty %0d first %0d last %0d group %0d last (%0d,%0d) size %0d",
                 expected.empty, expected.first, expected.last, expected.group, expected.last_x,
                 expected.last_y, expected.coded_size);
        $display("  actual   empty %0d first %0d last %0d group %0d last (%0d,%0d) size %0d",
                 actual.empty, actual.first, actual.last, actual.group, actual.last_x,
                 actual.last_y, actual.coded_size);
        for (int position = 0; position < GROUP_SIZE; position++) begin
          if (actual.levels[position] != expected.levels[position]) begin
            $display("  position %0d expected %0d actual %0d", position,
                     $signed(expected.levels[position]), $signed(actual.levels[position]));
          end
        end
      end
    end

    beats_checked++;
    if (expected.last) begin
      blocks_checked++;
      block_end_cycle.push_back(cycle);
    end
  endtask

  // Residual sample of a pattern
  function automatic int residual_sample(pattern_e pattern, int x, int y, int n, int base,
                                         int slope_x, int slope_y);
    int value;
    case (pattern)
      PATTERN_RANDOM: value = $urandom_range(510) - 255;
      PATTERN_SMALL: value = $urandom_range(16) - 8;
      PATTERN_EXTREME: value = base;
      PATTERN_SIGNED_EXTREME: value = ($urandom_range(1) == 1) ? 255 : -255;
      PATTERN_FLAT: value = base;
      PATTERN_ZERO: value = 0;
      PATTERN_GRADIENT: value = base + (slope_x * x + slope_y * y) / n;
      default: value = ($urandom_range(15) == 0) ? $urandom_range(60) - 30 : 0;
    endcase
    if (value > 255) value = 255;
    if (value < -255) value = -255;
    return value;
  endfunction

  // Queue one block: its rows and the level groups the model expects
  task automatic add_block(int log2n, comp_e comp, tag_t tag, int qp, bit intra, pattern_e pattern);
    int n;
    int coded_log2;
    int coded;
    int residual[MAX_SAMPLES];
    int coef[MAX_SAMPLES];
    int levels[MAX_SAMPLES];
    int scan[256];
    int src_sample[MAX_SAMPLES];
    int pred_sample[MAX_SAMPLES];
    int base;
    int slope_x;
    int slope_y;
    int last;
    int cbf;

    n = 1 << log2n;
    coded_log2 = (log2n > 4) ? 4 : log2n;
    coded = 1 << coded_log2;
    base = $urandom_range(510) - 255;
    if (pattern == PATTERN_EXTREME) base = ($urandom_range(1) == 1) ? 255 : -255;
    slope_x = $urandom_range(400) - 200;
    slope_y = $urandom_range(400) - 200;

    for (int index = 0; index < MAX_SAMPLES; index++) begin
      residual[index] = 0;
    end

    // Split each residual into a source and a prediction sample
    for (int y = 0; y < n; y++) begin
      for (int x = 0; x < n; x++) begin
        int value;
        value = residual_sample(pattern, x, y, n, base, slope_x, slope_y);
        residual[y*n+x] = value;
        if (value >= 0) begin
          src_sample[y*n+x] = value + $urandom_range(255 - value);
        end else begin
          src_sample[y*n+x] = $urandom_range(255 + value);
        end
        pred_sample[y*n+x] = src_sample[y*n+x] - value;
      end
    end

    // Pack eight samples a beat in raster order
    for (int beat = 0; beat < n * n / LANES; beat++) begin
      pix_row_t src_row;
      pix_row_t pred_row;
      for (int lane = 0; lane < LANES; lane++) begin
        src_row[lane]  = PIX_W'(src_sample[beat*LANES+lane]);
        pred_row[lane] = PIX_W'(pred_sample[beat*LANES+lane]);
      end
      src_queue.push_back(src_row);
      pred_queue.push_back(pred_row);
      pred_intra_queue.push_back(intra);
      src_tag_queue.push_back(tag);
      pred_tag_queue.push_back(tag);
    end

    // Expected levels from the reference model
    gve_dpi_fwd_transform(log2n, residual, coef);
    cbf = gve_dpi_quant(log2n, qp, int'(intra), coef, levels);
    gve_dpi_scan(coded_log2, scan);

    last = -1;
    for (int s = 0; s < coded * coded; s++) begin
      if (levels[scan[s]] != 0) last = s;
    end
    if ((last >= 0) != (cbf != 0)) begin
      $display("ERROR xfm: model coded flag %0d disagrees with its levels", cbf);
      errors++;
    end

    begin
      store_block_t block;
      block.tag   = tag;
      block.comp  = comp;
      block.log2n = log2n;
      block.empty = (last < 0);
      for (int index = 0; index < 256; index++) begin
        block.levels[index] = (index < coded * coded) ? levels[index] : 0;
      end
      store_queue.push_back(block);
    end

    if (last < 0) begin
      level_group_t beat;
      beat            = '0;
      beat.tag        = tag;
      beat.comp       = comp;
      beat.coded_size = tb_size_e'(coded_log2 - 2);
      beat.empty      = 1'b1;
      beat.first      = 1'b1;
      beat.last       = 1'b1;
      expect_queue.push_back(beat);
    end else begin
      for (int group = last / 16; group >= 0; group--) begin
        level_group_t beat;
        beat            = '0;
        beat.tag        = tag;
        beat.comp       = comp;
        beat.coded_size = tb_size_e'(coded_log2 - 2);
        beat.first      = (group == last / 16);
        beat.last       = (group == 0);
        beat.group      = GROUP_IDX_W'(group);
        beat.last_x     = 4'(scan[last] % coded);
        beat.last_y     = 4'(scan[last] / coded);
        for (int position = 0; position < GROUP_SIZE; position++) begin
          beat.levels[position] = LEVEL_W'(levels[scan[16*group+position]]);
        end
        expect_queue.push_back(beat);
      end
    end
  endtask

  // Queue one job with its one or two blocks
  task automatic add_job(cu_size_e size, bit chroma, int qp, bit intra, pattern_e pattern);
    rdo_job_t descriptor;
    int log2n;

    descriptor        = rdo_job_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    descriptor.tag    = tag_t'(jobs_queued);
    descriptor.size   = size;
    descriptor.chroma = chroma;
    descriptor.qp     = qp_t'(qp);
    descriptor.intra  = intra;
    jobs_queued++;

    log2n = 3 + int'(size) - int'(chroma);
    if (chroma) begin
      add_block(log2n, COMP_CB, descriptor.tag, qp, intra, pattern);
      add_block(log2n, COMP_CR, descriptor.tag, qp, intra, pattern);
    end else begin
      add_block(log2n, COMP_Y, descriptor.tag, qp, intra, pattern);
    end
    job_queue.push_back(descriptor);
  endtask

  task automatic wait_drained(string name);
    while (job_queue.size() > 0 || src_queue.size() > 0 || pred_queue.size() > 0
           || expect_queue.size() > 0 || store_queue.size() > 0 || store_state != STORE_IDLE) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    $display("xfm: %s done at cycle %0d, %0d blocks and %0d beats checked, %0d errors", name,
             cycle, blocks_checked, beats_checked, errors);
  endtask

  // Steady-state cycles per block over the second half of a burst. The last
  // block finishes early because nothing follows it, so it is left out.
  function automatic real cycles_per_block(int first_block, int blocks);
    int start;
    int stop;
    start = first_block + blocks / 2;
    stop  = first_block + blocks - 2;
    return real'(block_end_cycle[stop] - block_end_cycle[start]) / real'(stop - start);
  endfunction

  task automatic measure(string name, cu_size_e size, bit chroma, int jobs, output real rate);
    int first_block;
    int blocks;

    first_block = blocks_checked;
    blocks = chroma ? 2 * jobs : jobs;
    for (int index = 0; index < jobs; index++) begin
      add_job(size, chroma, 22 + index % 16, 1'b1, PATTERN_RANDOM);
    end
    wait_drained(name);
    rate = cycles_per_block(first_block, blocks);
    $display("xfm: %s %0.2f cycles per block", name, rate);
  endtask

  // Compare a measured rate with its target
  task automatic check_rate(string name, real rate, int target);
    if (rate > real'(target)) begin
      $display("ERROR xfm: %s take %0.2f cycles per block, above %0d", name, rate, target);
      errors++;
    end
  endtask

  // Interrupt traffic with a reset or a flush, drop what was queued, then check new jobs
  task automatic disturb(string name, bit use_flush);
    int delay;

    for (int index = 0; index < 30; index++) begin
      add_job(cu_size_e'($urandom_range(2)), $urandom_range(1) == 1, $urandom_range(51),
              $urandom_range(1) == 1, pattern_e'($urandom_range(PATTERN_COUNT - 1)));
    end
    delay = 100 + $urandom_range(900);
    repeat (delay) @(posedge clk);
    $display("xfm: %s at cycle %0d with %0d beats outstanding", name, cycle, expect_queue.size());

    if (use_flush) begin
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
    end else begin
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
    end
    job_queue.delete();
    src_queue.delete();
    pred_queue.delete();
    pred_intra_queue.delete();
    src_tag_queue.delete();
    pred_tag_queue.delete();
    expect_queue.delete();
    store_queue.delete();
    last_progress = cycle;

    for (int index = 0; index < 40; index++) begin
      add_job(cu_size_e'($urandom_range(2)), $urandom_range(1) == 1, $urandom_range(51),
              $urandom_range(1) == 1, pattern_e'($urandom_range(PATTERN_COUNT - 1)));
    end
    wait_drained($sformatf("jobs after the %s", name));
  endtask

  initial begin
    real rate;
    int  seed;

    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int port = 0; port < 4; port++) begin
      stall_state[port] = 32'h9e37_79b9 * (seed + port + 1);
    end
    cycle = 0;
    last_progress = 0;
    errors = 0;
    store_blocks_read = 0;
    beats_checked = 0;
    blocks_checked = 0;
    jobs_queued = 0;
    input_stall = 0;
    output_stall = 0;

    // Reset
    flush = 1'b0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    $display("xfm: seed %0d, reset released", seed);

    // Directed extremes of every size and component
    input_stall  = 20;
    output_stall = 20;
    for (int size = 0; size < 3; size++) begin
      for (int chroma = 0; chroma < 2; chroma++) begin
        for (int pattern = 0; pattern < PATTERN_COUNT; pattern++) begin
          add_job(cu_size_e'(size), chroma[0], 0, 1'b1, pattern_e'(pattern));
          add_job(cu_size_e'(size), chroma[0], 51, 1'b0, pattern_e'(pattern));
          add_job(cu_size_e'(size), chroma[0], 4 + $urandom_range(40), pattern % 2 == 0,
                  pattern_e'(pattern));
        end
      end
    end
    wait_drained("directed");

    // Random jobs with stalls on both sides
    input_stall  = 30;
    output_stall = 40;
    for (int index = 0; index < RANDOM_JOBS; index++) begin
      add_job(cu_size_e'($urandom_range(2)), $urandom_range(1) == 1, $urandom_range(51),
              $urandom_range(1) == 1, pattern_e'($urandom_range(PATTERN_COUNT - 1)));
      if (index % 100 == 99) begin
        wait_drained($sformatf("random batch %0d", index / 100));
      end
    end
    wait_drained("random");

    // Reset and flush in mid-traffic
    for (int round = 0; round < 3; round++) begin
      disturb("reset", 1'b0);
      disturb("flush", 1'b1);
    end

    // Throughput without stalls
    input_stall  = 0;
    output_stall = 0;
    measure("back-to-back 8x8 luma", CU_8, 1'b0, THROUGHPUT_JOBS, rate);
    if (rate > real'(TARGET_8X8_CYCLES)) begin
      $display("ERROR xfm: 8x8 blocks take %0.2f cycles, above %0d", rate, TARGET_8X8_CYCLES);
      errors++;
    end
    measure("back-to-back 16x16 luma", CU_16, 1'b0, 32, rate);
    check_rate("16x16 blocks", rate, TARGET_16X16_CYCLES);
    measure("back-to-back 32x32 luma", CU_32, 1'b0, 24, rate);
    check_rate("32x32 blocks", rate, TARGET_32X32_CYCLES);
    measure("back-to-back 4x4 chroma pairs", CU_8, 1'b1, 64, rate);
    measure("back-to-back 8x8 chroma pairs", CU_16, 1'b1, 32, rate);
    measure("back-to-back 16x16 chroma pairs", CU_32, 1'b1, 16, rate);
    check_rate("16x16 chroma blocks", rate, TARGET_16X16_CYCLES);

    // Throughput with gaps in the level consumers, reported only. The datapath
    // has no spare cycle at 16x16 and 32x32, and a large block enters its second
    // pass only as fast as the scan sends the block before it, so the rate then
    // depends on the stall pattern.
    output_stall = LEVEL_STALL_PERCENT;
    measure("back-to-back 16x16 luma with level stalls", CU_16, 1'b0, 96, rate);
    measure("back-to-back 32x32 luma with level stalls", CU_32, 1'b0, 64, rate);

    if (errors == 0 && blocks_checked > 0) begin
      $display("PASS xfm: %0d blocks, %0d level groups, %0d blocks read by column, %0d cycles",
               blocks_checked, beats_checked, store_blocks_read, cycle);
    end else begin
      $display("FAIL xfm: %0d errors in %0d blocks", errors, blocks_checked);
    end
    $finish;
  end

endmodule
