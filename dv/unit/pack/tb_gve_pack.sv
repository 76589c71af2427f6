// Packer testbench

module tb_gve_pack #(
    parameter int SEED = 1,
    parameter int WATCHDOG = 20000,
    parameter int CYCLE_LIMIT = 400000
);

  import gve_pkg::byte_run_t;
  import gve_pkg::writeout_beat_t;
  import gve_pkg::job_idx_t;
  import gve_pkg::comp_e;
  import gve_pkg::COMP_Y;
  import gve_pkg::COMP_CB;
  import gve_pkg::COMP_CR;
  import gve_job_pkg::job_desc_t;
  import gve_job_pkg::job_status_e;
  import gve_job_pkg::JOB_OK;
  import gve_job_pkg::FRAME_I;
  import gve_job_pkg::FRAME_P;
  import gve_job_pkg::QUEUE_DEPTH;

  localparam int SLICES = QUEUE_DEPTH;
  localparam int STALL_SLICE = 6;
  localparam int STALL_FULL = 100;
  localparam int STALL_RELEASE = 200;
  localparam int FULL_ROOM = 128;
  localparam int TRAIL = 300;

  // Rounds of eight jobs, two of them cut short by an abort and a reset
  typedef enum int {
    ROUND_FULL,
    ROUND_ABORT,
    ROUND_RESET
  } round_e;
  localparam int ROUNDS = 7;
  localparam round_e ROUND_KIND[ROUNDS] = '{
      ROUND_FULL,
      ROUND_ABORT,
      ROUND_FULL,
      ROUND_RESET,
      ROUND_FULL,
      ROUND_ABORT,
      ROUND_FULL
  };
  // Aborts whose stop falls in the flush cycle instead of staying up through it
  localparam bit STOP_LOW_AT_FLUSH[ROUNDS] = '{0, 0, 0, 0, 0, 1, 0};
  localparam int STOP_LIMIT = 5000;

  // Jobs whose last recon beat waits until their slice has been taken
  localparam bit TRAILING[QUEUE_DEPTH] = '{0, 1, 0, 0, 1, 0, 0, 0};
  localparam int RING_BASE = 32'h0008_0000;
  localparam int RING_SIZE = 4096;
  localparam int RECON_REGION = 32'h0100_0000;
  localparam int MAX_WRITES_PER_ID = 4;
  localparam logic [1:0] ID_BITSTREAM = 2'd0;
  localparam logic [1:0] ID_RECON = 2'd1;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int ERROR_REPORT = 16;
  localparam int ERROR_WAIT = 2000;

  // Picture sizes of the eight jobs, chosen for partial CTUs and 4-sample chroma segments
  localparam int PICTURE_W[SLICES] = '{40, 64, 104, 72, 48, 8, 96, 200};
  localparam int PICTURE_H[SLICES] = '{24, 64, 40, 72, 56, 8, 64, 48};
  localparam int PAYLOAD[SLICES] = '{37, 900, 5, 1500, 260, 64, 6000, 333};

  typedef struct {
    int id;
    int addr;
    int beats;
    int beat;
    int job;
    int position;
    int bytes;
    int accepted;
  } burst_t;

  typedef struct {
    int due;
    int bytes;
    int job;
    int addr;
  } response_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic flush = 1'b0;
  logic stop = 1'b0;
  logic run_valid;
  logic run_ready;
  byte_run_t run;
  logic wout_valid;
  logic wout_ready;
  writeout_beat_t wout;
  job_desc_t job_table[QUEUE_DEPTH];
  logic [1:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [31:0] ring_wrptr;
  logic [31:0] ring_rdptr;
  logic done_valid;
  job_idx_t done_job;
  job_status_e done_status;
  logic [31:0] done_length;
  logic [31:0] done_offset;
  logic idle;
  logic err_write_valid;
  job_idx_t err_write_job;
  logic [1:0] err_write_resp;
  logic [31:0] err_write_addr;

  gve_pack dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_run_valid(run_valid),
      .o_run_ready(run_ready),
      .i_run(run),
      .i_wout_valid(wout_valid),
      .o_wout_ready(wout_ready),
      .i_wout(wout),
      .i_job_table(job_table),
      .o_axi_awid(awid),
      .o_axi_awaddr(awaddr),
      .o_axi_awlen(awlen),
      .o_axi_awsize(awsize),
      .o_axi_awburst(awburst),
      .o_axi_awcache(awcache),
      .o_axi_awprot(awprot),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_wdata(wdata),
      .o_axi_wstrb(wstrb),
      .o_axi_wlast(wlast),
      .o_axi_wvalid(wvalid),
      .i_axi_wready(wready),
      .i_axi_bid(bid),
      .i_axi_bresp(bresp),
      .i_axi_bvalid(bvalid),
      .o_axi_bready(bready),
      .o_ring_wrptr(ring_wrptr),
      .i_ring_base(RING_BASE),
      .i_ring_size(RING_SIZE),
      .i_ring_rdptr(ring_rdptr),
      .i_ring_restart(1'b0),
      .o_done_valid(done_valid),
      .o_done_job(done_job),
      .o_done_status(done_status),
      .o_done_length(done_length),
      .o_done_offset(done_offset),
      .i_stop(stop),
      .o_idle(idle),
      .o_err_write_valid(err_write_valid),
      .o_err_write_job(err_write_job),
      .o_err_write_resp(err_write_resp),
      .o_err_write_addr(err_write_addr)
  );

  // Expected traffic
  byte_run_t runs[$];
  writeout_beat_t beats[$];
  byte unsigned stream[$];
  int slice_job[SLICES];
  int slice_start[SLICES];
  int slice_length[SLICES];
  int slice_end[SLICES];
  int first_run[SLICES];
  int first_beat[SLICES];
  int recon_total[SLICES];
  byte unsigned recon_expected[int];
  int recon_row[int];
  byte unsigned recon_strobe[int];

  // Memory and write channel state
  byte unsigned memory[int];
  burst_t aw_queue[$];
  response_t responses[2][$];
  int outstanding[2];
  int recon_acked[SLICES];
  int issue_position;
  int acked_position;
  int host_position;
  int slices_done;
  int cycle;
  int idle_cycles;
  int run_index;
  int beat_index;
  int run_gap;
  int beat_gap;
  int full_cycles;
  bit host_frozen;
  bit stall_seen;
  bit stall_released;
  int ready_bias;
  int end_wait;
  int frozen_cycles;
  int slice_taken[SLICES];
  bit out_of_reset;
  int round;
  int round_start;
  int interrupt_at;
  int reset_left;
  int stop_state;
  int stop_cycle;
  int flush_wait;
  bit flushing;
  int stop_release = -1;
  bit error_armed;
  bit error_sent;
  bit error_seen;
  int error_cycle;
  int error_job;
  int error_addr;
  logic [1:0] error_resp;
  int recon_bursts[4];
  int recon_splits;
  int ring_bursts[16];
  int ring_wraps;
  int next_round = -1;
  int next_position;

  // Loop bounds held in variables, so that Verilator keeps the testbench loops rolled
  int lanes;
  int quadrants;
  int chroma_planes;
  int jobs;
  int header_bytes;
  logic [1:0] last_awid;
  logic [31:0] last_awaddr;
  logic [7:0] last_awlen;
  logic last_aw_held;
  logic [63:0] last_wdata;
  logic [7:0] last_wstrb;
  logic last_wlast;
  logic last_w_held;

  // W beats owed to AWs first presented in earlier cycles, and beats taken ahead of their AW
  int w_owed;
  int w_early;
  logic [63:0] early_data[$];
  logic [7:0] early_strb[$];
  logic early_last[$];

  function automatic int round8(int value);
    return (value + 7) / 8 * 8;
  endfunction

  task automatic fail(string message);
    static bit failed = 1'b0;
    if (failed) return;
    failed = 1'b1;
    $display("FAIL tb_gve_pack: cycle %0d, %s", cycle, message);
    $finish;
  endtask

  // Build the job table, the byte runs and the slice bytes of one job
  task automatic make_slice(int job);
    int width = PICTURE_W[job];
    int height = PICTURE_H[job];
    int ctus_across = (width + 31) / 32;
    int ctus = ctus_across * ((height + 31) / 32);
    int count = $urandom_range(1, ctus < 3 ? ctus : 3);
    int first = $urandom_range(0, ctus - count);
    int payload = 0;
    int chroma_stride;
    job_desc_t desc;
    byte unsigned header[16];
    byte_run_t item;

    desc = '0;
    desc.src_y_base = 29'($urandom);
    desc.width = 11'(width);
    desc.height = 11'(height);
    desc.first_ctu = 11'(first);
    desc.ctu_count = 12'(count);
    desc.frame_type = $urandom_range(0, 1) == 1 ? FRAME_P : FRAME_I;
    desc.qp = 6'($urandom_range(0, 51));
    desc.tag = 8'($urandom);
    desc.frame_number = 16'($urandom);
    desc.rec_y_stride = 13'(width / 8 + $urandom_range(0, 3));
    chroma_stride = round8(width / 2) / 8;
    desc.rec_cb_stride = 13'(chroma_stride + $urandom_range(0, 2));
    desc.rec_cr_stride = 13'(chroma_stride + $urandom_range(0, 2));
    desc.rec_y_base = 29'((RECON_REGION + job * 32'h0004_0000) / 8 + $urandom_range(0, 511));
    desc.rec_cb_base = 29'((RECON_REGION + job * 32'h0004_0000 + 32'h0001_0000) / 8 + $urandom_range(
        0, 511));
    desc.rec_cr_base = 29'((RECON_REGION + job * 32'h0004_0000 + 32'h0002_0000) / 8 + $urandom_range(
        0, 511));
    job_table[job] = desc;

    // Write the header as the format specification lays it out
    header = '{
        8'h47,
        8'h56,
        8'd1,
        8'(desc.frame_type),
        8'(desc.qp),
        desc.tag,
        8'(width / 8),
        8'((width / 8) >> 8),
        8'(height / 8),
        8'((height / 8) >> 8),
        8'(first),
        8'(first >> 8),
        8'(count),
        8'(count >> 8),
        desc.frame_number[7:0],
        desc.frame_number[15:8]
    };
    slice_start[job] = stream.size();
    for (int index = 0; index < header_bytes; index++) stream.push_back(header[index]);

    // Draw runs of single bytes, pending 0xFF bytes, repeats and long zero runs
    first_run[job] = runs.size();
    while (payload < PAYLOAD[job]) begin
      int kind = $urandom_range(0, 99);
      item = '0;
      item.job = job_idx_t'(job);
      item.value = 8'($urandom);
      item.count = 1;
      if (kind >= 95 && PAYLOAD[job] - payload > 200) begin
        item.value = 8'h00;
        item.count = $urandom_range(100, PAYLOAD[job] - payload);
      end else if (kind >= 80) begin
        item.value = 8'hFF;
        item.count = $urandom_range(2, 40);
      end else if (kind >= 70) begin
        item.count = $urandom_range(2, 8);
      end
      if (payload == 0) item.slice_start = 1'b1;
      payload += item.count;
      if (payload >= PAYLOAD[job]) item.slice_end = 1'b1;
      repeat (item.count) stream.push_back(item.value);
      runs.push_back(item);
    end
    slice_length[job] = 16 + payload;
    while (stream.size() % 8 != 0) stream.push_back(8'h00);
    slice_end[job] = stream.size();
    slice_job[job] = job;
  endtask

  // Add one write-out beat and its expected bytes
  task automatic add_beat(int job, int ctu, comp_e comp, int x, int y, int samples);
    job_desc_t desc = job_table[job];
    int ctus_across = (PICTURE_W[job] + 31) / 32;
    int base;
    int stride;
    writeout_beat_t beat;

    case (comp)
      COMP_Y: begin
        base   = int'(desc.rec_y_base) * 8;
        stride = int'(desc.rec_y_stride) * 8;
      end
      COMP_CB: begin
        base   = int'(desc.rec_cb_base) * 8;
        stride = int'(desc.rec_cb_stride) * 8;
      end
      default: begin
        base   = int'(desc.rec_cr_base) * 8;
        stride = int'(desc.rec_cr_stride) * 8;
      end
    endcase

    beat = '0;
    beat.ctu.job = job_idx_t'(job);
    beat.ctu.addr = 11'(ctu);
    beat.ctu.x = 6'(ctu % ctus_across);
    beat.ctu.y = 6'(ctu / ctus_across);
    beat.ctu.first = ctu == int'(desc.first_ctu);
    beat.ctu.last = ctu == int'(desc.first_ctu) + int'(desc.ctu_count) - 1;
    beat.comp = comp;
    beat.x = 11'(x);
    beat.y = 11'(y);
    for (int lane = 0; lane < lanes; lane++) begin
      beat.samples[lane] = 8'($urandom);
      if (lane < samples) begin
        int address = base + y * stride + x + lane;
        beat.strobe[lane] = 1'b1;
        recon_expected[address] = beat.samples[lane];
        recon_row[address/8] = job * 65536 * 4 + int'(comp) * 65536 + y;
        recon_strobe[address/8] |= 8'(1 << (address % 8));
        recon_total[job]++;
      end
    end
    beats.push_back(beat);
  endtask

  // Send the recon of every CTU quadrant by quadrant, luma rows then Cb and Cr
  task automatic make_recon(int job);
    job_desc_t desc = job_table[job];
    int width = PICTURE_W[job];
    int height = PICTURE_H[job];
    int ctus_across = (width + 31) / 32;

    first_beat[job] = beats.size();
    for (
        int ctu = int'(desc.first_ctu); ctu < int'(desc.first_ctu) + int'(desc.ctu_count); ctu++
    ) begin
      int ctu_x = 32 * (ctu % ctus_across);
      int ctu_y = 32 * (ctu / ctus_across);
      for (int quadrant = 0; quadrant < quadrants; quadrant++) begin
        int x0 = ctu_x + 16 * (quadrant % 2);
        int y0 = ctu_y + 16 * (quadrant / 2);
        if (x0 >= width || y0 >= height) continue;
        for (int row = 0; row < 16 && y0 + row < height; row++) begin
          for (int half = 0; half < 2 && x0 + 8 * half < width; half++) begin
            add_beat(job, ctu, COMP_Y, x0 + 8 * half, y0 + row, 8);
          end
        end
        for (int comp = 1; comp <= chroma_planes; comp++) begin
          for (int row = 0; row < 8 && (y0 / 2) + row < height / 2; row++) begin
            add_beat(job, ctu, comp_e'(comp), x0 / 2, y0 / 2 + row,
                     width / 2 - x0 / 2 < 8 ? width / 2 - x0 / 2 : 8);
          end
        end
      end
      beats[$].ctu_last = 1'b1;
    end
  endtask

  // Draw the jobs of a round, starting at the ring position where the last one stopped
  task automatic start_round(int next, int position);
    round = next;
    round_start = cycle;
    runs.delete();
    beats.delete();
    if (position == 0) begin
      stream.delete();
      memory.delete();
    end else begin
      stream = stream[0:position-1];
    end
    foreach (recon_expected[address]) memory.delete(address);
    recon_expected.delete();
    recon_row.delete();
    recon_strobe.delete();
    run_index = 0;
    beat_index = 0;
    run_gap = 0;
    beat_gap = 0;
    slices_done = 0;
    full_cycles = 0;
    frozen_cycles = 0;
    host_frozen = 1'b0;
    stall_seen = ROUND_KIND[next] != ROUND_FULL;
    stall_released = ROUND_KIND[next] != ROUND_FULL;
    end_wait = 0;
    idle_cycles = 0;
    stop_state = 0;
    error_armed = 1'b0;
    error_sent = 1'b0;
    error_seen = 1'b0;
    interrupt_at = ROUND_KIND[next] == ROUND_FULL ? -1 : cycle + $urandom_range(300, 3000);
    $display("tb_gve_pack: cycle %0d, round %0d (%s) starts at ring offset %0d", cycle, next,
             ROUND_KIND[next].name(), position % RING_SIZE);
    for (int job = 0; job < jobs; job++) begin
      slice_taken[job] = -1;
      recon_acked[job] = 0;
      recon_total[job] = 0;
      make_slice(job);
      make_recon(job);
      $display(
          "tb_gve_pack: job %0d, %0dx%0d, CTUs %0d to %0d, %0d slice bytes, %0d runs, %0d recon beats",
          job, PICTURE_W[job], PICTURE_H[job], job_table[job].first_ctu,
          int'(job_table[job].first_ctu) + int'(job_table[job].ctu_count) - 1, slice_length[job],
          runs.size() - first_run[job], beats.size() - first_beat[job]);
    end
  endtask

  // Drop every transfer in flight, as the interconnect port does with the block's reset
  task automatic clear_channels();
    aw_queue.delete();
    responses[0].delete();
    responses[1].delete();
    outstanding = '{0, 0};
    issue_position = 0;
    acked_position = 0;
    host_position = 0;
    out_of_reset = 1'b0;
    run_valid <= 1'b0;
    wout_valid <= 1'b0;
    awready <= 1'b0;
    wready <= 1'b0;
    bvalid <= 1'b0;
    bid <= '0;
    bresp <= '0;
    ring_rdptr <= '0;
    stop <= 1'b0;
    flush <= 1'b0;
    last_aw_held <= 1'b0;
    last_w_held <= 1'b0;
    w_owed = 0;
    early_data.delete();
    early_strb.delete();
    early_last.delete();
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_gve_pack: seed %0d", seed);
    reset_left = 5;
    ready_bias = 50;
    lanes = 8;
    quadrants = 4;
    chroma_planes = 2;
    jobs = SLICES;
    header_bytes = 16;
  end

  // Whole testbench, one edge at a time
  always @(posedge clk) begin
    cycle <= cycle + 1;
    run_edge();
  end

  task automatic run_edge();
    if (cycle > CYCLE_LIMIT) fail($sformatf("cycle watchdog, limit of %0d cycles", CYCLE_LIMIT));

    if (reset_left > 0) begin
      // Hold the reset, then start a round at ring offset 0
      reset_left--;
      rst_n <= reset_left == 0;
      clear_channels();
      if (reset_left == 0) begin
        next_round = cycle == 4 ? 0 : round + 1;
        next_position = 0;
      end
    end else begin
      // Draw a round requested at the edge before, so that its first input comes at once
      if (next_round >= 0) begin
        start_round(next_round, next_position);
        next_round = -1;
      end
      if ($test$plusargs("trace"))
        $display(
            "trace %0d: aw %b/%b id %0d %h len %0d | w %b/%b last %b strb %b | b %b | q %0d",
            cycle,
            awvalid,
            awready,
            awid,
            awaddr,
            awlen,
            wvalid,
            wready,
            wlast,
            wstrb,
            bvalid,
            aw_queue.size()
        );

      // The cycle after the last edge that samples the reset low is still a reset cycle
      if (out_of_reset) check_outputs();
      out_of_reset = 1'b1;
      write_address();
      write_data();
      write_response();
      completion();
      interrupt();
      drive_runs();
      drive_beats();
      host();
      drive_ready();
      finish_check();
    end
  endtask

  // Cut the round short with an abort (stop, drain, flush) or a reset
  task automatic interrupt();
    if (flush) begin
      flush <= 1'b0;
      flushing = 1'b0;
      return;
    end
    if (stop && stop_release >= 0 && cycle >= stop_release) begin
      stop <= 1'b0;
      stop_release = -1;
    end
    if (interrupt_at < 0 || cycle < interrupt_at) return;
    if (ROUND_KIND[round] == ROUND_RESET) begin
      $display(
          "tb_gve_pack: cycle %0d, reset with %0d of %0d runs and %0d of %0d beats taken, %0d bursts open",
          cycle, run_index, runs.size(), beat_index, beats.size(), outstanding[0] + outstanding[1]);
      reset_left = $urandom_range(1, 4);
      rst_n <= 1'b0;
      interrupt_at = -1;
      return;
    end

    case (stop_state)
      0: begin
        // Start the abort from a write error on a recon burst, or plainly if no recon burst is left
        if (!error_armed) begin
          error_armed = 1'b1;
          return;
        end
        if (error_sent && !error_seen) return;
        if (!error_sent && cycle < interrupt_at + ERROR_WAIT) return;
        $display("tb_gve_pack: cycle %0d, stop with %0d of %0d runs and %0d of %0d beats taken",
                 cycle, run_index, runs.size(), beat_index, beats.size());
        stop <= 1'b1;
        stop_state = 1;
        stop_cycle = cycle;
      end
      1: begin
        // Only an AW already presented may still be taken once the stop is seen
        if (awvalid && !last_aw_held && cycle > stop_cycle + 1)
          fail("new AW presented during the stop");
        if (cycle > stop_cycle + STOP_LIMIT) fail("o_idle not raised after the stop");
        if (idle && aw_queue.size() == 0 && outstanding[0] == 0 && outstanding[1] == 0) begin
          stop_state = 2;
          flush_wait = $urandom_range(0, 5);
        end
      end
      default: begin
        if (awvalid && !last_aw_held) fail("new AW presented during the stop");
        if (flush_wait-- > 0) return;
        $display("tb_gve_pack: cycle %0d, flush after %0d cycles of stop, ring offset %0d", cycle,
                 cycle - stop_cycle, acked_position % RING_SIZE);
        // The coder and the store are flushed by the same pulse, so their beats stay up through it.
        // The stop stays up through the flush and while the records are written, or falls in the
        // flush cycle.
        flush <= 1'b1;
        flushing = 1'b1;
        if (STOP_LOW_AT_FLUSH[round]) begin
          stop <= 1'b0;
          stop_release = -1;
          $display("tb_gve_pack: cycle %0d, stop low in the flush cycle", cycle);
        end else begin
          stop_release = cycle + $urandom_range(1, 9);
        end
        interrupt_at = -1;
        next_round = round + 1;
        next_position = acked_position;
      end
    endcase
  endtask

  // Check the constant fields, the handshake rules and the write pointer
  task automatic check_outputs();
    bit aw_first;
    if (!bready) fail("o_axi_bready low outside reset");
    if (err_write_valid) begin
      if (!error_sent || error_seen) fail("write error reported without an error response");
      if (int'(err_write_job) != error_job || err_write_resp != error_resp || err_write_addr != error_addr)
        fail($sformatf(
             "write error of job %0d, response %0d, address %h, expected %0d, %0d, %h",
             err_write_job,
             err_write_resp,
             err_write_addr,
             error_job,
             error_resp,
             error_addr
             ));
      error_seen = 1'b1;
      $display("tb_gve_pack: cycle %0d, write error reported", cycle);
    end
    if (error_sent && !error_seen && cycle > error_cycle + ERROR_REPORT)
      fail($sformatf("write error not reported within %0d cycles", ERROR_REPORT));
    if (ring_wrptr != acked_position % RING_SIZE)
      fail($sformatf("o_ring_wrptr %0d, expected %0d", ring_wrptr, acked_position % RING_SIZE));
    if (awvalid) begin
      if (awsize != 3'd3 || awburst != 2'd1 || awcache != 4'b0011 || awprot != 3'b000)
        fail($sformatf("AW size %0d burst %0d cache %b prot %b", awsize, awburst, awcache, awprot));
      if (awid != ID_BITSTREAM && awid != ID_RECON) fail($sformatf("AW ID %0d", awid));
    end
    if (last_aw_held && (!awvalid || awid != last_awid || awaddr != last_awaddr || awlen != last_awlen))
      fail("AW changed before its handshake");
    if (last_w_held && (!wvalid || wdata != last_wdata || wstrb != last_wstrb || wlast != last_wlast))
      fail("W changed before its handshake");
    aw_first = awvalid && !last_aw_held;
    last_aw_held <= awvalid && !awready;
    last_awid <= awid;
    last_awaddr <= awaddr;
    last_awlen <= awlen;
    last_w_held <= wvalid && !wready;
    last_wdata <= wdata;
    last_wstrb <= wstrb;
    last_wlast <= wlast;

    // A burst's first W beat comes in the cycle after its AW is first presented, whether or not the
    // AW has been taken, and every beat owed is presented until WREADY takes it
    if (wvalid && w_owed == 0) fail("W beat presented before its AW");
    if (!wvalid && w_owed != 0)
      fail($sformatf("W beat not presented with %0d beats owed to AWs presented before", w_owed));
    if (aw_first) w_owed += int'(awlen) + 1;
    if (wvalid && wready) w_owed--;
  endtask

  // Check each AW against the ring position and the recon rows
  task automatic write_address();
    burst_t burst;
    int bytes;
    if (!(awvalid && awready)) return;
    idle_cycles = 0;
    burst.id = int'(awid);
    burst.addr = int'(awaddr);
    burst.beats = int'(awlen) + 1;
    burst.beat = 0;
    burst.job = -1;
    burst.position = 0;
    burst.bytes = 0;
    burst.accepted = cycle;
    bytes = 8 * burst.beats;
    if (awaddr[2:0] != 3'd0) fail($sformatf("AW address %h not 8-byte aligned", awaddr));
    if ((burst.addr % 4096) + bytes > 4096)
      fail($sformatf("AW %h, %0d beats, crosses 4 KB", awaddr, burst.beats));
    if (outstanding[burst.id] >= MAX_WRITES_PER_ID)
      fail($sformatf("more than %0d write bursts outstanding on ID %0d", MAX_WRITES_PER_ID, burst.id
           ));
    outstanding[burst.id]++;

    if (awid == ID_BITSTREAM) begin
      if (burst.beats > 16) fail($sformatf("bitstream burst of %0d beats", burst.beats));
      if (burst.addr != RING_BASE + issue_position % RING_SIZE)
        fail($sformatf(
             "bitstream AW at %h, expected the next ring position %h",
             awaddr,
             RING_BASE + issue_position % RING_SIZE
             ));
      if (issue_position + bytes > stream.size())
        fail($sformatf(
             "bitstream runs past the last slice (%0d of %0d bytes)",
             issue_position + bytes,
             stream.size()
             ));
      if (issue_position + bytes > host_position + RING_SIZE - 8)
        fail($sformatf(
             "bitstream burst of %0d bytes at offset %0d with the read pointer at %0d",
             bytes,
             issue_position % RING_SIZE,
             host_position % RING_SIZE
             ));
      burst.position = issue_position;
      issue_position += bytes;
      ring_bursts[burst.beats-1]++;
      if (burst.addr + bytes == RING_BASE + RING_SIZE) ring_wraps++;
    end else begin
      int row;
      if (!recon_row.exists(burst.addr / 8))
        fail($sformatf("recon AW at %h outside every recon row", awaddr));
      row = recon_row[burst.addr/8];
      if (!recon_row.exists(
              burst.addr / 8 + burst.beats - 1
          ) || recon_row[burst.addr/8+burst.beats-1] != row)
        fail($sformatf("recon AW at %h, %0d beats, leaves its picture row", awaddr, burst.beats));
      if (burst.beats > ((row / 65536) % 4 == 0 ? 4 : 2))
        fail($sformatf("recon burst of %0d beats at %h", burst.beats, awaddr));
      burst.job = row / (65536 * 4);

      // Count the row segments cut at a 4 KB boundary
      recon_bursts[burst.beats-1]++;
      if ((burst.addr + bytes) % 4096 == 0 && recon_row.exists(
              burst.addr / 8 + burst.beats
          ) && recon_row[burst.addr/8+burst.beats] == row)
        recon_splits++;
    end
    aw_queue.push_back(burst);

    // Hand the beats taken ahead of this AW to its burst
    while (early_data.size() != 0) begin
      take_beat(early_data.pop_front(), early_strb.pop_front(), early_last.pop_front());
    end
  endtask

  // Take W beats, keeping those that come ahead of their AW until it is taken
  task automatic write_data();
    if (!(wvalid && wready)) return;
    idle_cycles = 0;
    if (aw_queue.size() == 0) begin
      early_data.push_back(wdata);
      early_strb.push_back(wstrb);
      early_last.push_back(wlast);
      w_early++;
      return;
    end
    take_beat(wdata, wstrb, wlast);
  endtask

  // Check a W beat against the oldest AW owed data
  task automatic take_beat(logic [63:0] beat_data, logic [7:0] beat_strb, logic beat_last);
    int address;
    address = aw_queue[0].addr + 8 * aw_queue[0].beat;
    if (beat_last != (aw_queue[0].beat == aw_queue[0].beats - 1))
      fail($sformatf("WLAST %0d on beat %0d of %0d", beat_last, aw_queue[0].beat, aw_queue[0].beats
           ));

    if (aw_queue[0].id == int'(ID_BITSTREAM)) begin
      int position = aw_queue[0].position + 8 * aw_queue[0].beat;
      if (beat_strb != 8'hFF) fail($sformatf("bitstream strobes %b", beat_strb));
      for (int lane = 0; lane < lanes; lane++) begin
        if (beat_data[8*lane+:8] != stream[position+lane])
          fail($sformatf(
               "ring byte %0d is %h, expected %h",
               position + lane,
               beat_data[8*lane+:8],
               stream[position+lane]
               ));
        memory[address+lane] = beat_data[8*lane+:8];
      end
    end else begin
      if (beat_strb != recon_strobe[address/8])
        fail($sformatf(
             "recon strobes %b at %h, expected %b", beat_strb, address, recon_strobe[address/8]));
      for (int lane = 0; lane < lanes; lane++) begin
        if (!beat_strb[lane]) continue;
        if (beat_data[8*lane+:8] != recon_expected[address+lane])
          fail($sformatf(
               "recon byte at %h is %h, expected %h",
               address + lane,
               beat_data[8*lane+:8],
               recon_expected[address+lane]
               ));
        memory[address+lane] = beat_data[8*lane+:8];
        aw_queue[0].bytes++;
      end
    end

    aw_queue[0].beat++;
    if (aw_queue[0].beat == aw_queue[0].beats) begin
      response_t response;
      response.due = cycle +
          ($urandom_range(0, 9) == 0 ? $urandom_range(20, 80) : $urandom_range(0, 6));
      response.bytes = aw_queue[0].id == int'(ID_BITSTREAM) ? 8 * aw_queue[0].beats : aw_queue[0].bytes;
      response.job = aw_queue[0].job;
      response.addr = aw_queue[0].addr;
      responses[aw_queue[0].id].push_back(response);
      void'(aw_queue.pop_front());
    end
  endtask

  // Answer each ID in order, the two IDs in any order, OKAY or EXOKAY
  task automatic write_response();
    if (bvalid && bready) begin
      int id = int'(bid);
      response_t response = responses[id].pop_front();
      idle_cycles = 0;
      outstanding[id]--;
      if (id == int'(ID_BITSTREAM)) acked_position += response.bytes;
      else recon_acked[response.job] += response.bytes;
      bvalid <= 1'b0;
    end
    if (!bvalid || bready) begin
      int pick = $urandom_range(0, 1);
      bit sent = 1'b0;
      for (int step = 0; step < 2 && !sent; step++) begin
        int id = (pick + step) % 2;
        if (responses[id].size() != 0 && responses[id][0].due <= cycle && $urandom_range(
                0, 3
            ) != 0) begin
          bvalid <= 1'b1;
          bid <= 2'(id);
          bresp <= $urandom_range(0, 4) == 0 ? RESP_EXOKAY : RESP_OKAY;
          sent = 1'b1;

          // Fail the first recon burst answered once the error is armed
          if (error_armed && !error_sent && id == int'(ID_RECON)) begin
            error_sent  = 1'b1;
            error_cycle = cycle;
            error_job   = responses[id][0].job;
            error_addr  = responses[id][0].addr;
            error_resp  = $urandom_range(0, 1) == 0 ? RESP_SLVERR : RESP_DECERR;
            bresp <= error_resp;
            $display("tb_gve_pack: cycle %0d, %s on the recon burst at %h of job %0d", cycle,
                     error_resp == RESP_SLVERR ? "SLVERR" : "DECERR", error_addr, error_job);
          end
        end
      end
    end
  endtask

  // Check each completion against the slice and the recon written before it
  task automatic completion();
    int job;
    if (!done_valid) return;
    idle_cycles = 0;
    if (error_sent) begin
      $display(
          "tb_gve_pack: cycle %0d, job %0d done with status %0d after the write error, not checked",
          cycle, done_job, done_status);
      return;
    end
    if (slices_done >= SLICES) fail("completion after the last slice");
    job = slice_job[slices_done];
    if (int'(done_job) != job)
      fail($sformatf("completion of job %0d, expected job %0d", done_job, job));
    if (done_status != JOB_OK)
      fail($sformatf("job %0d completed with status %0d", job, done_status));
    if (done_length != slice_length[job])
      fail($sformatf("job %0d length %0d, expected %0d", job, done_length, slice_length[job]));
    if (done_offset != slice_start[job] % RING_SIZE)
      fail($sformatf(
           "job %0d offset %0d, expected %0d", job, done_offset, slice_start[job] % RING_SIZE));
    if (acked_position < slice_end[job])
      fail($sformatf(
           "job %0d completed with %0d of its %0d slice bytes answered",
           job,
           acked_position - slice_start[job],
           slice_end[job] - slice_start[job]
           ));
    if (recon_acked[job] != recon_total[job])
      fail($sformatf(
           "job %0d completed with %0d of its %0d recon bytes answered",
           job,
           recon_acked[job],
           recon_total[job]
           ));
    $display("tb_gve_pack: cycle %0d, job %0d done, offset %0d, length %0d, %0d recon bytes",
             cycle, job, done_offset, done_length, recon_total[job]);
    slices_done++;
  endtask

  // Offer the byte runs with random gaps
  task automatic drive_runs();
    if (flushing) return;
    if (!flush) begin
      if (run_valid && run_ready) begin
        idle_cycles = 0;
        if (run.slice_end) slice_taken[int'(run.job)] = cycle;
        run_index++;
        run_gap = $urandom_range(0, 5) == 0 ? $urandom_range(1, 6) : 0;
      end
      if (run_valid && !run_ready) return;
    end
    if (run_gap > 0 || run_index >= runs.size()) begin
      run_gap--;
      run_valid <= 1'b0;
      return;
    end
    run_valid <= 1'b1;
    run <= runs[run_index];
    if (!stall_released && run_index >= first_run[STALL_SLICE]) host_frozen = 1'b1;
  endtask

  function automatic bit recon_complete();
    for (int job = STALL_SLICE; job < jobs; job++) begin
      if (recon_acked[job] != recon_total[job]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit trail_held();
    int job;
    if (beat_index >= beats.size() || !beats[beat_index].ctu_last || !beats[beat_index].ctu.last)
      return 1'b0;
    job = int'(beats[beat_index].ctu.job);
    return TRAILING[job] && (slice_taken[job] < 0 || cycle < slice_taken[job] + TRAIL);
  endfunction

  // Offer the recon beats with random gaps, holding the stall slice's recon until the ring is full
  task automatic drive_beats();
    if (flushing) return;
    if (!flush) begin
      if (wout_valid && wout_ready) begin
        idle_cycles = 0;
        beat_index++;
        beat_gap = $urandom_range(0, 7) == 0 ? $urandom_range(1, 4) : 0;
      end
      if (wout_valid && !wout_ready) return;
    end
    if (beat_gap > 0 || beat_index >= beats.size() ||
        (beat_index >= first_beat[STALL_SLICE] && !stall_seen && !stall_released) || trail_held()) begin
      beat_gap--;
      wout_valid <= 1'b0;
      return;
    end
    wout_valid <= 1'b1;
    wout <= beats[beat_index];
  endtask

  // Read the ring behind the write pointer and move the read pointer forward
  task automatic host();
    int target;
    if (host_frozen) begin
      // Count the cycles in which not even a 16-beat burst fits in the ring
      if (host_position + RING_SIZE - 8 - issue_position < FULL_ROOM) full_cycles++;
      else full_cycles = 0;
      if (full_cycles >= STALL_FULL && !stall_seen) begin
        stall_seen = 1'b1;
        $display(
            "tb_gve_pack: cycle %0d, ring held with %0d of %0d bytes unread, recon of job %0d starts",
            cycle, issue_position - host_position, RING_SIZE, STALL_SLICE);
      end
      // Release only once the recon of every later job is in as well, so that several jobs wait on the ring
      if (full_cycles >= STALL_RELEASE && recon_complete()) begin
        host_frozen = 1'b0;
        stall_released = 1'b1;
        $display(
            "tb_gve_pack: cycle %0d, recon of jobs %0d to %0d written behind the full ring, ring released",
            cycle, STALL_SLICE, SLICES - 1);
      end
      return;
    end
    if (acked_position <= host_position || $urandom_range(0, 7) != 0) return;
    target = $urandom_range(0, 1) == 0 ? acked_position :
        host_position + 8 * $urandom_range(1, (acked_position - host_position) / 8);
    for (int position = host_position; position < target; position++) begin
      int address = RING_BASE + position % RING_SIZE;
      if (!memory.exists(address) || memory[address] != stream[position])
        fail($sformatf("ring byte %0d at %h differs from the slice", position, address));
    end
    host_position = target;
    ring_rdptr <= target % RING_SIZE;
  endtask

  // Draw AWREADY and WREADY, with stretches of heavy backpressure
  task automatic drive_ready();
    if ($urandom_range(0, 199) == 0)
      ready_bias <= $urandom_range(0, 3) == 0 ? 5 : $urandom_range(40, 100);
    awready <= $urandom_range(1, 100) <= ready_bias;
    wready  <= $urandom_range(1, 100) <= ready_bias;
  endtask

  // End a round once every job is done and the memory holds every recon byte
  task automatic finish_check();
    idle_cycles++;
    if (idle_cycles > WATCHDOG)
      fail($sformatf(
           "watchdog, no handshake for %0d cycles (%0d of %0d runs, %0d of %0d beats, %0d jobs done)",
           WATCHDOG,
           run_index,
           runs.size(),
           beat_index,
           beats.size(),
           slices_done
           ));
    if (host_frozen) frozen_cycles++;
    if (frozen_cycles > WATCHDOG)
      fail($sformatf(
           "watchdog, recon of jobs %0d to %0d not written while the ring is full",
           STALL_SLICE,
           SLICES - 1
           ));
    if (ROUND_KIND[round] != ROUND_FULL) return;
    if (slices_done < SLICES || aw_queue.size() != 0 || outstanding[0] != 0 || outstanding[1] != 0)
      return;
    end_wait++;
    if (end_wait < 16) return;
    if (!idle) fail("o_idle low with every job done");
    if (run_index != runs.size() || beat_index != beats.size())
      fail("jobs done before every input was taken");
    foreach (recon_expected[address])
      if (!memory.exists(address) || memory[address] != recon_expected[address])
        fail($sformatf("recon byte at %h missing or wrong at the end", address));
    $display("tb_gve_pack: cycle %0d, round %0d done, %0d recon bytes, ring at offset %0d", cycle,
             round, recon_expected.size(), acked_position % RING_SIZE);
    if (round + 1 < ROUNDS) begin
      next_round = round + 1;
      next_position = acked_position;
      return;
    end
    $display("tb_gve_pack: %0d cycles, %0d rounds", cycle, ROUNDS);
    $display("tb_gve_pack: recon bursts of 1 to 4 beats: %0d %0d %0d %0d, %0d cut at 4 KB",
             recon_bursts[0], recon_bursts[1], recon_bursts[2], recon_bursts[3], recon_splits);
    $display(
        "tb_gve_pack: bitstream bursts of 1, 2 to 15 and 16 beats: %0d %0d %0d, %0d ending at the ring end",
        ring_bursts[0], ring_bursts.sum() - ring_bursts[0] - ring_bursts[15], ring_bursts[15],
        ring_wraps);
    $display("tb_gve_pack: %0d W beats taken before their AW", w_early);
    if (recon_splits == 0 || ring_wraps == 0 || recon_bursts[1] == 0)
      fail("no recon row cut at 4 KB, no ring wrap or no two-beat recon burst in the run");
    if (w_early == 0) fail("no W beat taken before its AW in the run");
    $display("PASS tb_gve_pack");
    $finish;
  endtask

endmodule
