// APB4 testbench interface

interface gve_tb_apb_if (
    input logic clk
);
  // Instance reset and interrupts
  logic        rst_n;
  logic        irq_done;
  logic        irq_error;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
