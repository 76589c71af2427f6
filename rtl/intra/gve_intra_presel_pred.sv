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
    input  pix_t         [SIDE_MAX-1:0] i_filt_left0,
    input  pix_t         [SIDE_MAX-1:0] i_filt_top0,
    input  pix_t                        i_filt_corner0,
    input  pix_t                        i_dc0,
    input  pix_t         [        15:0] i_left1,
    input  pix_t         [        15:0] i_top1,
    input  pix_t                        i_corner1,
    input  pix_t         [        15:0] i_filt_left1,
    input  pix_t         [        15:0] i_filt_top1,
    input  pix_t                        i_filt_corner1,
    input  pix_t                        i_dc1,
    output logic                        o_pred_valid,
    output presel_beat_t                o_pred_beat,
    output pix_row_t                    o_pred,
    input  logic                        i_pred_ready
);

  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PRODUCT_W = 14;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned FACT_W = 5;
  localparam int unsigned STEP_W = 13;
  localparam int unsigned STAGES = 4;

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic [FACT_W-1:0] fact_t;

  typedef enum logic [1:0] {
    KIND_PLANAR,
    KIND_DC,
    KIND_ANGULAR
  } kind_e;

  // Per-beat fields carried down the pipeline
  typedef struct packed {
    logic                          valid;
    presel_beat_t                  beat;
    kind_e                         kind;
    logic                          smooth;
    logic                          vertical;
    logic [2:0]                    log2_size;
    logic signed [INV_ANGLE_W-1:0] inverse;
  } stage_t;

  stage_t [STAGES-1:0] stage_r;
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
  pix_t top_n3_r;
  pix_t left_n3_r;
  pix_t dc3_r;
  pix_t dc4_r;
  fact_t [LANES-1:0] fact3_r;
  coord_t [LANES-1:0] x3_r;
  coord_t [LANES-1:0] y3_r;
  logic [LANES-1:0][3:0][PRODUCT_W-1:0] product4_r;

  stage_t issue_stage;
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
  pix_t [SIDE_MAX-1:0] view_left;
  pix_t [SIDE_MAX-1:0] view_top;
  pix_t view_corner;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [2:0] in_flight;
  logic unused_push_ready;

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
    issue_stage.vertical = (i_beat.mode >= MODE_W'(18));
    issue_stage.smooth = smoothing_needed(i_beat.mode, log2_size);
    issue_stage.inverse = mode_inverse_angle(i_beat.mode);
    if (i_beat.mode == MODE_W'(MODE_PLANAR)) begin
      issue_stage.kind = KIND_PLANAR;
    end else if (i_beat.mode == MODE_W'(MODE_DC)) begin
      issue_stage.kind = KIND_DC;
    end else begin
      issue_stage.kind = KIND_ANGULAR;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      logic [COORD_W:0] along;
      coord_t across;
      logic signed [STEP_W-1:0] step;

      case (i_beat.size)
        CU_8: begin
          lane_x[lane] = coord_t'(lane);
          lane_y[lane] = coord_t'(i_beat.row);
        end
        CU_16: begin
          lane_x[lane] = coord_t'({i_beat.block[0], 3'(lane)});
          lane_y[lane] = coord_t'({i_beat.block[1], i_beat.row});
        end
        default: begin
          lane_x[lane] = {i_beat.block[0], 3'(lane), 1'b0};
          lane_y[lane] = {i_beat.block[1], i_beat.row, 1'b0};
        end
      endcase

      along = issue_stage.vertical ? {1'b0, lane_y[lane]} + 1'b1 : {1'b0, lane_x[lane]} + 1'b1;
      across = issue_stage.vertical ? lane_x[lane] : lane_y[lane];
      step = STEP_W'($signed({1'b0, along})) * STEP_W'(mode_angle(i_beat.mode));
      lane_fact[lane] = step[FACT_W-1:0];
      lane_index[lane] = ref_index_t'(step >>> 5) + ref_index_t'({1'b0, across}) + 1'b1;
    end
  end

  // Stage 2: reference samples to read
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (stage_r[0].kind == KIND_PLANAR) begin
        lane_select_a[lane].side  = SEL_LEFT;
        lane_select_a[lane].index = SIDE_IDX_W'(y1_r[lane]);
        lane_select_b[lane].side  = SEL_TOP;
        lane_select_b[lane].index = SIDE_IDX_W'(x1_r[lane]);
      end else begin
        lane_select_a[lane] = ref_project(index1_r[lane], stage_r[0].vertical, stage_r[0].inverse,
                                          stage_r[0].log2_size);
        lane_select_b[lane] = ref_project(index1_r[lane] + 1'b1, stage_r[0].vertical,
                                          stage_r[0].inverse, stage_r[0].log2_size);
      end
    end
  end

  // Stage 3: pick the line of the beat's slot and read it
  always_comb begin
    if (!stage_r[1].beat.slot) begin
      view_left   = stage_r[1].smooth ? i_filt_left0 : i_left0;
      view_top    = stage_r[1].smooth ? i_filt_top0 : i_top0;
      view_corner = stage_r[1].smooth ? i_filt_corner0 : i_corner0;
    end else begin
      view_left   = '0;
      view_top    = '0;
      view_left[15:0] = stage_r[1].smooth ? i_filt_left1 : i_left1;
      view_top[15:0] = stage_r[1].smooth ? i_filt_top1 : i_top1;
      view_corner = stage_r[1].smooth ? i_filt_corner1 : i_corner1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sample_a[lane] = ref_lookup(select_a2_r[lane], view_left, view_top, view_corner);
      lane_sample_b[lane] = ref_lookup(select_b2_r[lane], view_left, view_top, view_corner);
    end
  end

  // Stage 4: weighted terms
  always_comb begin
    coord_t last_coord;

    last_coord = coord_t'((1 << stage_r[2].log2_size) - 1);
    for (int lane = 0; lane < LANES; lane++) begin
      if (stage_r[2].kind == KIND_PLANAR) begin
        lane_product[lane][0] = PRODUCT_W'(last_coord - x3_r[lane]) * PRODUCT_W'(sample_a3_r[lane]);
        lane_product[lane][1] = PRODUCT_W'({1'b0, x3_r[lane]} + 1'b1) * PRODUCT_W'(top_n3_r);
        lane_product[lane][2] = PRODUCT_W'(last_coord - y3_r[lane]) * PRODUCT_W'(sample_b3_r[lane]);
        lane_product[lane][3] = PRODUCT_W'({1'b0, y3_r[lane]} + 1'b1) * PRODUCT_W'(left_n3_r);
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
      case (stage_r[3].kind)
        KIND_PLANAR: begin
          sum = sum + (SUM_W'(1) << stage_r[3].log2_size);
          lane_value[lane] = PIX_W'(sum >> (stage_r[3].log2_size + 1'b1));
        end
        KIND_DC: begin
          lane_value[lane] = dc4_r;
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
    x1_r <= lane_x;
    y1_r <= lane_y;
    select_a2_r <= lane_select_a;
    select_b2_r <= lane_select_b;
    fact2_r <= fact1_r;
    x2_r <= x1_r;
    y2_r <= y1_r;
    sample_a3_r <= lane_sample_a;
    sample_b3_r <= lane_sample_b;
    top_n3_r <= view_top[SIDE_IDX_W'(1)<<stage_r[1].log2_size];
    left_n3_r <= view_left[SIDE_IDX_W'(1)<<stage_r[1].log2_size];
    dc3_r <= stage_r[1].beat.slot ? i_dc1 : i_dc0;
    fact3_r <= fact2_r;
    x3_r <= x2_r;
    y3_r <= y2_r;
    product4_r <= lane_product;
    dc4_r <= dc3_r;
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
      .i_push_data ({stage_r[3].beat, lane_value}),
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
`endif

endmodule
