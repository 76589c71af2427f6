// Decision outcomes for the cover points

import "DPI-C" function int gve_tb_cover_count();
import "DPI-C" function int gve_tb_cover_event(input int index);
import "DPI-C" function int gve_tb_cover_carry_run();

// The model's decisions for one slice, sampled once the block's bytes equal
// the model's, so every sample is also an outcome of the block
class gve_tb_cover_slice;
  int width;
  int height;
  int first_ctu;
  int ctu_count;
  int frame_type;
  int qp;
  int carry_run;
  int events[$];

  // Matched slices waiting for the covergroups of the top module
  static gve_tb_cover_slice matched[$];

  // Copy the events of the last model encode
  static function gve_tb_cover_slice take(int width, int height, int first_ctu, int ctu_count,
                                          int frame_type, int qp);
    gve_tb_cover_slice slice = new();
    slice.width = width;
    slice.height = height;
    slice.first_ctu = first_ctu;
    slice.ctu_count = ctu_count;
    slice.frame_type = frame_type;
    slice.qp = qp;
    slice.carry_run = gve_tb_cover_carry_run();
    for (int i = 0; i < gve_tb_cover_count(); i++) slice.events.push_back(gve_tb_cover_event(i));
    return slice;
  endfunction
endclass
