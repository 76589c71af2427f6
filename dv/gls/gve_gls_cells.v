// Flip-flop models for Verilator

// The platform's sequential models clock their UDPs through the delayed
// signals of $setuphold, which Verilator leaves undriven, and the platform's
// replacement for Verilator covers DFFHQNx1 to x3 only. These cells complete
// that set with the same behavior.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(negedge CLK) Q <= D;
endmodule
