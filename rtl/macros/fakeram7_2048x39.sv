// fakeram7_2048x39 simulation model

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  gve_fakeram_model #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
