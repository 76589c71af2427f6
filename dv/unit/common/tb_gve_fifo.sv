// gve_fifo testbench

module tb_gve_fifo #(
    parameter int DEPTH  = 5,
    parameter int CYCLES = 20000,
    parameter int SEED   = 1
);

  localparam int WIDTH = 16;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   flush = 1'b0;
  logic                   push_valid = 1'b0;
  logic                   push_ready;
  logic [      WIDTH-1:0] push_data = '0;
  logic                   pop_valid;
  logic                   pop_ready = 1'b0;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  gve_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  always #5 clk = ~clk;

  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int full_cycles = 0;
  int empty_cycles = 0;
  int flushes = 0;
  int push_percent = 50;
  int pop_percent = 50;
  logic in_reset = 1'b1;
  logic stalled = 1'b0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0t: %s", $time, message);
  endtask

  // Check the occupancy and predict the transfers at the next rising edge
  task automatic check_cycle();
    stalled = push_valid && !push_ready && !flush;
    if (count != COUNT_WIDTH'(expected.size())) begin
      fail($sformatf("count %0d, expected %0d", count, expected.size()));
    end
    if (pop_valid != (expected.size() != 0)) begin
      fail($sformatf("pop_valid %0b with %0d entries", pop_valid, expected.size()));
    end
    if (!in_reset && push_ready != (expected.size() < DEPTH)) begin
      fail($sformatf("push_ready %0b with %0d entries", push_ready, expected.size()));
    end
    if (expected.size() == DEPTH) full_cycles++;
    if (expected.size() == 0) empty_cycles++;

    if (pop_valid && pop_ready) begin
      pops++;
      if (expected.size() == 0) begin
        fail("pop from an empty model");
      end else begin
        if (pop_data != expected[0]) begin
          fail($sformatf("popped %h, expected %h", pop_data, expected[0]));
        end
        void'(expected.pop_front());
      end
    end

    if (push_valid && push_ready) begin
      pushes++;
      expected.push_back(push_data);
    end

    if (flush) begin
      flushes++;
      expected.delete();
    end
  endtask

  // Drive the next cycle's inputs, holding a stalled push
  task automatic drive_cycle();
    if (!stalled) begin
      push_valid = ($urandom_range(99) < push_percent);
      push_data  = WIDTH'($urandom);
    end
    pop_ready = ($urandom_range(99) < pop_percent);
    flush = ($urandom_range(999) < 3);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (cycles) @(negedge clk);
    expected.delete();
    rst_n = 1'b1;
  endtask

  initial begin
    void'($urandom(SEED));
    $display("tb_gve_fifo: DEPTH %0d, %0d cycles, seed %0d", DEPTH, CYCLES, SEED);

    // Reset
    apply_reset(4);

    // Push in the first cycle after reset and expect it to wait
    push_valid = 1'b1;
    push_data  = 16'h1234;
    if (push_ready) fail("push accepted in the first cycle after reset");
    check_cycle();
    in_reset = 1'b0;

    // Run random traffic in phases that favour full and empty
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      case ((cycle / 2000) % 4)
        0: begin
          push_percent = 50;
          pop_percent  = 50;
        end
        1: begin
          push_percent = 90;
          pop_percent  = 20;
        end
        2: begin
          push_percent = 20;
          pop_percent  = 90;
        end
        default: begin
          push_percent = 100;
          pop_percent  = 100;
        end
      endcase

      @(negedge clk);

      // Reset in mid-traffic, then push in the first cycle after it
      if (cycle == CYCLES / 2) begin
        $display("tb_gve_fifo: reset in mid-traffic after %0d pushes", pushes);
        flush = 1'b0;
        apply_reset(3);
        push_valid = 1'b1;
        if (push_ready) fail("push accepted in the first cycle after reset");
        in_reset = 1'b1;
        check_cycle();
        in_reset = 1'b0;
        continue;
      end

      drive_cycle();
      check_cycle();
    end

    $display("tb_gve_fifo: %0d pushes, %0d pops, %0d flushes, %0d full cycles, %0d empty cycles",
             pushes, pops, flushes, full_cycles, empty_cycles);
    if (full_cycles == 0 || empty_cycles == 0 || flushes == 0)
      fail("traffic missed full, empty or flush");
    if (errors == 0) $display("PASS tb_gve_fifo DEPTH=%0d", DEPTH);
    else $display("FAIL tb_gve_fifo DEPTH=%0d: %0d errors", DEPTH, errors);
    $finish;
  end

endmodule
