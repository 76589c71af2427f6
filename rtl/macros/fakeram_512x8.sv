// fakeram_512x8 simulation model

module fakeram_512x8 (
    output logic [7:0] rd_out,
    input  logic [8:0] addr_in,
    input  logic       we_in,
    input  logic [7:0] wd_in,
    input  logic       clk,
    input  logic       ce_in
);

  gve_fakeram_model #(
      .WIDTH(8),
      .DEPTH(512)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
