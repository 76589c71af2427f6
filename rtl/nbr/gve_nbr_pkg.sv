// Neighbor store types

package gve_nbr_pkg;

  import gve_pkg::*;

  // Each submodule uses only part of the map, so unused-parameter warnings are
  // waived for the package.
  /* verilator lint_off UNUSEDPARAM */

  // Reference ports: forward core, reconstruction core, pre-selection core
  localparam int unsigned REF_PORTS = 3;
  localparam int unsigned REF_PORT_W = 2;
  localparam int unsigned REF_PORT_FWD = 0;
  localparam int unsigned REF_PORT_REC = 1;
  localparam int unsigned REF_PORT_PRE = 2;

  // Reference request from an intra prediction core
  typedef struct packed {
    ctu_tag_t          ctu;
    comp_e             comp;
    cu_size_e          size;
    logic [ZIDX_W-1:0] zidx;
  } ref_req_t;

  // Reference beat: the corner in lane 0, then the left column from the top
  // down, then the above row from the left, 8 samples a beat
  typedef struct packed {
    pix_row_t         samples;
    logic [LANES-1:0] avail;
    logic             last;
  } ref_beat_t;

  // Recon plane words: a luma word is 8 samples of one row, a chroma word is a
  // 4x2 tile with the even row in lanes 0-3 and the odd row in lanes 4-7
  localparam int unsigned PLANE_DEPTH = 256;
  localparam int unsigned PLANE_ADDR_W = 8;
  localparam int unsigned PLANE_CHROMA_BASE = 128;
  localparam int unsigned PLANE_SLOT_BASE = 192;
  localparam int unsigned SLOT_WORDS = 12;
  localparam int unsigned SLOT_CB_WORD = 8;
  localparam int unsigned SLOT_CR_WORD = 10;
  localparam int unsigned NUM_SLOTS = DEC_SLOTS;
  localparam int unsigned SLOT_WORD_W = 4;

  typedef logic [PLANE_ADDR_W-1:0] plane_addr_t;

  // Top line words: luma, then Cb, then Cr, 8 samples each. The words above
  // them hold the right column of the inner 8x8 blocks of the CTU in decision,
  // 8 rows a word from the top down.
  localparam int unsigned TOP_DEPTH = 512;
  localparam int unsigned TOP_ADDR_W = 9;
  localparam int unsigned TOP_CB_BASE = 240;
  localparam int unsigned TOP_CR_BASE = 360;
  localparam int unsigned TOP_COLUMN_LUMA_BASE = 480;
  localparam int unsigned TOP_COLUMN_CHROMA_BASE = 496;

  typedef logic [TOP_ADDR_W-1:0] top_addr_t;

  // Information of one 8x8 block
  localparam int unsigned INFO_DEPTH = 240;
  localparam int unsigned INFO_ADDR_W = 8;

  typedef struct packed {
    logic [1:0]  depth;
    logic        intra;
    intra_mode_t mode;
    mv_t         mv;
  } cu_info_t;

  localparam int unsigned INFO_W = $bits(cu_info_t);

  // Plane write seen by the edge store
  typedef struct packed {
    logic        valid;
    plane_addr_t addr;
    pix_row_t    data;
  } plane_write_t;

  // Commit sequence numbers, compared as signed differences
  localparam int unsigned COMMIT_SEQ_W = 5;

  typedef logic [COMMIT_SEQ_W-1:0] commit_seq_t;

  // Job fields the recon writer needs, with the count of commits accepted
  // before the job was pushed
  typedef struct packed {
    tag_t              tag;
    cu_size_e          size;
    logic [ZIDX_W-1:0] zidx;
    logic              chroma;
    run_mode_e         run;
    logic [SLOT_W-1:0] slot;
    commit_seq_t       commits;
  } recon_job_t;

  // Geometry helpers
  localparam int unsigned CTU_BLOCKS = 4;
  localparam int unsigned CTU_ROWS_LUMA = 32;
  localparam int unsigned CTU_ROWS_CHROMA = 16;

  typedef logic [1:0] block_coord_t;

  // The helpers below read only some bits of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic block_coord_t zidx_x(input logic [ZIDX_W-1:0] zidx);
    return {zidx[2], zidx[0]};
  endfunction

  function automatic block_coord_t zidx_y(input logic [ZIDX_W-1:0] zidx);
    return {zidx[3], zidx[1]};
  endfunction

  function automatic logic [ZIDX_W-1:0] block_zidx(input block_coord_t bx, input block_coord_t by);
    return {by[1], bx[1], by[0], bx[0]};
  endfunction

  function automatic plane_addr_t luma_word(input logic [4:0] row, input logic [1:0] column);
    return {1'b0, row, column};
  endfunction

  function automatic plane_addr_t chroma_word(input logic cr, input logic [2:0] row_pair,
                                              input logic [1:0] tile);
    return {2'b10, cr, row_pair, tile};
  endfunction

  function automatic top_addr_t column_luma_word(input logic [1:0] column, input logic [1:0] group);
    return top_addr_t'(TOP_COLUMN_LUMA_BASE) + top_addr_t'({column, group});
  endfunction

  function automatic top_addr_t column_chroma_word(input logic cr, input logic [1:0] tile,
                                                   input logic half);
    return top_addr_t'(TOP_COLUMN_CHROMA_BASE) + top_addr_t'({cr, tile, half});
  endfunction

  function automatic plane_addr_t slot_word(input logic [SLOT_W-1:0] slot,
                                            input logic [SLOT_WORD_W-1:0] word);
    return plane_addr_t'(PLANE_SLOT_BASE) + plane_addr_t'(slot) * plane_addr_t'(SLOT_WORDS)
        + plane_addr_t'(word);
  endfunction

  // First block after a committed node in z-order
  function automatic logic [ZIDX_W:0] commit_end(input commit_t commit);
    return {1'b0, commit.zidx} + ((ZIDX_W + 1)'(1) << {commit.size, 1'b0});
  endfunction

  // A pending commit holds back a read of the block at zidx in ctu when it
  // belongs to an earlier CTU, or when its node ends before that block.
  function automatic logic commit_precedes(input commit_t commit, input ctu_tag_t ctu,
                                           input logic [ZIDX_W-1:0] zidx);
    if ((commit.ctu.job != ctu.job) || (commit.ctu.addr != ctu.addr)) begin
      return 1'b1;
    end
    if (commit.kind == COMMIT_CTU_FINAL) begin
      return 1'b0;
    end
    return commit_end(commit) <= {1'b0, zidx};
  endfunction

  // A pending chroma commit lets a luma read pass when no other commit waits
  // behind it, because the luma commit of the same CU is already applied.
  function automatic logic commit_holds(input commit_t commit, input logic more,
                                        input ctu_tag_t ctu, input logic [ZIDX_W-1:0] zidx,
                                        input logic chroma);
    if (commit.part == COMMIT_PART_CHROMA && !chroma && !more) begin
      return 1'b0;
    end
    return commit_precedes(commit, ctu, zidx);
  endfunction

  // Quadrant of a split-path plane word
  function automatic logic [1:0] plane_quadrant(input plane_addr_t addr);
    if (!addr[7]) begin
      return {addr[6], addr[1]};
    end
    return {addr[4], addr[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage
