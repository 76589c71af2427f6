// Candidate stream testbench interface

interface gve_tb_cand_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tuser;
  logic        tlast;
endinterface
