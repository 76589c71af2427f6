// Inverse partial butterfly datapath

module gve_inv_dp
  import gve_pkg::*;
  import gve_inv_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  op_t       i_op,
    input  vec_t      i_vec,
    output op_t       o_op,
    output out_half_t o_low,
    output out_half_t o_high
);

  localparam int unsigned FIRST_SHIFT = 7;
  localparam int unsigned SECOND_SHIFT = 12;
  localparam logic signed [SUM_W-1:0] COL_MAX = 32767;
  localparam logic signed [SUM_W-1:0] COL_MIN = -32768;
  localparam logic signed [SUM_W-1:0] ROW_MAX = 255;
  localparam logic signed [SUM_W-1:0] ROW_MIN = -256;

  op_t op_a1_r;
  op_t op_w_r;

  logic signed [SUM_W-1:0] offset;
  logic signed [SUM_W-1:0] even_sum[OUTS];
  logic signed [SUM_W-1:0] odd_sum[OUTS];
  logic [OUTS-1:0][SUM_W-1:0] even_r;
  logic [OUTS-1:0][SUM_W-1:0] odd_r;
  logic signed [SUM_W-1:0] low_sum[OUTS];
  logic signed [SUM_W-1:0] high_sum[OUTS];
  out_half_t low;
  out_half_t high;
  out_half_t low_r;
  out_half_t high_r;

  // Control pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_a1_r <= '0;
      op_w_r  <= '0;
    end else if (i_flush) begin
      op_a1_r <= '0;
      op_w_r  <= '0;
    end else begin
      op_a1_r <= i_op;
      op_w_r  <= op_a1_r;
    end
  end

  // Multiply by the matrix entries of this phase and sum the even and odd inputs
  // Each half is one sum of eight products, which synthesis reduces in one carry-save tree.
  assign offset = (i_op.pass == PASS_COL) ? SUM_W'(1 << (FIRST_SHIFT - 1)) :
      SUM_W'(1 << (SECOND_SHIFT - 1));

  always_comb begin
    for (int i = 0; i < OUTS; i++) begin
      even_sum[i] = offset;
      odd_sum[i]  = '0;
      for (int k = 0; k < VEC; k += 2) begin
        even_sum[i] = even_sum[i] +
            SUM_W'($signed(i_vec[k])) * SUM_W'(lane_coef(i_op.size, i_op.phase, i, k));
        odd_sum[i] = odd_sum[i] +
            SUM_W'($signed(i_vec[k+1])) * SUM_W'(lane_coef(i_op.size, i_op.phase, i, k + 1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < OUTS; i++) begin
      even_r[i] <= even_sum[i];
      odd_r[i]  <= odd_sum[i];
    end
  end

  // Butterfly, shift and clip
  always_comb begin
    for (int i = 0; i < OUTS; i++) begin
      low_sum[i]  = $signed(even_r[i]) + $signed(odd_r[i]);
      high_sum[i] = $signed(even_r[i]) - $signed(odd_r[i]);
      if (op_a1_r.pass == PASS_COL) begin
        low[i]  = clip(low_sum[i] >>> FIRST_SHIFT, COL_MIN, COL_MAX);
        high[i] = clip(high_sum[i] >>> FIRST_SHIFT, COL_MIN, COL_MAX);
      end else begin
        low[i]  = clip(low_sum[i] >>> SECOND_SHIFT, ROW_MIN, ROW_MAX);
        high[i] = clip(high_sum[i] >>> SECOND_SHIFT, ROW_MIN, ROW_MAX);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    low_r  <= low;
    high_r <= high;
  end

  function automatic logic [XF_W-1:0] clip(logic signed [SUM_W-1:0] value,
                                           logic signed [SUM_W-1:0] minimum,
                                           logic signed [SUM_W-1:0] maximum);
    if (value > maximum) return maximum[XF_W-1:0];
    if (value < minimum) return minimum[XF_W-1:0];
    return value[XF_W-1:0];
  endfunction

  assign o_op   = op_w_r;
  assign o_low  = low_r;
  assign o_high = high_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op.valid |-> i_op.phase <= last_phase_of(
      i_op.size
  ))
  else $error("gve_inv_dp: phase beyond the vector length");
`endif

endmodule
