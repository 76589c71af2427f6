// Tracked item of the checkers

module gve_check_pick #(
    parameter int          WIDTH = 8,
    parameter logic [15:0] SEED  = 16'hace1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_offer,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_update,
    input  logic             i_drop,
    output logic             o_arm,
    output logic             o_tracking,
    output logic [WIDTH-1:0] o_data
);

  logic pick;
  logic tracking_r;
  logic [WIDTH-1:0] data_r;

  // Pick freely in the proofs
  // In simulation an LFSR of the checker's own picks about one cycle in four, so the testbench's
  // random sequence is left untouched.
`ifdef FORMAL
  (* anyseq *) logic pick_free;
  assign pick = pick_free;
`else
  logic [15:0] lfsr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= SEED;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
    end
  end

  assign pick = (lfsr_r[1:0] == 2'd0);
`endif

  // Track one offered item until it leaves
  assign o_arm = pick && i_offer && !tracking_r && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tracking_r <= 1'b0;
    end else if (o_arm) begin
      tracking_r <= 1'b1;
    end else if (i_drop) begin
      tracking_r <= 1'b0;
    end
  end

  // Keep its data, and a rewrite of it
  always_ff @(posedge i_clk) begin
    if (o_arm || (tracking_r && i_update)) begin
      data_r <= i_data;
    end
  end

  assign o_tracking = tracking_r;
  assign o_data = data_r;

  // Start every proof in reset
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

endmodule
