// Intra prediction datapath

module gve_intra_pred
  import gve_pkg::*;
  import gve_intra_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_block_valid,
    input  tag_t                       i_block_tag,
    input  intra_mode_t                i_block_mode,
    input  logic        [         2:0] i_block_log2_size,
    input  logic                       i_block_smooth,
    input  pix_t                       i_block_dc,
    output logic                       o_block_ready,
    input  pix_t        [SIDE_MAX-1:0] i_left,
    input  pix_t        [SIDE_MAX-1:0] i_top,
    input  pix_t                       i_corner,
    input  pix_t        [SIDE_MAX-1:0] i_left_smooth,
    input  pix_t        [SIDE_MAX-1:0] i_top_smooth,
    input  pix_t                       i_corner_smooth,
    output logic                       o_lines_free,
    output logic                       o_pred_valid,
    output row_beat_t                  o_pred,
    input  logic                       i_pred_ready
);

  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PRODUCT_W = 14;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned FACT_W = 5;
  localparam int unsigned STEP_W = 13;

  typedef enum logic [1:0] {
    KIND_PLANAR,
    KIND_DC,
    KIND_ANGULAR
  } kind_e;

  // Per-beat fields carried down the pipeline
  typedef struct packed {
    logic       valid;
    tag_t       tag;
    logic       last;
    kind_e      kind;
    logic [2:0] log2_size;
    pix_t       dc;
    pix_t       top_n;
    pix_t       left_n;
  } beat_t;

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic [FACT_W-1:0] fact_t;

  // Block being issued
  logic issuing_r;
  logic [BEAT_COUNT_W-1:0] beat_r;
  logic [BEAT_COUNT_W-1:0] beat_last_r;
  tag_t tag_r;
  kind_e kind_r;
  logic vertical_r;
  logic smooth_r;
  logic signed [ANGLE_W-1:0] angle_r;
  logic signed [INV_ANGLE_W-1:0] inverse_r;
  logic [2:0] log2_size_r;
  pix_t dc_r;
  pix_t top_n_r;
  pix_t left_n_r;

  // Pipeline registers
  beat_t stage1_r;
  beat_t stage2_r;
  beat_t stage3_r;
  // The planar corner samples are no longer needed in the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t stage4_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic vertical1_r;
  logic smooth1_r;
  logic smooth2_r;
  logic signed [INV_ANGLE_W-1:0] inverse1_r;
  ref_index_t [LANES-1:0] index1_r;
  fact_t [LANES-1:0] fact1_r;
  coord_t [LANES-1:0] x1_r;
  coord_t [LANES-1:0] y1_r;
  ref_sel_t [LANES-1:0] select_a2_r;
  ref_sel_t [LANES-1:0] select_b2_r;
  fact_t [LANES-1:0] fact2_r;
  coord_t [LANES-1:0] x2_r;
  coord_t [LANES-1:0] y2_r;
  pix_row_t sample_a3_r;
  pix_row_t sample_b3_r;
  fact_t [LANES-1:0] fact3_r;
  coord_t [LANES-1:0] x3_r;
  coord_t [LANES-1:0] y3_r;
  logic [LANES-1:0][3:0][PRODUCT_W-1:0] product4_r;

  logic issue;
  logic issue_last;
  logic accept;
  pix_t [SIDE_MAX-1:0] line_left;
  pix_t [SIDE_MAX-1:0] line_top;
  pix_t line_corner;
  beat_t issue_beat;
  coord_t [LANES-1:0] lane_x;
  coord_t [LANES-1:0] lane_y;
  ref_index_t [LANES-1:0] lane_index;
  fact_t [LANES-1:0] lane_fact;
  ref_sel_t [LANES-1:0] lane_select_a;
  ref_sel_t [LANES-1:0] lane_select_b;
  pix_row_t lane_sample_a;
  pix_row_t lane_sample_b;
  logic [LANES-1:0][3:0][PRODUCT_W-1:0] lane_product;
  pix_row_t lane_value;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [2:0] in_flight;
  logic unused_push_ready;

  // Take the next block with the last beat of the previous one, so that
  // blocks follow one another without a gap
  assign in_flight = 3'(stage1_r.valid) + 3'(stage2_r.valid) + 3'(stage3_r.valid)
      + 3'(stage4_r.valid);
  assign issue = issuing_r && (OUT_COUNT_W'(in_flight) + out_count < OUT_COUNT_W'(OUT_DEPTH));
  assign issue_last = issue && (beat_r == beat_last_r);
  assign o_block_ready = !issuing_r || issue_last;
  assign accept = i_block_valid && o_block_ready;
  assign o_lines_free = !issuing_r && !stage1_r.valid && !stage2_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= 1'b0;
      beat_r <= '0;
    end else begin
      if (accept) begin
        issuing_r <= 1'b1;
        beat_r <= '0;
      end else if (issue) begin
        beat_r <= beat_r + 1'b1;
        if (beat_r == beat_last_r) begin
          issuing_r <= 1'b0;
        end
      end
      if (i_flush) begin
        issuing_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      tag_r <= i_block_tag;
      log2_size_r <= i_block_log2_size;
      beat_last_r <= BEAT_COUNT_W'((1 << (2 * i_block_log2_size - 3)) - 1);
      dc_r <= i_block_dc;
      smooth_r <= i_block_smooth;
      if (i_block_smooth) begin
        top_n_r  <= i_top_smooth[SIDE_IDX_W'(1)<<i_block_log2_size];
        left_n_r <= i_left_smooth[SIDE_IDX_W'(1)<<i_block_log2_size];
      end else begin
        top_n_r  <= i_top[SIDE_IDX_W'(1)<<i_block_log2_size];
        left_n_r <= i_left[SIDE_IDX_W'(1)<<i_block_log2_size];
      end
      vertical_r <= (i_block_mode >= MODE_W'(18));
      angle_r <= mode_angle(i_block_mode);
      inverse_r <= mode_inverse_angle(i_block_mode);
      if (i_block_mode == MODE_W'(MODE_PLANAR)) begin
        kind_r <= KIND_PLANAR;
      end else if (i_block_mode == MODE_W'(MODE_DC)) begin
        kind_r <= KIND_DC;
      end else begin
        kind_r <= KIND_ANGULAR;
      end
    end
  end

  // Stage 1: sample positions and angular steps
  always_comb begin
    issue_beat = '0;
    issue_beat.valid = 1'b1;
    issue_beat.tag = tag_r;
    issue_beat.last = (beat_r == beat_last_r);
    issue_beat.kind = kind_r;
    issue_beat.log2_size = log2_size_r;
    issue_beat.dc = dc_r;
    issue_beat.top_n = top_n_r;
    issue_beat.left_n = left_n_r;

    for (int lane = 0; lane < LANES; lane++) begin
      logic [COORD_W:0] along;
      coord_t across;
      logic signed [STEP_W-1:0] step;

      if (log2_size_r == 3'd2) begin
        lane_x[lane] = coord_t'(lane % 4);
        lane_y[lane] = coord_t'({beat_r[0], 1'(lane / 4)});
      end else begin
        case (log2_size_r)
          3'd3: begin
            lane_x[lane] = coord_t'(lane);
            lane_y[lane] = coord_t'(beat_r);
          end
          3'd4: begin
            lane_x[lane] = coord_t'({beat_r[0], 3'(lane)});
            lane_y[lane] = coord_t'(beat_r >> 1);
          end
          default: begin
            lane_x[lane] = coord_t'({beat_r[1:0], 3'(lane)});
            lane_y[lane] = coord_t'(beat_r >> 2);
          end
        endcase
      end

      along = vertical_r ? {1'b0, lane_y[lane]} + 1'b1 : {1'b0, lane_x[lane]} + 1'b1;
      across = vertical_r ? lane_x[lane] : lane_y[lane];
      step = STEP_W'($signed({1'b0, along})) * STEP_W'(angle_r);
      lane_fact[lane] = step[FACT_W-1:0];
      lane_index[lane] = ref_index_t'(step >>> 5) + ref_index_t'({1'b0, across}) + 1'b1;
    end
  end

  // Stage 2: reference samples to read
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (stage1_r.kind == KIND_PLANAR) begin
        lane_select_a[lane].side  = SEL_LEFT;
        lane_select_a[lane].index = SIDE_IDX_W'(y1_r[lane]);
        lane_select_b[lane].side  = SEL_TOP;
        lane_select_b[lane].index = SIDE_IDX_W'(x1_r[lane]);
      end else begin
        lane_select_a[lane] =
            ref_project(index1_r[lane], vertical1_r, inverse1_r, stage1_r.log2_size);
        lane_select_b[lane] =
            ref_project(index1_r[lane] + 1'b1, vertical1_r, inverse1_r, stage1_r.log2_size);
      end
    end
  end

  // Stage 3: read the smoothed or the plain reference line
  always_comb begin
    line_left = smooth2_r ? i_left_smooth : i_left;
    line_top = smooth2_r ? i_top_smooth : i_top;
    line_corner = smooth2_r ? i_corner_smooth : i_corner;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sample_a[lane] = ref_lookup(select_a2_r[lane], line_left, line_top, line_corner);
      lane_sample_b[lane] = ref_lookup(select_b2_r[lane], line_left, line_top, line_corner);
    end
  end

  // Stage 4: weighted terms
  always_comb begin
    coord_t last_coord;

    last_coord = coord_t'((1 << stage3_r.log2_size) - 1);
    for (int lane = 0; lane < LANES; lane++) begin
      if (stage3_r.kind == KIND_PLANAR) begin
        lane_product[lane][0] = PRODUCT_W'(last_coord - x3_r[lane]) * PRODUCT_W'(sample_a3_r[lane]);
        lane_product[lane][1] = PRODUCT_W'({1'b0, x3_r[lane]} + 1'b1) * PRODUCT_W'(stage3_r.top_n);
        lane_product[lane][2] = PRODUCT_W'(last_coord - y3_r[lane]) * PRODUCT_W'(sample_b3_r[lane]);
        lane_product[lane][3] = PRODUCT_W'({1'b0, y3_r[lane]} + 1'b1) * PRODUCT_W'(stage3_r.left_n);
      end else begin
        lane_product[lane][0] = PRODUCT_W'(6'd32 - {1'b0, fact3_r[lane]})
            * PRODUCT_W'(sample_a3_r[lane]);
        lane_product[lane][1] = PRODUCT_W'(fact3_r[lane]) * PRODUCT_W'(sample_b3_r[lane]);
        lane_product[lane][2] = '0;
        lane_product[lane][3] = '0;
      end
    end
  end

  // Stage 5: round and pick the mode's value
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SUM_W-1:0] sum;
      sum = SUM_W'(product4_r[lane][0]) + SUM_W'(product4_r[lane][1])
          + SUM_W'(product4_r[lane][2]) + SUM_W'(product4_r[lane][3]);
      case (stage4_r.kind)
        KIND_PLANAR: begin
          sum = sum + (SUM_W'(1) << stage4_r.log2_size);
          lane_value[lane] = PIX_W'(sum >> (stage4_r.log2_size + 1'b1));
        end
        KIND_DC: begin
          lane_value[lane] = stage4_r.dc;
        end
        default: begin
          sum = sum + SUM_W'(16);
          lane_value[lane] = PIX_W'(sum >> 5);
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage1_r <= '0;
      stage2_r <= '0;
      stage3_r <= '0;
      stage4_r <= '0;
    end else begin
      stage1_r <= issue ? issue_beat : '0;
      stage2_r <= stage1_r;
      stage3_r <= stage2_r;
      stage4_r <= stage3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    vertical1_r <= vertical_r;
    inverse1_r <= inverse_r;
    smooth1_r <= smooth_r;
    smooth2_r <= smooth1_r;
    index1_r <= lane_index;
    fact1_r <= lane_fact;
    x1_r <= lane_x;
    y1_r <= lane_y;
    select_a2_r <= lane_select_a;
    select_b2_r <= lane_select_b;
    fact2_r <= fact1_r;
    x2_r <= x1_r;
    y2_r <= y1_r;
    sample_a3_r <= lane_sample_a;
    sample_b3_r <= lane_sample_b;
    fact3_r <= fact2_r;
    x3_r <= x2_r;
    y3_r <= y2_r;
    product4_r <= lane_product;
  end

  // Output queue
  gve_fifo #(
      .WIDTH($bits(row_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(stage4_r.valid),
      .o_push_ready(unused_push_ready),
      .i_push_data ({stage4_r.tag, lane_value, stage4_r.last}),
      .o_pop_valid (o_pred_valid),
      .i_pop_ready (i_pred_ready),
      .o_pop_data  (o_pred),
      .o_count     (out_count)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage4_r.valid |-> out_count < OUT_COUNT_W'(OUT_DEPTH))
  else $error("gve_intra_pred: output queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_block_log2_size >= 3'd2) && (i_block_log2_size <= 3'd5))
  else $error("gve_intra_pred: block size out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pred_valid && !i_pred_ready && !i_flush |=> i_flush || (o_pred_valid && $stable(
      o_pred
  )))
  else $error("gve_intra_pred: prediction changed while stalled");
`endif

endmodule
