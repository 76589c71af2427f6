// Binarizer tables and context selection

package gve_bin_pkg;

  import gve_pkg::*;

  localparam int unsigned CODE_W = 32;
  localparam int unsigned CODE_LEN_W = 6;

  typedef logic [1:0] coord2_t;

  typedef struct packed {
    coord2_t x;
    coord2_t y;
  } pos4_t;

  // Up-right diagonal order inside a 4x4 group, also the group order of a 16x16 block
  function automatic pos4_t diag4(input logic [3:0] index);
    case (index)
      4'd0: diag4 = '{x: 2'd0, y: 2'd0};
      4'd1: diag4 = '{x: 2'd0, y: 2'd1};
      4'd2: diag4 = '{x: 2'd1, y: 2'd0};
      4'd3: diag4 = '{x: 2'd0, y: 2'd2};
      4'd4: diag4 = '{x: 2'd1, y: 2'd1};
      4'd5: diag4 = '{x: 2'd2, y: 2'd0};
      4'd6: diag4 = '{x: 2'd0, y: 2'd3};
      4'd7: diag4 = '{x: 2'd1, y: 2'd2};
      4'd8: diag4 = '{x: 2'd2, y: 2'd1};
      4'd9: diag4 = '{x: 2'd3, y: 2'd0};
      4'd10: diag4 = '{x: 2'd1, y: 2'd3};
      4'd11: diag4 = '{x: 2'd2, y: 2'd2};
      4'd12: diag4 = '{x: 2'd3, y: 2'd1};
      4'd13: diag4 = '{x: 2'd2, y: 2'd3};
      4'd14: diag4 = '{x: 2'd3, y: 2'd2};
      default: diag4 = '{x: 2'd3, y: 2'd3};
    endcase
  endfunction

  // Inverse of diag4
  function automatic logic [3:0] diag4_index(input pos4_t pos);
    logic [3:0] found;
    found = 4'd0;
    for (int i = 0; i < 16; i++) begin
      if (diag4(4'(i)) == pos) found = 4'(i);
    end
    return found;
  endfunction

  // Group position; the 2x2 grid of an 8x8 block ends at (1, 1)
  function automatic pos4_t group_pos(input logic [3:0] group, input tb_size_e coded);
    if (coded == TB_8 && group == 4'd3) return '{x: 2'd1, y: 2'd1};
    return diag4(group);
  endfunction

  // Coded width in groups minus one
  function automatic coord2_t groups_max(input tb_size_e coded);
    case (coded)
      TB_4: groups_max = 2'd0;
      TB_8: groups_max = 2'd1;
      default: groups_max = 2'd3;
    endcase
  endfunction

  // Last position prefix for one coordinate
  function automatic logic [2:0] last_prefix(input logic [3:0] coord);
    case (coord)
      4'd0: last_prefix = 3'd0;
      4'd1: last_prefix = 3'd1;
      4'd2: last_prefix = 3'd2;
      4'd3: last_prefix = 3'd3;
      4'd4, 4'd5: last_prefix = 3'd4;
      4'd6, 4'd7: last_prefix = 3'd5;
      4'd8, 4'd9, 4'd10, 4'd11: last_prefix = 3'd6;
      default: last_prefix = 3'd7;
    endcase
  endfunction

  function automatic logic [3:0] last_min(input logic [2:0] prefix);
    case (prefix)
      3'd4: last_min = 4'd4;
      3'd5: last_min = 4'd6;
      3'd6: last_min = 4'd8;
      3'd7: last_min = 4'd12;
      default: last_min = {1'b0, prefix};
    endcase
  endfunction

  function automatic logic [2:0] last_cmax(input tb_size_e coded);
    case (coded)
      TB_4: last_cmax = 3'd3;
      TB_8: last_cmax = 3'd5;
      default: last_cmax = 3'd7;
    endcase
  endfunction

  // Context of prefix bin i
  function automatic ctx_idx_t last_ctx(input logic chroma, input logic is_y, input tb_size_e coded,
                                        input logic [2:0] bin);
    logic [6:0] base;
    logic [6:0] offset;
    logic [2:0] shifted;
    if (chroma) base = is_y ? CTX_LAST_Y_CHROMA : CTX_LAST_X_CHROMA;
    else base = is_y ? CTX_LAST_Y_LUMA : CTX_LAST_X_LUMA;
    offset  = 7'd0;
    shifted = bin >> 1;
    if (!chroma) begin
      if (coded != TB_8) offset = 7'd3;
    end else begin
      case (coded)
        TB_4: shifted = bin;
        TB_8: shifted = bin >> 1;
        default: shifted = bin >> 2;
      endcase
    end
    return base + offset + 7'(shifted);
  endfunction

  // Significance context of one position
  function automatic ctx_idx_t sig_ctx(input logic chroma, input tb_size_e coded,
                                       input pos4_t group, input logic [3:0] group_scan,
                                       input logic [3:0] position, input logic [1:0] prev_csbf);
    pos4_t in_group;
    logic [3:0] x_block;
    logic [3:0] y_block;
    logic [1:0] pattern;
    logic [6:0] increment;
    logic [3:0] raster;
    logic [2:0] diag_sum;
    in_group = diag4(position);
    x_block  = {group.x, in_group.x};
    y_block  = {group.y, in_group.y};
    diag_sum = {1'b0, in_group.x} + {1'b0, in_group.y};
    case (prev_csbf)
      2'd0: pattern = (diag_sum == 3'd0) ? 2'd2 : (diag_sum < 3'd3) ? 2'd1 : 2'd0;
      2'd1: pattern = (in_group.y == 2'd0) ? 2'd2 : (in_group.y == 2'd1) ? 2'd1 : 2'd0;
      2'd2: pattern = (in_group.x == 2'd0) ? 2'd2 : (in_group.x == 2'd1) ? 2'd1 : 2'd0;
      default: pattern = 2'd2;
    endcase
    raster = {in_group.y, in_group.x};
    if (chroma && coded == TB_4) begin
      case (raster)
        4'd0: increment = 7'd0;
        4'd1: increment = 7'd1;
        4'd2: increment = 7'd4;
        4'd3: increment = 7'd5;
        4'd4: increment = 7'd2;
        4'd5: increment = 7'd3;
        4'd6: increment = 7'd4;
        4'd7: increment = 7'd5;
        4'd8: increment = 7'd6;
        4'd9: increment = 7'd6;
        4'd10: increment = 7'd8;
        4'd11: increment = 7'd8;
        4'd12: increment = 7'd7;
        4'd13: increment = 7'd7;
        default: increment = 7'd8;
      endcase
    end else if (x_block == 4'd0 && y_block == 4'd0) begin
      increment = 7'd0;
    end else if (!chroma) begin
      increment = ((coded == TB_8) ? 7'd1 : 7'd7) + 7'(pattern) + ((group_scan != 4'd0) ? 7'd3 : 7'd0);
    end else begin
      increment = ((coded == TB_8) ? 7'd9 : 7'd12) + 7'(pattern);
    end
    return (chroma ? CTX_SIG_CHROMA : CTX_SIG_LUMA) + increment;
  endfunction

  // Coded group flags of the right and the lower neighbour group
  function automatic logic [1:0] csbf_neighbours(input logic [15:0] map, input logic [3:0] group,
                                                 input tb_size_e coded);
    pos4_t xy;
    logic [3:0] raster;
    logic right;
    logic below;
    xy = group_pos(group, coded);
    raster = {xy.y, xy.x};
    right = (xy.x < groups_max(coded)) ? map[raster+4'd1] : 1'b0;
    below = (xy.y < groups_max(coded)) ? map[raster+4'd4] : 1'b0;
    return {below, right};
  endfunction

  // Levels of a group in coding order
  localparam int unsigned LEVEL_ABS_W = LEVEL_W - 1;

  typedef struct packed {
    logic [GROUP_SIZE-1:0]                  sig;
    logic [4:0]                             count;
    logic [GROUP_SIZE-1:0][LEVEL_ABS_W-1:0] abs;
    logic [GROUP_SIZE-1:0]                  neg;
  } coding_order_t;

  // Pack the significant levels from the highest scan position down, so that
  // entry k is the k-th coefficient that the residual syntax codes
  function automatic coding_order_t coding_order(input logic [GROUP_SIZE-1:0][LEVEL_W-1:0] levels);
    coding_order_t order;
    logic [GROUP_SIZE-1:0][LEVEL_ABS_W-1:0] magnitude;
    logic [GROUP_SIZE-1:0][4:0] rank;
    order = '0;
    for (int n = 0; n < GROUP_SIZE; n++) begin
      order.sig[n] = (levels[n] != '0);
      magnitude[n] = levels[n][LEVEL_W-1] ? LEVEL_ABS_W'(-$signed(levels[n])) :
          levels[n][LEVEL_ABS_W-1:0];
    end
    for (int n = 0; n < GROUP_SIZE; n++) begin
      rank[n] = '0;
      for (int m = n + 1; m < GROUP_SIZE; m++) rank[n] = rank[n] + 5'(order.sig[m]);
    end
    for (int k = 0; k < GROUP_SIZE; k++) begin
      for (int n = 0; n < GROUP_SIZE; n++) begin
        if (order.sig[n] && rank[n] == 5'(k)) begin
          order.abs[k] = magnitude[n];
          order.neg[k] = levels[n][LEVEL_W-1];
        end
      end
    end
    order.count = 5'($countones(order.sig));
    return order;
  endfunction

  // Context-coded bins of one group, in the order of the residual syntax
  localparam int unsigned RESID_GT1_MAX = 8;

  typedef enum logic [2:0] {
    RESID_LAST_X,
    RESID_LAST_Y,
    RESID_CSBF,
    RESID_SIG,
    RESID_GT1,
    RESID_GT2,
    RESID_DONE
  } resid_phase_e;

  // Group fields that select and value its context bins. Significance is by
  // scan position, the level flags are in coding order, and the last position
  // fields matter only in the first group of a block.
  typedef struct packed {
    logic                     chroma;
    tb_size_e                 coded;
    logic [3:0]               group;
    logic                     first;
    logic [GROUP_SIZE-1:0]    sig;
    logic [4:0]               count;
    logic [RESID_GT1_MAX-1:0] gt1;
    logic                     gt2;
    logic [3:0]               last_x;
    logic [3:0]               last_y;
    logic [3:0]               last_pos;
    logic [1:0]               prev_csbf;
  } resid_group_t;

  typedef struct packed {
    resid_phase_e phase;
    logic [3:0]   position;
    logic [2:0]   coeff;
    logic [2:0]   bin_count;
    logic [1:0]   c1;
    logic [1:0]   ctx_set;
  } resid_walk_t;

  typedef struct packed {
    ctx_idx_t    ctx;
    logic        value;
    resid_walk_t next;
  } resid_step_t;

  // Level flags of a group in coding order
  function automatic logic [RESID_GT1_MAX:0] resid_level_flags(
      input logic [RESID_GT1_MAX-1:0][LEVEL_ABS_W-1:0] abs);
    logic [RESID_GT1_MAX-1:0] gt1;
    logic [RESID_GT1_MAX-1:0] gt1_before;
    logic [RESID_GT1_MAX-1:0] above_two;
    for (int k = 0; k < RESID_GT1_MAX; k++) begin
      gt1[k] = (abs[k] > LEVEL_ABS_W'(1));
      above_two[k] = (abs[k] > LEVEL_ABS_W'(2));
    end
    for (int k = 0; k < RESID_GT1_MAX; k++) begin
      gt1_before[k] = |(gt1 & ((RESID_GT1_MAX'(1) << k) - RESID_GT1_MAX'(1)));
    end
    return {|(gt1 & ~gt1_before & above_two), gt1};
  endfunction

  // First step of a group; c1 carries over from the previous group of the block
  function automatic resid_walk_t resid_start(input logic first, input logic [3:0] group,
                                              input logic [1:0] c1);
    resid_walk_t walk;
    walk = '0;
    walk.position = 4'd15;
    walk.c1 = first ? 2'd1 : c1;
    if (first) walk.phase = RESID_LAST_X;
    else if (group != 4'd0) walk.phase = RESID_CSBF;
    else walk.phase = RESID_SIG;
    return walk;
  endfunction

  // Enter the level flags, or end a group without a level
  function automatic resid_walk_t resid_enter_gt1(input logic chroma, input logic [3:0] group,
                                                  input logic any_sig, input resid_walk_t walk);
    resid_walk_t next;
    next = walk;
    if (!any_sig) begin
      next.phase = RESID_DONE;
    end else begin
      next.phase = RESID_GT1;
      next.ctx_set = ((!chroma && group != 4'd0) ? 2'd2 : 2'd0) + ((walk.c1 == 2'd0) ? 2'd1 : 2'd0);
      next.c1 = 2'd1;
      next.coeff = 3'd0;
    end
    return next;
  endfunction

  // One context bin of a group and the walk after it
  function automatic resid_step_t resid_step(input resid_group_t group, input resid_walk_t walk);
    resid_step_t step;
    logic [2:0] prefix;
    logic [2:0] cmax;
    logic [4:0] gt1_limit;
    logic dc_inferred;
    logic sig_end;

    step.ctx = '0;
    step.value = 1'b0;
    step.next = walk;
    cmax = last_cmax(group.coded);
    prefix = last_prefix((walk.phase == RESID_LAST_Y) ? group.last_y : group.last_x);
    gt1_limit = (group.count > 5'(RESID_GT1_MAX)) ? 5'(RESID_GT1_MAX) : group.count;
    dc_inferred = !group.first && (group.group != 4'd0) && (group.sig[GROUP_SIZE-1:1] == '0);
    sig_end = (walk.position == 4'd0) || (walk.position == 4'd1 && dc_inferred);

    case (walk.phase)
      RESID_LAST_X, RESID_LAST_Y: begin
        step.ctx = last_ctx(group.chroma, walk.phase == RESID_LAST_Y, group.coded, walk.bin_count);
        step.value = (walk.bin_count < prefix);
        if (walk.bin_count == prefix || walk.bin_count + 3'd1 == cmax) begin
          step.next.bin_count = 3'd0;
          if (walk.phase == RESID_LAST_X) step.next.phase = RESID_LAST_Y;
          else if (group.last_pos == 4'd0)
            step.next = resid_enter_gt1(group.chroma, group.group, |group.sig, step.next);
          else begin
            step.next.phase = RESID_SIG;
            step.next.position = group.last_pos - 4'd1;
          end
        end else begin
          step.next.bin_count = walk.bin_count + 3'd1;
        end
      end

      RESID_CSBF: begin
        step.ctx = (group.chroma ? CTX_CSBF_CHROMA : CTX_CSBF_LUMA) + ctx_idx_t'(|group.prev_csbf);
        step.value = |group.sig;
        step.next.position = 4'd15;
        step.next.phase = (|group.sig) ? RESID_SIG : RESID_DONE;
      end

      // Significance flags in reverse scan order, without an inferred DC
      RESID_SIG: begin
        step.ctx = sig_ctx(
            group.chroma,
            group.coded,
            group_pos(
                group.group, group.coded
            ),
            group.group,
            walk.position,
            group.prev_csbf
        );
        step.value = group.sig[walk.position];
        if (sig_end) step.next = resid_enter_gt1(group.chroma, group.group, |group.sig, walk);
        else step.next.position = walk.position - 4'd1;
      end

      // Greater-than-one flags of the first eight coefficients
      RESID_GT1: begin
        step.ctx = (group.chroma ? CTX_GT1_CHROMA : CTX_GT1_LUMA) +
            ctx_idx_t'({walk.ctx_set, walk.c1});
        step.value = group.gt1[walk.coeff];
        if (step.value) step.next.c1 = 2'd0;
        else if (walk.c1 == 2'd1 || walk.c1 == 2'd2) step.next.c1 = walk.c1 + 2'd1;
        if (5'(walk.coeff) + 5'd1 == gt1_limit) begin
          step.next.phase = (|group.gt1) ? RESID_GT2 : RESID_DONE;
        end else begin
          step.next.coeff = walk.coeff + 3'd1;
        end
      end

      RESID_GT2: begin
        step.ctx = (group.chroma ? CTX_GT2_CHROMA : CTX_GT2_LUMA) + ctx_idx_t'(walk.ctx_set);
        step.value = group.gt2;
        step.next.phase = RESID_DONE;
      end

      default: ;
    endcase
    return step;
  endfunction

  // Remainder codeword, left aligned, with its length
  typedef struct packed {
    logic [CODE_W-1:0]     bits;
    logic [CODE_LEN_W-1:0] length;
  } codeword_t;

  function automatic logic [3:0] bit_length12(input logic [11:0] value);
    logic [3:0] length;
    length = 4'd0;
    for (int i = 0; i < 12; i++) begin
      if (value[i]) length = 4'(i + 1);
    end
    return length;
  endfunction

  function automatic codeword_t remainder_code(input logic [10:0] value, input logic [2:0] rice);
    codeword_t code;
    logic [11:0] wide;
    logic [11:0] escape;
    logic [3:0] extra;
    logic [3:0] suffix_bits;
    logic [11:0] suffix;
    logic [5:0] prefix_ones;
    logic [CODE_W-1:0] ones;
    wide = {1'b0, value};
    code = '0;
    if ((wide >> rice) < 12'd3) begin
      prefix_ones = 6'(wide >> rice);
      suffix_bits = {1'b0, rice};
      suffix = wide & ((12'd1 << rice) - 12'd1);
    end else begin
      escape = wide - (12'd3 << rice) + (12'd1 << rice);
      extra = bit_length12(escape) - 4'd1 - {1'b0, rice};
      prefix_ones = 6'd3 + 6'(extra);
      suffix_bits = {1'b0, rice} + extra;
      suffix = escape - (12'd1 << suffix_bits);
    end
    ones = ~({CODE_W{1'b1}} >> prefix_ones);
    code.length = prefix_ones + 6'd1 + 6'(suffix_bits);
    code.bits = ones | ((CODE_W'(suffix) << (CODE_W - 32'(prefix_ones) - 1 - 32'(suffix_bits))));
    return code;
  endfunction

  // Order-1 Exp-Golomb code of |mvd| - 2 followed by the sign
  function automatic codeword_t mvd_code(input mvd_comp_t mvd, input logic with_eg);
    codeword_t code;
    logic [8:0] magnitude;
    logic [11:0] escape;
    logic [3:0] extra;
    logic [CODE_W-1:0] ones;
    logic [CODE_W-1:0] suffix;
    magnitude = mvd[MVD_W-1] ? 9'(-mvd) : 9'(mvd);
    code = '0;
    if (with_eg) begin
      escape = 12'(magnitude);
      extra = bit_length12(escape) - 4'd2;
      ones = ~({CODE_W{1'b1}} >> extra);
      suffix = CODE_W'(escape) - (32'd1 << (extra + 4'd1));
      code.length = 6'(extra) * 6'd2 + 6'd3;
      // Widen the sign bit by concatenation. Slang types a bit-select of a signed typedef as signed, so
      // synthesis sign-extends it wherever it is widened, where the language and Verilator zero-extend.
      code.bits = ones | (suffix << (CODE_W - 32'(extra) * 2 - 2)) |
          ({{(CODE_W - 1) {1'b0}}, mvd[MVD_W-1]} << (CODE_W - 32'(extra) * 2 - 3));
    end else begin
      code.length = 6'd1;
      code.bits   = {mvd[MVD_W-1], {(CODE_W - 1) {1'b0}}};
    end
    return code;
  endfunction

endpackage
