// Intra core testbench

module tb_gve_intra_core;
  import gve_pkg::*;
  import gve_nbr_pkg::*;

  import "DPI-C" function void tb_intra_seed(input int seed);
  import "DPI-C" function void tb_intra_line(
    input int id,
    input int width,
    input int height,
    input int first_ctu,
    input int chroma,
    input int x0,
    input int y0,
    input int n
  );
  import "DPI-C" function int tb_intra_raw(
    input int id,
    input int index
  );
  import "DPI-C" function int tb_intra_pred(
    input int id,
    input int mode,
    input int index
  );

  localparam int RANDOM_CUS = 600;
  localparam int TIMED_CUS = 40;
  localparam int TIMEOUT = 400_000;

  typedef struct {
    ref_req_t req;
    int line;
  } fetch_t;

  typedef struct {
    tag_t tag;
    int   line;
    int   mode;
    int   beats;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic job_valid;
  rdo_job_t job;
  logic job_pop;
  logic ref_req_valid;
  ref_req_t ref_req;
  logic ref_req_ready;
  logic ref_valid;
  ref_beat_t ref_beat;
  logic ref_ready;
  logic pred_valid;
  row_beat_t pred;
  logic pred_ready;

  gve_intra_core dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (1'b0),
      .i_job_valid    (job_valid),
      .i_job          (job),
      .o_job_pop      (job_pop),
      .o_ref_req_valid(ref_req_valid),
      .o_ref_req      (ref_req),
      .i_ref_req_ready(ref_req_ready),
      .i_ref_valid    (ref_valid),
      .i_ref          (ref_beat),
      .o_ref_ready    (ref_ready),
      .o_pred_valid   (pred_valid),
      .o_pred         (pred),
      .i_pred_ready   (pred_ready)
  );

  rdo_job_t jobs[$];
  fetch_t fetches[$];
  block_t blocks[$];
  int errors = 0;
  int checked_blocks = 0;
  int requests = 0;
  int next_line = 0;
  tag_t next_tag = '0;
  int seed = 1;
  int width;
  int height;
  int first_ctu;
  bit timed = 1'b0;
  longint cycle = 0;

  // Stall rates in percent
  int req_stall = 30;
  int beat_stall = 30;
  int pred_stall = 30;

  // Stop the run when work is left and no prediction beat comes for too long
  int stall_cycles = 0;

  always @(posedge clk) begin
    if ((pred_valid && pred_ready) || (jobs.size() == 0 && blocks.size() == 0)) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (stall_cycles == 2 * TIMEOUT) begin
      $display(
          "FAIL unit_intra: cycle watchdog, no prediction beat in %0d cycles with %0d jobs and %0d blocks left",
          2 * TIMEOUT, jobs.size(), blocks.size());
      $finish;
    end
  end

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic int width_ctus();
    return (width + 31) / 32;
  endfunction

  // Queue a job with the fetches and blocks it is expected to cause
  function automatic rdo_job_t make_job(ctu_tag_t ctu, cu_size_e size, int zidx, bit chroma,
                                        bit intra, int mode);
    rdo_job_t made = '0;
    made.tag = next_tag;
    made.ctu = ctu;
    made.size = size;
    made.zidx = ZIDX_W'(zidx);
    made.chroma = chroma;
    made.intra = intra;
    made.mode = MODE_W'(mode);
    next_tag = next_tag + 1'b1;
    return made;
  endfunction

  function automatic int cu_x0(ctu_tag_t ctu, int zidx);
    return 32 * int'(ctu.x) + 8 * ((zidx & 1) + ((zidx >> 2) & 1) * 2);
  endfunction

  function automatic int cu_y0(ctu_tag_t ctu, int zidx);
    return 32 * int'(ctu.y) + 8 * (((zidx >> 1) & 1) + ((zidx >> 3) & 1) * 2);
  endfunction

  function automatic int new_fetch(ctu_tag_t ctu, cu_size_e size, int zidx, comp_e comp);
    fetch_t fetch;
    int chroma = (comp != COMP_Y) ? 1 : 0;
    int n = (8 << int'(size)) >> chroma;
    int x0 = cu_x0(ctu, zidx) >> chroma;
    int y0 = cu_y0(ctu, zidx) >> chroma;
    fetch.req.ctu = ctu;
    fetch.req.comp = comp;
    fetch.req.size = size;
    fetch.req.zidx = ZIDX_W'(zidx);
    fetch.line = next_line;
    next_line = (next_line + 1) % 64;
    tb_intra_line(fetch.line, width, height, first_ctu, chroma, x0, y0, n);
    fetches.push_back(fetch);
    return fetch.line;
  endfunction

  function automatic void expect_block(tag_t tag, int line, int mode, int n);
    block_t block;
    block.tag   = tag;
    block.line  = line;
    block.mode  = mode;
    block.beats = n * n / LANES;
    blocks.push_back(block);
  endfunction

  function automatic ctu_tag_t pick_ctu();
    ctu_tag_t ctu = '0;
    int x = $urandom_range(width_ctus() - 1);
    int y = $urandom_range((height + 31) / 32 - 1);
    ctu.job = JOB_IDX_W'($urandom_range(7));
    ctu.x = CTU_COORD_W'(x);
    ctu.y = CTU_COORD_W'(y);
    ctu.addr = CTU_ADDR_W'(y * width_ctus() + x);
    return ctu;
  endfunction

  // One CU: its intra candidates, inter jobs of the same CTU among them, then
  // its chroma
  task automatic add_cu(ctu_tag_t ctu, cu_size_e size, int zidx, int candidates, bit with_chroma);
    int line = -1;
    int n = 8 << int'(size);
    for (int c = 0; c < candidates; c++) begin
      int mode = $urandom_range(34);
      rdo_job_t made;
      if (!timed && $urandom_range(9) == 0) begin
        jobs.push_back(make_job(ctu, CU_8, $urandom_range(15), 1'b0, 1'b0, 0));
      end
      made = make_job(ctu, size, zidx, 1'b0, 1'b1, mode);
      if (line < 0) line = new_fetch(ctu, size, zidx, COMP_Y);
      expect_block(made.tag, line, mode, n);
      jobs.push_back(made);
    end
    if (with_chroma) begin
      int mode = $urandom_range(34);
      rdo_job_t made = make_job(ctu, size, zidx, 1'b1, 1'b1, mode);
      int cb_line = new_fetch(ctu, size, zidx, COMP_CB);
      int cr_line = new_fetch(ctu, size, zidx, COMP_CR);
      expect_block(made.tag, cb_line, mode, n / 2);
      expect_block(made.tag, cr_line, mode, n / 2);
      jobs.push_back(made);
    end
  endtask

  // Pick a CU that lies inside the picture and differs from the previous one
  ctu_tag_t last_ctu = '0;
  cu_size_e last_size = CU_8;
  int last_zidx = -1;

  task automatic add_random_cu();
    ctu_tag_t ctu;
    cu_size_e size;
    int zidx;
    int n;
    do begin
      ctu = pick_ctu();
      size = cu_size_e'($urandom_range(2));
      zidx = (size == CU_32) ? 0 : (size == CU_16) ? 4 * $urandom_range(3) : $urandom_range(15);
      n = 8 << int'(size);
    end while (cu_x0(
        ctu, zidx
    ) + n > width || cu_y0(
        ctu, zidx
    ) + n > height || (ctu == last_ctu && size == last_size && zidx == last_zidx));
    last_ctu  = ctu;
    last_size = size;
    last_zidx = zidx;
    add_cu(ctu, size, zidx, 1 + $urandom_range(2), $urandom_range(3) != 0);

    // A job of another CTU, then the same CU again, which must fetch anew
    if ($urandom_range(19) == 0) begin
      ctu_tag_t other = ctu;
      other.addr = other.addr + 1'b1;
      jobs.push_back(make_job(other, CU_8, 0, 1'b0, 1'b0, 0));
      add_cu(ctu, size, zidx, 1, 1'b0);
    end
  endtask

  // Drive the job queue
  always @(posedge clk) begin
    if (rst_n && job_pop) begin
      if (jobs.size() == 0) error("job popped from an empty queue");
      else void'(jobs.pop_front());
    end
  end

  always_comb begin
    job_valid = (jobs.size() > 0);
    job = (jobs.size() > 0) ? jobs[0] : '0;
  end

  // Answer reference requests in order, beat by beat
  ref_beat_t beat_list[$];
  bit req_go;
  bit beat_go;

  function automatic ref_beat_t make_beat(fetch_t fetch, int index);
    ref_beat_t beat = '0;
    int chroma = (fetch.req.comp != COMP_Y) ? 1 : 0;
    int n = (8 << int'(fetch.req.size)) >> chroma;
    int side = 2 * n / LANES;
    if (index == 0) begin
      int raw = tb_intra_raw(fetch.line, 2 * n);
      beat.samples[0] = pix_t'(raw % 256);
      beat.avail[0]   = (raw >= 256);
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        int visit;
        int raw;
        if (index <= side) visit = 2 * n - 1 - ((index - 1) * LANES + lane);
        else visit = 2 * n + 1 + (index - 1 - side) * LANES + lane;
        raw = tb_intra_raw(fetch.line, visit);
        beat.samples[lane] = pix_t'(raw % 256);
        beat.avail[lane] = (raw >= 256);
      end
    end
    beat.last = (index == 2 * side);
    return beat;
  endfunction

  always @(posedge clk) begin
    req_go  <= timed || ($urandom_range(99) >= req_stall);
    beat_go <= timed || ($urandom_range(99) >= beat_stall);
    if (rst_n) begin
      if (ref_valid && ref_ready) void'(beat_list.pop_front());
      if (ref_req_valid && ref_req_ready) begin
        requests++;
        if (fetches.size() == 0) begin
          error($sformatf("unexpected reference request %p", ref_req));
        end else begin
          automatic fetch_t active = fetches.pop_front();
          automatic int chroma = (active.req.comp != COMP_Y) ? 1 : 0;
          automatic int side = 2 * ((8 << int'(active.req.size)) >> chroma) / LANES;
          if (ref_req != active.req)
            error($sformatf("reference request %p, expected %p", ref_req, active.req));
          for (int index = 0; index <= 2 * side; index++)
          beat_list.push_back(make_beat(active, index));
        end
      end
    end
  end

  always_comb begin
    ref_req_ready = rst_n && (beat_list.size() == 0) && req_go;
    ref_valid = rst_n && (beat_list.size() > 0) && beat_go;
    ref_beat = (beat_list.size() > 0) ? beat_list[0] : '0;
  end

  // Check the predicted rows against the reference model
  int row = 0;
  bit pred_go;
  longint first_row[$];

  always @(posedge clk) begin
    pred_go <= timed || ($urandom_range(99) >= pred_stall);
    cycle   <= cycle + 1;
    if (rst_n && pred_valid && pred_ready) begin
      if (blocks.size() == 0) begin
        error("unexpected prediction row");
      end else begin
        automatic block_t block = blocks[0];
        if (row == 0) first_row.push_back(cycle);
        if (pred.tag != block.tag)
          error($sformatf("row tag %0d, expected %0d", pred.tag, block.tag));
        for (int lane = 0; lane < LANES; lane++) begin
          automatic int expected = tb_intra_pred(block.line, block.mode, row * LANES + lane);
          if (int'(pred.samples[lane]) != expected)
            error($sformatf(
                  "tag %0d mode %0d row %0d lane %0d: %0d, expected %0d",
                  block.tag,
                  block.mode,
                  row,
                  lane,
                  pred.samples[lane],
                  expected
                  ));
        end
        if (pred.last != (row + 1 == block.beats))
          error($sformatf("tag %0d row %0d: last flag %0d", block.tag, row, pred.last));
        if (row + 1 == block.beats) begin
          void'(blocks.pop_front());
          checked_blocks++;
          row <= 0;
        end else begin
          row <= row + 1;
        end
      end
    end
  end

  assign pred_ready = pred_go;

  task automatic wait_drained();
    int waited = 0;
    while ((jobs.size() > 0 || blocks.size() > 0) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TIMEOUT)
      error($sformatf("timed out with %0d jobs and %0d blocks left", jobs.size(), blocks.size()));
    repeat (20) @(posedge clk);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    tb_intra_seed(seed);
    width = 64 + 8 * $urandom_range(24);
    height = 32 + 8 * $urandom_range(28);
    first_ctu = $urandom_range(2);
    $display("intra: seed %0d, picture %0dx%0d, slice from CTU %0d", seed, width, height,
             first_ctu);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Random sizes, modes, stalls and job mixes
    $display("intra: %0d random CUs under random stalls", RANDOM_CUS);
    for (int cu = 0; cu < RANDOM_CUS; cu++) begin
      add_random_cu();
      while (jobs.size() > 8) @(posedge clk);
    end
    wait_drained();
    $display("intra: %0d blocks checked, %0d reference requests", checked_blocks, requests);

    // Three 8x8 candidates per CU without stalls
    timed = 1'b1;
    first_row.delete();
    $display("intra: %0d 8x8 CUs of three candidates without stalls", TIMED_CUS);
    for (int cu = 0; cu < TIMED_CUS; cu++) begin
      automatic ctu_tag_t ctu = pick_ctu();
      automatic int zidx;
      do begin
        ctu  = pick_ctu();
        zidx = $urandom_range(15);
      end while (cu_x0(
          ctu, zidx
      ) + 8 > width || cu_y0(
          ctu, zidx
      ) + 8 > height || (ctu == last_ctu && last_size == CU_8 && zidx == last_zidx));
      last_ctu  = ctu;
      last_size = CU_8;
      last_zidx = zidx;
      add_cu(ctu, CU_8, zidx, 3, 1'b0);
    end
    wait_drained();
    begin
      automatic int gaps[3] = '{0, 0, 0};
      automatic int worst = 0;
      for (int cu = 0; cu + 1 < TIMED_CUS; cu++) begin
        automatic int candidate_gap = int'(first_row[3*cu+2] - first_row[3*cu+1]);
        if (int'(first_row[3*cu+1] - first_row[3*cu]) > worst)
          worst = int'(first_row[3*cu+1] - first_row[3*cu]);
        if (candidate_gap > worst) worst = candidate_gap;
        gaps[0] += int'(first_row[3*cu+1] - first_row[3*cu]);
        gaps[1] += candidate_gap;
        gaps[2] += int'(first_row[3*cu+3] - first_row[3*cu+2]);
      end
      $display(
          "intra: cycles between first rows: candidate 1 to 2 %0.1f, 2 to 3 %0.1f, to the next CU %0.1f",
          real'(gaps[0]) / (TIMED_CUS - 1), real'(gaps[1]) / (TIMED_CUS - 1),
          real'(gaps[2]) / (TIMED_CUS - 1));
      if (worst != 8) error($sformatf("candidates of one CU %0d cycles apart, expected 8", worst));
    end

    if (checked_blocks == 0) error("no block checked");
    if (fetches.size() != 0)
      error($sformatf("%0d expected reference requests never came", fetches.size()));
    if (errors == 0) $display("PASS unit_intra");
    else $display("FAIL unit_intra: %0d errors", errors);
    $finish;
  end

endmodule
