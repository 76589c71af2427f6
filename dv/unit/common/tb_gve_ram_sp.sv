// gve_ram_sp testbench

module ram_sp_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter string MACRO = "",
    parameter bit FORCE_MACRO = 1'b0,
    parameter int OPERATIONS = 20000,
    parameter int SEED = 3
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  logic                  en = 1'b0;
  logic                  we = 1'b0;
  logic [ADDR_WIDTH-1:0] addr = '0;
  logic [     WIDTH-1:0] wdata = '0;
  logic [     WIDTH-1:0] rdata;

  gve_ram_sp #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .MACRO      (MACRO),
      .FORCE_MACRO(FORCE_MACRO)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] model               [DEPTH];
  logic [DEPTH-1:0] written = '0;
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
    $display("tb_gve_ram_sp: %s, %0d operations", name, OPERATIONS);

    // Fill every word once
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_WIDTH'(index);
      wdata = random_word();
      model[index] = wdata;
      written[index] = 1'b1;
    end

    // Mix random reads, writes and idle cycles, checking each read one cycle later
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      en = ($urandom_range(99) < 80);
      we = ($urandom_range(99) < 40);
      addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wdata = random_word();

      // Check the previous read after the address has moved on
      #1;
      if (read_pending) begin
        reads++;
        if (rdata !== read_expected) begin
          errors++;
          if (errors <= 10) $display("ERROR %s: read %h, expected %h", name, rdata, read_expected);
        end
      end

      read_pending = en && !we;
      if (en && we) begin
        writes++;
        model[addr] = wdata;
      end else if (en) begin
        read_expected = model[addr];
      end
    end

    @(negedge clk);
    en = 1'b0;
    $display("tb_gve_ram_sp: %s, %0d reads and %0d writes checked", name, reads, writes);
    if (errors == 0) $display("PASS tb_gve_ram_sp %s", name);
    else $display("FAIL tb_gve_ram_sp %s: %0d errors", name, errors);
    done = 1'b1;
  end

endmodule

module tb_gve_ram_sp;

  logic clk = 1'b0;
  logic [3:0] done;
  int errors[4];

  always #5 clk = ~clk;

  ram_sp_check #(
      .WIDTH(24),
      .DEPTH(40),
      .SEED (11)
  ) u_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_sp_check #(
      .WIDTH(70),
      .DEPTH(300),
      .MACRO("fakeram_256x64"),
      .SEED (12)
  ) u_tiled (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_sp_check #(
      .WIDTH      (20),
      .DEPTH      (64),
      .MACRO      ("fakeram_64x20"),
      .FORCE_MACRO(1'b1),
      .SEED       (13)
  ) u_forced (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_sp_check #(
      .WIDTH(39),
      .DEPTH(2048),
      .MACRO("fakeram7_2048x39"),
      .SEED (14)
  ) u_deep (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    wait (&done);
    if (errors.sum() == 0) $display("PASS tb_gve_ram_sp");
    else $display("FAIL tb_gve_ram_sp: %0d errors", errors.sum());
    $finish;
  end

endmodule
