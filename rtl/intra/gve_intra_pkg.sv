// Intra unit types

package gve_intra_pkg;

  import gve_pkg::*;

  // The prediction cores use only part of these constants, so unused-parameter
  // warnings are waived for the package.
  /* verilator lint_off UNUSEDPARAM */

  // Reference line: up to 64 left and 64 above samples around a corner
  localparam int unsigned SIDE_MAX = 64;
  localparam int unsigned SIDE_IDX_W = 6;
  localparam int unsigned CHUNK_W = 5;
  localparam int unsigned BEAT_COUNT_W = 7;
  localparam int unsigned COORD_W = 5;
  localparam int unsigned ANGLE_W = 7;
  localparam int unsigned DC_SUM_W = 15;
  localparam int unsigned REF_INDEX_W = 8;
  localparam int unsigned WEIGH_W = 17;

  typedef logic signed [REF_INDEX_W-1:0] ref_index_t;

  // Side of the reference line that a write goes to
  typedef enum logic [1:0] {
    SEL_LEFT,
    SEL_TOP,
    SEL_CORNER
  } ref_side_e;

  // Negative angles share a projection of the cross side
  localparam int unsigned INVERSE_CLASSES = 8;
  localparam int unsigned INVERSE_CLASS_W = 3;

  // Smoothing filter of one reference sample
  function automatic pix_t ref_smooth(input pix_t previous, input pix_t sample,
                                      input pix_t following);
    logic [PIX_W+1:0] sum;
    sum = (PIX_W + 2)'(previous) + {1'b0, sample, 1'b0} + (PIX_W + 2)'(following) + (PIX_W + 2)'(2);
    return PIX_W'(sum >> 2);
  endfunction

  // Weight a lane's two reference samples into its predicted value. The
  // planar sum (N-1-x)a + (x+1)T + (N-1-y)b + (y+1)L + N is taken as
  // N(a+b+1) + (x+1)(T-a) + (y+1)(L-b), and the angular sum (32-f)a + fb + 16
  // as 32a + f(b-a) + 16, so a lane needs two multipliers and the angular
  // modes share one of them with planar.
  function automatic pix_t weigh_pair(input logic planar, input logic [2:0] log2_size,
                                      input logic [COORD_W-1:0] x, input logic [COORD_W-1:0] y,
                                      input logic [4:0] fact, input pix_t near, input pix_t far,
                                      input pix_t edge_top, input pix_t edge_left);
    logic [COORD_W:0] weight_first;
    logic [COORD_W:0] weight_second;
    logic signed [PIX_W:0] step_first;
    logic signed [PIX_W:0] step_second;
    logic signed [PIX_W+COORD_W+1:0] product_first;
    logic signed [PIX_W+COORD_W+1:0] product_second;
    logic signed [WEIGH_W-1:0] sum;

    if (planar) begin
      weight_first = {1'b0, x} + 1'b1;
      weight_second = {1'b0, y} + 1'b1;
      step_first = $signed({1'b0, edge_top}) - $signed({1'b0, near});
      step_second = $signed({1'b0, edge_left}) - $signed({1'b0, far});
      sum = $signed((WEIGH_W'(near) + WEIGH_W'(far) + WEIGH_W'(1)) << log2_size);
    end else begin
      weight_first = {1'b0, fact};
      weight_second = '0;
      step_first = $signed({1'b0, far}) - $signed({1'b0, near});
      step_second = '0;
      sum = $signed((WEIGH_W'(near) << 5) + WEIGH_W'(16));
    end
    product_first = $signed({1'b0, weight_first}) * step_first;
    product_second = $signed({1'b0, weight_second}) * step_second;
    sum = sum + WEIGH_W'(product_first) + WEIGH_W'(product_second);
    return planar ? PIX_W'(sum >>> (log2_size + 1'b1)) : PIX_W'(sum >>> 5);
  endfunction

  // Modes of one inverse angle share a class, from the steepest down
  function automatic logic [INVERSE_CLASS_W-1:0] inverse_class(input intra_mode_t mode);
    case (mode)
      6'd17, 6'd19: return 3'd1;
      6'd16, 6'd20: return 3'd2;
      6'd15, 6'd21: return 3'd3;
      6'd14, 6'd22: return 3'd4;
      6'd13, 6'd23: return 3'd5;
      6'd12, 6'd24: return 3'd6;
      6'd11, 6'd25: return 3'd7;
      default: return 3'd0;
    endcase
  endfunction

  // Farthest distance below index 0 that a block of up to 32x32 reads with a
  // mode of the class
  function automatic int projected_reach(input int inverse);
    case (inverse)
      1: return 25;
      2: return 20;
      3: return 16;
      4: return 12;
      5: return 8;
      6: return 4;
      7: return 1;
      default: return 31;
    endcase
  endfunction

  // Cross-side sample that main line index -distance projects onto. Past the
  // reach of its class, a class takes the sample of class 0, which is never
  // read there, so the choice among classes is narrower. Indices that no block
  // reaches are clipped to the last one.
  function automatic int projected_sample(input int inverse, input int distance, input int last);
    int reach_class;
    int magnitude;
    int index;
    reach_class = (distance > projected_reach(inverse)) ? 0 : inverse;
    case (reach_class)
      1: magnitude = 315;
      2: magnitude = 390;
      3: magnitude = 482;
      4: magnitude = 630;
      5: magnitude = 910;
      6: magnitude = 1638;
      7: magnitude = 4096;
      default: magnitude = 256;
    endcase
    index = ((distance * magnitude + 128) >> 8) - 1;
    return (index > last) ? last : index;
  endfunction

  // Angle of modes 2 to 34
  function automatic logic signed [ANGLE_W-1:0] mode_angle(input intra_mode_t mode);
    case (mode)
      6'd2, 6'd34: return 7'sd32;
      6'd3, 6'd33: return 7'sd26;
      6'd4, 6'd32: return 7'sd21;
      6'd5, 6'd31: return 7'sd17;
      6'd6, 6'd30: return 7'sd13;
      6'd7, 6'd29: return 7'sd9;
      6'd8, 6'd28: return 7'sd5;
      6'd9, 6'd27: return 7'sd2;
      6'd11, 6'd25: return -7'sd2;
      6'd12, 6'd24: return -7'sd5;
      6'd13, 6'd23: return -7'sd9;
      6'd14, 6'd22: return -7'sd13;
      6'd15, 6'd21: return -7'sd17;
      6'd16, 6'd20: return -7'sd21;
      6'd17, 6'd19: return -7'sd26;
      6'd18: return -7'sd32;
      default: return 7'sd0;
    endcase
  endfunction

  // Luma references are smoothed away from the pure directions
  function automatic logic smoothing_needed(input intra_mode_t mode, input logic [2:0] log2_size);
    logic [MODE_W-1:0] to_vertical;
    logic [MODE_W-1:0] to_horizontal;
    logic [MODE_W-1:0] distance;

    to_vertical = (mode >= MODE_W'(MODE_VER)) ? mode - MODE_W'(MODE_VER) : MODE_W'(MODE_VER) - mode;
    to_horizontal = (mode >= MODE_W'(MODE_HOR)) ? mode - MODE_W'(MODE_HOR)
        : MODE_W'(MODE_HOR) - mode;
    distance = (to_vertical < to_horizontal) ? to_vertical : to_horizontal;
    if (mode == MODE_W'(MODE_DC)) begin
      return 1'b0;
    end
    case (log2_size)
      3'd3: return distance > MODE_W'(7);
      3'd4: return distance > MODE_W'(1);
      3'd5: return distance > MODE_W'(0);
      default: return 1'b0;
    endcase
  endfunction

  // Pre-selection
  localparam int unsigned PRESEL_COST_W = 24;
  localparam int unsigned PRESEL_CU_W = 5;
  localparam int unsigned PRESEL_CU_16 = 16;
  localparam int unsigned PRESEL_CU_32 = 20;
  localparam int unsigned PRESEL_CU_COPY = 21;
  localparam int unsigned PRESEL_KEEP = 3;
  localparam int unsigned PRESEL_CHILD = 2;
  localparam int unsigned PRESEL_FIXED = 4;
  localparam int unsigned PRESEL_LIST = PRESEL_FIXED + 4 * PRESEL_CHILD;
  localparam int unsigned PRESEL_ROUND1 = 11;
  localparam int unsigned LAMBDA_S_W = 11;

  typedef logic [PRESEL_COST_W-1:0] presel_cost_t;
  typedef logic [PRESEL_CU_W-1:0] presel_cu_t;

  // Beat issued into the pre-selection prediction pipe. A 16x16 mode and a
  // subsampled 32x32 mode are sent as four 8x8 blocks in raster order.
  typedef struct packed {
    logic        slot;
    intra_mode_t mode;
    cu_size_e    size;
    logic [1:0]  block;
    logic [2:0]  row;
    logic        mode_last;
    logic        cu_last;
    presel_cu_t  cu;
  } presel_beat_t;

  typedef struct packed {
    logic         slot;
    intra_mode_t  mode;
    presel_cu_t   cu;
    logic         cu_last;
    presel_cost_t cost;
  } presel_result_t;

  // SATD lambda per QP, round(16 * sqrt(0.57 * 2^((QP - 12) / 3)))
  function automatic logic [LAMBDA_S_W-1:0] lambda_s(input qp_t qp);
    case (qp)
      6'd0, 6'd1: return 11'd3;
      6'd2, 6'd3: return 11'd4;
      6'd4, 6'd5: return 11'd5;
      6'd6: return 11'd6;
      6'd7: return 11'd7;
      6'd8: return 11'd8;
      6'd9: return 11'd9;
      6'd10: return 11'd10;
      6'd11: return 11'd11;
      6'd12: return 11'd12;
      6'd13: return 11'd14;
      6'd14: return 11'd15;
      6'd15: return 11'd17;
      6'd16: return 11'd19;
      6'd17: return 11'd22;
      6'd18: return 11'd24;
      6'd19: return 11'd27;
      6'd20: return 11'd30;
      6'd21: return 11'd34;
      6'd22: return 11'd38;
      6'd23: return 11'd43;
      6'd24: return 11'd48;
      6'd25: return 11'd54;
      6'd26: return 11'd61;
      6'd27: return 11'd68;
      6'd28: return 11'd77;
      6'd29: return 11'd86;
      6'd30: return 11'd97;
      6'd31: return 11'd108;
      6'd32: return 11'd122;
      6'd33: return 11'd137;
      6'd34: return 11'd153;
      6'd35: return 11'd172;
      6'd36: return 11'd193;
      6'd37: return 11'd217;
      6'd38: return 11'd244;
      6'd39: return 11'd273;
      6'd40: return 11'd307;
      6'd41: return 11'd344;
      6'd42: return 11'd387;
      6'd43: return 11'd434;
      6'd44: return 11'd487;
      6'd45: return 11'd547;
      6'd46: return 11'd614;
      6'd47: return 11'd689;
      6'd48: return 11'd773;
      6'd49: return 11'd868;
      6'd50: return 11'd974;
      default: return 11'd1093;
    endcase
  endfunction

  // Z-order index of the 8x8 block at (bx, by) in a CTU
  function automatic logic [ZIDX_W-1:0] zorder(input logic [1:0] bx, input logic [1:0] by);
    return {by[1], bx[1], by[0], bx[0]};
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
