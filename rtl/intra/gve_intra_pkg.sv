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
  localparam int unsigned INV_ANGLE_W = 14;
  localparam int unsigned DC_SUM_W = 15;
  localparam int unsigned REF_INDEX_W = 8;

  typedef logic signed [REF_INDEX_W-1:0] ref_index_t;

  // Sample selected from the reference line
  typedef enum logic [1:0] {
    SEL_LEFT,
    SEL_TOP,
    SEL_CORNER
  } ref_side_e;

  typedef struct packed {
    ref_side_e             side;
    logic [SIDE_IDX_W-1:0] index;
  } ref_sel_t;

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

  // Inverse angle of modes 11 to 25
  function automatic logic signed [INV_ANGLE_W-1:0] mode_inverse_angle(input intra_mode_t mode);
    case (mode)
      6'd11, 6'd25: return -14'sd4096;
      6'd12, 6'd24: return -14'sd1638;
      6'd13, 6'd23: return -14'sd910;
      6'd14, 6'd22: return -14'sd630;
      6'd15, 6'd21: return -14'sd482;
      6'd16, 6'd20: return -14'sd390;
      6'd17, 6'd19: return -14'sd315;
      6'd18: return -14'sd256;
      default: return 14'sd0;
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

  /* verilator lint_on UNUSEDPARAM */

endpackage
