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

  localparam int unsigned PRODUCT_W = 14;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned FACT_W = 5;
  localparam int unsigned STEP_W = 13;

  typedef enum logic [1:0] {
    KIND_PLANAR,
    KIND_DC,
    KIND_ANGULAR
  } kind_e;

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic [FACT_W-1:0] fact_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_index_t;

  // Per-beat fields carried down the pipeline. A planar beat carries the
  // samples past the above row and the left column, and a DC beat carries its
  // value in edge_top.
  typedef struct packed {
    tag_t        tag;
    logic        last;
    kind_e       kind;
    logic [2:0]  log2_size;
    beat_index_t beat;
    pix_t        edge_top;
    pix_t        edge_left;
  } beat_t;

  // Block being issued
  logic issuing_r;
  beat_index_t beat_r;
  beat_index_t beat_last_r;
  tag_t tag_r;
  kind_e kind_r;
  logic vertical_r;
  logic smooth_r;
  logic signed [ANGLE_W-1:0] angle_r;
  logic signed [INV_ANGLE_W-1:0] inverse_r;
  logic [2:0] log2_size_r;
  pix_t edge_top_r;
  pix_t edge_left_r;

  // Pipeline registers
  logic stage1_valid_r;
  beat_t stage1_r;
  logic vertical1_r;
  logic smooth1_r;
  logic signed [INV_ANGLE_W-1:0] inverse1_r;
  ref_index_t [LANES-1:0] index1_r;
  fact_t [LANES-1:0] fact1_r;
  logic stage2_valid_r;
  beat_t stage2_r;
  pix_row_t sample_a2_r;
  pix_row_t sample_b2_r;
  fact_t [LANES-1:0] fact2_r;
  logic out_valid_r;
  row_beat_t out_r;

  logic advance;
  logic issue;
  logic issue_last;
  logic accept;
  pix_t [SIDE_MAX-1:0] line_left;
  pix_t [SIDE_MAX-1:0] line_top;
  pix_t line_corner;
  beat_t issue_beat;
  ref_index_t [LANES-1:0] lane_index;
  fact_t [LANES-1:0] lane_fact;
  pix_row_t lane_sample_a;
  pix_row_t lane_sample_b;
  pix_row_t lane_value;

  // Column of a lane in the block
  function automatic coord_t lane_x(input logic [2:0] log2_size, input logic [1:0] beat_low,
                                    input int unsigned lane);
    case (log2_size)
      3'd2: return coord_t'(lane % 4);
      3'd3: return coord_t'(lane);
      3'd4: return coord_t'({beat_low[0], 3'(lane)});
      default: return coord_t'({beat_low, 3'(lane)});
    endcase
  endfunction

  // Row of a lane in the block; a 4x4 block sends two rows per beat
  function automatic coord_t lane_y(input logic [2:0] log2_size, input beat_index_t beat,
                                    input int unsigned lane);
    case (log2_size)
      3'd2: return coord_t'({beat[0], 1'(lane / 4)});
      3'd3: return coord_t'(beat);
      3'd4: return coord_t'(beat >> 1);
      default: return coord_t'(beat >> 2);
    endcase
  endfunction

  // The pipeline moves as a whole whenever the output register is free. Take
  // the next block with the last beat of the previous one, so that blocks
  // follow one another without a gap.
  assign advance = !out_valid_r || i_pred_ready;
  assign issue = issuing_r && advance;
  assign issue_last = issue && (beat_r == beat_last_r);
  assign o_block_ready = !issuing_r || issue_last;
  assign accept = i_block_valid && o_block_ready;
  assign o_lines_free = !issuing_r && !stage1_valid_r;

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
      smooth_r <= i_block_smooth;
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

      // Keep the planar edge samples, or the DC value in their place
      if (i_block_mode == MODE_W'(MODE_DC)) begin
        edge_top_r <= i_block_dc;
      end else if (i_block_smooth) begin
        edge_top_r <= i_top_smooth[SIDE_IDX_W'(1)<<i_block_log2_size];
      end else begin
        edge_top_r <= i_top[SIDE_IDX_W'(1)<<i_block_log2_size];
      end
      if (i_block_smooth) begin
        edge_left_r <= i_left_smooth[SIDE_IDX_W'(1)<<i_block_log2_size];
      end else begin
        edge_left_r <= i_left[SIDE_IDX_W'(1)<<i_block_log2_size];
      end
    end
  end

  // Stage 1: angular steps of the beat being issued
  always_comb begin
    issue_beat = '0;
    issue_beat.tag = tag_r;
    issue_beat.last = (beat_r == beat_last_r);
    issue_beat.kind = kind_r;
    issue_beat.log2_size = log2_size_r;
    issue_beat.beat = beat_r;
    issue_beat.edge_top = edge_top_r;
    issue_beat.edge_left = edge_left_r;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      coord_t x;
      coord_t y;
      logic [COORD_W:0] along;
      coord_t across;
      logic signed [STEP_W-1:0] step;

      x = lane_x(log2_size_r, beat_r[1:0], lane);
      y = lane_y(log2_size_r, beat_r, lane);
      along = vertical_r ? {1'b0, y} + 1'b1 : {1'b0, x} + 1'b1;
      across = vertical_r ? x : y;
      step = STEP_W'($signed({1'b0, along})) * STEP_W'(angle_r);
      lane_fact[lane] = step[FACT_W-1:0];
      lane_index[lane] = ref_index_t'(step >>> 5) + ref_index_t'({1'b0, across}) + 1'b1;
    end
  end

  // Stage 2: project the steps onto the smoothed or the plain line and read it
  always_comb begin
    line_left = smooth1_r ? i_left_smooth : i_left;
    line_top = smooth1_r ? i_top_smooth : i_top;
    line_corner = smooth1_r ? i_corner_smooth : i_corner;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      ref_sel_t select_a;
      ref_sel_t select_b;

      if (stage1_r.kind == KIND_PLANAR) begin
        select_a.side  = SEL_LEFT;
        select_a.index = SIDE_IDX_W'(lane_y(stage1_r.log2_size, stage1_r.beat, lane));
        select_b.side  = SEL_TOP;
        select_b.index = SIDE_IDX_W'(lane_x(stage1_r.log2_size, stage1_r.beat[1:0], lane));
      end else begin
        select_a = ref_project(index1_r[lane], vertical1_r, inverse1_r, stage1_r.log2_size);
        select_b = ref_project(index1_r[lane] + 1'b1, vertical1_r, inverse1_r, stage1_r.log2_size);
      end
      lane_sample_a[lane] = ref_lookup(select_a, line_left, line_top, line_corner);
      lane_sample_b[lane] = ref_lookup(select_b, line_left, line_top, line_corner);
    end
  end

  // Stage 3: weight, round and pick the mode's value
  always_comb begin
    coord_t last_coord;

    last_coord = coord_t'((1 << stage2_r.log2_size) - 1);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      coord_t x;
      coord_t y;
      logic [SUM_W-1:0] sum;

      x   = lane_x(stage2_r.log2_size, stage2_r.beat[1:0], lane);
      y   = lane_y(stage2_r.log2_size, stage2_r.beat, lane);
      sum = '0;
      case (stage2_r.kind)
        KIND_PLANAR: begin
          sum = SUM_W'(PRODUCT_W'(last_coord - x) * PRODUCT_W'(sample_a2_r[lane]))
              + SUM_W'(PRODUCT_W'({1'b0, x} + 1'b1) * PRODUCT_W'(stage2_r.edge_top))
              + SUM_W'(PRODUCT_W'(last_coord - y) * PRODUCT_W'(sample_b2_r[lane]))
              + SUM_W'(PRODUCT_W'({1'b0, y} + 1'b1) * PRODUCT_W'(stage2_r.edge_left))
              + (SUM_W'(1) << stage2_r.log2_size);
          lane_value[lane] = PIX_W'(sum >> (stage2_r.log2_size + 1'b1));
        end
        KIND_DC: begin
          lane_value[lane] = stage2_r.edge_top;
        end
        default: begin
          sum = SUM_W'(PRODUCT_W'(6'd32 - {1'b0, fact2_r[lane]}) * PRODUCT_W'(sample_a2_r[lane]))
              + SUM_W'(PRODUCT_W'(fact2_r[lane]) * PRODUCT_W'(sample_b2_r[lane])) + SUM_W'(16);
          lane_value[lane] = PIX_W'(sum >> 5);
        end
      endcase
    end
  end

  // Advance the beat flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else if (advance) begin
      stage1_valid_r <= issue;
      stage2_valid_r <= stage1_valid_r;
      out_valid_r <= stage2_valid_r;
    end
  end

  // Advance the beat data
  always_ff @(posedge i_clk) begin
    if (advance) begin
      stage1_r <= issue_beat;
      vertical1_r <= vertical_r;
      smooth1_r <= smooth_r;
      inverse1_r <= inverse_r;
      index1_r <= lane_index;
      fact1_r <= lane_fact;
      stage2_r <= stage1_r;
      sample_a2_r <= lane_sample_a;
      sample_b2_r <= lane_sample_b;
      fact2_r <= fact1_r;
      out_r.tag <= stage2_r.tag;
      out_r.samples <= lane_value;
      out_r.last <= stage2_r.last;
    end
  end

  assign o_pred_valid = out_valid_r;
  assign o_pred = out_r;

  // Assertions
`ifndef SYNTHESIS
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
