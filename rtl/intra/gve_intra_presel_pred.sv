// Pre-selection prediction datapath

module gve_intra_presel_pred
  import gve_pkg::*;
  import gve_intra_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_issue,
    input  presel_beat_t                i_beat,
    output logic                        o_credit,
    output logic         [         1:0] o_slot_busy,
    input  pix_t         [SIDE_MAX-1:0] i_left0,
    input  pix_t         [SIDE_MAX-1:0] i_top0,
    input  pix_t                        i_corner0,
    input  pix_t                        i_dc0,
    input  pix_t         [        15:0] i_left1,
    input  pix_t         [        15:0] i_top1,
    input  pix_t                        i_corner1,
    input  pix_t                        i_dc1,
    output logic                        o_pred_valid,
    output presel_beat_t                o_pred_beat,
    output pix_row_t                    o_pred,
    input  logic                        i_pred_ready
);

  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned FACT_W = 5;
  localparam int unsigned STEP_W = 13;
  localparam int unsigned STAGES = 4;

  // Main line around index 0: projected cross side below it, the corner at it
  // and the main side above it. The lanes of a subsampled 32x32 beat are two
  // samples apart, so a window of 18 samples serves every lane of a beat with
  // one sample on each side for the smoothing filter.
  localparam int unsigned PROJECTED = 32;
  localparam int unsigned WINDOW = 2 * LANES + 2;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned SIDE_USED = 32;

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic [FACT_W-1:0] fact_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic signed [STEP_W-1:0] step_t;

  typedef enum logic [1:0] {
    KIND_PLANAR,
    KIND_DC,
    KIND_ANGULAR
  } kind_e;

  // Per-beat fields carried down the pipeline
  typedef struct packed {
    logic                       valid;
    presel_beat_t               beat;
    kind_e                      kind;
    logic                       smooth;
    logic                       vertical;
    logic [2:0]                 log2_size;
    logic [INVERSE_CLASS_W-1:0] inverse;
  } stage_t;

  stage_t [STAGES-1:0] stage_r;
  ref_index_t [LANES-1:0] index1_r;
  fact_t [LANES-1:0] fact1_r;
  ref_index_t base2_r;
  offset_t [LANES-1:0] offset2_r;
  fact_t [LANES-1:0] fact2_r;
  pix_row_t sample_a3_r;
  pix_row_t sample_b3_r;
  pix_t top_n3_r;
  pix_t left_n3_r;
  pix_t dc3_r;
  fact_t [LANES-1:0] fact3_r;
  pix_row_t value4_r;

  stage_t issue_stage;
  logic [COORD_W:0] along_first;
  step_t step_first;
  coord_t [LANES-1:0] lane_x;
  coord_t [LANES-1:0] lane_y;
  ref_index_t [LANES-1:0] lane_index;
  fact_t [LANES-1:0] lane_fact;
  ref_index_t lane_base;
  offset_t [LANES-1:0] lane_offset;
  pix_t [SIDE_MAX-1:0] view_left;
  pix_t [SIDE_MAX-1:0] view_top;
  pix_t view_corner;
  pix_t [SIDE_MAX-1:0] main_side;
  pix_t [SIDE_USED+1:0] cross_side;
  pix_t [SIDE_USED-1:0] cross_used;
  pix_t [WINDOW-1:0] window_used;
  pix_t edge_top;
  pix_t edge_left;
  pix_row_t lane_sample_a;
  pix_row_t lane_sample_b;
  pix_row_t lane_value;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [2:0] in_flight;
  logic unused_push_ready;

  // Column and row of a lane in the CU; a 32x32 CU is subsampled by two
  function automatic coord_t beat_x(input cu_size_e size, input logic half, input logic [2:0] lane);
    case (size)
      CU_8: return coord_t'(lane);
      CU_16: return coord_t'({half, lane});
      default: return {half, lane, 1'b0};
    endcase
  endfunction

  function automatic coord_t beat_y(input cu_size_e size, input logic half, input logic [2:0] row);
    case (size)
      CU_8: return coord_t'(row);
      CU_16: return coord_t'({half, row});
      default: return {half, row, 1'b0};
    endcase
  endfunction

  // Credit: every beat in flight has room in the output queue
  always_comb begin
    in_flight   = '0;
    o_slot_busy = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      in_flight = in_flight + 3'(stage_r[stage].valid);
    end
    for (int stage = 0; stage < 2; stage++) begin
      if (stage_r[stage].valid) begin
        o_slot_busy[stage_r[stage].beat.slot] = 1'b1;
      end
    end
  end

  assign o_credit = (OUT_COUNT_W'(in_flight) + out_count) < OUT_COUNT_W'(OUT_DEPTH);

  // Stage 1: sample positions and angular steps
  always_comb begin
    logic [2:0] log2_size;

    log2_size = 3'd3 + 3'(i_beat.size);
    issue_stage = '0;
    issue_stage.valid = 1'b1;
    issue_stage.beat = i_beat;
    issue_stage.log2_size = log2_size;
    issue_stage.vertical = (i_beat.mode >= MODE_W'(18)) || (i_beat.mode == MODE_W'(MODE_PLANAR));
    issue_stage.smooth = smoothing_needed(i_beat.mode, log2_size);
    issue_stage.inverse = inverse_class(i_beat.mode);
    if (i_beat.mode == MODE_W'(MODE_PLANAR)) begin
      issue_stage.kind = KIND_PLANAR;
    end else if (i_beat.mode == MODE_W'(MODE_DC)) begin
      issue_stage.kind = KIND_DC;
    end else begin
      issue_stage.kind = KIND_ANGULAR;
    end

    // Multiply the angle once, for the first lane. Under a horizontal mode a
    // later lane lies 1 to 7 columns further, or twice that on the 2:1 grid
    // of a 32x32 CU, which adds a constant multiple of the angle.
    along_first = issue_stage.vertical ? {1'b0, beat_y(i_beat.size, i_beat.block[1], i_beat.row)} +
        1'b1 : {1'b0, beat_x(i_beat.size, i_beat.block[0], 3'd0)} + 1'b1;
    step_first = STEP_W'($signed({1'b0, along_first})) * STEP_W'(mode_angle(i_beat.mode));

    for (int lane = 0; lane < LANES; lane++) begin
      coord_t across;
      step_t  multiple;
      step_t  step;

      lane_x[lane] = beat_x(i_beat.size, i_beat.block[0], 3'(lane));
      lane_y[lane] = beat_y(i_beat.size, i_beat.block[1], i_beat.row);
      multiple = STEP_W'(mode_angle(i_beat.mode)) * STEP_W'(lane);
      if (issue_stage.vertical) begin
        multiple = '0;
      end else if (i_beat.size == CU_32) begin
        multiple = multiple <<< 1;
      end
      across = issue_stage.vertical ? lane_x[lane] : lane_y[lane];
      step = step_first + multiple;
      lane_fact[lane] = step[FACT_W-1:0];
      lane_index[lane] = ref_index_t'(step >>> 5) + ref_index_t'({1'b0, across}) + 1'b1;
      if (issue_stage.kind == KIND_PLANAR) begin
        lane_index[lane] = ref_index_t'({1'b0, lane_x[lane]});
      end
    end
  end

  // Stage 2: place the window at the lowest index of the beat. The lanes of a
  // beat share a row, and their indices fall along it only under a negative
  // horizontal angle (modes 11 to 17), where the last lane reads lowest.
  always_comb begin
    lane_base = index1_r[0];
    if (stage_r[0].kind == KIND_ANGULAR && !stage_r[0].vertical
        && stage_r[0].beat.mode >= MODE_W'(11)) begin
      lane_base = index1_r[LANES-1];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_offset[lane] = OFFSET_W'(index1_r[lane] - lane_base);
    end
  end

  // Stage 3: pick the line of the beat's slot and orient it by the mode
  always_comb begin
    if (!stage_r[1].beat.slot) begin
      view_left   = i_left0;
      view_top    = i_top0;
      view_corner = i_corner0;
    end else begin
      view_left = '0;
      view_top = '0;
      view_left[15:0] = i_left1;
      view_top[15:0] = i_top1;
      view_corner = i_corner1;
    end
    main_side  = stage_r[1].vertical ? view_top : view_left;
    cross_side = stage_r[1].vertical ? view_left[SIDE_USED+1:0] : view_top[SIDE_USED+1:0];

    // Take the planar samples past the above row and the left column
    case (stage_r[1].log2_size)
      3'd3: begin
        edge_top = stage_r[1].smooth ? ref_smooth(main_side[7], main_side[8], main_side[9]) :
            main_side[8];
        edge_left = stage_r[1].smooth ? ref_smooth(cross_side[7], cross_side[8], cross_side[9]) :
            cross_side[8];
      end
      3'd4: begin
        edge_top = stage_r[1].smooth ? ref_smooth(main_side[15], main_side[16], main_side[17]) :
            main_side[16];
        edge_left = stage_r[1].smooth ? ref_smooth(cross_side[15], cross_side[16], cross_side[17]) :
            cross_side[16];
      end
      default: begin
        edge_top = stage_r[1].smooth ? ref_smooth(main_side[31], main_side[32], main_side[33]) :
            main_side[32];
        edge_left = stage_r[1].smooth ? ref_smooth(cross_side[31], cross_side[32], cross_side[33]) :
            cross_side[32];
      end
    endcase
  end

  gve_intra_window #(
      .WINDOW   (WINDOW),
      .SIDE_USED(SIDE_USED)
  ) u_window (
      .i_main_side (main_side),
      .i_cross_side(cross_side[SIDE_USED:0]),
      .i_corner    (view_corner),
      .i_smooth    (stage_r[1].smooth),
      .i_inverse   (stage_r[1].inverse),
      .i_log2_size (stage_r[1].log2_size),
      .i_base      (base2_r),
      .o_cross_used(cross_used),
      .o_window    (window_used)
  );

  // Read each lane's pair
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (stage_r[1].kind == KIND_PLANAR) begin
        lane_sample_a[lane] =
            cross_used[beat_y(stage_r[1].beat.size, stage_r[1].beat.block[1], stage_r[1].beat.row)];
      end else begin
        lane_sample_a[lane] = window_used[int'(offset2_r[lane])+1];
      end
      lane_sample_b[lane] = window_used[int'(offset2_r[lane])+2];
    end
  end

  // Stage 4: weight, round and pick the mode's value
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      coord_t x;
      coord_t y;

      x = beat_x(stage_r[2].beat.size, stage_r[2].beat.block[0], 3'(lane));
      y = beat_y(stage_r[2].beat.size, stage_r[2].beat.block[1], stage_r[2].beat.row);
      lane_value[lane] = weigh_pair(
        stage_r[2].kind == KIND_PLANAR,
        stage_r[2].log2_size,
        x,
        y,
        fact3_r[lane],
        sample_a3_r[lane],
        sample_b3_r[lane],
        top_n3_r,
        left_n3_r
      );
      if (stage_r[2].kind == KIND_DC) begin
        lane_value[lane] = dc3_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage_r <= '0;
    end else begin
      stage_r[0] <= i_issue ? issue_stage : '0;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_r[stage] <= stage_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    index1_r <= lane_index;
    fact1_r <= lane_fact;
    base2_r <= lane_base;
    offset2_r <= lane_offset;
    fact2_r <= fact1_r;
    sample_a3_r <= lane_sample_a;
    sample_b3_r <= lane_sample_b;
    top_n3_r <= edge_top;
    left_n3_r <= edge_left;
    dc3_r <= stage_r[1].beat.slot ? i_dc1 : i_dc0;
    fact3_r <= fact2_r;
    value4_r <= lane_value;
  end

  // Output queue
  gve_fifo #(
      .WIDTH($bits(presel_beat_t) + $bits(pix_row_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(stage_r[3].valid),
      .o_push_ready(unused_push_ready),
      .i_push_data ({stage_r[3].beat, value4_r}),
      .o_pop_valid (o_pred_valid),
      .i_pop_ready (i_pred_ready),
      .o_pop_data  ({o_pred_beat, o_pred}),
      .o_count     (out_count)
  );

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[3].valid |-> out_count < OUT_COUNT_W'(OUT_DEPTH))
  else $error("gve_intra_presel_pred: output queue overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> i_beat.mode <= MODE_W'(34) && (i_beat.size != CU_8 || i_beat.block == '0))
  else $error("gve_intra_presel_pred: beat outside the mode range or block grid");

  logic window_fits;

  always_comb begin
    window_fits = (lane_base >= -ref_index_t'(PROJECTED - 1));
    for (int lane = 0; lane < LANES; lane++) begin
      if (index1_r[lane] < lane_base || lane_offset[lane] > OFFSET_W'(WINDOW - 4)) begin
        window_fits = 1'b0;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r[0].valid |-> window_fits)
  else $error("gve_intra_presel_pred: beat reaches outside its window");
`endif

endmodule
