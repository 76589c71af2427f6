// Inverse path unit testbench

module tb_gve_inv;
  import gve_pkg::*;
  import gve_dpi_pkg::*;

  parameter int SEED = 1;
  parameter int RANDOM_JOBS = 600;
  parameter int THROUGHPUT_BLOCKS = 48;
  parameter int WATCHDOG_CYCLES = 20000;
  parameter int TARGET_8X8_CYCLES = 16;
  parameter int TARGET_16X16_CYCLES = 64;
  parameter int TARGET_32X32_CYCLES = 192;
  parameter int LEVEL_STALL_PERCENT = 30;
  parameter int OUTPUT_STALL_PERCENT = 10;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic flush;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Design under test
  logic job_valid;
  logic job_ready;
  rdo_job_t job_data;
  logic level_valid;
  logic level_ready;
  level_group_t level_data;
  logic pred_valid;
  logic pred_ready;
  logic pred_intra;
  logic pred_intra_ready;
  logic pred_cand_ready;
  tag_t pred_tag;
  tag_t src_tag;
  pix_row_t pred_data;
  logic src_valid;
  logic src_ready;
  pix_row_t src_data;
  logic recon_valid;
  logic recon_ready;
  pix_row_t recon_data;
  tag_t recon_tag;
  logic recon_last;
  row_beat_t recon_beat;

  assign pred_ready = pred_intra ? pred_intra_ready : pred_cand_ready;
  assign recon_data = recon_beat.samples;
  assign recon_tag  = recon_beat.tag;
  assign recon_last = recon_beat.last;
  logic dist_valid;
  logic dist_ready;
  dist_result_t dist_data;

  gve_inv dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_flush           (flush),
      .i_job_push        (job_valid && job_ready),
      .o_job_ready       (job_ready),
      .i_job             (job_data),
      .i_store_valid     (store_valid),
      .i_store_empty     (store_empty),
      .i_store_tag       (store_tag),
      .i_store_comp      (store_comp),
      .o_store_column    (store_column),
      .o_store_pair      (store_pair),
      .o_store_final     (store_final),
      .o_store_release   (store_release),
      .i_store_levels    (store_levels),
      .i_pred_intra_valid(pred_valid && pred_intra),
      .o_pred_intra_ready(pred_intra_ready),
      .i_pred_intra      ('{tag: pred_tag, samples: pred_data, last: 1'b0}),
      .i_pred_cand_valid (pred_valid && !pred_intra),
      .o_pred_cand_ready (pred_cand_ready),
      .i_pred_cand       ('{tag: pred_tag, samples: pred_data, last: 1'b0}),
      .i_src_valid       (src_valid),
      .o_src_ready       (src_ready),
      .i_src             ('{tag: src_tag, samples: src_data, last: 1'b0}),
      .o_recon_valid     (recon_valid),
      .i_recon_ready     (recon_ready),
      .o_recon           (recon_beat),
      .o_dist_valid      (dist_valid),
      .i_dist_ready      (dist_ready),
      .o_dist            (dist_data)
  );

  // Random numbers from a fixed seed
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(next_random() % 32'(high - low + 1));
  endfunction

  // Stall percentages of each port
  int stall_job;
  int stall_level;
  int stall_pred;
  int stall_src;
  int stall_recon;
  int stall_dist;

  function automatic bit stall(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  // Blocks and jobs with their expected results
  class inv_block;
    int log2n;
    int coded_log2;
    comp_e comp;
    bit empty;
    int level[1024];
    int pred[1024];
    int src[1024];
    int rec[1024];
  endclass

  class inv_job;
    rdo_job_t desc;
    int blocks;
    inv_block block[2];
    longint ssd;
  endclass

  typedef struct {
    tag_t tag;
    pix_row_t row;
    logic last;
  } recon_beat_t;

  typedef struct {
    tag_t   tag;
    longint ssd;
  } dist_expect_t;

  inv_job job_queue[$];
  inv_job level_queue[$];
  inv_job pred_queue[$];
  inv_job src_queue[$];
  recon_beat_t recon_expect[$];
  dist_expect_t dist_expect[$];

  int scan_table[3][256];
  int errors;
  int checks;
  int blocks_made;
  int empty_made;
  int sizes_made[4];
  longint cycle;
  longint last_progress;
  longint block_end_cycle[$];
  int recon_seen;
  int dist_seen;
  int dist_wanted;
  bit abort;

  // Level block of the transform unit: up to four whole blocks, taken from the
  // level groups and read by the design one column at a time
  localparam int STORE_BLOCKS = 4;

  logic store_valid;
  logic store_empty;
  tag_t store_tag;
  comp_e store_comp;
  logic [3:0] store_column;
  logic store_pair;
  logic store_final;
  logic store_release;
  logic [15:0][LEVEL_W-1:0] store_levels;

  level_t store_level[STORE_BLOCKS][16][16];
  logic store_block_empty[STORE_BLOCKS];
  tag_t store_block_tag[STORE_BLOCKS];
  comp_e store_block_comp[STORE_BLOCKS];
  int store_head;
  int store_fill;
  int store_count;

  assign level_ready = store_count < STORE_BLOCKS;
  assign store_valid = store_count > 0;
  assign store_empty = store_block_empty[store_head];
  assign store_tag   = store_block_tag[store_head];
  assign store_comp  = store_block_comp[store_head];

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      int x;
      int y;
      x = int'(store_column);
      y = k;
      if (store_pair && k >= 8) begin
        x = x + 1;
        y = k - 8;
      end
      store_levels[k] = store_level[store_head][y][x];
    end
  end

  // Place each group in raster order and count the block once its last group is in
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      store_head  <= 0;
      store_fill  <= 0;
      store_count <= 0;
    end else begin
      if (level_valid && level_ready) begin
        int coded_log2;
        int n;
        coded_log2 = int'(level_data.coded_size) + 2;
        n = 1 << coded_log2;
        if (level_data.first) begin
          for (int y = 0; y < 16; y++) begin
            for (int x = 0; x < 16; x++) begin
              store_level[store_fill][y][x] <= '0;
            end
          end
          store_block_empty[store_fill] <= level_data.empty;
          store_block_tag[store_fill]   <= level_data.tag;
          store_block_comp[store_fill]  <= level_data.comp;
        end
        if (!level_data.empty) begin
          for (int p = 0; p < 16; p++) begin
            int index;
            index = scan_table[coded_log2-2][16*int'(level_data.group)+p];
            store_level[store_fill][index/n][index%n] <= level_data.levels[p];
          end
        end
      end
      store_fill <= (level_valid && level_ready && level_data.last) ? (store_fill + 1) % STORE_BLOCKS :
          store_fill;
      store_head <= store_release ? (store_head + 1) % STORE_BLOCKS : store_head;
      store_count <= store_count + int'(level_valid && level_ready && level_data.last)
          - int'(store_release);
    end
  end


  // Build one block: dense levels from the model's quantizer or sparse ones
  function automatic void build_block(inv_block b, int log2n, comp_e comp, int qp, int intra,
                                      int dense);
    int n;
    int coded_n;
    int amplitude;
    int residual[1024];
    int coef[1024];
    int dcoef[1024];
    int inverse[1024];
    int nonzero;
    n = 1 << log2n;
    b.log2n = log2n;
    b.coded_log2 = (log2n > 4) ? 4 : log2n;
    b.comp = comp;
    coded_n = 1 << b.coded_log2;
    case (rand_range(
        0, 3
    ))
      0: amplitude = 2;
      1: amplitude = 12;
      2: amplitude = 60;
      default: amplitude = 255;
    endcase
    for (int i = 0; i < 1024; i++) begin
      b.level[i] = 0;
      b.pred[i] = 0;
      b.src[i] = 0;
      residual[i] = 0;
    end
    for (int i = 0; i < n * n; i++) begin
      int value;
      b.pred[i] = rand_range(0, 255);
      value = b.pred[i] + rand_range(-amplitude, amplitude);
      b.src[i] = (value < 0) ? 0 : (value > 255) ? 255 : value;
      residual[i] = b.src[i] - b.pred[i];
    end

    if (dense == 2) begin
      for (int i = 0; i < coded_n * coded_n; i++) begin
        b.level[i] = rand_range(0, 3) == 0 ?
            rand_range(-2047, 2047) : (rand_range(0, 1) != 0 ? 2047 : -2047);
      end
    end else if (dense != 0) begin
      gve_dpi_fwd_transform(log2n, residual, coef);
      void'(gve_dpi_quant(log2n, qp, intra, coef, b.level));
    end else begin
      int count;
      int limit;
      count = rand_range(0, 6);
      case (rand_range(
          0, 3
      ))
        0: limit = 1;
        1: limit = 4;
        2: limit = 60;
        default: limit = 2047;
      endcase
      for (int i = 0; i < count; i++) begin
        int position;
        position = rand_range(0, coded_n * coded_n - 1);
        b.level[position] = rand_range(1, limit) * (rand_range(0, 1) != 0 ? 1 : -1);
      end
    end

    nonzero = 0;
    for (int i = 0; i < coded_n * coded_n; i++) begin
      if (b.level[i] != 0) nonzero++;
    end
    b.empty = (nonzero == 0);

    // Expected reconstruction from the model
    if (b.empty) begin
      for (int i = 0; i < n * n; i++) b.rec[i] = b.pred[i];
    end else begin
      gve_dpi_dequant(log2n, qp, b.level, dcoef);
      gve_dpi_inv_transform(log2n, dcoef, inverse);
      for (int i = 0; i < n * n; i++) begin
        int value;
        value = b.pred[i] + inverse[i];
        b.rec[i] = (value < 0) ? 0 : (value > 255) ? 255 : value;
      end
    end
    blocks_made++;
    if (b.empty) empty_made++;
    sizes_made[log2n-2]++;
  endfunction

  // Make one job and queue its expected beats and distortion
  function automatic inv_job make_job(tag_t tag, cu_size_e size, bit chroma, int qp, int intra,
                                      int dense);
    inv_job j;
    int log2n;
    j = new();
    j.desc = '0;
    j.desc.tag = tag;
    j.desc.size = size;
    j.desc.chroma = chroma;
    j.desc.intra = 1'(intra);
    j.desc.qp = qp_t'(qp);
    j.blocks = chroma ? 2 : 1;
    log2n = 3 + int'(size) - (chroma ? 1 : 0);
    j.ssd = 0;
    for (int bi = 0; bi < j.blocks; bi++) begin
      int n;
      j.block[bi] = new();
      build_block(j.block[bi], log2n, chroma ? ((bi == 0) ? COMP_CB : COMP_CR) : COMP_Y, qp, intra,
                  dense);
      n = 1 << log2n;
      for (int i = 0; i < n * n; i++) begin
        longint diff;
        diff = longint'(j.block[bi].src[i]) - longint'(j.block[bi].rec[i]);
        j.ssd += diff * diff;
      end
      for (int beat = 0; beat < (n * n) / 8; beat++) begin
        recon_beat_t e;
        e.tag  = tag;
        e.last = (beat == (n * n) / 8 - 1);
        e.row  = beat_of(j.block[bi].rec, n, beat);
        recon_expect.push_back(e);
      end
    end
    dist_expect.push_back('{tag: tag, ssd: j.ssd});
    job_queue.push_back(j);
    level_queue.push_back(j);
    pred_queue.push_back(j);
    src_queue.push_back(j);
    dist_wanted++;
    return j;
  endfunction

  // Eight samples of one beat: raster rows, 4x4 two rows per beat
  function automatic pix_row_t beat_of(int samples[1024], int n, int beat);
    pix_row_t row;
    for (int m = 0; m < 8; m++) begin
      int index;
      if (n == 4) index = (2 * beat + m / 4) * 4 + (m % 4);
      else index = beat * 8 + m;
      row[m] = pix_t'(samples[index]);
    end
    return row;
  endfunction

  // Drivers act just after a clock edge, so a second wait in the same time
  // step cannot see that edge again
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  typedef enum {
    PORT_JOB,
    PORT_LEVEL,
    PORT_PRED,
    PORT_SRC
  } port_e;

  function automatic logic port_ready(port_e port);
    case (port)
      PORT_JOB: return job_ready;
      PORT_LEVEL: return level_ready;
      PORT_PRED: return pred_ready;
      default: return src_ready;
    endcase
  endfunction

  task automatic wait_ready(port_e port);
    bit taken;
    taken = 1'b0;
    while (!taken && !abort) begin
      @(posedge clk);
      taken = port_ready(port);
      #1;
    end
  endtask

  // Drivers
  task automatic drive_jobs();
    while (job_queue.size() > 0 && !abort) begin
      inv_job j;
      j = job_queue.pop_front();
      while (stall(stall_job) && !abort) next_cycle();
      job_valid = 1'b1;
      job_data  = j.desc;
      wait_ready(PORT_JOB);
      job_valid = 1'b0;
    end
  endtask

  task automatic drive_levels();
    while (level_queue.size() > 0 && !abort) begin
      inv_job j;
      j = level_queue.pop_front();
      for (int bi = 0; bi < j.blocks && !abort; bi++) begin
        inv_block b;
        int coded_n;
        int last_scan;
        int scan[256];
        b = j.block[bi];
        coded_n = 1 << b.coded_log2;
        scan = scan_table[b.coded_log2-2];
        last_scan = 0;
        for (int s = 0; s < coded_n * coded_n; s++) begin
          if (b.level[scan[s]] != 0) last_scan = s;
        end
        for (int g = b.empty ? 0 : last_scan / 16; g >= 0 && !abort; g--) begin
          level_group_t beat;
          beat = '0;
          beat.tag = j.desc.tag;
          beat.comp = b.comp;
          beat.coded_size = tb_size_e'(b.coded_log2 - 2);
          beat.empty = b.empty;
          beat.first = (g == last_scan / 16) || b.empty;
          beat.last = (g == 0);
          beat.group = 4'(g);
          beat.last_x = 4'(scan[last_scan] % coded_n);
          beat.last_y = 4'(scan[last_scan] / coded_n);
          if (b.empty) begin
            beat.last_x = '0;
            beat.last_y = '0;
          end
          for (int p = 0; p < 16; p++) begin
            beat.levels[p] = b.empty ? '0 : level_t'(b.level[scan[16*g+p]]);
          end
          while (stall(stall_level) && !abort) next_cycle();
          level_valid = 1'b1;
          level_data  = beat;
          wait_ready(PORT_LEVEL);
          level_valid = 1'b0;
        end
      end
    end
  endtask

  task automatic drive_rows(bit source);
    while ((source ? src_queue.size() : pred_queue.size()) > 0 && !abort) begin
      inv_job j;
      j = source ? src_queue.pop_front() : pred_queue.pop_front();
      for (int bi = 0; bi < j.blocks && !abort; bi++) begin
        int n;
        n = 1 << j.block[bi].log2n;
        for (int beat = 0; beat < (n * n) / 8 && !abort; beat++) begin
          if (source) begin
            while (stall(stall_src) && !abort) next_cycle();
            src_valid = 1'b1;
            src_data  = beat_of(j.block[bi].src, n, beat);
            src_tag   = j.desc.tag;
            wait_ready(PORT_SRC);
            src_valid = 1'b0;
          end else begin
            while (stall(stall_pred) && !abort) next_cycle();
            pred_valid = 1'b1;
            pred_data  = beat_of(j.block[bi].pred, n, beat);
            pred_intra = j.desc.intra;
            pred_tag   = j.desc.tag;
            wait_ready(PORT_PRED);
            pred_valid = 1'b0;
          end
        end
      end
    end
  endtask

  // Output readiness
  always @(posedge clk) begin
    recon_ready <= !stall(stall_recon);
    dist_ready  <= !stall(stall_dist);
  end

  // Monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !flush && recon_valid && recon_ready) begin
      recon_beat_t e;
      last_progress <= cycle;
      recon_seen++;
      if (recon_expect.size() == 0) begin
        $display("ERROR unexpected recon beat with tag %0d", recon_tag);
        errors++;
      end else begin
        e = recon_expect.pop_front();
        checks++;
        if (recon_data !== e.row || recon_tag !== e.tag || recon_last !== e.last) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR recon beat %0d tag %0d: got %h last %0d tag %0d, expected %h last %0d",
                     recon_seen, e.tag, recon_data, recon_last, recon_tag, e.row, e.last);
          end
        end
      end
      if (recon_last) block_end_cycle.push_back(cycle);
    end
    if (rst_n && !flush && dist_valid && dist_ready) begin
      dist_expect_t e;
      last_progress <= cycle;
      dist_seen++;
      if (dist_expect.size() == 0) begin
        $display("ERROR unexpected distortion result with tag %0d", dist_data.tag);
        errors++;
      end else begin
        e = dist_expect.pop_front();
        checks++;
        if (dist_data.tag !== e.tag || longint'(dist_data.distortion) != e.ssd) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR distortion of tag %0d: got %0d tag %0d, expected %0d", e.tag,
                     dist_data.distortion, dist_data.tag, e.ssd);
          end
        end
      end
    end
  end

  // Handshake trace
  always @(posedge clk) begin
    if ($test$plusargs("trace") && rst_n && cycle < 400) begin
      $display(
          "%0d job %b%b level %b%b g%0d f%b l%b e%b pred %b%b src %b%b recon %b%b dist %b%b op %b p%0d v%0d ph%0d",
          cycle, job_valid, job_ready, level_valid, level_ready, level_data.group,
          level_data.first, level_data.last, level_data.empty, pred_valid, pred_ready, src_valid,
          src_ready, recon_valid, recon_ready, dist_valid, dist_ready, dut.issue_op.valid,
          dut.issue_op.pass, dut.issue_op.vec, dut.issue_op.phase);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && dist_seen < dist_wanted && cycle - last_progress > longint'(WATCHDOG_CYCLES)) begin
      $display(
          "FAIL tb_gve_inv: watchdog at cycle %0d, no output for %0d cycles (%0d of %0d results)",
          cycle, WATCHDOG_CYCLES, dist_seen, dist_wanted);
      $finish;
    end
  end

  task automatic run_jobs();
    fork
      drive_jobs();
      drive_levels();
      drive_rows(1'b0);
      drive_rows(1'b1);
    join
    while (dist_seen < dist_wanted) next_cycle();
    repeat (20) next_cycle();
  endtask

  // Stop the traffic after a random time with a reset or a flush, then drop
  // every expectation
  task automatic run_interrupted(bit use_reset);
    fork
      begin
        fork
          drive_jobs();
          drive_levels();
          drive_rows(1'b0);
          drive_rows(1'b1);
        join
      end
      begin
        int wait_cycles;
        wait_cycles = rand_range(20, 600);
        for (int c = 0; c < wait_cycles && dist_seen < dist_wanted; c++) next_cycle();
        abort = 1'b1;
        if (use_reset) rst_n = 1'b0;
        else flush = 1'b1;
        next_cycle();
        flush = 1'b0;
        if (use_reset) next_cycle();
      end
    join
    job_valid   = 1'b0;
    level_valid = 1'b0;
    pred_valid  = 1'b0;
    src_valid   = 1'b0;
    job_queue.delete();
    level_queue.delete();
    pred_queue.delete();
    src_queue.delete();
    recon_expect.delete();
    dist_expect.delete();
    dist_wanted = dist_seen;
    abort = 1'b0;
    rst_n = 1'b1;
  endtask

  function automatic void set_stalls(int job, int level, int pred, int src, int recon, int result);
    stall_job   = job;
    stall_level = level;
    stall_pred  = pred;
    stall_src   = src;
    stall_recon = recon;
    stall_dist  = result;
  endfunction

  // Steady-state cycles per block from block first on; the last block of a
  // run finishes early because nothing follows it
  function automatic real steady_cycles(int first);
    int count;
    count = block_end_cycle.size() - 1;
    if (count - first < 2) return 1.0e9;
    if ($test$plusargs("intervals")) begin
      for (int i = 1; i < count; i++) $write("%0d ", block_end_cycle[i] - block_end_cycle[i-1]);
      $write("\n");
    end
    return real'(block_end_cycle[count-1] - block_end_cycle[first]) / real'(count - 1 - first);
  endfunction

  // Queue one luma job and draw it again until its block has levels
  function automatic void make_coded_job(cu_size_e size, int qp, int intra);
    inv_job j;
    int beats;
    beats = (8 << int'(size)) * (8 << int'(size)) / 8;
    j = make_job(take_tag(), size, 1'b0, qp, intra, 1);
    while (j.block[0].empty) begin
      void'(job_queue.pop_back());
      void'(level_queue.pop_back());
      void'(pred_queue.pop_back());
      void'(src_queue.pop_back());
      void'(dist_expect.pop_back());
      for (int beat = 0; beat < beats; beat++) void'(recon_expect.pop_back());
      dist_wanted--;
      j = make_job(j.desc.tag, size, 1'b0, qp, intra, 1);
    end
  endfunction

  // Run back-to-back blocks of one size at the given stall rates and check
  // the steady-state cycles per block against a nonzero target
  task automatic measure_large(string name, cu_size_e size, int level_percent, int output_percent,
                               int target);
    real cycles;
    set_stalls(0, level_percent, 0, 0, output_percent, output_percent);
    block_end_cycle.delete();
    for (int i = 0; i < THROUGHPUT_BLOCKS / 2; i++) begin
      make_coded_job(size, rand_range(0, 30), rand_range(0, 1));
    end
    run_jobs();
    cycles = steady_cycles(THROUGHPUT_BLOCKS / 4);
    if (target > 0) begin
      $display(
          "tb_gve_inv: back-to-back %s, %0d%% level and %0d%% output stalls, %0.2f cycles per block (target %0d)",
          name, level_percent, output_percent, cycles, target);
    end else begin
      $display(
          "tb_gve_inv: back-to-back %s, %0d%% level and %0d%% output stalls, %0.2f cycles per block",
          name, level_percent, output_percent, cycles);
    end
    if (target > 0 && cycles > real'(target)) begin
      $display("ERROR %s throughput %0.2f cycles per block is above %0d", name, cycles, target);
      errors++;
    end
    checks++;
  endtask

  tag_t next_tag;

  function automatic tag_t take_tag();
    take_tag = next_tag;
    next_tag = next_tag + 1'b1;
  endfunction

  initial begin
    real cycles_8x8;
    real cycles_other;
    int  seed;

    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h9E37_79B9 ^ 32'(seed);
    errors = 0;
    checks = 0;
    cycle = 0;
    last_progress = 0;
    recon_seen = 0;
    dist_seen = 0;
    dist_wanted = 0;
    next_tag = '0;
    blocks_made = 0;
    empty_made = 0;
    sizes_made = '{default: 0};
    job_valid = 1'b0;
    level_valid = 1'b0;
    pred_valid = 1'b0;
    src_valid = 1'b0;
    job_data = '0;
    level_data = '0;
    pred_data = '0;
    src_data = '0;
    pred_intra = 1'b0;
    pred_tag = '0;
    src_tag = '0;
    flush = 1'b0;
    abort = 1'b0;
    set_stalls(0, 0, 0, 0, 0, 0);
    for (int c = 2; c <= 4; c++) gve_dpi_scan(c, scan_table[c-2]);

    rst_n = 1'b0;
    repeat (5) next_cycle();
    rst_n = 1'b1;
    repeat (2) next_cycle();

    // Random jobs in segments of different stall rates
    $display("tb_gve_inv: %0d random jobs, seed %0d", RANDOM_JOBS, seed);
    for (int segment = 0; segment < 6; segment++) begin
      case (segment)
        0: set_stalls(0, 0, 0, 0, 0, 0);
        1: set_stalls(30, 30, 30, 30, 30, 30);
        2: set_stalls(10, 60, 10, 10, 10, 10);
        3: set_stalls(10, 10, 60, 10, 70, 10);
        4: set_stalls(10, 10, 10, 60, 10, 80);
        default: set_stalls(50, 50, 50, 50, 50, 50);
      endcase
      for (int i = 0; i < RANDOM_JOBS / 6; i++) begin
        cu_size_e size;
        size = cu_size_e'(rand_range(0, 2));
        void'(make_job(
            take_tag(),
            size,
            rand_range(
                0, 2
            ) == 0,
            rand_range(
                0, 51
            ),
            rand_range(
                0, 1
            ),
            rand_range(
                0, 2) != 0 ? 1 : 0
        ));
      end
      run_jobs();
      $display("tb_gve_inv: segment %0d done, %0d results, %0d checks, %0d errors", segment,
               dist_seen, checks, errors);
    end
    // Resets and flushes in mid-traffic, each followed by a checked run that
    // starts in the first cycle after the reset
    for (int round = 0; round < 8; round++) begin
      set_stalls(20, 20, 20, 20, 20, 20);
      for (int i = 0; i < 20; i++) begin
        void'(make_job(take_tag(), cu_size_e'(rand_range(0, 2)), rand_range(0, 2) == 0,
                       rand_range(0, 51), 1, 1));
      end
      run_interrupted(round % 2 == 0);
      for (int i = 0; i < 10; i++) begin
        void'(make_job(take_tag(), cu_size_e'(rand_range(0, 2)), rand_range(0, 2) == 0,
                       rand_range(0, 51), 0, 1));
      end
      run_jobs();
      $display("tb_gve_inv: %s round %0d done, %0d results, %0d checks, %0d errors",
               (round % 2 == 0) ? "reset" : "flush", round, dist_seen, checks, errors);
    end
    $display("tb_gve_inv: blocks 4x4 %0d, 8x8 %0d, 16x16 %0d, 32x32 %0d, empty %0d", sizes_made[0],
             sizes_made[1], sizes_made[2], sizes_made[3], empty_made);

    // Full-scale levels that drive every clip
    set_stalls(10, 10, 10, 10, 10, 10);
    for (int i = 0; i < 60; i++) begin
      void'(make_job(take_tag(), cu_size_e'(rand_range(0, 2)), rand_range(0, 1) == 0,
                     rand_range(0, 51), 1, 2));
    end
    run_jobs();
    $display("tb_gve_inv: full-scale levels done, %0d results, %0d checks, %0d errors", dist_seen,
             checks, errors);

    // Back-to-back 8x8 blocks with no stalls
    set_stalls(0, 0, 0, 0, 0, 0);
    block_end_cycle.delete();
    for (int i = 0; i < THROUGHPUT_BLOCKS; i++) begin
      make_coded_job(CU_8, 4, 1);
    end
    run_jobs();
    cycles_8x8 = steady_cycles(THROUGHPUT_BLOCKS / 2);
    $display(
        "tb_gve_inv: back-to-back 8x8 luma, %0.2f cycles per block in steady state (target %0d)",
        cycles_8x8, TARGET_8X8_CYCLES);
    if (cycles_8x8 > real'(TARGET_8X8_CYCLES)) begin
      $display("ERROR 8x8 throughput %0.2f cycles per block is above %0d", cycles_8x8,
               TARGET_8X8_CYCLES);
      errors++;
    end
    checks++;

    // Chroma sizes, reported only
    for (int kind = 0; kind < 2; kind++) begin
      block_end_cycle.delete();
      for (int i = 0; i < THROUGHPUT_BLOCKS / 2; i++) begin
        void'(make_job(take_tag(), (kind == 0) ? CU_8 : CU_16, 1'b1, 0, 1, 1));
      end
      run_jobs();
      cycles_other = steady_cycles(THROUGHPUT_BLOCKS / 4);
      $display("tb_gve_inv: back-to-back %s, %0.2f cycles per block in steady state",
               kind == 0 ? "4x4 chroma" : "8x8 chroma", cycles_other);
    end

    // Back-to-back 16x16 and 32x32 luma on random levels: without stalls and
    // with gaps in the level stream, both held to the target. The second pass
    // sends one recon row per cycle, so stalls on the outputs stretch every
    // block; that run is checked for data and only reported.
    measure_large("16x16 luma", CU_16, 0, 0, TARGET_16X16_CYCLES);
    measure_large("32x32 luma", CU_32, 0, 0, TARGET_32X32_CYCLES);
    measure_large("16x16 luma", CU_16, LEVEL_STALL_PERCENT, 0, TARGET_16X16_CYCLES);
    measure_large("32x32 luma", CU_32, LEVEL_STALL_PERCENT, 0, TARGET_32X32_CYCLES);
    measure_large("16x16 luma", CU_16, 0, OUTPUT_STALL_PERCENT, 0);
    measure_large("32x32 luma", CU_32, 0, OUTPUT_STALL_PERCENT, 0);

    if (recon_expect.size() != 0 || dist_expect.size() != 0) begin
      $display("ERROR %0d recon beats and %0d results still expected", recon_expect.size(),
               dist_expect.size());
      errors++;
    end

    if (errors == 0) begin
      $display("PASS tb_gve_inv: %0d checks, %0d jobs", checks, dist_wanted);
    end else begin
      $display("FAIL tb_gve_inv: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
