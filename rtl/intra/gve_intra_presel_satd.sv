// Pre-selection SATD and cost

module gve_intra_presel_satd
  import gve_pkg::*;
  import gve_intra_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic           [LAMBDA_S_W-1:0] i_lambda,
    input  logic                            i_pred_valid,
    input  presel_beat_t                    i_pred_beat,
    input  pix_row_t                        i_pred,
    output logic                            o_pred_ready,
    input  logic                            i_src_valid,
    input  pix_row_t                        i_src,
    output logic                            o_src_ready,
    output logic                            o_result_valid,
    output presel_result_t                  o_result
);

  localparam int unsigned ROW_W = 12;
  localparam int unsigned ACC_W = 15;
  localparam int unsigned ROW_SUM_W = 18;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned MODE_SATD_W = 19;

  typedef logic signed [RES_W-1:0] diff_t;
  typedef logic signed [ROW_W-1:0] row_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  logic pair;
  logic diff_valid_r;
  presel_beat_t diff_beat_r;
  diff_t [LANES-1:0] diff_r;
  logic row_valid_r;
  presel_beat_t row_beat_r;
  row_t [LANES-1:0] row_r;
  acc_t [LANES-1:0][LANES-1:0] acc_r;
  logic block_valid_r;
  presel_beat_t block_beat_r;
  logic [LANES-1:0][ROW_SUM_W-1:0] row_sum_r;
  logic [MODE_SATD_W-1:0] mode_satd_r;
  logic total_valid_r;
  presel_beat_t total_beat_r;
  logic [MODE_SATD_W-1:0] total_r;
  logic result_valid_r;
  presel_result_t result_r;

  row_t [LANES-1:0] hadamard;
  acc_t [LANES-1:0][LANES-1:0] acc_nxt;
  logic [LANES-1:0][ROW_SUM_W-1:0] row_sum;
  logic [ROW_SUM_W-1:0] block_sum;
  logic [BLOCK_W-1:0] block_satd;
  logic unused_beat;

  // Pair each prediction row with its source row
  assign pair = i_pred_valid && i_src_valid;
  assign o_pred_ready = i_src_valid;
  assign o_src_ready = i_pred_valid;

  always_ff @(posedge i_clk) begin
    if (pair) begin
      diff_beat_r <= i_pred_beat;
      for (int lane = 0; lane < LANES; lane++) begin
        diff_r[lane] <= diff_t'({1'b0, i_src[lane]}) - diff_t'({1'b0, i_pred[lane]});
      end
    end
  end

  // Horizontal Hadamard of one row, natural order
  always_comb begin
    row_t [LANES-1:0] stage;

    for (int lane = 0; lane < LANES; lane++) begin
      stage[lane] = row_t'(diff_r[lane]);
    end
    for (int half = 1; half < LANES; half = half * 2) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if ((lane & half) == 0) begin
          row_t low;
          row_t high;
          low = stage[lane];
          high = stage[lane+half];
          stage[lane] = low + high;
          stage[lane+half] = low - high;
        end
      end
    end
    hadamard = stage;
  end

  always_ff @(posedge i_clk) begin
    row_beat_r <= diff_beat_r;
    row_r <= hadamard;
  end

  // Vertical Hadamard by accumulation over the eight rows
  always_comb begin
    for (int out_row = 0; out_row < LANES; out_row++) begin
      logic negate;
      negate = ^(3'(out_row) & row_beat_r.row);
      for (int column = 0; column < LANES; column++) begin
        acc_t base;
        base = (row_beat_r.row == '0) ? '0 : acc_r[out_row][column];
        acc_nxt[out_row][column] = negate ? base - acc_t'(row_r[column])
            : base + acc_t'(row_r[column]);
      end
    end
    for (int out_row = 0; out_row < LANES; out_row++) begin
      row_sum[out_row] = '0;
      for (int column = 0; column < LANES; column++) begin
        acc_t value;
        acc_t magnitude;
        value = acc_nxt[out_row][column];
        magnitude = value[ACC_W-1] ? -value : value;
        row_sum[out_row] = row_sum[out_row] + ROW_SUM_W'(magnitude);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_valid_r) begin
      acc_r <= acc_nxt;
    end
    block_beat_r <= row_beat_r;
    row_sum_r <= row_sum;
  end

  // Round each 8x8 block and sum the blocks of the mode
  always_comb begin
    block_sum = '0;
    for (int out_row = 0; out_row < LANES; out_row++) begin
      block_sum = block_sum + row_sum_r[out_row];
    end
    block_satd = BLOCK_W'((block_sum + ROW_SUM_W'(2)) >> 2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mode_satd_r <= '0;
    end else if (block_valid_r) begin
      mode_satd_r <= block_beat_r.mode_last ? '0 : mode_satd_r + MODE_SATD_W'(block_satd);
    end
  end

  always_ff @(posedge i_clk) begin
    total_beat_r <= block_beat_r;
    total_r <= mode_satd_r + MODE_SATD_W'(block_satd);
  end

  // Scale to the cost and add the mode bits
  always_ff @(posedge i_clk) begin
    logic [PRESEL_COST_W-1:0] satd_cost;
    logic [PRESEL_COST_W-1:0] bits_cost;

    satd_cost = PRESEL_COST_W'(total_r) << ((total_beat_r.size == CU_32) ? 6 : 4);
    bits_cost = PRESEL_COST_W'(i_lambda) * ((total_beat_r.mode < MODE_W'(2)) ? 24'd2 : 24'd6);
    result_r.slot <= total_beat_r.slot;
    result_r.mode <= total_beat_r.mode;
    result_r.cu <= total_beat_r.cu;
    result_r.cu_last <= total_beat_r.cu_last;
    result_r.cost <= satd_cost + bits_cost;
  end

  // Valid flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      diff_valid_r <= 1'b0;
      row_valid_r <= 1'b0;
      block_valid_r <= 1'b0;
      total_valid_r <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      diff_valid_r <= pair;
      row_valid_r <= diff_valid_r;
      block_valid_r <= row_valid_r && (row_beat_r.row == 3'd7);
      total_valid_r <= block_valid_r && block_beat_r.mode_last;
      result_valid_r <= total_valid_r;
    end
  end

  assign o_result_valid = result_valid_r;
  assign unused_beat = ^{total_beat_r.block, total_beat_r.row, total_beat_r.mode_last};
  assign o_result = result_r;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_valid_r |-> block_sum <= ROW_SUM_W'(130560))
  else $error("gve_intra_presel_satd: Hadamard sum above its bound");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_valid_r && block_beat_r.mode_last && block_beat_r.size == CU_8 |->
      mode_satd_r == '0)
  else $error("gve_intra_presel_satd: 8x8 mode with more than one block");
`endif

endmodule
