// gve_skid testbench

module tb_gve_skid #(
    parameter int CYCLES = 20000,
    parameter int SEED   = 2
);

  localparam int WIDTH = 12;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             flush = 1'b0;
  logic             in_valid = 1'b0;
  logic             in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic             out_valid;
  logic             out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;

  gve_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  always #5 clk = ~clk;

  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int sent = 0;
  int received = 0;
  int flushes = 0;
  int stalls = 0;
  int valid_percent = 50;
  int ready_percent = 50;
  logic stalled = 1'b0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0t: %s", $time, message);
  endtask

  // Predict the transfers at the next rising edge
  task automatic check_cycle();
    stalled = in_valid && !in_ready && !flush;
    if (expected.size() > 2) fail($sformatf("%0d entries held", expected.size()));
    if (in_valid && !in_ready) stalls++;

    if (out_valid && out_ready) begin
      received++;
      if (expected.size() == 0) begin
        fail("output with nothing sent");
      end else begin
        if (out_data != expected[0])
          fail($sformatf("received %h, expected %h", out_data, expected[0]));
        void'(expected.pop_front());
      end
    end

    if (in_valid && in_ready) begin
      sent++;
      expected.push_back(in_data);
    end

    if (flush) begin
      flushes++;
      expected.delete();
    end
  endtask

  // Drive the next cycle's inputs, holding a stalled transfer
  task automatic drive_cycle();
    if (!stalled) begin
      in_valid = ($urandom_range(99) < valid_percent);
      in_data  = WIDTH'($urandom);
    end
    out_ready = ($urandom_range(99) < ready_percent);
    flush = ($urandom_range(999) < 3);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    flush = 1'b0;
    repeat (cycles) @(negedge clk);
    expected.delete();
    rst_n = 1'b1;
  endtask

  initial begin
    int streamed;

    void'($urandom(SEED));
    $display("tb_gve_skid: %0d cycles, seed %0d", CYCLES, SEED);

    // Reset, then offer a transfer in the first cycle after it
    apply_reset(4);
    in_valid = 1'b1;
    in_data  = 12'h5a5;
    if (in_ready) fail("transfer accepted in the first cycle after reset");
    check_cycle();

    // Stream at full rate
    streamed = received;
    for (int cycle = 0; cycle < 100; cycle++) begin
      @(negedge clk);
      if (!stalled) in_data = WIDTH'($urandom);
      out_ready = 1'b1;
      check_cycle();
    end
    $display("tb_gve_skid: %0d transfers in 100 cycles at full rate", received - streamed);
    if (received - streamed < 99) fail("full-rate streaming stalled");

    // Run random traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      valid_percent = (cycle % 3000 < 1500) ? 60 : 95;
      ready_percent = (cycle % 2000 < 1000) ? 40 : 90;

      @(negedge clk);

      // Reset in mid-traffic, then offer a transfer in the first cycle after it
      if (cycle == CYCLES / 2) begin
        $display("tb_gve_skid: reset in mid-traffic after %0d transfers", sent);
        apply_reset(3);
        in_valid = 1'b1;
        if (in_ready) fail("transfer accepted in the first cycle after reset");
        check_cycle();
        continue;
      end

      drive_cycle();
      check_cycle();
    end

    $display("tb_gve_skid: %0d sent, %0d received, %0d stalled cycles, %0d flushes", sent,
             received, stalls, flushes);
    if (stalls == 0 || flushes == 0) fail("traffic missed stalls or flushes");
    if (errors == 0) $display("PASS tb_gve_skid");
    else $display("FAIL tb_gve_skid: %0d errors", errors);
    $finish;
  end

endmodule
