// fakeram behavioral core

module gve_fakeram_model #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_ce,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Write whole words
  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      memory[i_addr] <= i_wdata;
    end
  end

  // The library defines read data only for a read cycle, so every other cycle
  // leaves it unknown to expose a consumer that samples it too late.
  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      o_rdata <= memory[i_addr];
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
