// Arithmetic coder testbench

module tb_gve_cabac
  import gve_pkg::*;
  import gve_dpi_pkg::*;
#(
    parameter int FF_CARRY = 0,
    parameter int SEED = 1,
    parameter int WATCHDOG_CYCLES = 4000000
);

  localparam int RATE_BINS = 20000;
  localparam int RATE_SKIP = 2000;
  localparam int BYPASS_RATE_BEATS = 8000;

  typedef struct {
    job_idx_t job;
    int unsigned min_run;
    byte unsigned run_value;
    byte unsigned bytes[$];
  } slice_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic bin_valid = 1'b0;
  logic bin_ready;
  bin_t bin = '0;
  logic run_valid;
  logic run_ready = 1'b0;
  byte_run_t run;

  gve_cabac u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_bin_valid(bin_valid),
      .o_bin_ready(bin_ready),
      .i_bin      (bin),
      .o_run_valid(run_valid),
      .i_run_ready(run_ready),
      .o_run      (run)
  );

  always #5 clk = ~clk;

  bin_t stimulus[$];
  int expected_range[$];
  slice_t slices[$];

  int errors = 0;
  longint unsigned cycle = 0;
  int gap_percent = 0;
  int ready_percent = 100;
  int slices_done = 0;
  int byte_index = 0;
  int unsigned max_run = 0;
  byte unsigned max_run_value = 0;
  int unsigned run_beats = 0;
  int unsigned bins_checked = 0;
  longint unsigned bytes_checked = 0;
  job_idx_t slice_job = '0;
  logic stop_drive = 1'b0;
  logic discard = 1'b0;
  logic quiet_check = 1'b0;
  logic ready_check = 1'b0;

  // Input counters for the rate measurement
  int unsigned accepted = 0;
  longint unsigned rate_start_cycle = 0;
  longint unsigned rate_end_cycle = 0;
  int rate_from = -1;
  int rate_to = -1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Model and stimulus helpers
  function automatic bin_t make_bin(input bin_kind_e kind, input logic start);
    bin_t b;
    b = '0;
    b.kind = kind;
    b.ctx_reset = start;
    b.ctu.job = slice_job;
    b.ctu.addr = CTU_ADDR_W'($urandom);
    b.ctu.x = CTU_COORD_W'($urandom);
    b.ctu.y = CTU_COORD_W'($urandom);
    return b;
  endfunction

  task automatic start_slice(input int unsigned min_run);
    slice_t s;
    slice_job = job_idx_t'($urandom);
    s.job = slice_job;
    s.min_run = min_run;
    slices.push_back(s);
    gve_dpi_cabac_reset();
  endtask

  task automatic add_ctx(input int ctx, input logic value, input logic start);
    bin_t b;
    b = make_bin(BIN_CTX, start);
    b.ctx = ctx_idx_t'(ctx);
    b.value = value;
    stimulus.push_back(b);
    gve_dpi_cabac_ctx(ctx, int'(value));
    expected_range.push_back(gve_dpi_cabac_range());
  endtask

  task automatic add_bypass(input int count, input logic [3:0] bits, input logic start);
    bin_t b;
    b = make_bin(BIN_BYPASS, start);
    b.bypass_count = 3'(count);
    // Fill the unused low lanes with noise, which the coder must ignore
    b.bypass = (bits << (4 - count)) | (4'($urandom) & (4'hF >> count));
    stimulus.push_back(b);
    for (int i = count - 1; i >= 0; i--) gve_dpi_cabac_bypass(int'(bits[i]));
    expected_range.push_back(gve_dpi_cabac_range());
  endtask

  task automatic add_term(input logic value, input logic start);
    bin_t b;
    b = make_bin(BIN_TERM, start);
    b.value = value;
    stimulus.push_back(b);
    gve_dpi_cabac_term(int'(value));
    expected_range.push_back(gve_dpi_cabac_range());
    if (value) begin
      int count;
      count = gve_dpi_cabac_byte_count();
      for (int i = 0; i < count; i++) slices[$].bytes.push_back(8'(gve_dpi_cabac_byte(i)));
    end
  endtask

  // Build one random slice of CTUs with the given value bias
  task automatic random_slice(input int ctus, input int items, input int bias);
    int   last_ctx;
    logic start;
    start_slice(0);
    start = 1'b1;
    last_ctx = 0;
    for (int c = 0; c < ctus; c++) begin
      int length;
      length = $urandom_range(items);
      for (int i = 0; i < length; i++) begin
        int pick;
        pick = $urandom_range(99);
        if (pick < 55) begin
          int   ctx;
          logic value;
          ctx   = ($urandom_range(99) < 30) ? last_ctx : $urandom_range(NUM_CTX - 1);
          value = ($urandom_range(99) < bias);
          add_ctx(ctx, value, start);
          last_ctx = ctx;
        end else if (pick < 92) begin
          add_bypass($urandom_range(1, 4), 4'($urandom), start);
        end else begin
          add_term(1'b0, start);
        end
        start = 1'b0;
      end
      add_term(c == ctus - 1, start);
      start = 1'b0;
    end
  endtask

  function automatic logic lands_on_boundary(input int distance, input int range, input int lanes);
    int probe;
    probe = distance;
    for (int i = 0; i < lanes; i++) begin
      if (2 * probe == range) return 1'b1;
      probe = (2 * probe > range) ? 2 * probe - range : 2 * probe;
    end
    return 1'b0;
  endfunction

  // Take one step of a carry chain. The distance from the interval bottom to
  // a boundary above it steers each bin so that the boundary stays strictly
  // inside the interval, which keeps every written byte a pending 0xFF.
  // A bypass group that would land on the boundary is replaced by a context bin.
  int chain_written;

  task automatic chain_step(inout int distance, inout int coder_bits, inout logic start,
                            input int lanes, input int ctx_percent);
    int range;
    int shifted;
    range = gve_dpi_cabac_range();
    if (distance <= 0 || distance >= range) begin
      $display("FAIL tb_gve_cabac: chain distance %0d left the range %0d", distance, range);
      $fatal(1, "carry chain construction broke");
    end
    shifted = 0;
    if ($urandom_range(99) < ctx_percent || lands_on_boundary(distance, range, lanes)) begin
      int   ctx;
      int   prob;
      int   lps;
      int   mps_range;
      logic mps;
      ctx = $urandom_range(NUM_CTX - 1);
      prob = gve_dpi_cabac_ctx_prob(ctx);
      mps = prob >= 16384;
      lps = ((((mps ? 32768 - prob : prob) >> 7) * (range >> 5)) >> 3) + 4;
      mps_range = range - lps;
      if (distance == mps_range) return;
      if (distance < mps_range) begin
        range = mps_range;
        add_ctx(ctx, mps, start);
      end else begin
        distance = distance - mps_range;
        range = lps;
        add_ctx(ctx, !mps, start);
      end
      while (range < 256) begin
        range = 2 * range;
        distance = 2 * distance;
        shifted++;
      end
    end else begin
      logic [3:0] group;
      group = '0;
      for (int i = 0; i < lanes; i++) begin
        if (2 * distance >= range) begin
          group = {group[2:0], 1'b1};
          distance = 2 * distance - range;
        end else begin
          group = {group[2:0], 1'b0};
          distance = 2 * distance;
        end
      end
      add_bypass(lanes, group, start);
      shifted = lanes;
    end
    start = 1'b0;
    coder_bits -= shifted;
    if (coder_bits < 12) begin
      coder_bits += 8;
      chain_written++;
    end
  endtask

  // Build a slice with a run of about chain_bytes pending 0xFF bytes, ended
  // by a bypass bin that crosses the boundary (carry), one that drops below it
  // (no carry), or a terminating 1 placed where the flush sees the carry.
  typedef enum {
    END_CARRY,
    END_NO_CARRY,
    END_TERM
  } chain_end_e;

  task automatic carry_chain_slice(input int chain_bytes, input chain_end_e ending, input int lanes,
                                   input int ctx_percent);
    int   distance;
    int   coder_bits;
    int   steps;
    logic start;
    start_slice(chain_bytes - 2);
    distance = 256;
    coder_bits = 23;
    start = 1'b1;
    chain_written = 0;
    while (chain_written < chain_bytes) chain_step(distance, coder_bits, start, lanes, ctx_percent);

    // Line the terminating bin up with a write-out, so that it writes no byte
    steps = 0;
    while (ending == END_TERM && coder_bits != 19 && steps < 200) begin
      chain_step(distance, coder_bits, start, 1, ctx_percent);
      steps++;
    end

    // Settle the boundary
    case (ending)
      END_CARRY: begin
        while (2 * distance >= gve_dpi_cabac_range()) chain_step(distance, coder_bits, start, 1, 0);
        add_bypass(1, 4'd1, 1'b0);
        slices[$].run_value = 8'h00;
      end
      END_NO_CARRY: begin
        while (2 * distance < gve_dpi_cabac_range()) chain_step(distance, coder_bits, start, 1, 0);
        add_bypass(1, 4'd0, 1'b0);
        slices[$].run_value = 8'hFF;
      end
      default: begin
        slices[$].run_value = (distance <= gve_dpi_cabac_range() - 2) ? 8'h00 : 8'hFF;
        add_term(1'b1, 1'b0);
      end
    endcase
    if (ending != END_TERM) begin
      for (int i = 0; i < 200; i++) begin
        if ($urandom_range(1) != 0) add_ctx($urandom_range(NUM_CTX - 1), 1'($urandom), 1'b0);
        else add_bypass($urandom_range(1, 4), 4'($urandom), 1'b0);
      end
      add_term(1'b1, 1'b0);
    end
  endtask

  // Drive the stimulus queue with random gaps
  task automatic drive();
    while (stimulus.size() != 0 && !stop_drive) begin
      if (gap_percent != 0 && $urandom_range(99) < gap_percent) begin
        bin_valid <= 1'b0;
        @(posedge clk);
      end else begin
        bin_valid <= 1'b1;
        bin <= stimulus.pop_front();
        @(posedge clk);
        while (!bin_ready && !stop_drive) @(posedge clk);
      end
    end
    bin_valid <= 1'b0;
  endtask

  task automatic wait_slices();
    while (slices.size() != 0 && errors < 20) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // Random output backpressure and cycle count
  always @(posedge clk) begin
    cycle <= cycle + 1;
    run_ready <= ($urandom_range(99) < ready_percent);
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL tb_gve_cabac: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Count the corner cases reached
  int unsigned cover_forward = 0;
  int unsigned cover_write_carry = 0;
  int unsigned cover_flush_carry = 0;
  int unsigned cover_flush_after_write = 0;
  int unsigned cover_flush_empty = 0;
  int unsigned cover_stall = 0;

  always @(posedge clk) begin
    if (rst_n && !discard) begin
      if (u_dut.u_ctx.i_load && u_dut.u_ctx.write_back && !bin.ctx_reset &&
          u_dut.u_ctx.ctx_r == bin.ctx)
        cover_forward++;
      if (u_dut.u_carry.coded && u_dut.u_carry.i_op.write_out && u_dut.u_carry.lead_carry)
        cover_write_carry++;
      if (u_dut.u_carry.o_group_valid && u_dut.u_carry.i_op.flush) begin
        if (u_dut.u_carry.i_op.carry) cover_flush_carry++;
        if (u_dut.u_carry.o_group.second_valid) cover_flush_after_write++;
        if (!u_dut.u_carry.o_group.first_valid) cover_flush_empty++;
      end
      if (bin_valid && !bin_ready) cover_stall++;
    end
  end

  // Count accepted bins for the rate measurement
  always @(posedge clk) begin
    if (rst_n && bin_valid && bin_ready) begin
      accepted <= accepted + 1;
      if (int'(accepted) == rate_from) rate_start_cycle <= cycle;
      if (int'(accepted) == rate_to) rate_end_cycle <= cycle;
    end
  end

  // Compare the range after every coded beat with the model
  always @(posedge clk) begin
    if (rst_n && !discard && u_dut.u_range.coded) begin
      if (expected_range.size() == 0) begin
        fail("bin coded with no expected range");
      end else begin
        int want;
        want = expected_range.pop_front();
        if (int'(u_dut.u_range.range_coded) != want)
          fail($sformatf("range %0d, model %0d", u_dut.u_range.range_coded, want));
        if (u_dut.u_range.range_coded < 9'd256 || u_dut.u_range.range_coded > 9'd510)
          fail($sformatf("range %0d outside 256..510", u_dut.u_range.range_coded));
        bins_checked++;
      end
    end
  end

  // Expand the output runs and compare them with the model bytes
  always @(posedge clk) begin
    if (quiet_check && run_valid) fail("output valid in reset or right after a flush");
    if (ready_check && bin_ready) fail("input ready in reset");
    if (rst_n && !discard && run_valid && run_ready) begin
      if (slices.size() == 0) begin
        fail("output beat with no slice expected");
      end else begin
        if (run.job != slices[0].job)
          fail($sformatf("job %0d, expected %0d", run.job, slices[0].job));
        if (run.count > 1) run_beats++;
        if (run.count > max_run) begin
          max_run = run.count;
          max_run_value = run.value;
        end
        for (longint unsigned i = 0; i < longint'(run.count); i++) begin
          if (byte_index >= slices[0].bytes.size()) begin
            fail($sformatf(
                 "slice %0d: byte %0d beyond the model's %0d",
                 slices_done,
                 byte_index,
                 slices[0].bytes.size()
                 ));
            break;
          end
          if (run.value != slices[0].bytes[byte_index])
            fail($sformatf(
                 "slice %0d byte %0d: %02h, model %02h",
                 slices_done,
                 byte_index,
                 run.value,
                 slices[0].bytes[byte_index]
                 ));
          byte_index++;
        end
        bytes_checked += longint'(run.count);
        if (run.slice_end) begin
          if (byte_index != slices[0].bytes.size())
            fail($sformatf(
                 "slice %0d ended after %0d bytes, model %0d",
                 slices_done,
                 byte_index,
                 slices[0].bytes.size()
                 ));
          if (max_run < slices[0].min_run)
            fail($sformatf(
                 "slice %0d: longest run %0d, expected at least %0d",
                 slices_done,
                 max_run,
                 slices[0].min_run
                 ));
          if (slices[0].min_run != 0) begin
            $display("slice %0d: %0d bytes, longest run beat %0d bytes of %02h", slices_done,
                     byte_index, max_run, max_run_value);
            if (max_run_value != slices[0].run_value)
              fail($sformatf(
                   "slice %0d: long run of %02h, expected %02h",
                   slices_done,
                   max_run_value,
                   slices[0].run_value
                   ));
          end
          void'(slices.pop_front());
          slices_done++;
          byte_index = 0;
          max_run = 0;
          if (slices_done % 20 == 0) $display("%0d slices checked", slices_done);
        end
      end
    end
  end

  // Run one batch of slices to completion
  task automatic run_batch(input string name);
    int count;
    count = slices.size();
    $display("phase %s: %0d slices, %0d beats, gaps %0d%%, ready %0d%%", name, count,
             stimulus.size(), gap_percent, ready_percent);
    drive();
    wait_slices();
  endtask

  task automatic random_phase(input string name, input int count);
    for (int s = 0; s < count; s++) begin
      int pick;
      pick = $urandom_range(9);
      if (pick == 0) begin
        carry_chain_slice($urandom_range(20, 200), chain_end_e'($urandom_range(2)), $urandom_range(
                          1, 4), $urandom_range(50));
      end else begin
        int bias;
        bias = (pick < 4) ? 50 : (pick < 6) ? 90 : (pick < 8) ? 10 : 97;
        random_slice($urandom_range(1, 6), 300, bias);
      end
    end
    run_batch(name);
  endtask

  task automatic tiny_phase();
    for (int s = 0; s < 12; s++) begin
      start_slice(0);
      for (int i = 0; i < s; i++) begin
        if ($urandom_range(1) != 0) add_ctx($urandom_range(NUM_CTX - 1), 1'($urandom), i == 0);
        else add_bypass($urandom_range(1, 4), 4'($urandom), i == 0);
      end
      add_term(1'b1, s == 0);
    end
    run_batch("tiny slices");
  endtask

  task automatic rate_phase();
    real  rate;
    logic start;
    start_slice(0);
    start = 1'b1;
    for (int i = 0; i < RATE_BINS; i++) begin
      int ctx;
      ctx = ($urandom_range(99) < 40) ? 25 : $urandom_range(NUM_CTX - 1);
      add_ctx(ctx, ($urandom_range(99) < 70), start);
      start = 1'b0;
    end
    add_term(1'b1, 1'b0);
    gap_percent = 0;
    ready_percent = 100;
    rate_from = int'(accepted) + RATE_SKIP;
    rate_to = int'(accepted) + RATE_BINS - RATE_SKIP;
    run_batch("context rate");
    rate = real'(rate_to - rate_from) / real'(rate_end_cycle - rate_start_cycle);
    $display("context bins per cycle %.3f over %0d bins", rate, rate_to - rate_from);
    if (rate < 1.0) fail($sformatf("context bin rate %.3f below 1.0", rate));
  endtask

  task automatic bypass_rate_phase();
    real rate;
    start_slice(0);
    for (int i = 0; i < BYPASS_RATE_BEATS; i++) add_bypass(4, 4'($urandom), i == 0);
    add_term(1'b1, 1'b0);
    rate_from = int'(accepted) + RATE_SKIP;
    rate_to   = int'(accepted) + BYPASS_RATE_BEATS - RATE_SKIP;
    run_batch("bypass rate");
    rate = 4.0 * real'(rate_to - rate_from) / real'(rate_end_cycle - rate_start_cycle);
    $display("bypass bins per cycle %.3f", rate);
    if (rate < 4.0) fail($sformatf("bypass bin rate %.3f below 4.0", rate));
  endtask

  // Interrupt a slice in mid-traffic with a reset or a flush
  task automatic interrupt_phase(input logic use_reset);
    random_slice(6, 300, 50);
    $display("phase %s in traffic: %0d beats", use_reset ? "reset" : "flush", stimulus.size());
    stop_drive = 1'b0;
    fork
      drive();
    join_none
    repeat ($urandom_range(20, stimulus.size() / 2)) @(posedge clk);
    discard = 1'b1;
    stop_drive = 1'b1;
    $display("interrupted with %0d beats not yet sent", stimulus.size());
    if (use_reset) rst_n <= 1'b0;
    else flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    quiet_check <= 1'b1;
    ready_check <= use_reset;
    repeat (use_reset ? 3 : 1) @(posedge clk);
    quiet_check <= 1'b0;
    ready_check <= 1'b0;
    rst_n <= 1'b1;
    stimulus.delete();
    expected_range.delete();
    slices.delete();
    byte_index = 0;
    max_run = 0;
    stop_drive = 1'b0;
    discard = 1'b0;
  endtask

  initial begin
    process::self().srandom(SEED);
    if (FF_CARRY != 0) $display("tb_gve_cabac: seed %0d, carry chains", SEED);
    else $display("tb_gve_cabac: seed %0d, random streams", SEED);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (FF_CARRY != 0) begin
      carry_chain_slice(3000, END_CARRY, 4, 0);
      carry_chain_slice(3000, END_NO_CARRY, 4, 0);
      carry_chain_slice(3000, END_TERM, 4, 0);
      carry_chain_slice(500, END_CARRY, 1, 0);
      carry_chain_slice(2000, END_CARRY, 4, 30);
      carry_chain_slice(2000, END_NO_CARRY, 2, 60);
      carry_chain_slice(2000, END_TERM, 3, 40);
      run_batch("short chains");
      gap_percent   = 10;
      ready_percent = 40;
      carry_chain_slice(20000, END_CARRY, 4, 20);
      carry_chain_slice(40000, END_NO_CARRY, 3, 0);
      carry_chain_slice(30000, END_TERM, 4, 0);
      run_batch("long chains");
    end else begin
      gap_percent   = 20;
      ready_percent = 100;
      tiny_phase();
      random_phase("random", 40);
      gap_percent   = 0;
      ready_percent = 60;
      random_phase("backpressure", 40);
      rate_phase();
      bypass_rate_phase();
      gap_percent   = 10;
      ready_percent = 8;
      random_phase("heavy backpressure", 20);
      gap_percent   = 5;
      ready_percent = 70;
      interrupt_phase(1'b1);
      random_phase("after reset", 10);
      interrupt_phase(1'b0);
      random_phase("after flush", 10);
    end

    if (expected_range.size() != 0) fail($sformatf("%0d bins never coded", expected_range.size()));
    $display("reached: %0d forwards, %0d write-out carries, %0d flush carries,", cover_forward,
             cover_write_carry, cover_flush_carry);
    $display("         %0d flushes behind a write-out, %0d flushes with no byte, %0d input stalls",
             cover_flush_after_write, cover_flush_empty, cover_stall);
    if (FF_CARRY == 0 && (cover_forward == 0 || cover_write_carry == 0 || cover_flush_carry == 0 ||
        cover_flush_after_write == 0 || cover_flush_empty == 0 || cover_stall == 0 ||
        run_beats == 0))
      fail("a corner case was never reached");
    $display("checked %0d beats, %0d bytes, %0d slices, %0d run beats", bins_checked,
             bytes_checked, slices_done, run_beats);
    if (errors == 0 && slices.size() == 0) $display("PASS tb_gve_cabac");
    else $display("FAIL tb_gve_cabac: %0d errors, %0d slices left", errors, slices.size());
    $finish;
  end

endmodule
