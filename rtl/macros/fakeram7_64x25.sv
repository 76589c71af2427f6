// fakeram7_64x25 simulation model

module fakeram7_64x25 (
    output logic [24:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [24:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  gve_fakeram_model #(
      .WIDTH(25),
      .DEPTH(64)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
