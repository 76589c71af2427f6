// fakeram_256x64 simulation model

module fakeram_256x64 (
    output logic [63:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  gve_fakeram_model #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
