// gve_ram_1r1w testbench

module ram_1r1w_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter string MACRO = "",
    parameter bit FORCE_MACRO = 1'b0,
    parameter int OPERATIONS = 20000,
    parameter int SEED = 5
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  logic                  rd_en = 1'b0;
  logic [ADDR_WIDTH-1:0] rd_addr = '0;
  logic [     WIDTH-1:0] rd_data;
  logic                  wr_en = 1'b0;
  logic [ADDR_WIDTH-1:0] wr_addr = '0;
  logic [     WIDTH-1:0] wr_data = '0;

  gve_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .MACRO      (MACRO),
      .FORCE_MACRO(FORCE_MACRO)
  ) u_dut (
      .i_clk    (clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  logic [WIDTH-1:0] model               [DEPTH];
  logic             read_pending = 1'b0;
  logic [WIDTH-1:0] read_expected;
  int               reads = 0;
  int               writes = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    string name;

    done = 1'b0;
    errors = 0;
    name = $sformatf(
        "WIDTH=%0d DEPTH=%0d MACRO=%s FORCE_MACRO=%0d",
        WIDTH,
        DEPTH,
        (MACRO == "") ? "none" : MACRO,
        FORCE_MACRO
    );
    void'($urandom(SEED));
    $display("tb_gve_ram_1r1w: %s, %0d operations", name, OPERATIONS);

    // Fill every word once
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = ADDR_WIDTH'(index);
      wr_data = random_word();
      model[index] = wr_data;
    end

    // Read and write at random, never reading the word being written
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      rd_en   = ($urandom_range(99) < 70);
      wr_en   = ($urandom_range(99) < 60);
      rd_addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wr_addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      if (rd_en && wr_en && rd_addr == wr_addr) wr_en = 1'b0;
      wr_data = random_word();

      // Check the previous read after the addresses have moved on
      #1;
      if (read_pending) begin
        reads++;
        if (rd_data !== read_expected) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR %s: read %h, expected %h", name, rd_data, read_expected);
          end
        end
      end

      read_pending = rd_en;
      if (rd_en) read_expected = model[rd_addr];
      if (wr_en) begin
        writes++;
        model[wr_addr] = wr_data;
      end
    end

    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    $display("tb_gve_ram_1r1w: %s, %0d reads and %0d writes checked", name, reads, writes);
    if (errors == 0) $display("PASS tb_gve_ram_1r1w %s", name);
    else $display("FAIL tb_gve_ram_1r1w %s: %0d errors", name, errors);
    done = 1'b1;
  end

endmodule

module tb_gve_ram_1r1w;

  logic clk = 1'b0;
  logic [2:0] done;
  int errors[3];

  always #5 clk = ~clk;

  ram_1r1w_check #(
      .WIDTH(30),
      .DEPTH(50),
      .SEED (21)
  ) u_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_1r1w_check #(
      .WIDTH(100),
      .DEPTH(200),
      .MACRO("fakeregfile_64x64"),
      .SEED (22)
  ) u_tiled (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_1r1w_check #(
      .WIDTH      (46),
      .DEPTH      (32),
      .MACRO      ("fakeregfile_32x46"),
      .FORCE_MACRO(1'b1),
      .SEED       (23)
  ) u_forced (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    wait (&done);
    if (errors.sum() == 0) $display("PASS tb_gve_ram_1r1w");
    else $display("FAIL tb_gve_ram_1r1w: %0d errors", errors.sum());
    $finish;
  end

endmodule
