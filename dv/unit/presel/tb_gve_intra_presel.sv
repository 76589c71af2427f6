// Pre-selection core testbench

module tb_gve_intra_presel;
  import gve_pkg::*;
  import gve_nbr_pkg::*;
  import gve_intra_pkg::*;
  import gve_fetch_pkg::*;

  import "DPI-C" function void tb_presel_picture(
    input int w,
    input int h,
    input int first_ctu
  );
  import "DPI-C" function void tb_presel_set(
    input int plane,
    input int x,
    input int y,
    input int value
  );
  import "DPI-C" function void tb_presel_predict(
    input  int x0,
    input  int y0,
    input  int n,
    input  int mode,
    input  int ctu_y,
    output int pred [1024]
  );
  import "DPI-C" function void tb_presel_line(
    input  int x0,
    input  int y0,
    input  int n,
    input  int ctu_y,
    output int line [129]
  );
  import "DPI-C" function int tb_presel_get(
    input int plane,
    input int x,
    input int y
  );
  import "DPI-C" function int tb_presel_worst(
    input int cx,
    input int cy,
    input int qp,
    input int seed,
    input int tries
  );
  import "DPI-C" function int tb_presel_satd8(input int diff[64]);
  import "DPI-C" function int tb_presel_lambda_s(input int qp);
  import "DPI-C" function void tb_presel_model(
    input  int cx,
    input  int cy,
    input  int qp,
    output int modes[63]
  );

  localparam int MAX_W = 128;
  localparam int MAX_H = 128;
  localparam int CU_TOTAL = 21;
  localparam int TIMEOUT = 200000;
  localparam int KEEP = 3;
  localparam int KEEP_LARGE = 2;

  // Worst case of 15 modes per 8x8 CU and 12 per larger CU, at 8 cycles per block
  localparam int BLOCKS_MAX = 16 * 15 + 5 * 12 * 4;
  localparam int BUDGET = 8 * BLOCKS_MAX;

  // Picture content
  localparam int CONTENT_NOISE = 0;
  localparam int CONTENT_GRADIENT = 1;
  localparam int CONTENT_CHECKER = 2;
  localparam int CONTENT_FLAT = 3;
  localparam int CONTENT_SOLID = 4;
  localparam int CONTENT_COUNT = 5;
  localparam int CONTENT_WORST = 5;
  localparam int WORST_SEEDS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Design under test
  gve_job_pkg::job_desc_t job_table[gve_job_pkg::QUEUE_DEPTH];
  logic ctu_valid;
  ctu_tag_t ctu;
  logic ctu_ready;
  logic ctu_done;
  logic src_req_valid;
  src_pre_req_t src_req;
  logic src_req_ready;
  logic src_valid;
  row_beat_t src;
  logic src_ready;
  logic ref_req_valid;
  ref_req_t ref_req;
  logic ref_req_ready;
  logic ref_valid;
  ref_beat_t ref_beat;
  logic ref_ready;
  logic presel_valid;
  presel_t presel;
  logic presel_ready;
  logic result_valid;
  presel_result_t result;

  gve_intra_presel dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .i_job_table    (job_table),
      .i_ctu_valid    (ctu_valid),
      .i_ctu          (ctu),
      .o_ctu_ready    (ctu_ready),
      .o_ctu_done     (ctu_done),
      .o_src_req_valid(src_req_valid),
      .o_src_req      (src_req),
      .i_src_req_ready(src_req_ready),
      .i_src_valid    (src_valid),
      .i_src          (src),
      .o_src_ready    (src_ready),
      .o_ref_req_valid(ref_req_valid),
      .o_ref_req      (ref_req),
      .i_ref_req_ready(ref_req_ready),
      .i_ref_valid    (ref_valid),
      .i_ref          (ref_beat),
      .o_ref_ready    (ref_ready),
      .o_presel_valid (presel_valid),
      .o_presel       (presel),
      .i_presel_ready (presel_ready),
      .o_result_valid (result_valid),
      .o_result       (result)
  );

  // Picture and test state
  int width;
  int height;
  int first_ctu;
  int qp;
  int width_ctus;
  int stall;
  bit expect_flat;
  int blocks;
  int source_plane[MAX_H][MAX_W];
  int recon_plane[MAX_H][MAX_W];
  int seed;
  int errors = 0;
  int checked_results = 0;
  int checked_ctus = 0;

  // The worst case reports its budget as a figure of its own instead of an error
  bit budget_figure = 1'b0;
  int budget_misses = 0;

  // Expected costs of every mode of every CU of the CTU under test
  longint expect_cost[CU_TOTAL][35];
  bit expect_eval[CU_TOTAL][35];
  bit present[CU_TOTAL];
  int seen[CU_TOTAL];
  int expect_count[CU_TOTAL];
  int keep_mode[CU_TOTAL][KEEP];
  int cur_x;
  int cur_y;

  // Sylvester Hadamard SATD written from the definition
  function automatic int satd8(input int diff[8][8]);
    int t[8][8];
    int sum;
    sum = 0;
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        t[i][j] = 0;
        for (int k = 0; k < 8; k++) begin
          t[i][j] += (($countones(i & k) % 2) != 0 ? -1 : 1) * diff[k][j];
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        int c;
        c = 0;
        for (int k = 0; k < 8; k++) begin
          c += t[i][k] * (($countones(k & j) % 2) != 0 ? -1 : 1);
        end
        sum += (c < 0) ? -c : c;
      end
    end
    return (sum + 2) >> 2;
  endfunction

  function automatic int lambda_formula(input int q);
    real scale;
    scale = 0.57 * $pow(2.0, real'(q - 12) / 3.0);
    return int'($floor(16.0 * $sqrt(scale) + 0.5));
  endfunction

  function automatic void cu_place(input int cu, output int x0, output int y0, output int n);
    if (cu < 16) begin
      x0 = ((cu & 1) | (((cu >> 2) & 1) << 1)) * 8;
      y0 = (((cu >> 1) & 1) | (((cu >> 3) & 1) << 1)) * 8;
      n  = 8;
    end else if (cu < 20) begin
      x0 = ((cu - 16) % 2) * 16;
      y0 = ((cu - 16) / 2) * 16;
      n  = 16;
    end else begin
      x0 = 0;
      y0 = 0;
      n  = 32;
    end
  endfunction

  // Cost of one mode from the model's prediction and the testbench SATD
  function automatic longint mode_cost(input int cu, input int mode);
    int x0;
    int y0;
    int n;
    int step;
    int pred[1024];
    int diff[8][8];
    int flat[64];
    longint satd;
    cu_place(cu, x0, y0, n);
    x0 += cur_x * 32;
    y0 += cur_y * 32;
    tb_presel_predict(x0, y0, n, mode, cur_y * 32, pred);
    step = (n == 32) ? 2 : 1;
    satd = 0;
    for (int by = 0; by < n / step; by += 8) begin
      for (int bx = 0; bx < n / step; bx += 8) begin
        int block;
        for (int y = 0; y < 8; y++) begin
          for (int x = 0; x < 8; x++) begin
            int sx;
            int sy;
            sx = (bx + x) * step;
            sy = (by + y) * step;
            diff[y][x] = source_plane[y0+sy][x0+sx] - pred[sy*n+sx];
            flat[y*8+x] = diff[y][x];
          end
        end
        block = satd8(diff);
        if (block != tb_presel_satd8(flat)) begin
          $display("ERROR testbench SATD %0d differs from the model's %0d", block, tb_presel_satd8(
                   flat));
          errors++;
        end
        satd += longint'(block);
      end
    end
    if (step == 2) satd *= 4;
    return 16 * satd + longint'(lambda_formula(qp)) * ((mode < 2) ? 2 : 6);
  endfunction

  function automatic bit better(input longint cost_a, input int mode_a, input longint cost_b,
                                input int mode_b);
    return (cost_a < cost_b) || (cost_a == cost_b && mode_a < mode_b);
  endfunction

  function automatic void add_mode(input int cu, input int mode);
    if (mode < 0 || mode > 34 || expect_eval[cu][mode]) return;
    expect_eval[cu][mode] = 1'b1;
    expect_cost[cu][mode] = mode_cost(cu, mode);
    expect_count[cu]++;
  endfunction

  function automatic int best_angular(input int cu);
    int best;
    best = -1;
    for (int mode = 2; mode <= 34; mode++) begin
      if (expect_eval[cu][mode] && (best < 0 || better(
              expect_cost[cu][mode], mode, expect_cost[cu][best], best
          ))) begin
        best = mode;
      end
    end
    return best;
  endfunction

  function automatic void rank(input int cu);
    for (int k = 0; k < KEEP; k++) begin
      int best;
      best = -1;
      for (int mode = 0; mode <= 34; mode++) begin
        bit taken;
        taken = 1'b0;
        for (int j = 0; j < k; j++) taken |= (keep_mode[cu][j] == mode);
        if (expect_eval[cu][mode] && !taken && (best < 0 || better(
                expect_cost[cu][mode], mode, expect_cost[cu][best], best
            ))) begin
          best = mode;
        end
      end
      keep_mode[cu][k] = best;
    end
  endfunction

  // Run the search of the format specification on one CTU
  function automatic void expect_ctu(input int cx, input int cy);
    cur_x = cx;
    cur_y = cy;
    for (int cu = 0; cu < CU_TOTAL; cu++) begin
      int x0;
      int y0;
      int n;
      cu_place(cu, x0, y0, n);
      x0 += cx * 32;
      y0 += cy * 32;
      present[cu] = (n == 8) ? (x0 < width && y0 < height) : (x0 + n <= width && y0 + n <= height);
      expect_count[cu] = 0;
      seen[cu] = 0;
      for (int mode = 0; mode < 35; mode++) expect_eval[cu][mode] = 1'b0;
      for (int k = 0; k < KEEP; k++) keep_mode[cu][k] = -1;
    end
    for (int cu = 0; cu < 16; cu++) begin
      int a;
      if (!present[cu]) continue;
      add_mode(cu, 0);
      add_mode(cu, 1);
      for (int mode = 2; mode <= 34; mode += 4) add_mode(cu, mode);
      a = best_angular(cu);
      if (a - 2 >= 2) add_mode(cu, a - 2);
      if (a + 2 <= 34) add_mode(cu, a + 2);
      a = best_angular(cu);
      if (a - 1 >= 2) add_mode(cu, a - 1);
      if (a + 1 <= 34) add_mode(cu, a + 1);
      rank(cu);
    end
    for (int cu = 16; cu < 21; cu++) begin
      if (!present[cu]) continue;
      add_mode(cu, 0);
      add_mode(cu, 1);
      add_mode(cu, 10);
      add_mode(cu, 26);
      for (int child = 0; child < 4; child++) begin
        for (int k = 0; k < 2; k++) begin
          add_mode(cu, (cu < 20) ? keep_mode[(cu-16)*4+child][k] : keep_mode[16+child][k]);
        end
      end
      rank(cu);
    end
  endfunction

  // Job table and picture
  task automatic setup_picture(input int w, input int h, input int first, input int q,
                               input int content);
    int color;
    color = $urandom_range(0, 255);
    width = w;
    height = h;
    first_ctu = first;
    qp = q;
    width_ctus = (w + 31) / 32;
    for (int entry = 0; entry < gve_job_pkg::QUEUE_DEPTH; entry++) job_table[entry] = '0;
    job_table[0].width = 11'(w);
    job_table[0].height = 11'(h);
    job_table[0].first_ctu = 11'(first);
    job_table[0].qp = 6'(q);
    tb_presel_picture(w, h, first);
    for (int y = 0; y < MAX_H; y++) begin
      for (int x = 0; x < MAX_W; x++) begin
        int base;
        case (content)
          CONTENT_NOISE: base = $urandom_range(0, 255);
          CONTENT_GRADIENT: base = (x * 3 + y * 2 + $urandom_range(0, 6)) % 256;
          CONTENT_CHECKER: base = (((x / 4 + y / 3) % 2) != 0) ? 200 + $urandom_range(0, 20) : 40;
          CONTENT_FLAT: base = (color + $urandom_range(0, 1)) % 256;
          default: base = color;
        endcase
        source_plane[y][x] = base;
        recon_plane[y][x]  = (content == CONTENT_FLAT || content == CONTENT_SOLID) ?
            base : (base + $urandom_range(0, 8)) % 256;
        if (x < w && y < h) begin
          tb_presel_set(0, x, y, source_plane[y][x]);
          tb_presel_set(1, x, y, recon_plane[y][x]);
        end
      end
    end
    if (content == CONTENT_WORST) begin
      for (int cy = 1; cy < (h + 31) / 32; cy++) begin
        for (int cx = 1; cx < width_ctus; cx++) build_worst(cx, cy);
      end
    end
  endtask

  // Fill a CTU so that every 16x16 and 32x32 list is full, with no repeats.
  // The search draws its angles from a seed, and a few seeds are tried in
  // turn because a draw can settle on a list one mode short.
  task automatic build_worst(input int cx, input int cy);
    int reached;
    reached = 0;
    for (int attempt = 0; attempt < WORST_SEEDS && reached < BLOCKS_MAX; attempt++) begin
      reached = tb_presel_worst(cx, cy, qp, seed * WORST_SEEDS + attempt, 4);
    end
    $display("presel: CTU (%0d,%0d) filled for %0d of %0d SATD blocks", cx, cy, reached,
             BLOCKS_MAX);
    if (reached != BLOCKS_MAX) begin
      $display("ERROR CTU (%0d,%0d): the worst-case content reaches %0d SATD blocks", cx, cy,
               reached);
      errors++;
    end
    for (int y = cy * 32; y < cy * 32 + 32; y++) begin
      for (int x = cx * 32; x < cx * 32 + 32; x++) source_plane[y][x] = tb_presel_get(0, x, y);
    end
  endtask

  // Source port model: one request at a time, beats in request order
  src_pre_req_t src_queue[$];
  row_beat_t beat_queue[$];

  function automatic int src_sample(input src_pre_req_t req, input int row, input int column);
    int ctu_x;
    int ctu_y;
    ctu_x = int'(req.key.addr) % width_ctus;
    ctu_y = int'(req.key.addr) / width_ctus;
    return source_plane[ctu_y*32+row][ctu_x*32+column];
  endfunction

  task automatic expand(input src_pre_req_t req);
    row_beat_t beat;
    int strip;
    int column;
    strip  = int'(req.strip) * 4;
    column = int'(req.column) * 8;
    beat   = '0;
    case (req.form)
      FORM_RASTER: begin
        for (int row = 0; row < 8; row++) begin
          for (int lane = 0; lane < 8; lane++) begin
            beat.samples[lane] = 8'(src_sample(req, strip + row, column + lane));
          end
          beat.last = (row == 7);
          beat_queue.push_back(beat);
        end
      end
      FORM_SUB: begin
        for (int row = 0; row < 8; row++) begin
          for (int lane = 0; lane < 8; lane++) begin
            beat.samples[lane] = 8'(src_sample(req, strip + 2 * row, column + 2 * lane));
          end
          beat.last = (row == 7);
          beat_queue.push_back(beat);
        end
      end
      FORM_COLUMN: begin
        for (int lane = 0; lane < 8; lane++) begin
          beat.samples[lane] = 8'(src_sample(req, strip + lane, column + 7));
        end
        beat.last = 1'b1;
        beat_queue.push_back(beat);
      end
      default: begin
        for (int lane = 0; lane < 8; lane++) begin
          beat.samples[lane] = 8'(src_sample(req, strip + 3, column + lane));
        end
        beat.last = 1'b1;
        beat_queue.push_back(beat);
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      src_req_ready <= 1'b0;
      src_valid <= 1'b0;
      src <= '0;
    end else begin
      if (src_req_valid && src_req_ready) begin
        src_queue.push_back(src_req);
      end
      src_req_ready <= (stall == 0) || ($urandom_range(0, 99) < 70);
      if (src_queue.size() != 0 && beat_queue.size() < 24) begin
        expand(src_queue.pop_front());
      end
      if (!src_valid || src_ready) begin
        if (beat_queue.size() != 0 && ((stall == 0) || ($urandom_range(0, 99) < 80))) begin
          src <= beat_queue.pop_front();
          src_valid <= 1'b1;
        end else begin
          src_valid <= 1'b0;
        end
      end
    end
  end

  // Neighbour store model: the corner, then the row above
  ref_beat_t ref_queue[$];

  function automatic bit above_available(input int x, input int y);
    int addr;
    if (x < 0 || y < 0 || x >= width || y >= height) return 1'b0;
    addr = (y / 32) * width_ctus + x / 32;
    return addr >= first_ctu;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_req_ready <= 1'b0;
      ref_valid <= 1'b0;
      ref_beat <= '0;
    end else begin
      if (ref_req_valid && ref_req_ready) begin
        int x0;
        int y0;
        int n;
        ref_beat_t beat;
        x0 = int'(ref_req.ctu.x) * 32 + int'(zidx_x(ref_req.zidx)) * 8;
        y0 = int'(ref_req.ctu.y) * 32;
        n = 8 << ref_req.size;
        beat = '0;
        beat.avail[0] = above_available(x0 - 1, y0 - 1);
        // The store's corner at the CTU's left edge is another CTU's, which
        // the core must replace with its saved sample
        beat.samples[0] = (zidx_x(ref_req.zidx) == '0) ? 8'($urandom_range(0, 255)) :
            8'(recon_plane[y0-1][x0-1]);
        ref_queue.push_back(beat);
        for (int chunk = 0; chunk < 2 * n / 8; chunk++) begin
          beat = '0;
          for (int lane = 0; lane < 8; lane++) begin
            int x;
            x = x0 + chunk * 8 + lane;
            beat.avail[lane] = above_available(x, y0 - 1);
            beat.samples[lane] = beat.avail[lane] ? 8'(recon_plane[y0-1][x]) : 8'hee;
          end
          beat.last = (chunk == 2 * n / 8 - 1);
          ref_queue.push_back(beat);
        end
      end
      ref_req_ready <= (stall == 0) || ($urandom_range(0, 99) < 50);
      if (!ref_valid || ref_ready) begin
        if (ref_queue.size() != 0) begin
          ref_beat  <= ref_queue.pop_front();
          ref_valid <= 1'b1;
        end else begin
          ref_valid <= 1'b0;
        end
      end
    end
  end

  // Count the cycles in which the core issues no row: with no mode in issue,
  // with a mode waiting for room in the prediction queue, or for its source
  // request
  int idle_empty;
  int idle_credit;
  int idle_source;

  always @(posedge clk) begin
    if (rst_n && dut.ctu_active_r && !dut.u_sched.issue_go) begin
      if (!dut.u_sched.issue_active_r) idle_empty++;
      else if (!dut.issue_credit) idle_credit++;
      else idle_source++;
    end
  end

  // Check every mode result against its expected cost
  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      int cu;
      int mode;
      cu   = int'(result.cu);
      mode = int'(result.mode);
      if (cu >= CU_TOTAL || !present[cu] || !expect_eval[cu][mode]) begin
        $display("ERROR CTU (%0d,%0d) CU %0d: mode %0d evaluated, not in the search", cur_x, cur_y,
                 cu, mode);
        errors++;
      end else begin
        seen[cu]++;
        checked_results++;
        blocks += (cu < 16) ? 1 : 4;
        if (longint'(result.cost) != expect_cost[cu][mode]) begin
          $display("ERROR CTU (%0d,%0d) CU %0d mode %0d: cost %0d, expected %0d", cur_x, cur_y, cu,
                   mode, result.cost, expect_cost[cu][mode]);
          errors++;
        end
        if (result.cu_last != (seen[cu] == expect_count[cu])) begin
          $display("ERROR CTU (%0d,%0d) CU %0d: last flag at result %0d of %0d", cur_x, cur_y, cu,
                   seen[cu], expect_count[cu]);
          errors++;
        end
      end
    end
  end

  // Check that a 16x16 or 32x32 CU keeps two distinct modes
  function automatic void check_distinct(input int cx, input int cy, input int cu);
    int got[KEEP_LARGE];
    if (cu < 16) return;
    for (int k = 0; k < KEEP_LARGE; k++) begin
      got[k] = (cu < 20) ? int'(presel.modes_16[cu-16][k]) : int'(presel.modes_32[k]);
      if (got[k] > 34) begin
        $display("ERROR CTU (%0d,%0d) CU %0d rank %0d: mode %0d is no intra mode", cx, cy, cu, k,
                 got[k]);
        errors++;
      end
      for (int j = 0; j < k; j++) begin
        if (got[j] == got[k]) begin
          $display("ERROR CTU (%0d,%0d) CU %0d: mode %0d kept at ranks %0d and %0d", cx, cy, cu,
                   got[k], j, k);
          errors++;
        end
      end
    end
  endfunction

  // Compare the kept lists of a finished CTU with the testbench search and
  // with the model's own search
  task automatic check_presel(input int cx, input int cy);
    int model_modes[63];
    tb_presel_model(cx, cy, qp, model_modes);
    for (int cu = 0; cu < CU_TOTAL; cu++) begin
      int keep;
      if (!present[cu]) begin
        if (model_modes[cu*3] != -1) begin
          $display("ERROR CTU (%0d,%0d) CU %0d: the model pre-selects a CU taken as absent", cx,
                   cy, cu);
          errors++;
        end
        continue;
      end
      keep = (cu < 16) ? KEEP : KEEP_LARGE;
      if (seen[cu] != expect_count[cu]) begin
        $display("ERROR CTU (%0d,%0d) CU %0d: %0d modes evaluated, expected %0d", cx, cy, cu,
                 seen[cu], expect_count[cu]);
        errors++;
      end
      for (int k = 0; k < keep; k++) begin
        int got;
        if (cu < 16) got = int'(presel.modes_8[cu][k]);
        else if (cu < 20) got = int'(presel.modes_16[cu-16][k]);
        else got = int'(presel.modes_32[k]);
        if (got != keep_mode[cu][k]) begin
          $display("ERROR CTU (%0d,%0d) CU %0d rank %0d: mode %0d, expected %0d", cx, cy, cu, k,
                   got, keep_mode[cu][k]);
          errors++;
        end
        if (got != model_modes[cu*3+k]) begin
          $display("ERROR CTU (%0d,%0d) CU %0d rank %0d: mode %0d, the model keeps %0d", cx, cy,
                   cu, k, got, model_modes[cu*3+k]);
          errors++;
        end
      end
      for (int k = keep; k < KEEP; k++) begin
        if (model_modes[cu*3+k] != -1) begin
          $display("ERROR CTU (%0d,%0d) CU %0d: the model keeps mode %0d at rank %0d", cx, cy, cu,
                   model_modes[cu*3+k], k);
          errors++;
        end
      end
      check_distinct(cx, cy, cu);
      if (expect_flat && cu < 16 && (model_modes[cu*3] > 1 || model_modes[cu*3+1] > 1)) begin
        $display("ERROR CTU (%0d,%0d) CU %0d: flat content, but the model ranks %0d and %0d first",
                 cx, cy, cu, model_modes[cu*3], model_modes[cu*3+1]);
        errors++;
      end
    end
    checked_ctus++;
  endtask

  // Write a count with thousands separators (3,840)
  function automatic string count_text(int value);
    string digits = $sformatf("%0d", value);
    string text = "";
    for (int i = 0; i < digits.len(); i++) begin
      if (i > 0 && (digits.len() - i) % 3 == 0) text = {text, ","};
      text = {text, digits.substr(i, i)};
    end
    return text;
  endfunction

  // Run the CTUs of one picture and measure the cycles per CTU
  task automatic run_picture(input int w, input int h, input int first, input int q,
                             input int content, input int stall_mode, output real mean,
                             output int most, output int most_blocks);
    longint start;
    longint total;
    longint total_blocks;
    int count;
    setup_picture(w, h, first, q, content);
    stall = stall_mode;
    total = 0;
    total_blocks = 0;
    count = 0;
    most = 0;
    most_blocks = 0;
    $display("presel: picture %0dx%0d, first CTU %0d, QP %0d, content %0d, stalls %0d", w, h,
             first, q, content, stall_mode);
    for (int addr = first; addr < width_ctus * ((h + 31) / 32); addr++) begin
      int cx;
      int cy;
      int wait_cycles;
      int cycles;
      cx = addr % width_ctus;
      cy = addr / width_ctus;
      expect_ctu(cx, cy);
      blocks = 0;
      ctu = '0;
      ctu.job = '0;
      ctu.addr = 11'(addr);
      ctu.x = 6'(cx);
      ctu.y = 6'(cy);
      ctu_valid = 1'b1;
      @(posedge clk iff ctu_ready);
      start = $time;
      idle_empty = 0;
      idle_credit = 0;
      idle_source = 0;
      #0.1 ctu_valid = 1'b0;
      wait_cycles = 0;
      while (!(presel_valid && presel_ready)) begin
        @(posedge clk);
        wait_cycles++;
        if (wait_cycles > TIMEOUT) begin
          $display("FAIL presel: CTU %0d did not finish", addr);
          $finish;
        end
      end
      cycles = int'(($time - start) / 2);
      $display(
          "presel: CTU %0d, %0d SATD blocks in %0d cycles, idle %0d with no mode, %0d for credit, %0d for the source",
          addr, blocks, cycles, idle_empty, idle_credit, idle_source);
      total += longint'(cycles);
      total_blocks += longint'(blocks);
      count++;
      if (cycles > most) most = cycles;
      if (blocks > most_blocks) most_blocks = blocks;
      if (stall_mode == 0 && cycles > BUDGET && budget_figure) begin
        $display("presel: CTU %0d takes %0d cycles for %0d SATD blocks, over the budget of %0d",
                 addr, cycles, blocks, BUDGET);
        budget_misses++;
      end else if (stall_mode == 0 && cycles > BUDGET) begin
        $display("ERROR CTU %0d: %0d cycles for %0d SATD blocks, budget %0d", addr, cycles, blocks,
                 BUDGET);
        errors++;
      end
      check_presel(cx, cy);
      @(posedge clk);
    end
    mean = real'(total) / real'(count);
    $display(
        "presel: %0d CTUs, %0.1f cycles per CTU from start to result (most %0d), %0.1f SATD blocks per CTU (most %0d)",
        count, mean, most, real'(total_blocks) / real'(count), most_blocks);
  endtask

  // Compare each substituted line with the model's
  always @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (rst_n && dut.line_dc[slot]) begin
        int x0;
        int y0;
        int n;
        int line[129];
        int cu;
        cu = int'(dut.load_cu);
        cu_place(cu, x0, y0, n);
        x0 += cur_x * 32;
        y0 += cur_y * 32;
        tb_presel_line(x0, y0, n, cur_y * 32, line);
        begin
          int sum;
          int dc;
          sum = n;
          for (int i = 0; i < n; i++) sum += line[2*n-1-i] + line[2*n+1+i];
          sum = sum / (2 * n);
          dc  = (slot == 1) ? int'(dut.u_load.u_line1.dc) : int'(dut.u_load.u_line0.dc);
          if (sum != dc) begin
            $display("ERROR CTU (%0d,%0d) CU %0d DC: %0d, expected %0d", cur_x, cur_y, cu, dc, sum);
            errors++;
          end
        end
        for (int i = 0; i <= 4 * n; i++) begin
          int got;
          if (slot == 1) begin
            if (i < 2 * n) got = int'(dut.left1[2*n-1-i]);
            else if (i == 2 * n) got = int'(dut.corner1);
            else got = int'(dut.top1[i-2*n-1]);
          end else begin
            if (i < 2 * n) got = int'(dut.left0[2*n-1-i]);
            else if (i == 2 * n) got = int'(dut.corner0);
            else got = int'(dut.top0[i-2*n-1]);
          end
          if (got != line[i]) begin
            $display("ERROR CTU (%0d,%0d) CU %0d line sample %0d: %0d, expected %0d", cur_x, cur_y,
                     cu, i, got, line[i]);
            errors++;
          end
        end
      end
    end
  end

  // One picture of the test
  typedef struct {
    int width;
    int height;
    int first;
    int qp;
    int content;
    int stall;
    bit flat;
    bit measure;
  } picture_t;

  picture_t plan[$];

  initial begin
    real mean;
    int most;
    int worst;
    int blocks_most;
    bit worst_case;
    string verdict;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    worst_case = $test$plusargs("worst");
    budget_figure = worst_case;
    void'($urandom(seed));
    ctu_valid = 1'b0;
    ctu = '0;
    presel_ready = 1'b1;
    stall = 0;
    expect_flat = 1'b0;
    for (int entry = 0; entry < gve_job_pkg::QUEUE_DEPTH; entry++) job_table[entry] = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Check the SATD lambda table against the model
    for (int q = 0; q <= 51; q++) begin
      if (lambda_formula(
              q
          ) != tb_presel_lambda_s(
              q
          ) || lambda_s(
              6'(q)
          ) != 11'(lambda_formula(
              q
          ))) begin
        $display("ERROR lambda at QP %0d: formula %0d, model %0d, core %0d", q, lambda_formula(q),
                 tb_presel_lambda_s(q), lambda_s(6'(q)));
        errors++;
      end
    end

    // List the pictures, then run them from one call, because Verilator
    // copies the whole picture task into the test's coroutine at every call
    if (worst_case) begin
      // Only the worst case of 480 SATD blocks per CTU, in the two CTUs of
      // the lower row, without stalls
      plan.push_back('{96, 64, 0, 22, CONTENT_WORST, 0, 1'b0, 1'b1});
    end else begin
      // Random and structured content, partial CTUs, a slice start and stalls
      plan.push_back('{96, 64, 0, 22, CONTENT_NOISE, 1, 1'b0, 1'b0});
      plan.push_back('{72, 40, 0, 32, CONTENT_GRADIENT, 1, 1'b0, 1'b0});
      plan.push_back('{64, 96, 1, 37, CONTENT_CHECKER, 1, 1'b0, 1'b0});
      plan.push_back('{32, 64, 0, 27, CONTENT_GRADIENT, 0, 1'b0, 1'b0});
      plan.push_back('{128, 64, 3, 30, CONTENT_CHECKER, 1, 1'b0, 1'b0});
      plan.push_back('{128, 96, 0, 27, CONTENT_GRADIENT, 0, 1'b0, 1'b0});

      // Flat and single-color content, where every 8x8 CU keeps planar and DC first
      plan.push_back('{72, 72, 0, 51, CONTENT_FLAT, 1, 1'b1, 1'b0});
      plan.push_back('{64, 40, 0, 22, CONTENT_SOLID, 1, 1'b1, 1'b0});

      // Measure every content at QP 22 without stalls
      for (int content = 0; content < CONTENT_COUNT; content++)
      plan.push_back('{128, 64, 0, 22, content, 0, 1'b0, 1'b1});
    end

    // Run the pictures
    worst = 0;
    foreach (plan[index]) begin
      expect_flat = plan[index].flat;
      run_picture(plan[index].width, plan[index].height, plan[index].first, plan[index].qp,
                  plan[index].content, plan[index].stall, mean, most, blocks_most);
      if (plan[index].measure && most > worst) worst = most;
    end
    expect_flat = 1'b0;
    if (worst_case && blocks_most != BLOCKS_MAX) begin
      $display("ERROR worst case: at most %0d SATD blocks per CTU, expected %0d", blocks_most,
               BLOCKS_MAX);
      errors++;
    end

    $display("presel: %0d mode results and %0d CTUs checked, %0d errors", checked_results,
             checked_ctus, errors);
    $display("presel: at most %0d cycles per CTU without stalls, budget %0d for %0d SATD blocks",
             worst, BUDGET, BLOCKS_MAX);
    // Report the budget figure. The verdict goes through a string, because a
    // ternary of the two literals would pad MET with a null byte that prints as a space.
    if (budget_figure && worst > 0) begin
      verdict = (budget_misses == 0 && worst <= BUDGET) ? "MET" : "MISS";
      $display("%s unit_presel_worst.cycles: %s cycles per CTU at %0d SATD blocks, budget %s",
               verdict, count_text(worst), BLOCKS_MAX, count_text(BUDGET));
    end
    if (errors == 0 && checked_ctus > 0) $display("PASS presel");
    else $display("FAIL presel");
    $finish;
  end

endmodule
