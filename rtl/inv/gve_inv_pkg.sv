// Inverse path types

package gve_inv_pkg;

  import gve_pkg::*;
  import gve_xfm_coef_pkg::*;

  // Datapath widths
  localparam int unsigned VEC = 16;
  localparam int unsigned OUTS = 4;
  localparam int unsigned XF_W = COEF_W;
  localparam int unsigned SCALE_W = 7;
  localparam int unsigned DQ_PROD_W = LEVEL_W + SCALE_W;
  localparam int unsigned DQ_SHIFT_W = 4;
  localparam int unsigned DQ_SHIFT_MAX = 11;
  localparam int unsigned DQ_WIDE_W = DQ_PROD_W + DQ_SHIFT_MAX;
  localparam int unsigned SUM_W = 28;
  localparam int unsigned QP_DIV_W = 4;
  localparam int unsigned QP_MOD_W = 3;
  localparam int unsigned VEC_IDX_W = 5;
  localparam int unsigned COLUMN_W = 4;
  localparam int unsigned PHASE_W = 2;

  // Transpose slots: four flip-flop halves and the banked RAM. The RAM goes by
  // two names, one for each flip-flop buffer that can hold the block's tail.
  localparam int unsigned SLOT_ID_W = 3;
  localparam int unsigned FF_HALVES = 4;
  localparam int unsigned SLOTS = FF_HALVES + 2;
  localparam logic [SLOT_ID_W-1:0] SLOT_RAM = 3'd4;
  localparam logic [SLOT_ID_W-1:0] SLOT_RAM_ALT = 3'd5;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_DEPTH = 64;
  localparam int unsigned BANK_ADDR_W = 6;

  // Residual reorder buffer
  localparam int unsigned ROB_DEPTH = 12;
  localparam int unsigned ROB_PTR_W = 4;
  localparam int unsigned ROB_COUNT_W = 4;

  // Beats of one block
  localparam int unsigned BLOCK_BEAT_W = 7;

  // Reorder buffer beat a few beats after another, wrapping at the depth
  function automatic logic [ROB_PTR_W-1:0] rob_offset(logic [ROB_PTR_W-1:0] beat,
                                                      logic [2:0] offset);
    logic [ROB_PTR_W:0] sum;
    sum = (ROB_PTR_W + 1)'(beat) + (ROB_PTR_W + 1)'(offset);
    if (sum >= (ROB_PTR_W + 1)'(ROB_DEPTH)) begin
      sum = sum - (ROB_PTR_W + 1)'(ROB_DEPTH);
    end
    return ROB_PTR_W'(sum);
  endfunction

  // Dequantizer scale S by QP % 6, whose factor 16 goes into the shift
  localparam logic [SCALE_W-1:0] DEQUANT_SCALE[6] = '{40, 45, 51, 57, 64, 72};
  localparam int unsigned DEQUANT_GAIN = 4;
  localparam int unsigned DEQUANT_FRACTION = 4;

  typedef logic signed [XF_W-1:0] xf_t;
  typedef logic [VEC-1:0][XF_W-1:0] vec_t;
  typedef logic [VEC-1:0][LEVEL_W-1:0] level_vec_t;
  typedef logic [OUTS-1:0][XF_W-1:0] out_half_t;

  typedef enum logic {
    PASS_COL = 1'b0,
    PASS_ROW = 1'b1
  } pass_e;

  // One datapath cycle
  typedef struct packed {
    logic                 valid;
    pass_e                pass;
    tb_size_e             size;
    logic [VEC_IDX_W-1:0] vec;
    logic [PHASE_W-1:0]   phase;
    logic                 last;
    logic [SLOT_ID_W-1:0] slot;
    logic [QP_DIV_W-1:0]  qp_div;
    logic [QP_MOD_W-1:0]  qp_mod;
    logic [ROB_PTR_W-1:0] rob_beat;
  } op_t;

  // One transform block
  typedef struct packed {
    tag_t                tag;
    tb_size_e            size;
    logic                empty;
    logic                job_last;
    logic                intra;
    logic                keep;
    logic [QP_DIV_W-1:0] qp_div;
    logic [QP_MOD_W-1:0] qp_mod;
  } blk_t;

  // Pending second pass
  typedef struct packed {
    tb_size_e             size;
    logic [SLOT_ID_W-1:0] slot;
  } pend_t;

  // Vectors of one pass. 4x4 lines travel in pairs, and 32x32 keeps 16 columns.
  function automatic logic [VEC_IDX_W-1:0] last_vec_of(tb_size_e size, pass_e pass);
    case (size)
      TB_32:   return (pass == PASS_ROW) ? 5'd31 : 5'd15;
      TB_16:   return 5'd15;
      TB_8:    return 5'd7;
      default: return 5'd1;
    endcase
  endfunction

  // Datapath cycles per vector, also reorder beats per row
  function automatic logic [PHASE_W-1:0] last_phase_of(tb_size_e size);
    case (size)
      TB_32:   return 2'd3;
      TB_16:   return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic is_large(tb_size_e size);
    return (size == TB_16) || (size == TB_32);
  endfunction

  // A large block's first pass runs phase by phase over all columns, so
  // every cycle starts a new column vector
  function automatic logic phase_major(pass_e pass, tb_size_e size);
    return (pass == PASS_COL) && is_large(size);
  endfunction

  // The last eight first-pass cycles of a large block (last phase, columns 8
  // to 15) write a flip-flop tail instead of the banks. They cover rows
  // 4 * last phase to 4 * last phase + 7.
  function automatic logic is_tail(pass_e pass, tb_size_e size, logic [PHASE_W-1:0] phase,
                                   logic upper_columns);
    return phase_major(pass, size) && (phase == last_phase_of(size)) && upper_columns;
  endfunction

  function automatic logic [VEC_IDX_W-1:0] tail_row_of(tb_size_e size);
    return VEC_IDX_W'(4 * int'(last_phase_of(size)));
  endfunction

  function automatic logic [BLOCK_BEAT_W-1:0] last_beat_of(tb_size_e size);
    case (size)
      TB_32:   return 7'd127;
      TB_16:   return 7'd31;
      TB_8:    return 7'd7;
      default: return 7'd1;
    endcase
  endfunction

  // Matrix entry for output lane and input k. Output lane i of phase p gives
  // sample n = 4p + i and its mirror N - 1 - n. A 4x4 pair puts its second
  // line at inputs 8 to 11 and lanes 2 and 3.
  function automatic logic signed [MATRIX_W-1:0] lane_coef(
      tb_size_e size, logic [PHASE_W-1:0] phase, int lane, int k);
    int n;
    n = 4 * int'(phase) + lane;
    case (size)
      TB_4: begin
        if (lane < 2 && k < 4) return MATRIX4[k][lane];
        if (lane >= 2 && k >= 8 && k < 12) return MATRIX4[k-8][lane-2];
        return '0;
      end
      TB_8: begin
        if (phase == 2'd0 && k < 8) return MATRIX8[k][lane];
        return '0;
      end
      TB_16: begin
        if (n < 8) return MATRIX16[k][n];
        return '0;
      end
      default: return MATRIX32[k][n];
    endcase
  endfunction

  // Second-pass read of columns 8 to 15 of a tail row, which come from flip-flops
  function automatic logic is_tail_read(logic valid, pass_e pass, tb_size_e size,
                                        logic [PHASE_W-1:0] phase, logic [VEC_IDX_W-1:0] vec);
    return valid && (pass == PASS_ROW) && is_large(size) && (phase == 2'd1) &&
        (vec >= tail_row_of(size)) && (vec < tail_row_of(size) + VEC_IDX_W'(8));
  endfunction

endpackage
