// fakeregfile behavioral core

module gve_fakeregfile_model #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_rclk,
    input  logic                  i_ren,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata,
    input  logic                  i_wclk,
    input  logic                  i_wen,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata,
    input  logic [     WIDTH-1:0] i_wmask
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Write the masked bits
  always_ff @(posedge i_wclk) begin
    if (i_wen) begin
      memory[i_waddr] <= (memory[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  // Read data is unknown after a cycle without a read and after a read of the
  // word being written, which the library leaves undefined. The collision test
  // assumes both clocks are the same net.
  always_ff @(posedge i_rclk) begin
    if (i_ren && !(i_wen && i_waddr == i_raddr)) begin
      o_rdata <= memory[i_raddr];
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
