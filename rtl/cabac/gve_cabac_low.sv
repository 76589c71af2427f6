// Arithmetic coder low stage

module gve_cabac_low
  import gve_pkg::*;
  import gve_cabac_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_flush,
    input  logic     i_advance,
    input  logic     i_valid,
    input  low_op_t  i_op,
    output logic     o_valid,
    output lead_op_t o_op
);

  low_t               low_r;
  logic               valid_r;
  lead_op_t           op_r;

  low_t               low_now;
  logic     [LOW_W:0] addend_aligned;
  logic     [LOW_W:0] low_sum;
  low_t               low_written;
  lead_op_t           op_nxt;
  logic               coded;

  // Add the aligned interval offset
  assign low_now = i_op.start ? '0 : low_r;
  assign addend_aligned = (LOW_W + 1)'(i_op.addend) << i_op.align;
  assign low_sum = {1'b0, low_now} + addend_aligned;

  // Take the lead byte and realign the remainder
  assign low_written = i_op.write_out ? {1'b0, low_sum[LEAD_LSB-1:0], 8'd0} : low_sum[LOW_W-1:0];

  always_comb begin
    op_nxt.start = i_op.start;
    op_nxt.write_out = i_op.write_out;
    op_nxt.lead = low_sum[LOW_W-1:LEAD_LSB];
    op_nxt.flush = i_op.flush;
    op_nxt.carry = low_written[LOW_W-1];
    op_nxt.tail = (low_written[LOW_W-2-:TAIL_W] & i_op.tail_mask) | i_op.tail_stop;
    op_nxt.tail_two = i_op.tail_two;
    op_nxt.job = i_op.job;
  end

  assign coded = i_advance && i_valid;

  // Low register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      low_r <= '0;
    end else if (coded) begin
      low_r <= low_written;
    end
  end

  // Stage register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= 1'b0;
    end else if (i_advance) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (coded) begin
      op_r <= op_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_op = op_r;

  // Assertions
`ifndef SYNTHESIS
  a_low_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coded |-> !low_sum[LOW_W])
  else $error("gve_cabac_low: low overflowed its carry bit");

  a_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coded |-> i_op.align <= ALIGN_W'(BITS_LEFT_INIT - LOW_ALIGN_BIAS))
  else $error("gve_cabac_low: alignment %0d out of range", i_op.align);
`endif

endmodule
