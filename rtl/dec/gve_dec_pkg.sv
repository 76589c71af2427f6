// Decision controller types

package gve_dec_pkg;

  import gve_pkg::*;

  // Level slots
  localparam int unsigned SLOTS = DEC_SLOTS;
  localparam int unsigned SLOT_GROUPS = 6;
  localparam int unsigned SLOT_CB = 4;
  localparam int unsigned SLOT_CR = 5;

  // Syntax FIFO storage: levels or a packed CU header in the data word. The
  // fields that every group of a coded block shares are kept once per block,
  // next to the header, and the per-group fields follow from the order.
  localparam int unsigned SFIFO_DEPTH = 128;
  localparam int unsigned SFIFO_PTR_W = 7;
  localparam int unsigned SFIFO_DATA_W = GROUP_SIZE * LEVEL_W;
  localparam int unsigned SFIFO_BLOCKS = 3;

  typedef logic [SFIFO_PTR_W:0] sfifo_ptr_t;

  typedef struct packed {
    logic                   coded;
    tb_size_e               coded_size;
    logic [GROUP_IDX_W-1:0] top;
    logic [3:0]             last_x;
    logic [3:0]             last_y;
  } sfifo_block_t;

  // Indexed by component
  typedef sfifo_block_t [SFIFO_BLOCKS-1:0] sfifo_blocks_t;

  // Syntax FIFO region control
  typedef enum logic [2:0] {
    REGION_NONE          = 3'd0,
    REGION_MARK_CTU      = 3'd1,
    REGION_MARK_QUAD     = 3'd2,
    REGION_ROLLBACK_QUAD = 3'd3,
    REGION_ROLLBACK_CTU  = 3'd4,
    REGION_COMMIT        = 3'd5
  } region_op_e;

  // Record part handed to the record writer. An 8x8 CU is written as a luma
  // part and then a chroma part from its slot, and a regenerated CU whole from
  // the level stream.
  typedef struct packed {
    cu_record_t                 header;
    logic [SLOT_W-1:0]          slot;
    gve_rate_pkg::record_part_e part;
  } record_cmd_t;

  // Job requests, the lowest index first. REQ_INTER_8 carries the inter
  // candidates of the current CU after its intra modes, or of the next CU
  // while the current one waits for its decision.
  localparam int unsigned REQUESTS = 6;
  localparam int unsigned REQ_CHROMA = 0;
  localparam int unsigned REQ_REGEN = 1;
  localparam int unsigned REQ_CAND_8 = 2;
  localparam int unsigned REQ_INTER_8 = 3;
  localparam int unsigned REQ_CAND_16 = 4;
  localparam int unsigned REQ_CAND_32 = 5;

  // Per-job bookkeeping, indexed by tag
  typedef struct packed {
    run_mode_e         run;
    logic [SLOT_W-1:0] slot;
    logic              chroma;
  } job_info_t;

  // Intra mode syntax of a candidate
  typedef struct packed {
    logic       flag;
    logic [1:0] index;
    logic [4:0] remainder;
  } mpm_code_t;

  // Decided CU of the full decision, per 8x8 block
  typedef struct packed {
    logic [1:0]  depth;
    logic        intra;
    intra_mode_t mode;
    mv_t         mv;
  } cu_state_t;

  // Neighbouring CU as the decision sees it
  typedef struct packed {
    logic        available;
    logic        intra;
    logic [1:0]  depth;
    intra_mode_t mode;
    mv_t         mv;
  } nbr_side_t;

  function automatic nbr_side_t side_of(input nbr_cu_t cu);
    return
    '{available: cu.available, intra: cu.intra, depth: cu.depth, mode: cu.mode, mv: cu.mv}
    ;
  endfunction

  // Inter candidates of one CU as the decision holds them
  typedef struct packed {
    logic               known;
    logic [1:0]         count;
    mv_t [CAND_MAX-1:0] mv;
  } cand_set_t;

  // Candidate blocks to free, in the CTU in decision
  typedef struct packed {
    cu_size_e            size;
    logic [ZIDX_W-1:0]   zidx;
    logic [CAND_MAX-1:0] cands;
  } free_req_t;

  // Difference of a motion vector and its predictor
  function automatic mvd_t mvd_of(input mv_t mv, input mv_t mvp);
    mvd_t mvd;
    mvd.x = MVD_W'(mv.x) - MVD_W'(mvp.x);
    mvd.y = MVD_W'(mv.y) - MVD_W'(mvp.y);
    return mvd;
  endfunction

  // Result kinds of issued jobs, in issue order
  typedef enum logic [2:0] {
    RESULT_LUMA_8    = 3'd0,
    RESULT_CHROMA_8  = 3'd1,
    RESULT_LUMA_16   = 3'd2,
    RESULT_CHROMA_16 = 3'd3,
    RESULT_LUMA_32   = 3'd4,
    RESULT_CHROMA_32 = 3'd5,
    RESULT_REGEN     = 3'd6
  } result_kind_e;

  // A luma result is ranked by {inter, index}: intra modes in rank order, then
  // inter candidates in stream order. The first luma job of a CU opens it and
  // the last one closes it. Inter candidates issued ahead of the CU before
  // them return first.
  typedef struct packed {
    result_kind_e kind;
    logic         inter;
    logic [1:0]   index;
    logic         first;
    logic         last;
    logic         ahead;
  } result_tag_t;

  // Job request from the decision sequencer; the issue stage adds the tag,
  // the CTU, the slice fields and the slot of an 8x8 luma candidate
  typedef struct packed {
    result_kind_e       kind;
    logic [1:0]         index;
    cu_size_e           size;
    logic [ZIDX_W-1:0]  zidx;
    logic               chroma;
    intra_mode_t        mode;
    mpm_code_t          mpm;
    logic               inter;
    logic               cand;
    mv_t                mv;
    mvd_t               mvd;
    logic               mvp_late;
    logic               first;
    logic               last;
    logic               ahead;
    run_mode_e          run;
    logic [SLOT_W-1:0]  slot;
    bank_e              bank;
    gve_rate_pkg::seq_t seq;
    logic               split_coded;
    logic [1:0]         split_inc;
  } job_request_t;

  // Z-order index to block coordinates inside the CTU
  // Each coordinate reads only its own bits of the index.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] zorder_x(input logic [ZIDX_W-1:0] zidx);
    return {zidx[2], zidx[0]};
  endfunction

  function automatic logic [1:0] zorder_y(input logic [ZIDX_W-1:0] zidx);
    return {zidx[3], zidx[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ZIDX_W-1:0] zorder_index(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // Most probable modes
  function automatic logic [2:0][MODE_W-1:0] mpm_list(input intra_mode_t cand_a,
                                                      input intra_mode_t cand_b);
    logic [2:0][MODE_W-1:0] list;
    if (cand_a == cand_b) begin
      if (cand_a < MODE_W'(2)) begin
        list[0] = MODE_W'(MODE_PLANAR);
        list[1] = MODE_W'(MODE_DC);
        list[2] = MODE_W'(MODE_VER);
      end else begin
        list[0] = cand_a;
        list[1] = MODE_W'(2) + ((cand_a + MODE_W'(29)) & MODE_W'(31));
        list[2] = MODE_W'(2) + ((cand_a - MODE_W'(1)) & MODE_W'(31));
      end
    end else begin
      list[0] = cand_a;
      list[1] = cand_b;
      if (cand_a != MODE_W'(MODE_PLANAR) && cand_b != MODE_W'(MODE_PLANAR)) begin
        list[2] = MODE_W'(MODE_PLANAR);
      end else if (cand_a != MODE_W'(MODE_DC) && cand_b != MODE_W'(MODE_DC)) begin
        list[2] = MODE_W'(MODE_DC);
      end else begin
        list[2] = MODE_W'(MODE_VER);
      end
    end
    return list;
  endfunction

  function automatic mpm_code_t mpm_code(input logic [2:0][MODE_W-1:0] list,
                                         input intra_mode_t mode);
    mpm_code_t code;
    logic [1:0] below;
    code  = '0;
    below = 2'd0;
    for (int i = 2; i >= 0; i--) begin
      if (list[i] == mode) begin
        code.flag  = 1'b1;
        code.index = 2'(i);
      end
      if (list[i] < mode) below = below + 2'd1;
    end
    code.remainder = code.flag ? 5'd0 : 5'(mode - MODE_W'(below));
    return code;
  endfunction

endpackage
