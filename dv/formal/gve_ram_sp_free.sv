// One-port RAM stand-in for proofs

// The read data is left free, so a proof that reads this model holds for any memory contents.
module gve_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter string MACRO = "",
    parameter bit FORCE_MACRO = 1'b0,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign o_rdata = free_data;

endmodule
