// Range bound checker of the arithmetic coder

module gve_cabac_range_check
  import gve_pkg::*;
  import gve_cabac_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_flush,
    input logic                         i_advance,
    input logic                         i_valid,
    input coded_bin_t                   i_bin,
    input logic       [LPS_SCALE_W-1:0] i_lps_scale,
    input range_t                       i_range,
    input range_t                       i_range_coded,
    input bits_left_t                   i_bits_left
);

  // q is at most 16384, so its top eight of fifteen bits are at most 128
  localparam logic [LPS_SCALE_W-1:0] LPS_SCALE_MAX = LPS_SCALE_W'(128);
  localparam range_t FLOOR = range_t'(RANGE_MIN);
  localparam range_t CEILING = range_t'(RANGE_INIT);
  localparam bits_left_t BITS_LOW = bits_left_t'(BITS_LEFT_WRITE);
  localparam bits_left_t BITS_HIGH = bits_left_t'(BITS_LEFT_INIT);

  logic coded;
  logic legal_beat;

  assign coded = i_advance && i_valid;
  assign legal_beat = (i_bin.kind == BIN_CTX && i_lps_scale <= LPS_SCALE_MAX)
      || (i_bin.kind == BIN_BYPASS && i_bin.bypass_count >= 3'd1
      && i_bin.bypass_count <= 3'(BYPASS_LANES)) || (i_bin.kind == BIN_TERM);

  // Proof form: assumptions on the coded beat and one-expression checks
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!coded || legal_beat);
      assert (i_range >= FLOOR && i_range <= CEILING);
      assert (!coded || (i_range_coded >= FLOOR && i_range_coded <= CEILING));
      assert (i_bits_left >= BITS_LOW && i_bits_left <= BITS_HIGH);
    end
  end
`elsif SYNTHESIS
`else
  // Input rule, which the proof assumes
  a_legal_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coded |-> legal_beat)
  else
    $error(
        "gve_cabac_range_check: beat of kind %0d, LPS scale %0d, bypass count %0d",
        i_bin.kind,
        i_lps_scale,
        i_bin.bypass_count
    );

  a_range_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_range >= FLOOR && i_range <= CEILING)
  else $error("gve_cabac_range_check: range %0d outside 256 to 510", i_range);

  a_range_coded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coded && !i_flush |=> i_range >= FLOOR && i_range <= CEILING && i_range == $past(
      i_range_coded
  ))
  else $error("gve_cabac_range_check: range %0d after a bin", i_range);

  a_bits_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bits_left >= BITS_LOW && i_bits_left <= BITS_HIGH)
  else $error("gve_cabac_range_check: bitsLeft %0d outside 12 to 23", i_bits_left);
`endif

endmodule
