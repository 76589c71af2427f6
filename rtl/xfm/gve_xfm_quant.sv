// Dead-zone quantizer

module gve_xfm_quant
  import gve_pkg::*;
  import gve_xfm_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_valid,
    input  coef_beat_t   i_coef,
    input  result_meta_t i_meta,
    output logic         o_valid,
    output level_beat_t  o_levels,
    output result_meta_t o_meta
);

  localparam int MAGNITUDE_W = COEF_W + 1;
  localparam int SCALE_W = 15;
  localparam int SCALED_W = MAGNITUDE_W + SCALE_W;
  localparam int ROUND_W = 27;
  localparam int QBITS_BASE = 21;
  localparam int ROUND_SHIFT = 9;
  localparam int ROUND_INTRA = 171;
  localparam int ROUND_INTER = 85;
  localparam int KEPT_W = SCALED_W + 1 - ROUND_SHIFT;

  logic         [  LANES-1:0][SCALED_W:0] rounded;
  logic         [QBITS_W-1:0]             qbits;
  logic         [ROUND_W-1:0]             round;

  // Scale stage
  logic                                   s1_valid_r;
  logic         [  LANES-1:0][KEPT_W-1:0] rounded_r;
  logic         [  LANES-1:0]             negative_r;
  logic         [QBITS_W-1:0]             qbits_r;
  result_meta_t                           s1_meta_r;

  // Shift and clip stage
  logic                                   out_valid_r;
  level_beat_t                            levels_r;
  result_meta_t                           out_meta_r;
  level_beat_t                            levels;

  // Derive the shift: 21 + QP / 6 - log2(N)
  assign qbits = QBITS_W'(QBITS_BASE) + QBITS_W'(i_meta.line.block.qp_div)
      - QBITS_W'(i_meta.line.block.size) - QBITS_W'(2);
  assign round = (i_meta.line.block.intra ? ROUND_W'(ROUND_INTRA) : ROUND_W'(ROUND_INTER))
      << (qbits - QBITS_W'(ROUND_SHIFT));

  // Scale the magnitudes and add the rounding offset
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [MAGNITUDE_W-1:0] value;
      logic        [MAGNITUDE_W-1:0] magnitude;

      value = MAGNITUDE_W'($signed(i_coef[lane]));
      magnitude = value[MAGNITUDE_W-1] ? -value : value;
      rounded[lane] = (SCALED_W + 1)'(magnitude)
          * (SCALED_W + 1)'(gve_xfm_coef_pkg::QUANT_SCALE[i_meta.line.block.qp_mod])
          + (SCALED_W + 1)'(round);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        rounded_r[lane]  <= rounded[lane][SCALED_W:ROUND_SHIFT];
        negative_r[lane] <= i_coef[lane][COEF_W-1];
      end
      qbits_r   <= qbits - QBITS_W'(ROUND_SHIFT);
      s1_meta_r <= i_meta;
    end
  end

  // Shift and clip to the level range
  // The shift is never below the rounding offset's, so the stage keeps only the bits above it.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ KEPT_W-1:0] shifted;
      logic [LEVEL_W-1:0] magnitude;

      shifted = rounded_r[lane] >> qbits_r;
      magnitude = (shifted > KEPT_W'(LEVEL_MAX)) ? LEVEL_W'(LEVEL_MAX) : LEVEL_W'(shifted);
      levels[lane] = negative_r[lane] ? -magnitude : magnitude;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= s1_valid_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      levels_r   <= levels;
      out_meta_r <= s1_meta_r;
    end
  end

  assign o_valid  = out_valid_r;
  assign o_levels = levels_r;
  assign o_meta   = out_meta_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_meta.pass && i_meta.line.block.qp_mod < QP_MOD_W'(6))
  else $error("gve_xfm_quant: first-pass result or bad QP reached the quantizer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> qbits >= QBITS_W'(ROUND_SHIFT))
  else $error("gve_xfm_quant: shift below the rounding offset");
`endif

endmodule
