// Pre-selection CU helpers

package gve_intra_presel_pkg;
  import gve_pkg::*;
  import gve_nbr_pkg::*;
  import gve_intra_pkg::*;

  // Find the CU position from its index
  function automatic logic [1:0] cu_bx(input presel_cu_t cu);
    if (cu < presel_cu_t'(PRESEL_CU_16)) begin
      return zidx_x(cu[3:0]);
    end else if (cu < presel_cu_t'(PRESEL_CU_32)) begin
      return {cu[0], 1'b0};
    end
    return '0;
  endfunction

  function automatic logic [1:0] cu_by(input presel_cu_t cu);
    if (cu < presel_cu_t'(PRESEL_CU_16)) begin
      return zidx_y(cu[3:0]);
    end else if (cu < presel_cu_t'(PRESEL_CU_32)) begin
      return {cu[1], 1'b0};
    end
    return '0;
  endfunction

  function automatic cu_size_e cu_size(input presel_cu_t cu);
    if (cu < presel_cu_t'(PRESEL_CU_16)) begin
      return CU_8;
    end else if (cu < presel_cu_t'(PRESEL_CU_32)) begin
      return CU_16;
    end
    return CU_32;
  endfunction

  // Rank by cost, then by mode number
  function automatic logic better(input presel_cost_t cost_a, input intra_mode_t mode_a,
                                  input presel_cost_t cost_b, input intra_mode_t mode_b);
    return (cost_a < cost_b) || ((cost_a == cost_b) && (mode_a < mode_b));
  endfunction

endpackage
