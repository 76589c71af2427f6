// fakeram7_256x32 simulation model

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  gve_fakeram_model #(
      .WIDTH(32),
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
