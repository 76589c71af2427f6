// Inverse transform operand fetch

module gve_inv_front
  import gve_pkg::*;
  import gve_inv_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_flush,
    input  op_t                              i_op,
    input  level_vec_t                       i_col,
    input  vec_t                             i_ff_vec,
    input  logic       [BANKS-1:0][XF_W-1:0] i_ram_rdata,
    output op_t                              o_op,
    output vec_t                             o_vec
);

  op_t op_f1_r;
  op_t op_f2_r;
  op_t op_m_r;
  vec_t fetch_r;
  logic [VEC-1:0][DQ_PROD_W-1:0] prod_r;
  logic [BANKS-1:0][XF_W-1:0] half_r;
  vec_t vec_r;
  vec_t vec_nxt;
  logic [BANKS-1:0][XF_W-1:0] ram_row;
  logic m_vector_end;

  // Control pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_f1_r <= '0;
      op_f2_r <= '0;
      op_m_r  <= '0;
    end else if (i_flush) begin
      op_f1_r <= '0;
      op_f2_r <= '0;
      op_m_r  <= '0;
    end else begin
      op_f1_r <= i_op;
      op_f2_r <= op_f1_r;
      op_m_r  <= op_f2_r;
    end
  end

  // Fetch a level column or a flip-flop transpose line
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < VEC; k++) begin
      if (i_op.pass == PASS_COL) begin
        fetch_r[k] <= XF_W'($signed(i_col[k]));
      end else begin
        fetch_r[k] <= i_ff_vec[k];
      end
    end
  end

  // Dequantizer product
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < VEC; k++) begin
      if (op_f1_r.pass == PASS_COL) begin
        prod_r[k] <= DQ_PROD_W
            '($signed(fetch_r[k][LEVEL_W-1:0]) * $signed({1'b0, DEQUANT_SCALE[op_f1_r.qp_mod]}));
      end else begin
        prod_r[k] <= DQ_PROD_W'($signed(fetch_r[k]));
      end
    end
  end

  // Unskew one RAM half row, in which lane m of row y sits in bank (y + m) mod 8.
  // A tail row was fetched from flip-flops in lane order.
  always_comb begin
    for (int m = 0; m < BANKS; m++) begin
      ram_row[m] =
          is_tail_read(op_f1_r.valid, op_f1_r.pass, op_f1_r.size, op_f1_r.phase, op_f1_r.vec) ?
          fetch_r[m] : i_ram_rdata[3'(int'(op_f1_r.vec[2:0])+m)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_f1_r.phase == 2'd0) begin
      half_r <= ram_row;
    end
  end

  // Dequantizer shift and clip, or the second pass operands
  // The format shifts the product left by QP / 6 + 4 and then right by log2(N) + 3 with
  // rounding. Both shifts become one left shift by QP / 6 + 4 - (log2(N) + 3) + 4, which is
  // never negative, followed by a rounding right shift by a constant 4. The result is the same,
  // because the bits that the constant shift drops are those that the format's right shift drops.
  always_comb begin
    logic [DQ_SHIFT_W-1:0] shift;

    vec_nxt = vec_r;
    shift = op_f2_r.qp_div + DQ_SHIFT_W'(DEQUANT_GAIN + DEQUANT_FRACTION - 5)
        - DQ_SHIFT_W'(op_f2_r.size);
    for (int k = 0; k < VEC; k++) begin
      logic signed [DQ_WIDE_W-1:0] wide;
      logic signed [DQ_WIDE_W-1:0] rounded;
      localparam logic signed [DQ_WIDE_W-1:0] ROUND_HALF = 1 << (DEQUANT_FRACTION - 1);
      wide = DQ_WIDE_W'($signed(prod_r[k])) <<< shift;
      rounded = (wide + ROUND_HALF) >>> DEQUANT_FRACTION;
      if (op_f2_r.pass == PASS_COL) begin
        if (rounded > 32767) begin
          vec_nxt[k] = 16'sd32767;
        end else if (rounded < -32768) begin
          vec_nxt[k] = -16'sd32768;
        end else begin
          vec_nxt[k] = rounded[XF_W-1:0];
        end
      end else if (op_f2_r.size == TB_16 || op_f2_r.size == TB_32) begin
        vec_nxt[k] = (k < 8) ? half_r[k%8] : ram_row[k%8];
      end else begin
        vec_nxt[k] = prod_r[k][XF_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_f2_r.valid && (op_f2_r.phase == 2'd0 || phase_major(op_f2_r.pass, op_f2_r.size))) begin
      vec_r <= vec_nxt;
    end
  end

  assign m_vector_end = op_m_r.phase == last_phase_of(op_m_r.size);
  assign o_op = op_m_r;
  assign o_vec = vec_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_f2_r.valid && op_f2_r.phase == 2'd0 && op_m_r.valid
      && !phase_major(
      op_m_r.pass, op_m_r.size
  ) |-> m_vector_end)
  else $error("gve_inv_front: operands replaced before the vector finished");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_f2_r.valid && op_f2_r.pass == PASS_COL |-> op_f2_r.qp_div <= QP_DIV_W'(QP_MAX / 6))
  else $error("gve_inv_front: QP above the dequantizer's range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_f2_r.valid && op_f2_r.pass == PASS_COL
      |-> int'(op_f2_r.qp_div) + 3 - int'(op_f2_r.size) <= DQ_SHIFT_MAX)
  else $error("gve_inv_front: dequantizer shift beyond the product width");
`endif

endmodule
