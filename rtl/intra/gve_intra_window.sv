// Angular reference window

module gve_intra_window
  import gve_pkg::*;
  import gve_intra_pkg::*;
#(
    parameter int unsigned WINDOW = 11,
    parameter int unsigned SIDE_USED = 32
) (
    input  pix_t       [       SIDE_MAX-1:0] i_main_side,
    input  pix_t       [        SIDE_USED:0] i_cross_side,
    input  pix_t                             i_corner,
    input  logic                             i_smooth,
    input  logic       [INVERSE_CLASS_W-1:0] i_inverse,
    input  logic       [                2:0] i_log2_size,
    input  ref_index_t                       i_base,
    output pix_t       [      SIDE_USED-1:0] o_cross_used,
    output pix_t       [         WINDOW-1:0] o_window
);

  localparam int unsigned PROJECTED = 32;
  localparam int unsigned MAIN_LINE = PROJECTED + 1 + SIDE_MAX + WINDOW;
  localparam int unsigned SHIFT_W = 7;

  typedef logic signed [REF_INDEX_W:0] main_index_t;

  pix_t [SIDE_USED-1:0] cross_filtered;
  pix_t corner_filtered;
  pix_t main_end;
  pix_t [MAIN_LINE-1:0] main_line;
  pix_t [WINDOW-1:0] window;

  // Smooth the cross side, which the projection and planar read
  always_comb begin
    for (int p = 0; p < SIDE_USED; p++) begin
      cross_filtered[p] =
          ref_smooth((p == 0) ? i_corner : i_cross_side[p-1], i_cross_side[p], i_cross_side[p+1]);
    end
    o_cross_used = i_smooth ? cross_filtered : i_cross_side[SIDE_USED-1:0];
    corner_filtered = ref_smooth(i_cross_side[0], i_corner, i_main_side[0]);
  end

  // Lay out the main line, its last sample and the projected side below index 0
  always_comb begin
    main_line = '0;
    for (int distance = 1; distance <= PROJECTED; distance++) begin
      pix_t [INVERSE_CLASSES-1:0] choices;
      for (int inverse = 0; inverse < INVERSE_CLASSES; inverse++) begin
        choices[inverse] = o_cross_used[projected_sample(inverse, distance, SIDE_USED-1)];
      end
      main_line[PROJECTED-distance] = choices[i_inverse];
    end
    main_line[PROJECTED] = i_corner;
    for (int m = 0; m < SIDE_MAX; m++) begin
      main_line[PROJECTED+1+m] = i_main_side[m];
    end
    case (i_log2_size)
      3'd2: main_end = i_main_side[7];
      3'd3: main_end = i_main_side[15];
      3'd4: main_end = i_main_side[31];
      default: main_end = i_main_side[63];
    endcase
  end

  // Cut the window out of the main line, the largest shift first
  always_comb begin
    pix_t [MAIN_LINE-1:0] shifted;
    logic [  SHIFT_W-1:0] shift;

    shift   = SHIFT_W'(i_base + ref_index_t'(PROJECTED - 1));
    shifted = main_line;
    for (int bit_index = SHIFT_W - 1; bit_index >= 0; bit_index--) begin
      if (shift[bit_index]) begin
        for (int i = 0; i < MAIN_LINE; i++) begin
          shifted[i] = (i + (1 << bit_index) < MAIN_LINE) ? shifted[i+(1<<bit_index)] : '0;
        end
      end
    end
    window = shifted[WINDOW-1:0];
  end

  // Clip past the line end and smooth the main side inside the window
  always_comb begin
    o_window = window;
    for (int j = 1; j < WINDOW - 1; j++) begin
      main_index_t k;
      main_index_t line_end;

      k = main_index_t'(i_base) + main_index_t'(j - 1);
      line_end = main_index_t'(2) <<< i_log2_size;
      if (k > line_end) begin
        o_window[j] = main_end;
      end else if (i_smooth && k == 0) begin
        o_window[j] = corner_filtered;
      end else if (i_smooth && k > 0 && k < line_end) begin
        o_window[j] = ref_smooth(window[j-1], window[j], window[j+1]);
      end
    end
  end

endmodule
