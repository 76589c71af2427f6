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
    output logic                       o_lines_free,
    output logic                       o_pred_valid,
    output row_beat_t                  o_pred,
    input  logic                       i_pred_ready
);

  localparam int unsigned FACT_W = 5;
  localparam int unsigned STEP_W = 13;
  localparam int unsigned OFFSET_W = 3;

  // Main line around index 0: projected side samples below it, the corner at
  // it and the main side above it. A window of 11 samples from it serves every
  // lane of a beat, with one sample on each side for the smoothing filter.
  localparam int unsigned WINDOW = LANES + 3;
  localparam int unsigned SIDE_USED = 32;

  typedef enum logic [1:0] {
    KIND_PLANAR,
    KIND_DC,
    KIND_ANGULAR
  } kind_e;

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic [FACT_W-1:0] fact_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic [OFFSET_W-1:0] offset_t;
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
  logic [INVERSE_CLASS_W-1:0] inverse_r;
  logic [2:0] log2_size_r;
  pix_t edge_top_r;
  pix_t edge_left_r;

  // Pipeline registers
  logic stage1_valid_r;
  beat_t stage1_r;
  logic vertical1_r;
  logic smooth1_r;
  logic [INVERSE_CLASS_W-1:0] inverse1_r;
  ref_index_t base1_r;
  offset_t [LANES-1:0] offset1_r;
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
  beat_t issue_beat;
  ref_index_t [LANES-1:0] lane_index;
  logic [COORD_W:0] along_first;
  step_t step_first;
  step_t [LANES-1:0] angle_multiple;
  logic [2:0] base_lane;
  ref_index_t lane_base;
  offset_t [LANES-1:0] lane_offset;
  fact_t [LANES-1:0] lane_fact;
  pix_t [SIDE_MAX-1:0] main_side;
  pix_t [SIDE_USED:0] cross_side;
  pix_t [SIDE_USED-1:0] cross_used;
  pix_t [WINDOW-1:0] window_used;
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
      vertical_r <= (i_block_mode >= MODE_W'(18)) || (i_block_mode == MODE_W'(MODE_PLANAR));
      angle_r <= mode_angle(i_block_mode);
      inverse_r <= inverse_class(i_block_mode);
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
        edge_top_r <= ref_smooth(
            i_top[(SIDE_IDX_W'(1)<<i_block_log2_size)-1'b1],
            i_top[SIDE_IDX_W'(1)<<i_block_log2_size],
            i_top[(SIDE_IDX_W'(1)<<i_block_log2_size)+1'b1]
        );
      end else begin
        edge_top_r <= i_top[SIDE_IDX_W'(1)<<i_block_log2_size];
      end
      if (i_block_smooth) begin
        edge_left_r <= ref_smooth(
            i_left[(SIDE_IDX_W'(1)<<i_block_log2_size)-1'b1],
            i_left[SIDE_IDX_W'(1)<<i_block_log2_size],
            i_left[(SIDE_IDX_W'(1)<<i_block_log2_size)+1'b1]
        );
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

    // Multiply the angle once, for the first lane. A later lane lies 0 to 7
    // samples further along the angle's axis, which adds a constant multiple
    // of the angle.
    along_first = vertical_r ? {1'b0, lane_y(log2_size_r, beat_r, 0)} +
        1'b1 : {1'b0, lane_x(log2_size_r, beat_r[1:0], 0)} + 1'b1;
    step_first = STEP_W'($signed({1'b0, along_first})) * STEP_W'(angle_r);
    for (int unsigned distance = 0; distance < LANES; distance++) begin
      angle_multiple[distance] = STEP_W'(angle_r) * STEP_W'(distance);
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      coord_t x;
      coord_t y;
      logic [2:0] distance;
      coord_t across;
      step_t step;

      x = lane_x(log2_size_r, beat_r[1:0], lane);
      y = lane_y(log2_size_r, beat_r, lane);
      if (vertical_r) begin
        distance = (log2_size_r == 3'd2) ? 3'(lane / 4) : 3'd0;
      end else begin
        distance = (log2_size_r == 3'd2) ? 3'(lane % 4) : 3'(lane);
      end
      across = vertical_r ? x : y;
      step = step_first + angle_multiple[distance];
      lane_fact[lane] = step[FACT_W-1:0];
      lane_index[lane] = ref_index_t'(step >>> 5) + ref_index_t'({1'b0, across}) + 1'b1;
      if (kind_r == KIND_PLANAR) begin
        lane_index[lane] = ref_index_t'({1'b0, x});
      end
    end

    // Place the window at the lowest index of the beat. Indices rise along a
    // row except under a negative horizontal angle, where the last lane of the
    // row reads lowest, and a negative angle puts the second row of a 4x4 beat
    // lower than the first, so the lowest index is read by a known lane.
    base_lane = 0;
    if (kind_r == KIND_ANGULAR && angle_r < 0) begin
      if (!vertical_r) begin
        base_lane = (log2_size_r == 3'd2) ? 3'd3 : 3'd7;
      end else if (log2_size_r == 3'd2) begin
        base_lane = 3'd4;
      end
    end
    lane_base = lane_index[base_lane];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_offset[lane] = OFFSET_W'(lane_index[lane] - lane_base);
    end
  end

  // Stage 2: orient the line
  always_comb begin
    main_side  = vertical1_r ? i_top : i_left;
    cross_side = vertical1_r ? i_left[SIDE_USED:0] : i_top[SIDE_USED:0];

  end

  gve_intra_window #(
      .WINDOW   (WINDOW),
      .SIDE_USED(SIDE_USED)
  ) u_window (
      .i_main_side (main_side),
      .i_cross_side(cross_side),
      .i_corner    (i_corner),
      .i_smooth    (smooth1_r),
      .i_inverse   (inverse1_r),
      .i_log2_size (stage1_r.log2_size),
      .i_base      (base1_r),
      .o_cross_used(cross_used),
      .o_window    (window_used)
  );

  // Read each lane's pair
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (stage1_r.kind == KIND_PLANAR) begin
        lane_sample_a[lane] = cross_used[lane_y(stage1_r.log2_size, stage1_r.beat, lane)];
      end else begin
        lane_sample_a[lane] = window_used[int'(offset1_r[lane])+1];
      end
      lane_sample_b[lane] = window_used[int'(offset1_r[lane])+2];
    end
  end

  // Stage 3: weight, round and pick the mode's value
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      coord_t x;
      coord_t y;

      x = lane_x(stage2_r.log2_size, stage2_r.beat[1:0], lane);
      y = lane_y(stage2_r.log2_size, stage2_r.beat, lane);
      lane_value[lane] = weigh_pair(
        stage2_r.kind == KIND_PLANAR,
        stage2_r.log2_size,
        x,
        y,
        fact2_r[lane],
        sample_a2_r[lane],
        sample_b2_r[lane],
        stage2_r.edge_top,
        stage2_r.edge_left
      );
      if (stage2_r.kind == KIND_DC) begin
        lane_value[lane] = stage2_r.edge_top;
      end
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
      base1_r <= lane_base;
      offset1_r <= lane_offset;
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

  logic base_lowest;

  always_comb begin
    base_lowest = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_index[lane] < lane_base) begin
        base_lowest = 1'b0;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> base_lowest)
  else $error("gve_intra_pred: window placed above a lane's reference");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pred_valid && !i_pred_ready && !i_flush |=> i_flush || (o_pred_valid && $stable(
      o_pred
  )))
  else $error("gve_intra_pred: prediction changed while stalled");
`endif

endmodule
