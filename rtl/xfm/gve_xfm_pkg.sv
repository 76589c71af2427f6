// Transform unit types

package gve_xfm_pkg;

  import gve_pkg::*;

  // Widths
  localparam int unsigned HALF = 16;
  localparam int unsigned LINE_W = 5;
  localparam int unsigned BEAT_W = 2;
  localparam int unsigned BLOCK_BEAT_W = 7;
  localparam int unsigned QP_DIV_W = 4;
  localparam int unsigned QP_MOD_W = 3;
  localparam int unsigned SLOT_INDEX_W = 3;
  localparam int unsigned FOLD1_W = RES_W + 1;
  localparam int unsigned FOLD2_W = COEF_W + 1;
  localparam int unsigned OPERAND_W = FOLD2_W;
  localparam int unsigned EVEN_OPERAND_W = OPERAND_W + 1;
  localparam int unsigned SUM_W = 30;
  localparam int unsigned QBITS_W = 5;
  localparam int unsigned SCAN_W = 8;
  localparam int unsigned SCAN_SIZE = 256;

  // Transpose slots: two flip-flop slots and two halves of the banked RAM.
  // A 32x32 block keeps its first four rows in a flip-flop slot, under whose
  // name it goes, and the other rows in both halves.
  localparam logic [SLOT_INDEX_W-1:0] SLOT_SMALL0 = 3'd0;
  localparam logic [SLOT_INDEX_W-1:0] SLOT_SMALL1 = 3'd1;
  localparam logic [SLOT_INDEX_W-1:0] SLOT_LOWER = 3'd2;
  localparam logic [SLOT_INDEX_W-1:0] SLOT_UPPER = 3'd3;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned HEAD_ROWS = 4;

  // Level buffers: four 8x8 quarters, which together also form the 16x16
  // buffer under the name of quarter 0
  localparam int unsigned LEVEL_BUFFERS = 4;
  localparam int unsigned LARGE_QUARTERS = 4;

  typedef logic [LANES-1:0][RES_W-1:0] res_beat_t;
  typedef logic [LANES-1:0][COEF_W-1:0] coef_beat_t;
  typedef logic [LANES-1:0][LEVEL_W-1:0] level_beat_t;

  // Level column read by the inverse path
  localparam int unsigned STORE_COLUMN_W = 4;
  typedef logic [STORE_COLUMN_W-1:0] store_column_t;
  typedef logic [2*LANES-1:0][LEVEL_W-1:0] level_column_t;

  // Block parameters carried along the pipe
  typedef struct packed {
    tag_t                tag;
    comp_e               comp;
    tb_size_e            size;
    logic [QP_DIV_W-1:0] qp_div;
    logic [QP_MOD_W-1:0] qp_mod;
    logic                intra;
    logic                job_last;
  } block_meta_t;

  // One line (a row in pass 1, a column in pass 2, a pair of them at 4x4)
  typedef struct packed {
    block_meta_t             block;
    logic [LINE_W-1:0]       line;
    logic                    first_line;
    logic                    last_line;
    logic [SLOT_INDEX_W-1:0] slot;
  } line_meta_t;

  typedef struct packed {
    line_meta_t        line;
    logic [BEAT_W-1:0] beat;
    logic              last_beat;
  } beat_meta_t;

  // Datapath result: eight outputs of group k = 8 * group + lane
  typedef struct packed {
    line_meta_t line;
    logic       pass;
    logic       group;
  } result_meta_t;

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_FILL = 2'd1,
    SLOT_FULL = 2'd2,
    SLOT_READ = 2'd3
  } slot_state_e;

  // Beats of one line at 8 samples each
  function automatic logic [BEAT_W-1:0] last_beat_of(tb_size_e size);
    case (size)
      TB_32:   return 2'd3;
      TB_16:   return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // Lines of one pass; 4x4 lines travel in pairs and 32x32 keeps 16 columns
  function automatic logic [LINE_W-1:0] last_line_of(tb_size_e size, logic pass);
    case (size)
      TB_32:   return pass ? 5'd15 : 5'd31;
      TB_16:   return 5'd15;
      TB_8:    return 5'd7;
      default: return 5'd1;
    endcase
  endfunction

  // Coded square
  function automatic tb_size_e coded_size_of(tb_size_e size);
    return (size == TB_32) ? TB_16 : size;
  endfunction

  function automatic logic is_large(tb_size_e size);
    return (size == TB_16) || (size == TB_32);
  endfunction

  // First-pass row of a 32x32 block kept in its flip-flop slot
  function automatic logic is_head(tb_size_e size, logic [LINE_W-1:0] line);
    return (size == TB_32) && (line < LINE_W'(HEAD_ROWS));
  endfunction

endpackage
