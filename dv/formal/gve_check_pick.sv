// Tracked item choice of the checkers

module gve_check_pick #(
    parameter logic [15:0] SEED = 16'hace1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_pick
);

  // Pick freely in the proofs
  // In simulation an LFSR of the checker's own picks about one cycle in four, so the testbench's
  // random sequence is left untouched.
`ifdef FORMAL
  (* anyseq *) logic pick_free;
  assign o_pick = pick_free;
`else
  logic [15:0] lfsr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= SEED;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
    end
  end

  assign o_pick = (lfsr_r[1:0] == 2'd0);
`endif

endmodule
